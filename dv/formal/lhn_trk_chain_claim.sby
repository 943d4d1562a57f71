# -----------------------------------------------------------------------------
# lhn_trk_chain_claim.sby
# Line chain order of a request and a claim
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
# A general entry and a back-invalidation entry
read_slang -D FORMAL --top lhn_trk_chain_formal -G ACTIVE=2 -G BINV_AT=1 lhn_pkg.sv lhn_trk_pkg.sv lhn_skid.sv lhn_trk_alloc.sv lhn_trk_entry.sv lhn_trk_chain_chk.sv lhn_trk_chain_inv.sv lhn_trk_chain_formal.sv
setundef -anyseq
prep -top lhn_trk_chain_formal
# The entry lifetime is proved by lhn_trk_life
chformal -remove c:*a_take_once c:*a_free_once

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
rtl/common/lhn_skid.sv
rtl/tracker/lhn_trk_alloc.sv
rtl/tracker/lhn_trk_entry.sv
rtl/tracker/lhn_trk_chain_chk.sv
dv/formal/lhn_trk_chain_inv.sv
dv/formal/lhn_trk_chain_formal.sv
