-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/common/lhn_tb_secded_pkg.sv
dv/unit/common/tb_secded_harness.sv
dv/unit/common/tb_secded.sv
