rtl/pkg/lhn_pkg.sv
+incdir+dv/env
dv/env/lhn_ctl_if.sv
dv/env/lhn_rn_if.sv
dv/env/lhn_axi_if.sv
dv/env/lhn_apb_if.sv
dv/env/lhn_env_pkg.sv
dv/top/tb_env_selftest.sv
