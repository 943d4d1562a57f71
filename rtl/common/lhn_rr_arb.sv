// -----------------------------------------------------------------------------
// lhn_rr_arb.sv
// Round-robin arbiter with accept-qualified pointer
// -----------------------------------------------------------------------------

module lhn_rr_arb #(
    parameter  int N          = 4,
    localparam int IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [         N-1:0] request,
    input  logic                  accept,
    output logic [         N-1:0] grant,
    output logic                  grant_valid,
    output logic [IndexWidth-1:0] grant_index
);

  logic [N-1:0] priority_mask_q;
  logic [N-1:0] priority_mask_d;
  logic [N-1:0] masked_request;
  logic [N-1:0] masked_grant;
  logic [N-1:0] plain_grant;
  logic         mask_en;

  // ---------------------------------------------------------------------------
  // Grant
  // ---------------------------------------------------------------------------

  // Requests at or after the pointer win over those that wrap around
  assign masked_request = request & priority_mask_q;
  assign masked_grant   = masked_request & (~masked_request + 1'b1);
  assign plain_grant    = request & (~request + 1'b1);
  assign grant          = (|masked_request) ? masked_grant : plain_grant;
  assign grant_valid    = |request;

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) begin
        grant_index = IndexWidth'(index);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Pointer
  // ---------------------------------------------------------------------------

  // Priority moves to the requester after the one accepted
  always_comb begin
    priority_mask_d = '0;
    for (int index = 0; index < N; index++) begin
      for (int lower = 0; lower < index; lower++) begin
        priority_mask_d[index] |= grant[lower];
      end
    end
  end

  assign mask_en = accept && grant_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      priority_mask_q <= '1;
    end else if (mask_en) begin
      priority_mask_q <= priority_mask_d;
    end
  end

endmodule
