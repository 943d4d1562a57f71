rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/cfg/cfg.f
-f rtl/common/common_chk.f
-f rtl/cfg/cfg_chk.f
dv/unit/cfg/tb_cfg_ras.sv
