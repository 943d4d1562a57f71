rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/port/port.f
-f rtl/fabric/fabric.f
-f rtl/common/common_chk.f
-f rtl/port/port_chk.f
-f rtl/fabric/fabric_chk.f
dv/unit/fabric/tb_fabric.sv
