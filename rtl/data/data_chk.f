rtl/data/lhn_slc_data_chk.sv
