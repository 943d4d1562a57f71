# -----------------------------------------------------------------------------
# lhn_io_write.sby
# I/O write issue order, completion and B order proof
# -----------------------------------------------------------------------------

[options]
mode prove
depth 2

# The checker's invariants make the rules inductive in two steps. pdr did not
# decide the job within 10 minutes, with or without them.
[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top lhn_io_write_formal lhn_pkg.sv lhn_io_pkg.sv lhn_ram_1r1w.sv lhn_fifo.sv lhn_skid.sv lhn_io_desc_queue.sv lhn_io_write.sv lhn_io_write_chk.sv lhn_io_write_formal.sv
prep -top lhn_io_write_formal
# The line strobe's part select maps to a shifter whose unused indices give
# x, which the model conversion refuses, so they are left free instead
techmap t:$shiftx
setundef -anyseq

[files]
rtl/pkg/lhn_pkg.sv
rtl/io/lhn_io_pkg.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_fifo.sv
rtl/common/lhn_skid.sv
rtl/io/lhn_io_desc_queue.sv
rtl/io/lhn_io_write.sv
rtl/io/lhn_io_write_chk.sv
dv/formal/lhn_io_write_formal.sv
