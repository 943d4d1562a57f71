rtl/atomic/lhn_atomic_chk.sv
