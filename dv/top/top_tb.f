-f rtl/lhn_top.f
-f rtl/lhn_top_chk.f
-f dv/cover/cover.f
+incdir+dv/env
+incdir+dv/top
dv/env/lhn_ctl_if.sv
dv/env/lhn_rn_if.sv
dv/env/lhn_axi_if.sv
dv/env/lhn_apb_if.sv
dv/common/lhn_tb_secded_pkg.sv
dv/env/lhn_env_pkg.sv
dv/top/lhn_top_test_pkg.sv
dv/top/tb_top.sv
