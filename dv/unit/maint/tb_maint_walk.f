rtl/pkg/lhn_pkg.sv
-f rtl/maint/maint.f
-f rtl/maint/maint_chk.f
dv/unit/maint/tb_maint_walk.sv
