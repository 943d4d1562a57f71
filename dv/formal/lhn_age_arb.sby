# -----------------------------------------------------------------------------
# lhn_age_arb.sby
# Age arbiter order, one-hot grant and wait bound proof
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_age_arb_formal lhn_age_arb.sv lhn_age_arb_chk.sv lhn_age_arb_formal.sv
prep -top lhn_age_arb_formal

[files]
rtl/common/lhn_age_arb.sv
rtl/common/lhn_age_arb_chk.sv
dv/formal/lhn_age_arb_formal.sv
