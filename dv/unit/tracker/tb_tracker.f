rtl/pkg/lhn_pkg.sv
-f rtl/common/common.f
-f rtl/common/common_chk.f
-f rtl/tracker/tracker.f
-f rtl/tracker/tracker_chk.f
-f rtl/atomic/atomic.f
-f rtl/atomic/atomic_chk.f
dv/unit/tracker/tb_tracker.sv
