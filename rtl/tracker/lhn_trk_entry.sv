// -----------------------------------------------------------------------------
// lhn_trk_entry.sv
// Tracker entry with chain links and transaction sequencing
// -----------------------------------------------------------------------------

module lhn_trk_entry
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic [ENTRY_WIDTH-1:0] trk_entry_index,

    // Allocation and reservation
    input logic                                 take_en,
    input lhn_trk_req_t                         take_req,
    input logic                                 take_way_valid,
    input logic              [SF_WAY_WIDTH-1:0] take_way,
    input logic                                 reserve_en,
    input lhn_trk_retry_id_t                    reserve_id,
    input lhn_retry_class_e                     reserve_class,

    // Chain links
    input logic                   link_en,
    input logic                   link_head,
    input logic                   link_succ_valid,
    input logic [ENTRY_WIDTH-1:0] link_succ,
    input logic                   succ_en,
    input logic [ENTRY_WIDTH-1:0] succ_entry,
    input logic                   unhead_en,
    input logic                   wake_en,

    // Passes
    input logic             pass_en,
    input logic             result_valid,
    input lhn_pass_result_t result,

    // Completion events
    input logic                              snp_done_valid,
    input logic            [ENTRY_WIDTH-1:0] snp_done_entry,
    input lhn_snp_result_t                   snp_done_result,
    input logic                              ack_valid,
    input logic            [ENTRY_WIDTH-1:0] ack_entry,
    input logic                              da_rd_done_valid,
    input logic            [ENTRY_WIDTH-1:0] da_rd_done_entry,
    input logic                              da_out_done_valid,
    input logic            [ENTRY_WIDTH-1:0] da_out_done_entry,
    input logic                              mem_rd_done_valid,
    input logic            [ENTRY_WIDTH-1:0] mem_rd_done_entry,
    input logic                              mem_rd_done_err,
    input logic                              da_wr_done_valid,
    input logic            [ENTRY_WIDTH-1:0] da_wr_done_entry,
    input logic                              mem_wr_done_valid,
    input logic            [ENTRY_WIDTH-1:0] mem_wr_done_entry,
    input logic                              beat_valid,
    input logic            [ENTRY_WIDTH-1:0] beat_entry,
    input lhn_buf_mode_e                     beat_mode,
    input logic                              beat_operand,
    input logic                              beat_atomic,
    input logic                              beat_old_poison,

    // Service by the output paths
    input logic rsp_sent,
    input logic dout_take,
    input logic dout_done,
    input logic da_wr_take,
    input logic mem_wr_take,
    input logic atomic_take,

    // Replay wake events
    input logic event_entry_freed,
    input logic event_binv_freed,
    input logic event_wbb_freed,
    input logic event_da_space,

    output lhn_trk_view_t view,
    output logic          snoop_error
);

  // Seen-event bits, one per wake source
  localparam int unsigned SeenFreed = 0;
  localparam int unsigned SeenBinv = 1;
  localparam int unsigned SeenWbb = 2;
  localparam int unsigned SeenDa = 3;
  localparam int unsigned SeenWidth = 4;

  lhn_trk_phase_e                          phase_q;
  lhn_trk_phase_e                          phase_d;
  logic                                    complete_pass_q;
  logic                                    complete_pass_d;
  logic                                    head_q;
  logic                                    head_d;
  logic                                    succ_valid_q;
  logic                                    succ_valid_d;
  logic             [     ENTRY_WIDTH-1:0] succ_q;
  logic             [     ENTRY_WIDTH-1:0] succ_d;
  logic                                    looked_up_q;
  logic                                    looked_up_d;

  lhn_trk_req_t                            req_q;
  lhn_trk_req_t                            req_d;
  logic                                    req_en;
  lhn_retry_class_e                        class_q;
  lhn_retry_class_e                        class_d;

  logic                                    sf_way_valid_q;
  logic                                    sf_way_valid_d;
  logic             [    SF_WAY_WIDTH-1:0] sf_way_q;
  logic             [    SF_WAY_WIDTH-1:0] sf_way_d;
  logic                                    slc_way_valid_q;
  logic                                    slc_way_valid_d;
  logic             [   SLC_WAY_WIDTH-1:0] slc_way_q;
  logic             [   SLC_WAY_WIDTH-1:0] slc_way_d;
  lhn_cstate_e                             grant_q;
  lhn_cstate_e                             grant_d;
  lhn_snp_result_t                         snoop_q;
  lhn_snp_result_t                         snoop_d;
  logic                                    mem_err_q;
  logic                                    mem_err_d;
  logic                                    written_q;
  logic                                    written_d;
  logic                                    has_data_q;
  logic                                    has_data_d;
  logic                                    from_snoop_q;
  logic                                    from_snoop_d;
  logic                                    need_complete_q;
  logic                                    need_complete_d;
  lhn_wake_e                               wake_q;
  lhn_wake_e                               wake_d;
  logic             [       SeenWidth-1:0] seen_q;
  logic             [       SeenWidth-1:0] seen_d;

  // Outstanding work
  logic                                    snp_wait_q;
  logic                                    snp_wait_d;
  logic                                    da_rd_wait_q;
  logic                                    da_rd_wait_d;
  logic                                    da_out_wait_q;
  logic                                    da_out_wait_d;
  logic                                    mem_rd_wait_q;
  logic                                    mem_rd_wait_d;
  logic             [BEAT_COUNT_WIDTH-1:0] beats_q;
  logic             [BEAT_COUNT_WIDTH-1:0] beats_d;
  logic                                    ack_wait_q;
  logic                                    ack_wait_d;
  logic                                    go_pending_q;
  logic                                    go_pending_d;
  logic                                    rsp_pending_q;
  logic                                    rsp_pending_d;
  lhn_rspo_opcode_e                        rsp_kind_q;
  lhn_rspo_opcode_e                        rsp_kind_d;
  logic                                    dout_pending_q;
  logic                                    dout_pending_d;
  logic                                    dout_wait_q;
  logic                                    dout_wait_d;
  logic                                    da_wr_pending_q;
  logic                                    da_wr_pending_d;
  logic                                    da_wr_wait_q;
  logic                                    da_wr_wait_d;
  logic                                    mem_wr_pending_q;
  logic                                    mem_wr_pending_d;
  logic                                    mem_wr_wait_q;
  logic                                    mem_wr_wait_d;
  logic                                    go_seen_q;
  logic                                    go_seen_d;
  logic                                    exec_pending_q;
  logic                                    exec_pending_d;
  logic                                    exec_wait_q;
  logic                                    exec_wait_d;
  logic                                    old_poison_q;
  logic                                    old_poison_d;

  logic                                    result_hit;
  logic                                    snp_hit;
  logic                                    ack_hit;
  logic                                    da_rd_hit;
  logic                                    da_out_hit;
  logic                                    mem_rd_hit;
  logic                                    da_wr_hit;
  logic                                    mem_wr_hit;
  logic                                    beat_hit;
  logic             [       SeenWidth-1:0] event_now;
  logic                                    woken;
  logic                                    replay_woken;
  logic                                    in_work;
  logic                                    data_ready;
  logic                                    writes_busy;
  logic                                    exec_busy;
  logic                                    work_done;
  logic                                    is_write_op;
  logic                                    is_atomic;
  logic                                    result_go;
  logic                                    atomic_last;
  logic                                    write_last;
  logic                                    result_to_buf;
  lhn_data_src_e                           result_src;
  logic                                    unused_result_fields;

  // ---------------------------------------------------------------------------
  // Event decode
  // ---------------------------------------------------------------------------

  assign result_hit = result_valid && (result.entry == trk_entry_index);
  assign snp_hit    = snp_done_valid && (snp_done_entry == trk_entry_index);
  assign ack_hit    = ack_valid && (ack_entry == trk_entry_index);
  assign da_rd_hit  = da_rd_done_valid && (da_rd_done_entry == trk_entry_index);
  assign da_out_hit = da_out_done_valid && (da_out_done_entry == trk_entry_index);
  assign mem_rd_hit = mem_rd_done_valid && (mem_rd_done_entry == trk_entry_index);
  assign da_wr_hit  = da_wr_done_valid && (da_wr_done_entry == trk_entry_index);
  assign mem_wr_hit = mem_wr_done_valid && (mem_wr_done_entry == trk_entry_index);
  assign beat_hit   = beat_valid && (beat_entry == trk_entry_index);

  assign event_now[SeenFreed] = event_entry_freed;
  assign event_now[SeenBinv]  = event_binv_freed;
  assign event_now[SeenWbb]   = event_wbb_freed;
  assign event_now[SeenDa]    = event_da_space;

  // A replay whose wake event already happened during the pass goes straight back. A pass short
  // of data array space tested its bank at P4 in the result cycle, so any earlier rise was taken
  // by another read and only a later one wakes it.
  always_comb begin
    case (result.wake)
      WAKE_SF_WAY, WAKE_SLC_WAY: woken = seen_q[SeenFreed] || event_now[SeenFreed];
      WAKE_BINV_FREE:            woken = seen_q[SeenBinv] || event_now[SeenBinv];
      WAKE_WBB_FREE:             woken = seen_q[SeenWbb] || event_now[SeenWbb];
      WAKE_DA_SPACE:             woken = event_now[SeenDa];
      default:                   woken = 1'b1;
    endcase
  end

  always_comb begin
    case (wake_q)
      WAKE_SF_WAY, WAKE_SLC_WAY: replay_woken = event_now[SeenFreed];
      WAKE_BINV_FREE:            replay_woken = event_now[SeenBinv];
      WAKE_WBB_FREE:             replay_woken = event_now[SeenWbb];
      WAKE_DA_SPACE:             replay_woken = event_now[SeenDa];
      default:                   replay_woken = 1'b1;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Work readiness
  // ---------------------------------------------------------------------------

  assign is_write_op = (req_q.opcode == OP_WR_UNIQUE_PTL) || (req_q.opcode == OP_WR_UNIQUE_FULL);
  assign is_atomic = (req_q.opcode == OP_ATOMIC);
  assign in_work = (phase_q == PHASE_WORK);
  assign data_ready = !snp_wait_q && !da_rd_wait_q && !mem_rd_wait_q && (beats_q == '0);
  assign writes_busy = da_wr_pending_q || da_wr_wait_q || mem_wr_pending_q || mem_wr_wait_q;
  assign exec_busy = exec_pending_q || exec_wait_q;
  assign work_done   = !(snp_wait_q || da_rd_wait_q || da_out_wait_q || mem_rd_wait_q ||
                         (beats_q != '0) ||
                         ack_wait_q || go_pending_q || rsp_pending_q || dout_pending_q ||
                         dout_wait_q || writes_busy || exec_busy);

  // Reads answered from the buffer are those whose data crosses a snoop
  assign result_src = result.data_src;
  assign result_go = (result.resp == RESP_WR_GO);
  assign atomic_last = is_atomic && !result.need_complete && (result_go || go_seen_q);
  assign write_last = is_write_op && !result.need_complete && (result_go || go_seen_q);
  assign result_to_buf = (result_src == SRC_SNOOP) ||
                         (((result_src == SRC_SLC) || (result_src == SRC_MEM)) &&
                          ((result.resp != RESP_DATA) || result.snoop_sent));

  // The array state seen by the pass is the pipeline's own business
  assign unused_result_fields = ^{result.kind, result.slc_hit, result.slc_dirty, result.sf_state,
                                  result.sf_presence, result.sf_owner, result.protocol_err};

  assign snoop_error = snp_hit && (snp_done_result.protocol_err ||
                                   (dout_pending_q && from_snoop_q && !snp_done_result.any_data));

  // ---------------------------------------------------------------------------
  // Phase and chain position
  // ---------------------------------------------------------------------------

  always_comb begin
    phase_d         = phase_q;
    complete_pass_d = complete_pass_q;
    head_d          = head_q;
    succ_valid_d    = succ_valid_q;
    succ_d          = succ_q;
    looked_up_d     = looked_up_q;
    wake_d          = wake_q;
    seen_d          = seen_q | event_now;

    case (phase_q)
      PHASE_FREE, PHASE_RESERVED: begin
        if (take_en) begin
          phase_d         = link_en ? (pass_en ? PHASE_PASS : PHASE_LOOKUP) : PHASE_PARKED;
          complete_pass_d = 1'b0;
        end else if (reserve_en) begin
          phase_d = PHASE_RESERVED;
        end
      end
      PHASE_PARKED: begin
        if (link_en) begin
          phase_d = pass_en ? PHASE_PASS : PHASE_LOOKUP;
        end
      end
      PHASE_LOOKUP, PHASE_COMPLETE: begin
        if (pass_en) begin
          phase_d = PHASE_PASS;
        end
      end
      PHASE_PASS: begin
        if (result_hit) begin
          if (result.replay) begin
            wake_d  = result.wake;
            phase_d = woken ? (complete_pass_q ? PHASE_COMPLETE : PHASE_LOOKUP) : PHASE_REPLAY;
          end else begin
            phase_d     = PHASE_WORK;
            looked_up_d = looked_up_q || !complete_pass_q;
          end
        end
      end
      PHASE_REPLAY: begin
        if (replay_woken) begin
          phase_d = complete_pass_q ? PHASE_COMPLETE : PHASE_LOOKUP;
        end
      end
      PHASE_WORK: begin
        if (work_done) begin
          phase_d         = need_complete_q ? PHASE_COMPLETE : PHASE_RELEASE;
          complete_pass_d = 1'b1;
        end
      end
      PHASE_RELEASE: begin
        phase_d = PHASE_FREE;
      end
      default: begin
        phase_d = PHASE_FREE;
      end
    endcase

    if (pass_en) begin
      seen_d = '0;
    end

    if (link_en) begin
      head_d       = link_head;
      succ_valid_d = link_succ_valid;
      succ_d       = link_succ;
    end
    if (succ_en) begin
      succ_valid_d = 1'b1;
      succ_d       = succ_entry;
    end
    if (unhead_en) begin
      head_d = 1'b0;
    end
    if (wake_en) begin
      head_d = 1'b1;
    end

    if (phase_q == PHASE_RELEASE) begin
      head_d       = 1'b0;
      succ_valid_d = 1'b0;
      looked_up_d  = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q         <= PHASE_FREE;
      complete_pass_q <= 1'b0;
      head_q          <= 1'b0;
      succ_valid_q    <= 1'b0;
      succ_q          <= '0;
      looked_up_q     <= 1'b0;
      wake_q          <= WAKE_NONE;
      seen_q          <= '0;
    end else begin
      phase_q         <= phase_d;
      complete_pass_q <= complete_pass_d;
      head_q          <= head_d;
      succ_valid_q    <= succ_valid_d;
      succ_q          <= succ_d;
      looked_up_q     <= looked_up_d;
      wake_q          <= wake_d;
      seen_q          <= seen_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Request record
  // ---------------------------------------------------------------------------

  always_comb begin
    req_en  = take_en || reserve_en;
    req_d   = take_req;
    class_d = class_of(take_req.opcode);
    if (!take_en) begin
      req_d          = req_q;
      req_d.src_port = reserve_id.port;
      req_d.txn_id   = reserve_id.txn_id;
      class_d        = reserve_class;
    end
  end

  always_ff @(posedge clk) begin
    if (req_en) begin
      req_q <= req_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_q <= CLASS_GENERAL;
    end else if (req_en) begin
      class_q <= class_d;
    end
  end

  // ---------------------------------------------------------------------------
  // Pass outcome and outstanding work
  // ---------------------------------------------------------------------------

  always_comb begin
    sf_way_valid_d   = sf_way_valid_q;
    sf_way_d         = sf_way_q;
    slc_way_valid_d  = slc_way_valid_q;
    slc_way_d        = slc_way_q;
    grant_d          = grant_q;
    snoop_d          = snoop_q;
    mem_err_d        = mem_err_q;
    written_d        = written_q;
    has_data_d       = has_data_q;
    from_snoop_d     = from_snoop_q;
    need_complete_d  = need_complete_q;
    snp_wait_d       = snp_wait_q;
    da_rd_wait_d     = da_rd_wait_q;
    da_out_wait_d    = da_out_wait_q;
    mem_rd_wait_d    = mem_rd_wait_q;
    beats_d          = beats_q;
    ack_wait_d       = ack_wait_q;
    go_pending_d     = go_pending_q;
    rsp_pending_d    = rsp_pending_q;
    rsp_kind_d       = rsp_kind_q;
    dout_pending_d   = dout_pending_q;
    dout_wait_d      = dout_wait_q;
    da_wr_pending_d  = da_wr_pending_q;
    da_wr_wait_d     = da_wr_wait_q;
    mem_wr_pending_d = mem_wr_pending_q;
    mem_wr_wait_d    = mem_wr_wait_q;
    go_seen_d        = go_seen_q;
    exec_pending_d   = exec_pending_q;
    exec_wait_d      = exec_wait_q;
    old_poison_d     = old_poison_q;

    // Recorded ways, kept from a replay too because a claim lock rides on it
    if (result_hit && result.sf_way_valid) begin
      sf_way_valid_d = 1'b1;
      sf_way_d       = result.sf_way;
    end
    if (result_hit && result.slc_way_valid) begin
      slc_way_valid_d = 1'b1;
      slc_way_d       = result.slc_way;
    end

    if (result_hit && !result.replay) begin
      grant_d = result.grant;
      from_snoop_d = (result_src == SRC_SNOOP);
      need_complete_d = result.need_complete;
      snp_wait_d = result.snoop_sent;
      da_rd_wait_d = (result_src == SRC_SLC) && result_to_buf;
      // A direct read that no COMP_ACK follows holds the entry until its
      // last beat has left the data array, because the array's error record
      // takes its line, port and opcode from the entry
      da_out_wait_d = (result_src == SRC_SLC) && !result_to_buf && !result.wait_ack;
      mem_rd_wait_d = (result_src == SRC_MEM);
      beats_d = result_go ? (is_atomic ? BEAT_COUNT_WIDTH'(1) : BEAT_COUNT_WIDTH'(2)) : '0;
      ack_wait_d = result.wait_ack;
      go_pending_d = result_go;
      // A write's COMP follows the SLC or memory write of its last round
      rsp_pending_d    = (result.resp == RESP_COMP) || (result.resp == RESP_COMP_FAIL) ||
                         (result.resp == RESP_ERROR) || write_last;
      // An atomic runs in its last round, after a completion pass that read the base if any
      go_seen_d = go_seen_q || result_go;
      exec_pending_d = atomic_last;
      exec_wait_d = 1'b0;
      dout_pending_d = ((result.resp == RESP_DATA) && result_to_buf) || atomic_last;
      dout_wait_d = 1'b0;
      da_wr_pending_d = result.slc_fill;
      da_wr_wait_d = 1'b0;
      mem_wr_pending_d = result.mem_write;
      mem_wr_wait_d = 1'b0;
      case (result.resp)
        RESP_COMP_FAIL: rsp_kind_d = RSPO_COMP_FAIL;
        RESP_ERROR:     rsp_kind_d = RSPO_ERROR;
        default:        rsp_kind_d = RSPO_COMP;
      endcase
    end

    // Snoop outcome
    if (snp_hit) begin
      snp_wait_d = 1'b0;
      snoop_d    = snp_done_result;
    end
    if (snoop_error) begin
      rsp_pending_d  = 1'b1;
      rsp_kind_d     = RSPO_ERROR;
      dout_pending_d = 1'b0;
      ack_wait_d     = 1'b0;
    end

    // Data arrival
    if (da_rd_hit) begin
      da_rd_wait_d = 1'b0;
    end
    if (da_out_hit) begin
      da_out_wait_d = 1'b0;
    end
    if (mem_rd_hit) begin
      mem_rd_wait_d = 1'b0;
      // A write or atomic whose base read fails only poisons its buffer, and it may
      // already be in its completion round, so it takes no further pass
      if (mem_rd_done_err) begin
        mem_err_d       = 1'b1;
        need_complete_d = need_complete_q || !(is_atomic || is_write_op);
      end
    end
    if (beat_hit && (beat_mode == BUF_WRITE) && (beats_q != '0)) begin
      beats_d = beats_q - 1'b1;
    end
    if (beat_hit && !beat_operand) begin
      has_data_d = 1'b1;
      written_d  = written_q || (beat_mode == BUF_WRITE);
    end
    if (ack_hit) begin
      ack_wait_d = 1'b0;
    end

    // Atomic execution
    if (atomic_take) begin
      exec_pending_d = 1'b0;
      exec_wait_d    = 1'b1;
    end
    if (beat_hit && beat_atomic) begin
      exec_wait_d  = 1'b0;
      old_poison_d = beat_old_poison;
    end

    // Requester messages
    if (rsp_sent) begin
      if (go_pending_q) begin
        go_pending_d = 1'b0;
      end else begin
        rsp_pending_d = 1'b0;
      end
    end
    if (dout_take) begin
      dout_pending_d = 1'b0;
      dout_wait_d    = 1'b1;
    end
    if (dout_done) begin
      dout_wait_d = 1'b0;
    end

    // Buffer write-out, dropped when nothing ever reached the buffer
    if (in_work && data_ready && !has_data_q) begin
      da_wr_pending_d  = 1'b0;
      mem_wr_pending_d = 1'b0;
    end
    if (da_wr_take) begin
      da_wr_pending_d = 1'b0;
      da_wr_wait_d    = 1'b1;
    end
    if (da_wr_hit) begin
      da_wr_wait_d = 1'b0;
    end
    if (mem_wr_take) begin
      mem_wr_pending_d = 1'b0;
      mem_wr_wait_d    = 1'b1;
    end
    if (mem_wr_hit) begin
      mem_wr_wait_d = 1'b0;
    end

    if (phase_q == PHASE_WORK && work_done) begin
      need_complete_d = 1'b0;
    end

    // A new transaction starts clean; a back-invalidation starts holding its victim way
    if (take_en) begin
      sf_way_valid_d  = take_way_valid;
      sf_way_d        = take_way;
      slc_way_valid_d = 1'b0;
      snoop_d         = '0;
      mem_err_d       = 1'b0;
      written_d       = 1'b0;
      has_data_d      = 1'b0;
      need_complete_d = 1'b0;
      go_seen_d       = 1'b0;
      exec_pending_d  = 1'b0;
      exec_wait_d     = 1'b0;
      old_poison_d    = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_way_valid_q   <= 1'b0;
      sf_way_q         <= '0;
      slc_way_valid_q  <= 1'b0;
      slc_way_q        <= '0;
      grant_q          <= CS_I;
      snoop_q          <= '0;
      mem_err_q        <= 1'b0;
      written_q        <= 1'b0;
      has_data_q       <= 1'b0;
      from_snoop_q     <= 1'b0;
      need_complete_q  <= 1'b0;
      snp_wait_q       <= 1'b0;
      da_rd_wait_q     <= 1'b0;
      da_out_wait_q    <= 1'b0;
      mem_rd_wait_q    <= 1'b0;
      beats_q          <= '0;
      ack_wait_q       <= 1'b0;
      go_pending_q     <= 1'b0;
      rsp_pending_q    <= 1'b0;
      rsp_kind_q       <= RSPO_COMP;
      dout_pending_q   <= 1'b0;
      dout_wait_q      <= 1'b0;
      da_wr_pending_q  <= 1'b0;
      da_wr_wait_q     <= 1'b0;
      mem_wr_pending_q <= 1'b0;
      mem_wr_wait_q    <= 1'b0;
      go_seen_q        <= 1'b0;
      exec_pending_q   <= 1'b0;
      exec_wait_q      <= 1'b0;
      old_poison_q     <= 1'b0;
    end else begin
      sf_way_valid_q   <= sf_way_valid_d;
      sf_way_q         <= sf_way_d;
      slc_way_valid_q  <= slc_way_valid_d;
      slc_way_q        <= slc_way_d;
      grant_q          <= grant_d;
      snoop_q          <= snoop_d;
      mem_err_q        <= mem_err_d;
      written_q        <= written_d;
      has_data_q       <= has_data_d;
      from_snoop_q     <= from_snoop_d;
      need_complete_q  <= need_complete_d;
      snp_wait_q       <= snp_wait_d;
      da_rd_wait_q     <= da_rd_wait_d;
      da_out_wait_q    <= da_out_wait_d;
      mem_rd_wait_q    <= mem_rd_wait_d;
      beats_q          <= beats_d;
      ack_wait_q       <= ack_wait_d;
      go_pending_q     <= go_pending_d;
      rsp_pending_q    <= rsp_pending_d;
      rsp_kind_q       <= rsp_kind_d;
      dout_pending_q   <= dout_pending_d;
      dout_wait_q      <= dout_wait_d;
      da_wr_pending_q  <= da_wr_pending_d;
      da_wr_wait_q     <= da_wr_wait_d;
      mem_wr_pending_q <= mem_wr_pending_d;
      mem_wr_wait_q    <= mem_wr_wait_d;
      go_seen_q        <= go_seen_d;
      exec_pending_q   <= exec_pending_d;
      exec_wait_q      <= exec_wait_d;
      old_poison_q     <= old_poison_d;
    end
  end

  // ---------------------------------------------------------------------------
  // View
  // ---------------------------------------------------------------------------

  always_comb begin
    view = '0;
    view.phase = phase_q;
    view.complete_pass = complete_pass_q;
    view.head = head_q;
    view.succ_valid = succ_valid_q;
    view.succ = succ_q;
    view.looked_up = looked_up_q;
    view.req = req_q;
    view.retry_class = class_q;
    view.sf_way_valid = sf_way_valid_q;
    view.sf_way = sf_way_q;
    view.slc_way_valid = slc_way_valid_q;
    view.slc_way = slc_way_q;
    view.grant = grant_q;
    view.snoop = snoop_q;
    view.buf_dirty = written_q || (snoop_q.any_data && snoop_q.dirty);
    view.mem_err = mem_err_q;
    view.expect_write = in_work && (beats_q != '0);
    view.expect_snoop = in_work && snp_wait_q;
    view.ack_wait = in_work && ack_wait_q;

    // A write grant waits for the snoops, a final response for every other step
    view.rsp_req       = in_work && ((go_pending_q && !snp_wait_q) ||
                                     (!go_pending_q && rsp_pending_q && data_ready && !writes_busy &&
                                      !dout_pending_q && !dout_wait_q));
    if (go_pending_q) begin
      view.rsp_opcode = RSPO_WR_GO;
    end else if ((rsp_kind_q == RSPO_COMP) && mem_err_q && (is_write_op || is_atomic)) begin
      view.rsp_opcode = RSPO_ERROR;
    end else begin
      view.rsp_opcode = rsp_kind_q;
    end

    // The old value and the written line wait for the atomic's result in the buffer
    view.atomic_req = in_work && exec_pending_q && data_ready && !go_pending_q;
    view.old_poison = old_poison_q;
    view.dout_req = in_work && dout_pending_q && data_ready && !go_pending_q && !exec_busy;
    view.da_wr_req  = in_work && da_wr_pending_q && data_ready && !go_pending_q && has_data_q &&
                      !exec_busy;
    view.mem_wr_req = in_work && mem_wr_pending_q && data_ready && !go_pending_q && has_data_q &&
                      !exec_busy;
  end

endmodule
