// -----------------------------------------------------------------------------
// lhn_age_arb_free.sv
// Age arbiter stand-in with a free one-hot grant
// -----------------------------------------------------------------------------

// The issue proof holds for any grant the age arbiter's own proof allows: one
// slot, among the requests, whenever any slot requests. The choice is a free
// value in every cycle, made so by the job script, which turns the undriven
// value the front end leaves into a free input.
module lhn_age_arb #(
    parameter  int N          = 4,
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

  (* anyseq *)logic [N-1:0] choice;
  logic         unused_inputs;

  assign unused_inputs = ^{clk, rst_n, alloc};

  assign grant         = choice;
  assign grant_valid   = |request;

  always_comb begin
    grant_index = '0;
    for (int index = 0; index < N; index++) begin
      if (grant[index]) begin
        grant_index = IndexWidth'(index);
      end
    end
    assume ((grant & (grant - 1'b1)) == '0);
    assume ((grant & ~request) == '0);
    assume ((request == '0) || (grant != '0));
  end

endmodule
