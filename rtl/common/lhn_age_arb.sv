// -----------------------------------------------------------------------------
// lhn_age_arb.sv
// Oldest-first arbiter over an age matrix
// -----------------------------------------------------------------------------

module lhn_age_arb #(
    parameter  int N          = 64,
    localparam int IndexWidth = (N > 1) ? $clog2(N) : 1
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic [         N-1:0] alloc,
    input  logic [         N-1:0] request,
    output logic [         N-1:0] grant,
    output logic                  grant_valid,
    output logic [IndexWidth-1:0] grant_index
);

  // One bit per slot pair (i < j), set when slot i is older than slot j
  localparam int PairCount = (N * (N - 1)) / 2;
  localparam int PairWidth = (PairCount > 0) ? PairCount : 1;

  function automatic int pair(input int older, input int younger);
    return (older * N) - ((older * (older + 1)) / 2) + (younger - older - 1);
  endfunction

  logic [PairWidth-1:0] older_q;
  logic [PairWidth-1:0] older_d;
  logic [PairWidth-1:0] older_en;

  // ---------------------------------------------------------------------------
  // Age matrix
  // ---------------------------------------------------------------------------

  // A new slot is younger than every live slot, and among slots allocated together the lower index is older
  always_comb begin
    older_d  = older_q;
    older_en = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = i + 1; j < N; j++) begin
        older_en[pair(i, j)] = alloc[i] || alloc[j];
        older_d[pair(i, j)]  = alloc[j];
      end
    end
  end

  // Reset order is index order, which keeps the relation a total order
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '1;
    end else begin
      for (int index = 0; index < PairCount; index++) begin
        if (older_en[index]) begin
          older_q[index] <= older_d[index];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest request
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int i = 0; i < N; i++) begin
      grant[i] = request[i];
      for (int j = 0; j < N; j++) begin
        if (j < i) begin
          grant[i] = grant[i] && !(request[j] && older_q[pair(j, i)]);
        end else if (j > i) begin
          grant[i] = grant[i] && !(request[j] && !older_q[pair(i, j)]);
        end
      end
    end
  end

  assign grant_valid = |request;

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) begin
        grant_index = IndexWidth'(index);
      end
    end
  end

endmodule
