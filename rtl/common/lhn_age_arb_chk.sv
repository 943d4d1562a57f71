// -----------------------------------------------------------------------------
// lhn_age_arb_chk.sv
// Bound assertions for lhn_age_arb
// -----------------------------------------------------------------------------

module lhn_age_arb_chk #(
    parameter  int N          = 64,
    localparam int IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [         N-1:0] alloc,
    input logic [         N-1:0] request,
    input logic [         N-1:0] grant,
    input logic                  grant_valid,
    input logic [IndexWidth-1:0] grant_index
);

  // Allocation stamps, an order kept apart from the matrix
  logic [ 63:0] stamp_q         [N];
  logic [ 63:0] next_stamp_q;
  logic [ 63:0] grant_stamp;
  logic [N-1:0] younger_request;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < N; index++) begin
        stamp_q[index] <= 64'(index);
      end
      next_stamp_q <= 64'(N);
    end else begin
      for (int index = 0; index < N; index++) begin
        if (alloc[index]) begin
          stamp_q[index] <= next_stamp_q + 64'(index);
        end
      end
      if (|alloc) begin
        next_stamp_q <= next_stamp_q + 64'(N);
      end
    end
  end

  always_comb begin
    grant_stamp = stamp_q[grant_index];
    for (int index = 0; index < N; index++) begin
      younger_request[index] = request[index] && (stamp_q[index] > grant_stamp);
    end
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_grant_onehot :
  assert property ($onehot0(grant))
  else $error("lhn_age_arb grant %b is not one-hot", grant);

  a_grant_requested :
  assert property ((grant & ~request) == '0)
  else $error("lhn_age_arb granted %b without a request", grant);

  a_grant_when_requested :
  assert property ((|request) == (|grant) && (grant_valid == (|request)))
  else $error("lhn_age_arb requests were left without a grant");

  a_grant_index :
  assert property (grant_valid |-> grant[grant_index])
  else $error("lhn_age_arb grant_index %0d does not match grant", grant_index);

  a_request_after_alloc :
  assert property ((alloc & request) == '0)
  else $error("lhn_age_arb slot requested in its allocation cycle");

  a_grant_oldest :
  assert property (grant_valid |-> (younger_request | grant) == request)
  else $error("lhn_age_arb granted slot %0d over an older request", grant_index);

endmodule

bind lhn_age_arb lhn_age_arb_chk #(
    .N(N)
) u_lhn_age_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .alloc      (alloc),
    .request    (request),
    .grant      (grant),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
);
