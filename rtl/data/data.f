rtl/data/lhn_slc_data.sv
