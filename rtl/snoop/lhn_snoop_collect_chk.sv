// -----------------------------------------------------------------------------
// lhn_snoop_collect_chk.sv
// Bound assertions for the snoop engine's answer collection
// -----------------------------------------------------------------------------

module lhn_snoop_collect_chk
  import lhn_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     pipe_snp_req_valid,
    // Only the entry and the target vectors are followed
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_snp_req_t             pipe_snp_req,
    input lhn_snp_msg_t             snp_fab_snp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     snp_fab_snp_valid,
    input logic                     fab_snp_snp_ready,
    input logic [      ENTRIES-1:0] rsp_hit,
    input logic [NUM_REQ_PORTS-1:0] rsp_port_onehot,
    input logic                     snp_trk_done_valid,
    input logic [  ENTRY_WIDTH-1:0] snp_trk_done_entry
);

  // ---------------------------------------------------------------------------
  // Ports to snoop, snooped and answered per entry
  // ---------------------------------------------------------------------------

  logic                     live_q     [ENTRIES];
  logic [NUM_REQ_PORTS-1:0] expected_q [ENTRIES];
  logic [NUM_REQ_PORTS-1:0] sent_q     [ENTRIES];
  logic [NUM_REQ_PORTS-1:0] answered_q [ENTRIES];
  logic                     message_taken;
  logic [  ENTRY_WIDTH-1:0] message_entry;

  assign message_taken = snp_fab_snp_valid && fab_snp_snp_ready;
  assign message_entry = snp_fab_snp.snp.htid[ENTRY_WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        live_q[entry]     <= 1'b0;
        expected_q[entry] <= '0;
        sent_q[entry]     <= '0;
        answered_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (pipe_snp_req_valid && (pipe_snp_req.entry == ENTRY_WIDTH'(entry))) begin
          live_q[entry]     <= 1'b1;
          expected_q[entry] <= pipe_snp_req.targets | pipe_snp_req.inv_targets;
          sent_q[entry]     <= '0;
          answered_q[entry] <= '0;
        end else begin
          if (snp_trk_done_valid && (snp_trk_done_entry == ENTRY_WIDTH'(entry))) begin
            live_q[entry] <= 1'b0;
          end
          if (message_taken && (message_entry == ENTRY_WIDTH'(entry))) begin
            sent_q[entry] <= sent_q[entry] | snp_fab_snp.targets;
          end
          if (rsp_hit[entry]) begin
            answered_q[entry] <= answered_q[entry] | rsp_port_onehot;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Rules
  // ---------------------------------------------------------------------------

  logic sent_once;
  logic answered_once;
  logic done_complete;

  // Each target gets one message, and only a live entry sends
  assign sent_once = !message_taken || (32'(message_entry) < ENTRIES) && live_q[message_entry] &&
      ((snp_fab_snp.targets & ~(expected_q[message_entry] & ~sent_q[message_entry])) == '0);

  // An answer is counted once, and only from a port that the entry snoops
  always_comb begin
    answered_once = 1'b1;
    for (int entry = 0; entry < ENTRIES; entry++) begin
      if (rsp_hit[entry] &&
          ((rsp_port_onehot & expected_q[entry] & ~answered_q[entry]) == '0)) begin
        answered_once = 1'b0;
      end
    end
  end

  // Completion follows one message and one counted answer per target
  assign done_complete = !snp_trk_done_valid || (32'(snp_trk_done_entry) < ENTRIES) &&
      live_q[snp_trk_done_entry] &&
      (sent_q[snp_trk_done_entry] == expected_q[snp_trk_done_entry]) &&
      (answered_q[snp_trk_done_entry] == expected_q[snp_trk_done_entry]);

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      a_snoop_sent_once :
      assert (sent_once)
      else $error("lhn_snoop sent entry %0d a message to a port already snooped or not a target",
                  message_entry);

      a_answer_counted_once :
      assert (answered_once)
      else $error("lhn_snoop counted an answer twice or from a port it did not snoop");

      a_done_all_answered :
      assert (done_complete)
      else $error("lhn_snoop entry %0d done without one answer per snoop sent", snp_trk_done_entry);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

`ifndef FORMAL
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_snoop_sent_once_sva :
  assert property (message_taken |-> live_q[message_entry] &&
                   ((snp_fab_snp.targets & ~(expected_q[message_entry] & ~sent_q[message_entry])) == '0))
  else $error("lhn_snoop sent entry %0d a message to a port already snooped or not a target",
              message_entry);

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_answer
    a_answer_counted_once_sva :
    assert property (rsp_hit[entry] |->
                     (rsp_port_onehot & expected_q[entry] & ~answered_q[entry]) != '0)
    else $error("lhn_snoop counted an answer twice or from a port it did not snoop");
  end

  a_done_all_answered_sva :
  assert property (snp_trk_done_valid |-> live_q[snp_trk_done_entry] &&
                   (sent_q[snp_trk_done_entry] == expected_q[snp_trk_done_entry]) &&
                   (answered_q[snp_trk_done_entry] == expected_q[snp_trk_done_entry]))
  else $error("lhn_snoop entry %0d done without one answer per snoop sent", snp_trk_done_entry);
`endif

endmodule

bind lhn_snoop lhn_snoop_collect_chk #(
    .ENTRIES(ENTRIES)
) u_lhn_snoop_collect_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .pipe_snp_req_valid(pipe_snp_req_valid),
    .pipe_snp_req      (pipe_snp_req),
    .snp_fab_snp       (snp_fab_snp),
    .snp_fab_snp_valid (snp_fab_snp_valid),
    .fab_snp_snp_ready (fab_snp_snp_ready),
    .rsp_hit           (rsp_hit),
    .rsp_port_onehot   (NUM_REQ_PORTS'(1) << rsp_port),
    .snp_trk_done_valid(snp_trk_done_valid),
    .snp_trk_done_entry(snp_trk_done_entry)
);
