# -----------------------------------------------------------------------------
# lhn_trk_life.sby
# Tracker entries taken and released once each
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_trk_chain_formal lhn_pkg.sv lhn_trk_pkg.sv lhn_skid.sv lhn_trk_alloc.sv lhn_trk_entry.sv lhn_trk_chain_chk.sv lhn_trk_chain_inv.sv lhn_trk_chain_formal.sv
setundef -anyseq
prep -top lhn_trk_chain_formal
# The chain order and its invariants are proved by the chain jobs
chformal -remove c:*a_chain_order c:*a_one_active_per_line c:*a_succ_head_within_1 c:*a_inv_*

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
rtl/common/lhn_skid.sv
rtl/tracker/lhn_trk_alloc.sv
rtl/tracker/lhn_trk_entry.sv
rtl/tracker/lhn_trk_chain_chk.sv
dv/formal/lhn_trk_chain_inv.sv
dv/formal/lhn_trk_chain_formal.sv
