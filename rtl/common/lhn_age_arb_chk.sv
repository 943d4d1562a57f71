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

  // Reference age ranks, 0 for the oldest slot and kept apart from the matrix
  logic [IndexWidth-1:0] rank_q         [N];
  logic [IndexWidth-1:0] rank_d         [N];
  logic [IndexWidth-1:0] grant_rank;
  logic [         N-1:0] younger_request;

  // A new slot ranks below every live slot, and among slots allocated together the lower index is older
  always_comb begin
    int alloc_count;
    int alloc_below;
    int older_count;

    alloc_count = 0;
    for (int index = 0; index < N; index++) begin
      alloc_count += 32'(alloc[index]);
    end

    alloc_below = 0;
    for (int index = 0; index < N; index++) begin
      older_count = 0;
      for (int other = 0; other < N; other++) begin
        older_count += 32'(!alloc[other] && rank_q[other] < rank_q[index]);
      end
      rank_d[index] = alloc[index] ? IndexWidth'(N - alloc_count + alloc_below) : IndexWidth'(older_count);
      alloc_below += 32'(alloc[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < N; index++) begin
        rank_q[index] <= IndexWidth'(index);
      end
    end else if (|alloc) begin
      for (int index = 0; index < N; index++) begin
        rank_q[index] <= rank_d[index];
      end
    end
  end

  always_comb begin
    grant_rank = rank_q[grant_index];
    for (int index = 0; index < N; index++) begin
      younger_request[index] = request[index] && (rank_q[index] > grant_rank);
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      a_onehot :
      assert ((grant & (grant - 1'b1)) == '0 && (grant & ~request) == '0)
      else $error("lhn_age_arb grant %b is not one-hot within request %b", grant, request);

      a_granted :
      assert (grant_valid == (|request) && (grant_valid == (|grant)) && (!grant_valid || grant[grant_index]))
      else $error("lhn_age_arb grant %b, index %0d, for request %b", grant, grant_index, request);

      a_oldest :
      assert (!grant_valid || (younger_request | grant) == request)
      else $error("lhn_age_arb granted slot %0d over an older request", grant_index);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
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
`endif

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
