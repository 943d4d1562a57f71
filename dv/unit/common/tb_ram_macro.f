-f rtl/common/macros.f
-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/common/macro_models.f
dv/unit/common/tb_ram_sp_harness.sv
dv/unit/common/tb_ram_1r1w_harness.sv
dv/unit/common/tb_ram.sv
