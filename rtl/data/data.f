rtl/data/lhn_slc_data_code.sv
rtl/data/lhn_slc_data_fix.sv
rtl/data/lhn_slc_data.sv
