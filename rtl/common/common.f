rtl/common/lhn_secded_pkg.sv
rtl/common/lhn_secded_enc.sv
rtl/common/lhn_secded_dec.sv
rtl/common/lhn_fifo.sv
rtl/common/lhn_skid.sv
rtl/common/lhn_rr_arb.sv
rtl/common/lhn_age_arb.sv
rtl/common/lhn_ram_sp.sv
rtl/common/lhn_ram_1r1w.sv
rtl/common/lhn_rst_sync.sv
rtl/common/lhn_clk_gate.sv
