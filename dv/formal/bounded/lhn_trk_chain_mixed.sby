# -----------------------------------------------------------------------------
# lhn_trk_chain_mixed.sby
# Line chain order of two requests and a claim, bounded
# -----------------------------------------------------------------------------

[options]
mode bmc
depth 12

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top lhn_trk_chain_formal lhn_pkg.sv lhn_trk_pkg.sv lhn_skid.sv lhn_trk_alloc.sv lhn_trk_entry.sv lhn_trk_chain_chk.sv lhn_trk_chain_formal.sv
setundef -anyseq
prep -top lhn_trk_chain_formal

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
rtl/common/lhn_skid.sv
rtl/tracker/lhn_trk_alloc.sv
rtl/tracker/lhn_trk_entry.sv
rtl/tracker/lhn_trk_chain_chk.sv
dv/formal/lhn_trk_chain_formal.sv
