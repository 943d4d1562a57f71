// -----------------------------------------------------------------------------
// lhn_trk_issue_chk.sv
// Bound assertions for lhn_trk_issue
// -----------------------------------------------------------------------------

module lhn_trk_issue_chk
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic      [NUM_ENTRIES-1:0] pass_en,
    input logic                        trk_pipe_pass_valid,
    // A pass is checked by its line only
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_pass_t                   trk_pipe_pass
    /* verilator lint_on UNUSEDSIGNAL */
);

  // Passes presented in the three cycles before, P1 to P3 of the pipeline
  localparam int Depth = 3;

  logic                     older_valid_q[Depth];
  logic [SLC_SET_WIDTH-1:0] older_set_q  [Depth];
  logic                     set_busy;
  logic                     bank_busy;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < Depth; stage++) begin
        older_valid_q[stage] <= 1'b0;
      end
    end else begin
      older_valid_q[0] <= trk_pipe_pass_valid;
      for (int stage = 1; stage < Depth; stage++) begin
        older_valid_q[stage] <= older_valid_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    older_set_q[0] <= slc_set_of(trk_pipe_pass.line_addr);
    for (int stage = 1; stage < Depth; stage++) begin
      older_set_q[stage] <= older_set_q[stage-1];
    end
  end

  // A pass in P1 to P3 holds its set until its P4 write, and the P3 pass
  // writes its bank in the cycle the new pass reads it
  always_comb begin
    set_busy = 1'b0;
    for (int stage = 0; stage < Depth; stage++) begin
      set_busy |= older_valid_q[stage] &&
          (older_set_q[stage] == slc_set_of(trk_pipe_pass.line_addr));
    end
    bank_busy = older_valid_q[Depth-1] &&
        (older_set_q[Depth-1][BANK_WIDTH-1:0] == bank_of(trk_pipe_pass.line_addr));
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      a_pass_history_clear :
      assert (!(trk_pipe_pass_valid && (set_busy || bank_busy)))
      else $error("lhn_trk_issue presented a pass to a set or bank still busy with an older pass");

      a_pass_single :
      assert ((pass_en & (pass_en - 1'b1)) == '0)
      else $error("lhn_trk_issue issued more than one pass in a cycle");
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

  a_pass_history_clear_sva :
  assert property (trk_pipe_pass_valid |-> !set_busy && !bank_busy)
  else $error("lhn_trk_issue presented a pass to a set or bank still busy with an older pass");

  a_pass_single_sva :
  assert property ($onehot0(pass_en))
  else $error("lhn_trk_issue issued more than one pass in a cycle");

  a_pass_registered :
  assert property ((pass_en != '0) |=> trk_pipe_pass_valid)
  else $error("lhn_trk_issue issued a pass that was not presented");
`endif

endmodule

bind lhn_trk_issue lhn_trk_issue_chk u_lhn_trk_issue_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .pass_en            (pass_en),
    .trk_pipe_pass_valid(trk_pipe_pass_valid),
    .trk_pipe_pass      (trk_pipe_pass)
);
