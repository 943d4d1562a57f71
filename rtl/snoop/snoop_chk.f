rtl/snoop/lhn_snoop_chk.sv
rtl/snoop/lhn_snoop_collect_chk.sv
