-f rtl/common/common.f
-f rtl/common/common_chk.f
dv/unit/common/tb_age_arb_harness.sv
dv/unit/common/tb_age_arb.sv
