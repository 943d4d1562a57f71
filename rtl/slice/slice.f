rtl/slice/lhn_slice_dout.sv
rtl/slice/lhn_slice_event_reg.sv
rtl/slice/lhn_slice.sv
