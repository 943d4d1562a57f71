rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/port/port.f
-f rtl/fabric/fabric.f
-f rtl/io/io.f
-f rtl/cfg/cfg.f
rtl/top/lhn_top.sv
-f rtl/common/common_chk.f
-f rtl/port/port_chk.f
-f rtl/fabric/fabric_chk.f
-f rtl/io/io_chk.f
-f rtl/cfg/cfg_chk.f
dv/unit/fabric/lhn_slice_standin.sv
dv/unit/io/tb_io_port.sv
