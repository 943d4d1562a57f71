// -----------------------------------------------------------------------------
// lhn_port_credit_chk.sv
// Bound assertions for lhn_port_credit
// -----------------------------------------------------------------------------

module lhn_port_credit_chk #(
    parameter  int CREDITS   = 4,
    localparam int OwedWidth = $clog2(CREDITS + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_pending_q,
    input logic [OwedWidth-1:0] free_count,
    input logic [OwedWidth-1:0] owed_q,
    input logic                 credit
);

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      a_owed_limit :
      assert (owed_q <= OwedWidth'(CREDITS) && (!init_pending_q || (owed_q == '0 && !credit)))
      else $error("credit counter owes %0d credits, limit %0d", owed_q, CREDITS);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  a_owed_bound :
  assert property (owed_q <= OwedWidth'(CREDITS))
  else $error("credit counter holds %0d owed credits, above %0d", owed_q, CREDITS);

  a_no_early_free :
  assert property (init_pending_q |-> free_count == '0)
  else $error("credit freed before the initial return");

  a_no_credit_before_init :
  assert property (init_pending_q |=> !credit)
  else $error("credit returned before every slice initialized");

  a_credit_from_reset :
  assert property ($rose(rst_n) |-> !credit)
  else $error("credit returned in the first cycle after reset");
`endif

endmodule

bind lhn_port_credit lhn_port_credit_chk #(
    .CREDITS(CREDITS)
) u_lhn_port_credit_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_pending_q(init_pending_q),
    .free_count    (free_count),
    .owed_q        (owed_q),
    .credit        (credit)
);
