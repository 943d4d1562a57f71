rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/port/port.f
-f rtl/common/common_chk.f
-f rtl/port/port_chk.f
dv/unit/port/tb_req_port.sv
