// -----------------------------------------------------------------------------
// lhn_maint_walk.sv
// Maintenance walk of one slice's sets
// -----------------------------------------------------------------------------

module lhn_maint_walk
  import lhn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,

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
    output logic                                maint_trk_hold_valid,
    output logic [SLC_SET_WIDTH-BANK_WIDTH-1:0] maint_trk_hold_group,
    output logic                                maint_trk_stall,
    output logic [               NUM_BANKS-1:0] maint_trk_bank_block,
    input  logic                                trk_maint_window,
    output logic                                maint_trk_pass_armed,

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
  localparam int unsigned GroupWidth = SLC_SET_WIDTH - BANK_WIDTH;
  localparam int unsigned PassWidth = BANK_WIDTH + 1;
  localparam int unsigned WaitWidth = 2;
  localparam logic [WaitWidth-1:0] StallAfter = WaitWidth'(3);
  localparam logic [SLC_SET_WIDTH:0] LastWalked = (SLC_SET_WIDTH + 1)'(SLC_SETS);
  localparam logic [BANK_WIDTH-1:0] LastBank = BANK_WIDTH'(NUM_BANKS - 1);
  localparam int unsigned UpperWidth = LINE_ADDR_WIDTH - BANK_WIDTH;
  localparam int unsigned SpanWidth = LINE_ADDR_WIDTH + 1;
  localparam int unsigned SpanLowWidth = 22;
  localparam int unsigned SpanHighWidth = SpanWidth - SpanLowWidth;

  typedef enum logic [3:0] {
    WALK_IDLE    = 4'd0,
    WALK_SETTLE  = 4'd1,
    WALK_HOLD    = 4'd2,
    WALK_PASS    = 4'd3,
    WALK_CAPTURE = 4'd4,
    WALK_EMIT    = 4'd5,
    WALK_FINISH  = 4'd6,
    WALK_DRAIN   = 4'd7,
    WALK_ENDS    = 4'd8,
    WALK_BOUND   = 4'd9,
    WALK_SPAN    = 4'd10
  } walk_state_e;

  walk_state_e                                                            state_q;
  walk_state_e                                                            state_d;
  lhn_maint_op_e                                                          op_q;
  logic          [LINE_ADDR_WIDTH-1:0]                                    base_q;
  logic          [LINE_ADDR_WIDTH-1:0]                                    limit_q;
  logic          [     GroupWidth-1:0]                                    group_q;
  logic          [      PassWidth-1:0]                                    pass_q;
  logic          [    SLC_SET_WIDTH:0]                                    walked_q;
  logic          [    SLC_SET_WIDTH:0]                                    target_q;
  logic          [      SpanWidth-1:0]                                    first_line_q;
  logic          [LINE_ADDR_WIDTH-1:0]                                    last_line_q;
  logic                                                                   one_pass_q;
  logic                                                                   one_pass_high_q;
  logic                                                                   done_q;
  logic          [      WaitWidth-1:0]                                    wait_q;
  logic          [                1:0]                                    issued_q;
  logic          [                1:0][BANK_WIDTH-1:0]                    issued_bank_q;

  logic                                                                   start;
  logic                                                                   range_empty;
  logic                                                                   invalidate;
  logic                                                                   in_pass;
  logic          [  SLC_SET_WIDTH-1:0]                                    pass_set;
  logic                                                                   slot_hazard;
  logic                                                                   issue;
  logic                                                                   pass_last;
  logic                                                                   pass_high;
  logic          [     BANK_WIDTH-1:0]                                    walk_bank;
  logic                                                                   walk_high;
  logic                                                                   capture_slc;
  logic                                                                   capture_low;
  logic                                                                   capture_high;
  logic                                                                   capture_last;
  logic                                                                   finish_ready;

  logic          [     UpperWidth-1:0]                                    base_upper;
  logic          [       UpperWidth:0]                                    next_upper;
  logic          [LINE_ADDR_WIDTH-1:0]                                    limit_last;
  logic          [     UpperWidth-1:0]                                    last_upper;
  logic          [     UpperWidth-1:0]                                    prior_upper;
  logic          [     BANK_WIDTH-1:0]                                    base_bank;
  logic          [     BANK_WIDTH-1:0]                                    next_bank;
  logic          [     BANK_WIDTH-1:0]                                    last_bank;
  logic          [     BANK_WIDTH-1:0]                                    prior_bank;
  logic          [      SpanWidth-1:0]                                    first_line;
  logic          [LINE_ADDR_WIDTH-1:0]                                    last_line;
  logic          [      SpanWidth-1:0]                                    span;
  logic          [     SpanLowWidth:0]                                    span_low;
  logic          [   SpanLowWidth-1:0]                                    span_low_q;
  logic                                                                   span_borrow_q;
  logic          [  SpanHighWidth-1:0]                                    span_high;
  logic          [     GroupWidth-1:0]                                    first_group;
  logic          [     GroupWidth-1:0]                                    last_group;
  logic                                                                   slice_empty;
  logic                                                                   slice_full;
  logic          [     GroupWidth-1:0]                                    group_span;
  logic          [       GroupWidth:0]                                    group_count;
  logic          [       GroupWidth:0]                                    group_count_q;
  logic                                                                   group_wrap;
  logic                                                                   group_wrap_q;
  logic                                                                   slice_empty_q;
  logic          [    SLC_SET_WIDTH:0]                                    slice_target;
  logic                                                                   slice_one_pass;

  logic          [     GroupWidth-1:0]                                    list_group_q;
  logic          [      NUM_BANKS-1:0][  SLC_WAYS-1:0][SLC_TAG_WIDTH-1:0] slc_tag_q;
  logic          [      NUM_BANKS-1:0][ 2*SF_WAYS-1:0][ SF_TAG_WIDTH-1:0] sf_tag_q;
  logic          [      NUM_BANKS-1:0][Candidates-1:0]                    pending_q;
  logic          [      NUM_BANKS-1:0][Candidates-1:0]                    pending_set;
  logic          [      NUM_BANKS-1:0][Candidates-1:0]                    pending_clear;
  logic          [      NUM_BANKS-1:0]                                    bank_pending;
  logic                                                                   any_pending;
  logic          [       SLC_WAYS-1:0]                                    keep_slc;
  logic          [        SF_WAYS-1:0]                                    keep_sf;

  logic          [      NUM_BANKS-1:0]                                    pick_bank;
  logic          [     BANK_WIDTH-1:0]                                    pick_bank_index;
  logic          [     Candidates-1:0]                                    pick;
  logic          [LINE_ADDR_WIDTH-1:0]                                    pick_line;
  logic                                                                   pick_in_range;
  logic                                                                   request_advance;
  logic                                                                   request_valid_q;
  logic          [LINE_ADDR_WIDTH-1:0]                                    request_line_q;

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

  // A group is four set indices, one per bank, walked under one hold: the
  // four first passes, then the four second passes. A one-pass walk issues
  // only the passes of the SF half that its range maps to, and each of them
  // reads the SLC set as well.
  assign in_pass      = (state_q == WALK_PASS);
  assign walk_bank    = bank_of(pipe_maint_walk.line_addr);
  assign walk_high    = pipe_maint_walk.line_addr[SLC_SET_WIDTH];
  assign capture_slc  = pipe_maint_walk_valid && (one_pass_q || !walk_high);
  assign capture_low  = pipe_maint_walk_valid && !walk_high;
  assign capture_high = pipe_maint_walk_valid && walk_high;
  assign any_pending  = |bank_pending;
  assign finish_ready = !request_valid_q && !any_pending && trk_maint_idle;

  assign capture_last = (capture_high || (one_pass_q && capture_slc)) && (walk_bank == LastBank);

  always_comb begin
    state_d = state_q;
    case (state_q)
      WALK_IDLE: begin
        if (start && range_empty) begin
          state_d = WALK_FINISH;
        end else if (start) begin
          state_d = (cfg_maint_cfg.maint_op == MAINT_FLUSH) ? WALK_SETTLE : WALK_ENDS;
        end
      end
      WALK_ENDS: begin
        state_d = WALK_SPAN;
      end
      WALK_SPAN: begin
        state_d = WALK_BOUND;
      end
      WALK_BOUND: begin
        state_d = slice_empty_q ? WALK_FINISH : WALK_SETTLE;
      end
      // The window report of the held group arrives one cycle after the hold
      WALK_SETTLE: begin
        state_d = WALK_HOLD;
      end
      WALK_HOLD: begin
        if (!trk_maint_window) begin
          state_d = WALK_PASS;
        end
      end
      WALK_PASS: begin
        if (issue && pass_last) begin
          state_d = WALK_CAPTURE;
        end
      end
      WALK_CAPTURE: begin
        if (capture_last) begin
          state_d = WALK_EMIT;
        end
      end
      WALK_EMIT: begin
        if (!any_pending) begin
          state_d = (walked_q == target_q) ? WALK_FINISH : WALK_SETTLE;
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
      group_q  <= '0;
      pass_q   <= '0;
      walked_q <= '0;
      target_q <= '0;
      done_q   <= 1'b0;
    end else begin
      state_q <= state_d;
      if (issue) begin
        pass_q <= pass_last ? '0 : pass_q + 1'b1;
      end
      if (start) begin
        group_q  <= '0;
        walked_q <= '0;
        target_q <= LastWalked;
        done_q   <= 1'b0;
      end else if (state_q == WALK_BOUND) begin
        group_q  <= first_group;
        target_q <= slice_target;
      end else if ((state_q == WALK_CAPTURE) && capture_last) begin
        group_q  <= group_q + 1'b1;
        walked_q <= walked_q + (SLC_SET_WIDTH + 1)'(NUM_BANKS);
      end else if ((state_q == WALK_DRAIN) && mem_maint_drained) begin
        done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Groups of a range walk
  // ---------------------------------------------------------------------------

  // Every aligned four lines hold one line of each slice, at bank
  // slice ^ fold(upper bits), so the slice's first line in the range lies in
  // the base's four lines or the next four, and its last in the limit's or the
  // four before
  assign base_upper = base_q[LINE_ADDR_WIDTH-1:BANK_WIDTH];
  assign next_upper = {1'b0, base_upper} + 1'b1;
  assign limit_last = limit_q - 1'b1;
  assign last_upper = limit_last[LINE_ADDR_WIDTH-1:BANK_WIDTH];

  // The four lines before the limit's are found from the limit itself, so
  // that no second carry chain follows the first
  assign prior_upper = limit_q[LINE_ADDR_WIDTH-1:BANK_WIDTH] -
                       ((limit_q[BANK_WIDTH-1:0] == '0) ? UpperWidth'(2) : UpperWidth'(1));

  assign base_bank = strap_slice_id ^ fold_upper(base_upper);
  assign next_bank = strap_slice_id ^ fold_upper(next_upper[UpperWidth-1:0]);
  assign last_bank = strap_slice_id ^ fold_upper(last_upper);
  assign prior_bank = strap_slice_id ^ fold_upper(prior_upper);

  assign first_line = (base_bank >= base_q[BANK_WIDTH-1:0]) ? {1'b0, base_upper, base_bank} :
                                                              {next_upper, next_bank};
  assign last_line  = (last_bank <= limit_last[BANK_WIDTH-1:0]) ? {last_upper, last_bank} :
                                                                  {prior_upper, prior_bank};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_line_q <= '0;
      last_line_q  <= '0;
    end else if (state_q == WALK_ENDS) begin
      first_line_q <= first_line;
      last_line_q  <= last_line;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      one_pass_q      <= 1'b0;
      one_pass_high_q <= 1'b0;
    end else if (start) begin
      one_pass_q      <= 1'b0;
      one_pass_high_q <= 1'b0;
    end else if (state_q == WALK_BOUND) begin
      one_pass_q      <= slice_one_pass;
      one_pass_high_q <= first_line_q[SLC_SET_WIDTH];
    end
  end

  // From the first line's group to the last line's, wrapping. A range of at
  // least the index space, or one whose indices wrap inside one group, takes
  // every group.
  assign first_group = first_line_q[SLC_SET_WIDTH-1:BANK_WIDTH];
  assign last_group = last_line_q[SLC_SET_WIDTH-1:BANK_WIDTH];
  assign group_span = last_group - first_group;
  assign group_count = {1'b0, group_span} + 1'b1;
  assign group_wrap  = (group_span == '0) &&
                       (last_line_q[BANK_WIDTH-1:0] < first_line_q[BANK_WIDTH-1:0]);
  assign slice_empty = (first_line_q >= {1'b0, limit_q});

  // The span is subtracted in two halves, the low one in the span cycle and
  // the high one with its borrow in the bound cycle, because one carry chain
  // of its full width does not fit in a cycle
  assign span_low = {1'b0, last_line_q[SpanLowWidth-1:0]} - {1'b0, first_line_q[SpanLowWidth-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      span_low_q    <= '0;
      span_borrow_q <= 1'b0;
      group_count_q <= '0;
      group_wrap_q  <= 1'b0;
      slice_empty_q <= 1'b0;
    end else if (state_q == WALK_SPAN) begin
      span_low_q    <= span_low[SpanLowWidth-1:0];
      span_borrow_q <= span_low[SpanLowWidth];
      group_count_q <= group_count;
      group_wrap_q  <= group_wrap;
      slice_empty_q <= slice_empty;
    end
  end

  assign span_high = SpanHighWidth'(last_line_q[LINE_ADDR_WIDTH-1:SpanLowWidth]) -
                     first_line_q[SpanWidth-1:SpanLowWidth] - SpanHighWidth'(span_borrow_q);
  assign span = {span_high, span_low_q};

  assign slice_full = (span >= SpanWidth'(SLC_SETS)) || group_wrap_q;
  assign slice_target = slice_full ? LastWalked : {group_count_q, {BANK_WIDTH{1'b0}}};

  // Lines less than the index space apart whose SF half bits agree all lie in
  // one half, so the other half's SF sets hold no line of the range
  assign slice_one_pass = (span < SpanWidth'(SLC_SETS)) &&
                          (first_line_q[SLC_SET_WIDTH] == last_line_q[SLC_SET_WIDTH]);

  // ---------------------------------------------------------------------------
  // Issue hold
  // ---------------------------------------------------------------------------

  // Lookups of the held group wait from the settle cycle until every walk
  // pass has read its set. Completion passes of the group still go, so that
  // every entry that has looked up there can record its line before the walk
  // reads.
  assign maint_trk_hold_valid = (state_q == WALK_SETTLE) || (state_q == WALK_HOLD) || in_pass ||
                                (state_q == WALK_CAPTURE);
  assign maint_trk_hold_group = group_q;

  // ---------------------------------------------------------------------------
  // Walk passes
  // ---------------------------------------------------------------------------

  assign pass_set = {group_q, pass_q[BANK_WIDTH-1:0]};

  // The same rules as for a tracker pass, and the issue cycle must be idle
  always_comb begin
    slot_hazard = pipe_maint_busy.bank_block[pass_q[BANK_WIDTH-1:0]];
    for (int slot = 0; slot < PIPE_BUSY_SLOTS; slot++) begin
      if (pipe_maint_busy.set_valid[slot] && (pipe_maint_busy.set[slot] == pass_set)) begin
        slot_hazard = 1'b1;
      end
    end
  end

  assign issue = in_pass && !trk_pipe_pass_valid && !slot_hazard;
  assign pass_last = one_pass_q ? (pass_q[BANK_WIDTH-1:0] == LastBank) : (pass_q == '1);
  assign pass_high = one_pass_q ? one_pass_high_q : pass_q[BANK_WIDTH];
  assign maint_trk_pass_armed = in_pass;

  always_comb begin
    maint_pipe_pass           = '0;
    maint_pipe_pass.kind      = PASS_WALK;
    maint_pipe_pass.opcode    = invalidate ? OP_CLEAN_INV : OP_CLEAN;
    maint_pipe_pass.line_addr = LINE_ADDR_WIDTH'({pass_high, pass_set});
  end

  assign maint_pipe_pass_valid = issue;

  // A pass that has waited StallAfter cycles for an idle issue cycle stops the
  // tracker's issue until it goes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q        <= '0;
      issued_q      <= '0;
      issued_bank_q <= '0;
    end else begin
      issued_q         <= {issued_q[0], issue};
      issued_bank_q[0] <= pass_q[BANK_WIDTH-1:0];
      issued_bank_q[1] <= issued_bank_q[0];
      if (!in_pass || issue) begin
        wait_q <= '0;
      end else if (wait_q != StallAfter) begin
        wait_q <= wait_q + 1'b1;
      end
    end
  end

  assign maint_trk_stall = in_pass && (wait_q == StallAfter) && !issue;

  // A pass picked two cycles after a walk pass would meet the walk pass's P4
  // write with its P1 read, so that bank is blocked then. The walk pass
  // writes only when it finds an uncorrectable way.
  assign maint_trk_bank_block = issued_q[1] ? (NUM_BANKS'(1) << issued_bank_q[1]) : '0;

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
    if (capture_slc) begin
      pending_set[walk_bank][SLC_WAYS-1:0] = keep_slc;
    end
    if (capture_low) begin
      pending_set[walk_bank][SfFirst+:SF_WAYS] = keep_sf;
    end
    if (capture_high) begin
      pending_set[walk_bank][SfFirst+SF_WAYS+:SF_WAYS] = keep_sf;
    end
  end

  always_ff @(posedge clk) begin
    if (capture_slc) begin
      list_group_q <= pipe_maint_walk.line_addr[SLC_SET_WIDTH-1:BANK_WIDTH];
      for (int way = 0; way < SLC_WAYS; way++) begin
        slc_tag_q[walk_bank][way] <= pipe_maint_walk.slc_tag[way].tag;
      end
    end
    if (capture_low) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        sf_tag_q[walk_bank][way] <= pipe_maint_walk.sf_entry[way].tag;
      end
    end
    if (capture_high) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        sf_tag_q[walk_bank][SF_WAYS+way] <= pipe_maint_walk.sf_entry[way].tag;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        pending_q[bank] <= (pending_q[bank] & ~pending_clear[bank]) | pending_set[bank];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Entry requests
  // ---------------------------------------------------------------------------

  // One candidate a cycle: the lowest pending one of the lowest bank is
  // range-checked here and registered for the tracker, or dropped when it
  // lies outside the range
  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      bank_pending[bank] = |pending_q[bank];
    end
  end

  assign pick_bank = bank_pending & (~bank_pending + 1'b1);

  always_comb begin
    pick_bank_index = '0;
    pick            = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (pick_bank[bank]) begin
        pick_bank_index = pick_bank_index | BANK_WIDTH'(bank);
        pick            = pick | (pending_q[bank] & (~pending_q[bank] + 1'b1));
      end
    end
  end

  always_comb begin
    pick_line = '0;
    for (int way = 0; way < SLC_WAYS; way++) begin
      if (pick[way]) begin
        pick_line = pick_line | {slc_tag_q[pick_bank_index][way], list_group_q, pick_bank_index};
      end
    end
    for (int way = 0; way < 2 * SF_WAYS; way++) begin
      if (pick[SfFirst+way]) begin
        pick_line = pick_line | {sf_tag_q[pick_bank_index][way], (way >= SF_WAYS) ? 1'b1 : 1'b0,
                                 list_group_q, pick_bank_index};
      end
    end
  end

  assign pick_in_range = (op_q == MAINT_FLUSH) || ((pick_line >= base_q) && (pick_line < limit_q));
  assign request_advance = !request_valid_q || trk_maint_req_ready;

  always_comb begin
    pending_clear = '0;
    if (request_advance) begin
      pending_clear[pick_bank_index] = pick;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_valid_q <= 1'b0;
    end else if (request_advance) begin
      request_valid_q <= any_pending && pick_in_range;
    end
  end

  always_ff @(posedge clk) begin
    if (request_advance && any_pending) begin
      request_line_q <= pick_line;
    end
  end

  assign maint_trk_req_valid = request_valid_q;
  assign maint_trk_req_line = request_line_q;
  assign maint_trk_req_inv = invalidate;

  // ---------------------------------------------------------------------------
  // Drain and status
  // ---------------------------------------------------------------------------

  // The drain set is taken once the last entry has left, so it holds every
  // write the walk caused
  assign maint_mem_drain_mark = (state_q == WALK_FINISH) && finish_ready;

  assign maint_cfg_busy = (state_q != WALK_IDLE);
  assign maint_cfg_done = done_q;
  assign maint_cfg_walked = walked_q;

  // The slice hash of the four lines' first line, whose bank bits are zero
  function automatic logic [BANK_WIDTH-1:0] fold_upper(input logic [UpperWidth-1:0] upper);
    return slice_of({upper, BANK_WIDTH'(0), LINE_OFFSET_WIDTH'(0)});
  endfunction

endmodule
