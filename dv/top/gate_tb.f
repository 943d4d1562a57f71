+define+LHN_GATE_LEVEL
rtl/pkg/lhn_pkg.sv
rtl/io/lhn_io_pkg.sv
dv/cover/lhn_cover_count_pkg.sv
-f rtl/common/macro_models.f
+incdir+dv/env
dv/env/lhn_ctl_if.sv
dv/env/lhn_rn_if.sv
dv/env/lhn_axi_if.sv
dv/env/lhn_apb_if.sv
dv/common/lhn_tb_secded_pkg.sv
dv/env/lhn_env_pkg.sv
dv/top/lhn_top_test_pkg.sv
dv/top/tb_top.sv
