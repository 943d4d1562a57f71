rtl/snoop/lhn_snoop_chk.sv
