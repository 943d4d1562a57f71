rtl/fabric/lhn_fab_stamp_arb.sv
rtl/fabric/lhn_fab_req_switch.sv
rtl/fabric/lhn_fab_in_switch.sv
rtl/fabric/lhn_fab_snp_switch.sv
rtl/fabric/lhn_fab_out_queue.sv
rtl/fabric/lhn_fab_out_switch.sv
rtl/fabric/lhn_fabric.sv
