# -----------------------------------------------------------------------------
# lhn_fab_req_switch.sby
# Request switch delivery, per-source order and wait bound proof
# -----------------------------------------------------------------------------

[options]
mode prove
depth 8

# The wait bound needs induction with the invariants of the checker and the
# harness. The pdr engine did not decide it reliably.
[engines]
smtbmc yices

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
