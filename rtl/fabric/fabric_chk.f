rtl/fabric/lhn_fab_req_switch_chk.sv
rtl/fabric/lhn_fab_in_switch_chk.sv
rtl/fabric/lhn_fab_snp_switch_chk.sv
rtl/fabric/lhn_fab_out_queue_chk.sv
rtl/fabric/lhn_fab_out_switch_chk.sv
