rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/snoop/snoop.f
-f rtl/snoop/snoop_chk.f
dv/unit/snoop/tb_snoop.sv
