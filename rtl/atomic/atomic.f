rtl/atomic/lhn_atomic.sv
