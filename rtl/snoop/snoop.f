rtl/snoop/lhn_snoop.sv
