-f rtl/common/common_chk.f
-f rtl/port/port_chk.f
-f rtl/fabric/fabric_chk.f
-f rtl/io/io_chk.f
-f rtl/cfg/cfg_chk.f
-f rtl/tracker/tracker_chk.f
-f rtl/pipe/pipe_chk.f
-f rtl/snoop/snoop_chk.f
-f rtl/atomic/atomic_chk.f
-f rtl/data/data_chk.f
-f rtl/mem/mem_chk.f
-f rtl/maint/maint_chk.f
-f rtl/slice/slice_chk.f
