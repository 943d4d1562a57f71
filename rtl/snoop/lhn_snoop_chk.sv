// -----------------------------------------------------------------------------
// lhn_snoop_chk.sv
// Bound assertions for lhn_snoop
// -----------------------------------------------------------------------------

module lhn_snoop_chk
  import lhn_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic          [SLICE_ID_WIDTH-1:0] strap_slice_id,
    input logic                               pipe_snp_req_valid,
    input lhn_snp_req_t                       pipe_snp_req,
    input logic                               snp_fab_snp_valid,
    input lhn_snp_msg_t                       snp_fab_snp,
    input logic                               fab_snp_snp_ready,
    input logic          [   NUM_ENTRIES-1:0] rsp_hit,
    input logic          [   ENTRY_WIDTH-1:0] rsp_entry,
    input logic          [ NUM_REQ_PORTS-1:0] rsp_port_onehot,
    input logic                               snp_trk_done_valid,
    input logic          [   ENTRY_WIDTH-1:0] snp_trk_done_entry,
    input logic                               snp_trk_dat_valid,
    input lhn_dati_msg_t                      snp_trk_dat,
    input logic                               trk_snp_dat_ready,
    input logic                               order_full,
    input logic                               msg_full,
    input logic                               read_valid_q
);

  // ---------------------------------------------------------------------------
  // Shadow state per entry
  // ---------------------------------------------------------------------------

  logic                                armed_q               [NUM_ENTRIES];
  logic            [              1:0] messages_q            [NUM_ENTRIES];
  logic            [NUM_REQ_PORTS-1:0] waiting_q             [NUM_ENTRIES];
  lhn_snp_opcode_e                     opcode_q              [NUM_ENTRIES];
  logic            [NUM_REQ_PORTS-1:0] targets_q             [NUM_ENTRIES];
  logic            [NUM_REQ_PORTS-1:0] inv_targets_q         [NUM_ENTRIES];
  logic                                message_taken;
  logic            [  ENTRY_WIDTH-1:0] message_entry;
  logic                                message_primary;
  logic                                message_inv;

  logic                                unused_request_fields;
  assign unused_request_fields = ^pipe_snp_req;

  assign message_taken = snp_fab_snp_valid && fab_snp_snp_ready;
  assign message_entry = snp_fab_snp.snp.htid[ENTRY_WIDTH-1:0];

  assign message_primary = (snp_fab_snp.snp.opcode == opcode_q[message_entry]) &&
                           (snp_fab_snp.targets == targets_q[message_entry]);
  assign message_inv     = (snp_fab_snp.snp.opcode == SNP_INV) &&
                           (snp_fab_snp.targets == inv_targets_q[message_entry]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        armed_q[entry]       <= 1'b0;
        messages_q[entry]    <= '0;
        waiting_q[entry]     <= '0;
        opcode_q[entry]      <= SNP_INV;
        targets_q[entry]     <= '0;
        inv_targets_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (pipe_snp_req_valid && (pipe_snp_req.entry == ENTRY_WIDTH'(entry))) begin
          armed_q[entry] <= 1'b1;
          messages_q[entry]    <= 2'((pipe_snp_req.targets != '0)) +
                                  2'((pipe_snp_req.inv_targets != '0));
          waiting_q[entry] <= pipe_snp_req.targets | pipe_snp_req.inv_targets;
          opcode_q[entry] <= pipe_snp_req.opcode;
          targets_q[entry] <= pipe_snp_req.targets;
          inv_targets_q[entry] <= pipe_snp_req.inv_targets;
        end else begin
          if (snp_trk_done_valid && (snp_trk_done_entry == ENTRY_WIDTH'(entry))) begin
            armed_q[entry] <= 1'b0;
          end
          if (message_taken && (message_entry == ENTRY_WIDTH'(entry))) begin
            messages_q[entry] <= messages_q[entry] - 1'b1;
          end
          if (rsp_hit[entry]) begin
            waiting_q[entry] <= waiting_q[entry] & ~rsp_port_onehot;
          end
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Requests from the pipeline
  // ---------------------------------------------------------------------------

  a_request_entry_idle :
  assert property (pipe_snp_req_valid |-> !armed_q[pipe_snp_req.entry])
  else $error("lhn_snoop request for entry %0d, which still has a snoop", pipe_snp_req.entry);

  a_request_targets_disjoint :
  assert property (pipe_snp_req_valid |-> (pipe_snp_req.targets & pipe_snp_req.inv_targets) == '0)
  else $error("lhn_snoop request targets overlap its invalidation targets");

  a_request_has_target :
  assert property (pipe_snp_req_valid |-> (pipe_snp_req.targets | pipe_snp_req.inv_targets) != '0)
  else $error("lhn_snoop request has no target");

  a_request_owner_single :
  assert property (pipe_snp_req_valid && (pipe_snp_req.opcode inside {SNP_FWD_SHARED,
      SNP_FWD_UNIQUE, SNP_ONCE, SNP_CLEAN}) |-> $onehot(
      pipe_snp_req.targets
  ))
  else $error("lhn_snoop owner snoop without exactly one target");

  a_order_fifo_room :
  assert property (pipe_snp_req_valid |-> !order_full)
  else $error("lhn_snoop order FIFO overflow");

  a_message_fifo_room :
  assert property (read_valid_q |-> !msg_full)
  else $error("lhn_snoop message FIFO overflow");

  // ---------------------------------------------------------------------------
  // Fabric messages
  // ---------------------------------------------------------------------------

  a_snoop_stable :
  assert property (snp_fab_snp_valid && !fab_snp_snp_ready |=> snp_fab_snp_valid && $stable(
      snp_fab_snp
  ))
  else $error("lhn_snoop message changed while stalled");

  a_snoop_home :
  assert property (snp_fab_snp_valid |->
                   snp_fab_snp.snp.htid[HTID_WIDTH-1:ENTRY_WIDTH] == strap_slice_id)
  else $error("lhn_snoop message carries another slice's HTID");

  a_snoop_expected :
  assert property (message_taken |-> armed_q[message_entry] && (messages_q[message_entry] != '0)
                   && (message_primary || message_inv) && (snp_fab_snp.targets != '0))
  else $error("lhn_snoop unexpected message for entry %0d", message_entry);

  // ---------------------------------------------------------------------------
  // Responses and completion
  // ---------------------------------------------------------------------------

  a_response_waited :
  assert property ((|rsp_hit) |-> $onehot(
      rsp_hit
  ) && ((waiting_q[rsp_entry] & rsp_port_onehot) != '0))
  else $error("lhn_snoop counted a response nobody waited for");

  a_done_once :
  assert property (snp_trk_done_valid |-> armed_q[snp_trk_done_entry])
  else $error("lhn_snoop entry %0d done without a snoop", snp_trk_done_entry);

  a_done_messages_sent :
  assert property (snp_trk_done_valid |-> messages_q[snp_trk_done_entry] == '0)
  else $error("lhn_snoop entry %0d done before its messages left", snp_trk_done_entry);

  a_done_responses_in :
  assert property (snp_trk_done_valid |-> waiting_q[snp_trk_done_entry] == '0)
  else $error("lhn_snoop entry %0d done with responses missing", snp_trk_done_entry);

  // Stand-in beats
  a_standin_stable :
  assert property (snp_trk_dat_valid && !trk_snp_dat_ready |=> snp_trk_dat_valid && $stable(
      snp_trk_dat
  ))
  else $error("lhn_snoop changed a stand-in beat before it was taken");

  a_standin_armed :
  assert property (snp_trk_dat_valid |-> armed_q[snp_trk_dat.dat.htid[ENTRY_WIDTH-1:0]])
  else $error("lhn_snoop sent a stand-in beat for an idle entry");

  a_standin_done_after :
  assert property (snp_trk_dat_valid |-> !(snp_trk_done_valid &&
                   (snp_trk_done_entry == snp_trk_dat.dat.htid[ENTRY_WIDTH-1:0])))
  else $error("lhn_snoop finished an entry with stand-in beats still to send");

endmodule

bind lhn_snoop lhn_snoop_chk u_lhn_snoop_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .strap_slice_id    (strap_slice_id),
    .pipe_snp_req_valid(pipe_snp_req_valid),
    .pipe_snp_req      (pipe_snp_req),
    .snp_fab_snp_valid (snp_fab_snp_valid),
    .snp_fab_snp       (snp_fab_snp),
    .fab_snp_snp_ready (fab_snp_snp_ready),
    .rsp_hit           (rsp_hit),
    .rsp_entry         (rsp_entry),
    .rsp_port_onehot   (NUM_REQ_PORTS'(1) << rsp_port),
    .snp_trk_done_valid(snp_trk_done_valid),
    .snp_trk_done_entry(snp_trk_done_entry),
    .snp_trk_dat_valid (snp_trk_dat_valid),
    .snp_trk_dat       (snp_trk_dat),
    .trk_snp_dat_ready (trk_snp_dat_ready),
    .order_full        (order_full),
    .msg_full          (msg_full),
    .read_valid_q      (read_valid_q)
);
