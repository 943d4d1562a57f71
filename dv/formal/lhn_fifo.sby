# -----------------------------------------------------------------------------
# lhn_fifo.sby
# FIFO order, loss and duplication proof
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_fifo_formal lhn_fifo.sv lhn_fifo_chk.sv lhn_fifo_formal.sv
prep -top lhn_fifo_formal

[files]
rtl/common/lhn_fifo.sv
rtl/common/lhn_fifo_chk.sv
dv/formal/lhn_fifo_formal.sv
