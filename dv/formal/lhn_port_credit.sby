# -----------------------------------------------------------------------------
# lhn_port_credit.sby
# Credit limit and credit return proof
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_port_credit_formal lhn_port_credit.sv lhn_port_credit_chk.sv lhn_port_credit_formal.sv
prep -top lhn_port_credit_formal

[files]
rtl/port/lhn_port_credit.sv
rtl/port/lhn_port_credit_chk.sv
dv/formal/lhn_port_credit_formal.sv
