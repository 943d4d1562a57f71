# -----------------------------------------------------------------------------
# lhn_snoop.sby
# One answer per snoop sent before the snoop engine completes
# -----------------------------------------------------------------------------

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL --top lhn_snoop_formal lhn_pkg.sv lhn_ram_1r1w.sv lhn_fifo.sv lhn_rr_arb.sv lhn_snoop.sv lhn_snoop_collect_chk.sv lhn_snoop_formal.sv
prep -top lhn_snoop_formal

[files]
rtl/pkg/lhn_pkg.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_fifo.sv
rtl/common/lhn_rr_arb.sv
rtl/snoop/lhn_snoop.sv
rtl/snoop/lhn_snoop_collect_chk.sv
dv/formal/lhn_snoop_formal.sv
