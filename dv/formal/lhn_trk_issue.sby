# -----------------------------------------------------------------------------
# lhn_trk_issue.sby
# Pass issue against sets and banks still busy
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_trk_issue_formal lhn_pkg.sv lhn_trk_pkg.sv lhn_age_arb_free.sv lhn_trk_issue.sv lhn_trk_issue_chk.sv lhn_trk_issue_formal.sv
setundef -anyseq
prep -top lhn_trk_issue_formal

[files]
rtl/pkg/lhn_pkg.sv
rtl/tracker/lhn_trk_pkg.sv
dv/formal/lhn_age_arb_free.sv
rtl/tracker/lhn_trk_issue.sv
rtl/tracker/lhn_trk_issue_chk.sv
dv/formal/lhn_trk_issue_formal.sv
