// -----------------------------------------------------------------------------
// lhn_rr_arb_chk.sv
// Bound assertions for lhn_rr_arb
// -----------------------------------------------------------------------------

module lhn_rr_arb_chk #(
    parameter  int N          = 4,
    localparam int IndexWidth = (N > 1) ? $clog2(N) : 1,
    localparam int WaitWidth  = $clog2(N + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [         N-1:0] request,
    input logic                  accept,
    input logic [         N-1:0] grant,
    input logic                  grant_valid,
    input logic [IndexWidth-1:0] grant_index
);

  // Grants to others taken while each requester waits
  logic [WaitWidth-1:0] wait_count_q[N];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < N; index++) begin
        wait_count_q[index] <= '0;
      end
    end else begin
      for (int index = 0; index < N; index++) begin
        if (!request[index] || (grant[index] && accept)) begin
          wait_count_q[index] <= '0;
        end else if (accept && grant_valid) begin
          wait_count_q[index] <= wait_count_q[index] + 1'b1;
        end
      end
    end
  end

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_grant_onehot :
  assert property ($onehot0(grant))
  else $error("lhn_rr_arb grant %b is not one-hot", grant);

  a_grant_requested :
  assert property ((grant & ~request) == '0)
  else $error("lhn_rr_arb granted %b without a request", grant);

  a_grant_when_requested :
  assert property ((|request) == grant_valid && (grant_valid == (|grant)))
  else $error("lhn_rr_arb grant_valid disagrees with requests");

  a_grant_index :
  assert property (grant_valid |-> grant[grant_index])
  else $error("lhn_rr_arb grant_index %0d does not match grant", grant_index);

  for (genvar index = 0; index < N; index++) begin : g_fair
    a_fair :
    assert property (wait_count_q[index] < WaitWidth'(N))
    else $error("lhn_rr_arb requester %0d passed over %0d times", index, wait_count_q[index]);
  end

endmodule

bind lhn_rr_arb lhn_rr_arb_chk #(
    .N(N)
) u_lhn_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .request    (request),
    .accept     (accept),
    .grant      (grant),
    .grant_valid(grant_valid),
    .grant_index(grant_index)
);
