// -----------------------------------------------------------------------------
// lhn_maint_walk.sv
// Maintenance walk of one slice's sets
// -----------------------------------------------------------------------------

module lhn_maint_walk
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Operation, range and start from the configuration block
    // Only the maintenance fields of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_slice_cfg_t cfg_maint_cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    // Walk passes and the sets they read
    input  logic           trk_pipe_pass_valid,
    input  lhn_pipe_busy_t pipe_maint_busy,
    output logic           maint_pipe_pass_valid,
    output lhn_pass_t      maint_pipe_pass,
    input  logic           pipe_maint_walk_valid,
    input  lhn_walk_set_t  pipe_maint_walk,

    // Issue hold in the tracker
    output logic                     maint_trk_hold_valid,
    output logic [SLC_SET_WIDTH-1:0] maint_trk_hold_set,
    output logic                     maint_trk_stall,
    output logic [    NUM_BANKS-1:0] maint_trk_bank_block,
    input  logic                     trk_maint_window,

    // CLEAN and CLEAN_INV entries
    output logic                       maint_trk_req_valid,
    output logic [LINE_ADDR_WIDTH-1:0] maint_trk_req_line,
    output logic                       maint_trk_req_inv,
    input  logic                       trk_maint_req_ready,
    input  logic                       trk_maint_idle,

    // Memory write drain
    output logic maint_mem_drain_mark,
    input  logic mem_maint_drained,

    // Status
    output logic                   maint_cfg_busy,
    output logic                   maint_cfg_done,
    output logic [SLC_SET_WIDTH:0] maint_cfg_walked
);

  // Candidate lines of one set index: SLC ways, then SF set t, then SF set t + 1,024
  localparam int unsigned Candidates = SLC_WAYS + 2 * SF_WAYS;
  localparam int unsigned SfFirst = SLC_WAYS;
  localparam int unsigned WaitWidth = 2;
  localparam logic [WaitWidth-1:0] StallAfter = WaitWidth'(3);
  localparam logic [SLC_SET_WIDTH:0] LastWalked = (SLC_SET_WIDTH + 1)'(SLC_SETS);

  typedef enum logic [3:0] {
    WALK_IDLE      = 4'd0,
    WALK_SETTLE    = 4'd1,
    WALK_HOLD      = 4'd2,
    WALK_PASS_LOW  = 4'd3,
    WALK_PASS_HIGH = 4'd4,
    WALK_CAPTURE   = 4'd5,
    WALK_EMIT      = 4'd6,
    WALK_FINISH    = 4'd7,
    WALK_DRAIN     = 4'd8
  } walk_state_e;

  walk_state_e                                          state_q;
  walk_state_e                                          state_d;
  lhn_maint_op_e                                        op_q;
  logic          [LINE_ADDR_WIDTH-1:0]                  base_q;
  logic          [LINE_ADDR_WIDTH-1:0]                  limit_q;
  logic          [  SLC_SET_WIDTH-1:0]                  index_q;
  logic          [    SLC_SET_WIDTH:0]                  walked_q;
  logic                                                 done_q;
  logic          [      WaitWidth-1:0]                  wait_q;
  logic          [                1:0]                  issued_q;

  logic                                                 start;
  logic                                                 range_empty;
  logic                                                 invalidate;
  logic                                                 in_pass;
  logic                                                 pass_high;
  logic                                                 slot_hazard;
  logic                                                 issue;
  logic                                                 capture_low;
  logic                                                 capture_high;
  logic                                                 finish_ready;

  logic          [  SLC_SET_WIDTH-1:0]                  set_q;
  logic          [       SLC_WAYS-1:0][SLC_TAG_WIDTH-1:0] slc_tag_q;
  logic          [     2*SF_WAYS-1:0][ SF_TAG_WIDTH-1:0] sf_tag_q;
  logic          [     Candidates-1:0]                  pending_q;
  logic          [     Candidates-1:0]                  pending_set;
  logic          [     Candidates-1:0]                  pending_clear;
  logic          [       SLC_WAYS-1:0]                  keep_slc;
  logic          [        SF_WAYS-1:0]                  keep_sf;

  logic          [     Candidates-1:0]                  pick;
  logic          [LINE_ADDR_WIDTH-1:0]                  pick_line;
  logic                                                 pick_in_range;
  logic                                                 request_advance;
  logic                                                 request_valid_q;
  logic          [LINE_ADDR_WIDTH-1:0]                  request_line_q;

  // ---------------------------------------------------------------------------
  // Operation
  // ---------------------------------------------------------------------------

  assign start = cfg_maint_cfg.maint_start && (state_q == WALK_IDLE);
  assign range_empty = (cfg_maint_cfg.maint_op != MAINT_FLUSH) &&
                       (cfg_maint_cfg.maint_limit <= cfg_maint_cfg.maint_base);
  assign invalidate = (op_q != MAINT_CLEAN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_q    <= MAINT_CLEAN;
      base_q  <= '0;
      limit_q <= '0;
    end else if (start) begin
      op_q    <= cfg_maint_cfg.maint_op;
      base_q  <= cfg_maint_cfg.maint_base;
      limit_q <= cfg_maint_cfg.maint_limit;
    end
  end

  // ---------------------------------------------------------------------------
  // Walk state
  // ---------------------------------------------------------------------------

  assign in_pass      = (state_q == WALK_PASS_LOW) || (state_q == WALK_PASS_HIGH);
  assign pass_high    = (state_q == WALK_PASS_HIGH);
  assign capture_low  = pipe_maint_walk_valid && !pipe_maint_walk.line_addr[SLC_SET_WIDTH];
  assign capture_high = pipe_maint_walk_valid && pipe_maint_walk.line_addr[SLC_SET_WIDTH];
  assign finish_ready = !request_valid_q && (pending_q == '0) && trk_maint_idle;

  always_comb begin
    state_d = state_q;
    case (state_q)
      WALK_IDLE: begin
        if (start) begin
          state_d = range_empty ? WALK_FINISH : WALK_SETTLE;
        end
      end
      // The window report of the held set arrives one cycle after the hold
      WALK_SETTLE: begin
        state_d = WALK_HOLD;
      end
      WALK_HOLD: begin
        if (!trk_maint_window) begin
          state_d = WALK_PASS_LOW;
        end
      end
      WALK_PASS_LOW: begin
        if (issue) begin
          state_d = WALK_PASS_HIGH;
        end
      end
      WALK_PASS_HIGH: begin
        if (issue) begin
          state_d = WALK_CAPTURE;
        end
      end
      WALK_CAPTURE: begin
        if (capture_high) begin
          state_d = WALK_EMIT;
        end
      end
      WALK_EMIT: begin
        if (pending_q == '0) begin
          state_d = (walked_q == LastWalked) ? WALK_FINISH : WALK_SETTLE;
        end
      end
      WALK_FINISH: begin
        if (finish_ready) begin
          state_d = WALK_DRAIN;
        end
      end
      WALK_DRAIN: begin
        if (mem_maint_drained) begin
          state_d = WALK_IDLE;
        end
      end
      default: begin
        state_d = WALK_IDLE;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q  <= WALK_IDLE;
      index_q  <= '0;
      walked_q <= '0;
      done_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      if (start) begin
        index_q  <= '0;
        walked_q <= '0;
        done_q   <= 1'b0;
      end else if ((state_q == WALK_CAPTURE) && capture_high) begin
        index_q  <= index_q + 1'b1;
        walked_q <= walked_q + 1'b1;
      end else if ((state_q == WALK_DRAIN) && mem_maint_drained) begin
        done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Issue hold
  // ---------------------------------------------------------------------------

  // Lookups of the held set wait from the settle cycle until both walk passes
  // have read it. Completion passes of the set still go, so that every entry
  // that has looked up there can record its line before the walk reads.
  assign maint_trk_hold_valid = (state_q == WALK_SETTLE) || (state_q == WALK_HOLD) || in_pass ||
                                (state_q == WALK_CAPTURE);
  assign maint_trk_hold_set = index_q;

  // ---------------------------------------------------------------------------
  // Walk passes
  // ---------------------------------------------------------------------------

  // The same rules as for a tracker pass, and the issue cycle must be idle
  always_comb begin
    slot_hazard = pipe_maint_busy.bank_block[bank_of(LINE_ADDR_WIDTH'(index_q))];
    for (int slot = 0; slot < PIPE_BUSY_SLOTS; slot++) begin
      if (pipe_maint_busy.set_valid[slot] && (pipe_maint_busy.set[slot] == index_q)) begin
        slot_hazard = 1'b1;
      end
    end
  end

  assign issue = in_pass && !trk_pipe_pass_valid && !slot_hazard;

  always_comb begin
    maint_pipe_pass           = '0;
    maint_pipe_pass.kind      = PASS_WALK;
    maint_pipe_pass.opcode    = invalidate ? OP_CLEAN_INV : OP_CLEAN;
    maint_pipe_pass.line_addr = LINE_ADDR_WIDTH'({pass_high, index_q});
  end

  assign maint_pipe_pass_valid = issue;

  // A pass that has waited StallAfter cycles for an idle issue cycle stops the
  // tracker's issue for one cycle to make one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q   <= '0;
      issued_q <= '0;
    end else begin
      issued_q <= {issued_q[0], issue};
      if (!in_pass || issue) begin
        wait_q <= '0;
      end else if (wait_q != StallAfter) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  assign maint_trk_stall = in_pass && (wait_q == StallAfter) && !issue;

  // A pass issued now meets the walk pass's P4 write with its P1 read when
  // it is picked two cycles after the walk pass, so its bank is blocked then.
  // The walk pass writes only when it finds an uncorrectable way.
  assign maint_trk_bank_block = issued_q[1] ? (NUM_BANKS'(1) << bank_of(LINE_ADDR_WIDTH'(index_q))) :
                                '0;

  // ---------------------------------------------------------------------------
  // Candidate lines
  // ---------------------------------------------------------------------------

  // CLEAN takes dirty SLC lines and owned SF lines, the others take every valid line
  always_comb begin
    for (int way = 0; way < SLC_WAYS; way++) begin
      keep_slc[way] = pipe_maint_walk.slc_valid[way] &&
                      (invalidate || pipe_maint_walk.slc_tag[way].dirty);
    end
    for (int way = 0; way < SF_WAYS; way++) begin
      keep_sf[way] = pipe_maint_walk.sf_valid[way] &&
                     (invalidate || (pipe_maint_walk.sf_entry[way].state == SF_O) ||
                      (pipe_maint_walk.sf_entry[way].state == SF_U));
    end
  end

  always_comb begin
    pending_set = '0;
    if (capture_low) begin
      pending_set[SLC_WAYS-1:0]         = keep_slc;
      pending_set[SfFirst+:SF_WAYS]     = keep_sf;
    end
    if (capture_high) begin
      pending_set[SfFirst+SF_WAYS+:SF_WAYS] = keep_sf;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_low) begin
      set_q <= slc_set_of(pipe_maint_walk.line_addr);
      for (int way = 0; way < SLC_WAYS; way++) begin
        slc_tag_q[way] <= pipe_maint_walk.slc_tag[way].tag;
      end
      for (int way = 0; way < SF_WAYS; way++) begin
        sf_tag_q[way] <= pipe_maint_walk.sf_entry[way].tag;
      end
    end
    if (capture_high) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        sf_tag_q[SF_WAYS+way] <= pipe_maint_walk.sf_entry[way].tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
    end
  end

  // ---------------------------------------------------------------------------
  // Entry requests
  // ---------------------------------------------------------------------------

  // One candidate a cycle: the lowest pending one is range-checked here and
  // registered for the tracker, or dropped when it lies outside the range
  assign pick = pending_q & (~pending_q + 1'b1);

  always_comb begin
    pick_line = '0;
    for (int way = 0; way < SLC_WAYS; way++) begin
      if (pick[way]) begin
        pick_line = pick_line | {slc_tag_q[way], set_q};
      end
    end
    for (int way = 0; way < 2 * SF_WAYS; way++) begin
      if (pick[SfFirst+way]) begin
        pick_line = pick_line | {sf_tag_q[way], (way >= SF_WAYS) ? 1'b1 : 1'b0, set_q};
      end
    end
  end

  assign pick_in_range = (op_q == MAINT_FLUSH) || ((pick_line >= base_q) && (pick_line < limit_q));
  assign request_advance = !request_valid_q || trk_maint_req_ready;
  assign pending_clear = request_advance ? pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_advance) begin
      request_valid_q <= (pending_q != '0) && pick_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (request_advance && (pending_q != '0)) begin
      request_line_q <= pick_line;
    end
  end

  assign maint_trk_req_valid = request_valid_q;
  assign maint_trk_req_line  = request_line_q;
  assign maint_trk_req_inv   = invalidate;

  // ---------------------------------------------------------------------------
  // Drain and status
  // ---------------------------------------------------------------------------

  // The drain set is taken once the last entry has left, so it holds every
  // write the walk caused
  assign maint_mem_drain_mark = (state_q == WALK_FINISH) && finish_ready;

  assign maint_cfg_busy   = (state_q != WALK_IDLE);
  assign maint_cfg_done   = done_q;
  assign maint_cfg_walked = walked_q;

endmodule
