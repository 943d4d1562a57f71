rtl/maint/lhn_maint_walk_chk.sv
