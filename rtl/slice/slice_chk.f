rtl/slice/lhn_slice_dout_chk.sv
