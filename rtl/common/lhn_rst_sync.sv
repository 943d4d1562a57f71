// -----------------------------------------------------------------------------
// lhn_rst_sync.sv
// Reset synchronizer with asynchronous assertion
// -----------------------------------------------------------------------------

module lhn_rst_sync #(
    parameter int STAGES = 2
) (
    input  logic clk,
    input  logic rst_n,
    output logic rst_sync_n
);

  // The last stage is kept apart because it alone drives asynchronous resets
  logic [STAGES-2:0] sync_q;
  logic              last_q;

  if (STAGES < 2) begin : g_stages_check
    $error("STAGES must be at least 2");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_q <= '0;
      last_q <= 1'b0;
    end else begin
      sync_q <= (STAGES - 1)'({sync_q, 1'b1});
      last_q <= sync_q[STAGES-2];
    end
  end

  assign rst_sync_n = last_q;

endmodule
