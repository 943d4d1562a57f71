// -----------------------------------------------------------------------------
// lhn_trk_issue_formal.sv
// Formal harness for the pass issue and its hazard masks
// -----------------------------------------------------------------------------

module lhn_trk_issue_formal
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter int ACTIVE   = 4,
    parameter int SET_BITS = 3
) (
    input logic                            clk,
    input logic                            rst_n,
    input lhn_trk_view_t [     ACTIVE-1:0] active_view,
    input logic          [     ACTIVE-1:0] active_link,
    input logic          [     ACTIVE-1:0] active_claim,
    input logic                            new_valid,
    input logic          [ENTRY_WIDTH-1:0] new_entry,
    input lhn_trk_req_t                    new_req
);

  logic                                          first_cycle_q = 1'b1;
  logic                                          running_q;
  lhn_trk_view_t [NUM_ENTRIES-1:0]               entry_view;
  logic          [NUM_ENTRIES-1:0]               link_en;
  logic          [NUM_ENTRIES-1:0]               claim_block;
  logic          [NUM_ENTRIES-1:0]               pass_en;
  logic                                          trk_pipe_pass_valid;
  lhn_pass_t                                     trk_pipe_pass;
  logic          [     ACTIVE-1:0][SET_BITS-1:0] line_q;

  // Only the first entries are ever in use, the rest stay free
  always_comb begin
    entry_view  = '0;
    link_en     = '0;
    claim_block = '0;
    for (int index = 0; index < ACTIVE; index++) begin
      entry_view[index]  = active_view[index];
      link_en[index]     = active_link[index];
      claim_block[index] = active_claim[index];
    end
  end

  lhn_trk_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_view         (entry_view),
      .link_en            (link_en),
      .claim_block        (claim_block),
      .new_valid          (new_valid),
      .new_entry          (new_entry),
      .new_req            (new_req),
      .pass_en            (pass_en),
      .trk_pipe_pass_valid(trk_pipe_pass_valid),
      .trk_pipe_pass      (trk_pipe_pass)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // An entry keeps its line until it is linked again
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < ACTIVE; index++) begin
      line_q[index] <= active_link[index] ? new_req.line_addr[SET_BITS-1:0] :
                                            active_view[index].req.line_addr[SET_BITS-1:0];
    end
  end

  // Lines span 2^SET_BITS sets over every bank. One entry links at most per
  // cycle, and a new head offered to the issue is the entry linked.
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume ((new_req.line_addr >> SET_BITS) == '0);
      assume ((active_link & (active_link - 1'b1)) == '0);
      assume (32'(new_entry) < ACTIVE);
      assume (!new_valid || (link_en == decode(new_entry)));
      for (int index = 0; index < ACTIVE; index++) begin
        assume ((active_view[index].req.line_addr >> SET_BITS) == '0);
        if (running_q) begin
          assume (active_view[index].req.line_addr[SET_BITS-1:0] == line_q[index]);
        end
      end
    end
  end

endmodule
