rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/port/port.f
-f rtl/fabric/fabric.f
-f rtl/io/io.f
-f rtl/cfg/cfg.f
-f rtl/tracker/tracker.f
-f rtl/pipe/pipe.f
-f rtl/snoop/snoop.f
-f rtl/atomic/atomic.f
-f rtl/data/data.f
-f rtl/mem/mem.f
-f rtl/maint/maint.f
-f rtl/slice/slice.f
rtl/top/lhn_top.sv
