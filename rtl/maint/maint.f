rtl/maint/lhn_maint_walk.sv
