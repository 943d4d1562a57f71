// -----------------------------------------------------------------------------
// lhn_trk_rsp.sv
// RSP out merge of entry responses, retries and grants
// -----------------------------------------------------------------------------

module lhn_trk_rsp
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,

    // Entry responses
    input  lhn_trk_view_t [NUM_ENTRIES-1:0] entry_view,
    output logic          [NUM_ENTRIES-1:0] rsp_sent,

    // RETRY and ERROR answers from the request stage
    input  logic                              notice_valid,
    input  lhn_trk_notice_t                   notice,
    output logic                              notice_ready,
    output logic            [NUM_CLASSES-1:0] retry_sent,

    // CRD_GRANT messages
    input  logic            grant_valid,
    input  lhn_trk_notice_t grant_notice,
    output logic            grant_ready,

    // RSP out to the fabric
    output logic          trk_fab_rsp_valid,
    output lhn_rspo_msg_t trk_fab_rsp,
    input  logic          fab_trk_rsp_ready
);

  localparam int unsigned QueueDepth = 2;
  localparam int unsigned SourceCount = 3;
  localparam int unsigned SourceEntry = 0;
  localparam int unsigned SourceNotice = 1;
  localparam int unsigned SourceGrant = 2;

  logic            [         NUM_ENTRIES-1:0] entry_request;
  logic            [         NUM_ENTRIES-1:0] entry_grant;
  logic                                       entry_valid;
  logic            [         ENTRY_WIDTH-1:0] entry_index;
  lhn_trk_view_t                              entry_pick;

  logic                                       notice_out_valid;
  logic                                       notice_out_ready;
  lhn_trk_notice_t                            notice_out;
  logic                                       grant_out_valid;
  logic                                       grant_out_ready;
  lhn_trk_notice_t                            grant_out;
  logic            [$clog2(QueueDepth+1)-1:0] notice_count;
  logic            [$clog2(QueueDepth+1)-1:0] grant_count;
  logic                                       notice_full;
  logic                                       notice_empty;
  logic                                       grant_full;
  logic                                       grant_empty;
  logic                                       unused_queue_state;

  logic            [         SourceCount-1:0] source_request;
  logic            [         SourceCount-1:0] source_grant;
  logic                                       source_valid;
  logic            [ $clog2(SourceCount)-1:0] source_index;
  logic                                       out_ready;
  logic                                       out_take;
  lhn_rspo_msg_t                              entry_msg;
  lhn_rspo_msg_t                              notice_msg;
  lhn_rspo_msg_t                              grant_msg;
  lhn_rspo_msg_t                              out_msg;

  // ---------------------------------------------------------------------------
  // Entry responses
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      entry_request[index] = entry_view[index].rsp_req;
    end
  end

  lhn_rr_arb #(
      .N(NUM_ENTRIES)
  ) u_entry_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (entry_request),
      .accept     (out_take && source_grant[SourceEntry]),
      .grant      (entry_grant),
      .grant_valid(entry_valid),
      .grant_index(entry_index)
  );

  always_comb begin
    entry_pick = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (entry_grant[index]) begin
        entry_pick = entry_pick | entry_view[index];
      end
    end
  end

  always_comb begin
    entry_msg                 = '0;
    entry_msg.rsp.opcode      = entry_pick.rsp_opcode;
    entry_msg.rsp.txn_id      = entry_pick.req.txn_id;
    entry_msg.rsp.htid        = htid_of(strap_slice_id, entry_index);
    entry_msg.rsp.state       = (entry_pick.rsp_opcode == RSPO_COMP) ? entry_pick.grant : CS_I;
    entry_msg.rsp.slice       = strap_slice_id;
    entry_msg.rsp.retry_class = CLASS_GENERAL;
    entry_msg.tgt_port        = entry_pick.req.src_port;
  end

  // ---------------------------------------------------------------------------
  // Retry and grant queues
  // ---------------------------------------------------------------------------

  lhn_fifo #(
      .WIDTH  ($bits(lhn_trk_notice_t)),
      .DEPTH  (QueueDepth),
      .OUT_REG(1'b0)
  ) u_notice_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (notice_valid),
      .in_ready (notice_ready),
      .in_data  (notice),
      .out_valid(notice_out_valid),
      .out_ready(notice_out_ready),
      .out_data (notice_out),
      .count    (notice_count),
      .full     (notice_full),
      .empty    (notice_empty)
  );

  lhn_fifo #(
      .WIDTH  ($bits(lhn_trk_notice_t)),
      .DEPTH  (QueueDepth),
      .OUT_REG(1'b0)
  ) u_grant_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_valid),
      .in_ready (grant_ready),
      .in_data  (grant_notice),
      .out_valid(grant_out_valid),
      .out_ready(grant_out_ready),
      .out_data (grant_out),
      .count    (grant_count),
      .full     (grant_full),
      .empty    (grant_empty)
  );

  // The queues are read through their valid and ready only
  assign unused_queue_state = ^{notice_count, notice_full, notice_empty, grant_count, grant_full,
                                grant_empty};

  function automatic lhn_rspo_msg_t notice_to_msg(input lhn_trk_notice_t item,
                                                  input logic [SLICE_ID_WIDTH-1:0] slice);
    lhn_rspo_msg_t msg;
    msg                 = '0;
    msg.rsp.opcode      = item.opcode;
    msg.rsp.txn_id      = item.txn_id;
    msg.rsp.state       = CS_I;
    msg.rsp.slice       = slice;
    msg.rsp.retry_class = item.retry_class;
    msg.tgt_port        = item.port;
    return msg;
  endfunction

  assign notice_msg = notice_to_msg(notice_out, strap_slice_id);
  assign grant_msg = notice_to_msg(grant_out, strap_slice_id);

  // ---------------------------------------------------------------------------
  // Source merge
  // ---------------------------------------------------------------------------

  assign source_request[SourceEntry] = entry_valid;
  assign source_request[SourceNotice] = notice_out_valid;
  assign source_request[SourceGrant] = grant_out_valid;

  lhn_rr_arb #(
      .N(SourceCount)
  ) u_source_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (source_request),
      .accept     (out_take),
      .grant      (source_grant),
      .grant_valid(source_valid),
      .grant_index(source_index)
  );

  assign out_take = source_valid && out_ready;

  always_comb begin
    case (source_index)
      2'(SourceNotice): out_msg = notice_msg;
      2'(SourceGrant):  out_msg = grant_msg;
      default:          out_msg = entry_msg;
    endcase
  end

  assign rsp_sent         = (out_take && source_grant[SourceEntry]) ? entry_grant : '0;
  assign notice_out_ready = out_take && source_grant[SourceNotice];
  assign grant_out_ready  = out_take && source_grant[SourceGrant];

  always_comb begin
    retry_sent = '0;
    if (notice_out_ready && (notice_out.opcode == RSPO_RETRY)) begin
      retry_sent[notice_out.retry_class] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------

  lhn_skid #(
      .WIDTH($bits(lhn_rspo_msg_t))
  ) u_out_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (source_valid),
      .in_ready (out_ready),
      .in_data  (out_msg),
      .out_valid(trk_fab_rsp_valid),
      .out_ready(fab_trk_rsp_ready),
      .out_data (trk_fab_rsp)
  );

endmodule
