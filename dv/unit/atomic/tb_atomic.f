rtl/pkg/lhn_pkg.sv
-f rtl/atomic/atomic.f
-f rtl/atomic/atomic_chk.f
dv/unit/atomic/tb_atomic.sv
