// -----------------------------------------------------------------------------
// lhn_axi_if.sv
// One AXI4 link between a manager and a subordinate
// -----------------------------------------------------------------------------

interface lhn_axi_if (
  input logic clk,
  input logic rst_n
);
  import lhn_pkg::*;

  logic        aw_valid;
  lhn_axi_ax_t aw;
  logic        aw_ready;
  logic        w_valid;
  lhn_axi_w_t  w;
  logic        w_ready;
  logic        b_valid;
  lhn_axi_b_t  b;
  logic        b_ready;
  logic        ar_valid;
  lhn_axi_ax_t ar;
  logic        ar_ready;
  logic        r_valid;
  lhn_axi_r_t  r;
  logic        r_ready;

  // ---------------------------------------------------------------------------
  // Handshake rules for both directions
  // ---------------------------------------------------------------------------

  aw_hold_a : assert property (@(posedge clk) disable iff (!rst_n)
    aw_valid && !aw_ready |=> aw_valid && $stable(aw));
  w_hold_a : assert property (@(posedge clk) disable iff (!rst_n)
    w_valid && !w_ready |=> w_valid && $stable(w));
  b_hold_a : assert property (@(posedge clk) disable iff (!rst_n)
    b_valid && !b_ready |=> b_valid && $stable(b));
  ar_hold_a : assert property (@(posedge clk) disable iff (!rst_n)
    ar_valid && !ar_ready |=> ar_valid && $stable(ar));
  r_hold_a : assert property (@(posedge clk) disable iff (!rst_n)
    r_valid && !r_ready |=> r_valid && $stable(r));

  known_a : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({aw_valid, aw_ready, w_valid, w_ready, b_valid, b_ready,
                 ar_valid, ar_ready, r_valid, r_ready}));

endinterface
