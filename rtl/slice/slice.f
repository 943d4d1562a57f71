rtl/slice/lhn_slice_dout.sv
rtl/slice/lhn_slice.sv
