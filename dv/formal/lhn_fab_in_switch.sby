# -----------------------------------------------------------------------------
# lhn_fab_in_switch.sby
# Port-to-slice switch delivery, order and wait bound proof
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_fab_in_switch_formal lhn_pkg.sv lhn_rr_arb.sv lhn_skid.sv lhn_ref_queue.sv lhn_fab_in_switch.sv lhn_fab_in_switch_chk.sv lhn_fab_in_switch_formal.sv
prep -top lhn_fab_in_switch_formal

[files]
rtl/pkg/lhn_pkg.sv
rtl/common/lhn_rr_arb.sv
rtl/common/lhn_skid.sv
rtl/common/lhn_ref_queue.sv
rtl/fabric/lhn_fab_in_switch.sv
rtl/fabric/lhn_fab_in_switch_chk.sv
dv/formal/lhn_fab_in_switch_formal.sv
