# -----------------------------------------------------------------------------
# lhn_fab_req_switch.sby
# Request switch delivery, per-source order and wait bound proof
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
# The key mask covers the harness's STAMP_BITS, the only field it leaves free
read_slang -D FORMAL -D LHN_REQ_KEY_MASK='hF --top lhn_fab_req_switch_formal lhn_pkg.sv lhn_skid.sv lhn_ref_queue.sv lhn_fab_stamp_arb.sv lhn_fab_req_switch.sv lhn_fab_req_switch_chk.sv lhn_fab_req_switch_formal.sv
prep -top lhn_fab_req_switch_formal

[files]
rtl/pkg/lhn_pkg.sv
rtl/common/lhn_skid.sv
rtl/common/lhn_ref_queue.sv
rtl/fabric/lhn_fab_stamp_arb.sv
rtl/fabric/lhn_fab_req_switch.sv
rtl/fabric/lhn_fab_req_switch_chk.sv
dv/formal/lhn_fab_req_switch_formal.sv
