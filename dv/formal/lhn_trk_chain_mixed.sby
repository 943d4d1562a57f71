# -----------------------------------------------------------------------------
# lhn_trk_chain_mixed.sby
# Line chain order of two requests and a claim
# -----------------------------------------------------------------------------

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
# Two general entries and a back-invalidation entry. The harness's invariants
# make the order inductive, so two steps suffice.
read_slang -D FORMAL --top lhn_trk_chain_formal lhn_pkg.sv lhn_trk_pkg.sv lhn_skid.sv lhn_trk_alloc.sv lhn_trk_entry.sv lhn_trk_chain_chk.sv lhn_trk_chain_inv.sv lhn_trk_chain_formal.sv
setundef -anyseq
prep -top lhn_trk_chain_formal

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
rtl/common/lhn_skid.sv
rtl/tracker/lhn_trk_alloc.sv
rtl/tracker/lhn_trk_entry.sv
rtl/tracker/lhn_trk_chain_chk.sv
dv/formal/lhn_trk_chain_inv.sv
dv/formal/lhn_trk_chain_formal.sv
