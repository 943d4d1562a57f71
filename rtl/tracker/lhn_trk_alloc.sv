// -----------------------------------------------------------------------------
// lhn_trk_alloc.sv
// Request acceptance, retry decision and chain linking
// -----------------------------------------------------------------------------

module lhn_trk_alloc
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // Requests from the fabric
    input  logic         fab_trk_req_valid,
    input  lhn_req_msg_t fab_trk_req,
    output logic         trk_fab_req_ready,

    // Back-invalidation requests from the pipeline
    input  logic          pipe_trk_binv_valid,
    input  lhn_binv_req_t pipe_trk_binv,
    output logic          trk_pipe_binv_avail,

    // Maintenance entries and issue hold
    input  logic                                maint_trk_req_valid,
    input  logic [         LINE_ADDR_WIDTH-1:0] maint_trk_req_line,
    input  logic                                maint_trk_req_inv,
    output logic                                trk_maint_req_ready,
    output logic                                trk_maint_idle,
    input  logic                                maint_trk_hold_valid,
    input  logic [SLC_SET_WIDTH-BANK_WIDTH-1:0] maint_trk_hold_group,
    input  logic                                maint_trk_stall,
    input  logic [               NUM_BANKS-1:0] maint_trk_bank_block,
    output logic                                trk_maint_window,

    // Entry state
    input lhn_trk_view_t [NUM_ENTRIES-1:0] entry_view,

    // Retry state
    input  logic              [NUM_CLASSES-1:0]                  retry_waiting,
    input  logic              [NUM_CLASSES-1:0]                  link_head_valid,
    input  logic              [NUM_CLASSES-1:0][ENTRY_WIDTH-1:0] link_head_entry,
    input  logic              [NUM_ENTRIES-1:0]                  grant_reserve,
    input  logic              [NUM_CLASSES-1:0]                  retry_queued,
    input  logic                                                 retry_line_pending,
    input  logic              [NUM_CLASSES-1:0]                  retry_granted,
    input  logic              [NUM_CLASSES-1:0]                  reserve_full,
    output logic              [NUM_CLASSES-1:0]                  hold_claim,
    output logic                                                 hold_general,
    output logic                                                 retry_push_valid,
    output lhn_retry_class_e                                     retry_push_class,
    output lhn_trk_retry_id_t                                    retry_push_id,
    output logic              [NUM_CLASSES-1:0]                  link_pop,

    // RETRY and ERROR answers to requests
    output logic            notice_valid,
    output lhn_trk_notice_t notice,
    input  logic            notice_ready,

    // Entry updates
    output logic         [ NUM_ENTRIES-1:0] take_en,
    output lhn_trk_req_t                    take_req,
    output logic                            take_way_valid,
    output logic         [SF_WAY_WIDTH-1:0] take_way,
    output logic         [ NUM_ENTRIES-1:0] link_en,
    output logic                            link_head,
    output logic                            link_succ_valid,
    output logic         [ ENTRY_WIDTH-1:0] link_succ,
    output logic         [ NUM_ENTRIES-1:0] succ_en,
    output logic         [ ENTRY_WIDTH-1:0] succ_entry,
    output logic         [ NUM_ENTRIES-1:0] unhead_en,

    // A new chain head, offered to the issue stage in its link cycle, and the
    // entries held back by a claim or by the maintenance walk
    output logic                           new_valid,
    output logic         [ENTRY_WIDTH-1:0] new_entry,
    output lhn_trk_req_t                   new_req,
    output logic         [NUM_ENTRIES-1:0] claim_block,

    // Pending back-invalidation, for the CAM query
    output logic                       binv_pending,
    output logic [LINE_ADDR_WIDTH-1:0] binv_pending_line,

    // Resend that matches no reservation
    output logic         resend_error,
    output lhn_req_msg_t resend_error_req
);

  localparam logic [NUM_ENTRIES-1:0] MaintPool = pool_mask(MAINT_FIRST, MAINT_ENTRIES);

  // Chain heads waiting for their lookup at which newcomers are held
  localparam int unsigned BacklogLimit = 16;

  // Cycles a newcomer may be held, and cycles without a free entry of its
  // class after which it is retried
  localparam int unsigned HoldCycles = 64;
  localparam int unsigned HoldCountWidth = $clog2(HoldCycles + 1);
  localparam int unsigned IdleCycles = 16;
  localparam int unsigned IdleCountWidth = $clog2(IdleCycles + 1);

  typedef enum logic [2:0] {
    LINK_NONE    = 3'd0,
    LINK_BINV    = 3'd1,
    LINK_DEFER   = 3'd2,
    LINK_MAINT   = 3'd3,
    LINK_REQUEST = 3'd4
  } link_source_e;

  logic                                   req_ready;
  logic                                   req_ready_q;
  logic                                   req_push;
  logic                                   req_out_free;
  logic                                   a1_valid;
  lhn_req_msg_t                           a1_msg;
  logic                                   a1_done;
  lhn_trk_req_t                           a1_req;
  lhn_retry_class_e                       a1_class;

  logic                                   binv_valid_q;
  lhn_binv_req_t                          binv_q;
  logic                                   binv_load;
  logic                                   binv_stall;

  logic                                   defer_valid_q;
  logic             [    ENTRY_WIDTH-1:0] defer_entry_q;
  lhn_retry_class_e                       defer_class_q;
  lhn_trk_req_t                           defer_req_q;
  logic             [    NUM_CLASSES-1:0] defer_ready;
  logic                                   defer_load;
  lhn_retry_class_e                       defer_load_class;
  logic             [    ENTRY_WIDTH-1:0] defer_load_entry;
  lhn_trk_req_t                           defer_load_req;

  logic             [    NUM_ENTRIES-1:0] is_free;
  logic             [    NUM_ENTRIES-1:0] is_reserved;
  logic             [    NUM_ENTRIES-1:0] is_linked;
  logic             [    NUM_ENTRIES-1:0] is_active;
  logic             [    NUM_ENTRIES-1:0] is_waiting;
  logic             [      ENTRY_WIDTH:0] waiting_count;
  logic                                   backlog_full_q;
  logic             [    NUM_ENTRIES-1:0] is_releasing;
  logic             [    NUM_ENTRIES-1:0] free_general;
  logic             [    NUM_ENTRIES-1:0] free_evict;
  logic             [    NUM_ENTRIES-1:0] free_binv;
  logic             [    NUM_ENTRIES-1:0] free_maint;
  logic             [    NUM_ENTRIES-1:0] pick_maint;
  logic             [    NUM_ENTRIES-1:0] hold_match;
  logic             [    NUM_ENTRIES-1:0] window_match;
  logic             [    NUM_ENTRIES-1:0] maint_block;
  logic                                   maint_new_block;
  logic                                   binv_new_block;
  logic                                   other_new_block;
  logic                                   window_q;
  lhn_trk_req_t                           maint_req;
  logic             [    NUM_ENTRIES-1:0] pick_general;
  logic             [    NUM_ENTRIES-1:0] pick_borrow;
  logic             [    NUM_ENTRIES-1:0] pick_evict;
  logic             [    NUM_ENTRIES-1:0] pick_request;
  logic             [    NUM_ENTRIES-1:0] pick_binv;
  logic             [    NUM_ENTRIES-1:0] reserved_match;

  logic                                   a1_newcomer;
  logic                                   a1_hold;
  logic                                   a1_backlog;
  logic                                   a1_line_busy;
  logic                                   a1_fifo_clear;
  logic                                   a1_may_hold;

  logic             [ HoldCountWidth-1:0] hold_count_q;
  logic                                   hold_expired;
  logic                                   held_q;
  logic                                   link_free;
  logic             [    NUM_CLASSES-1:0] turn_q;
  logic             [    NUM_CLASSES-1:0] class_idle;
  logic             [    NUM_CLASSES-1:0] class_live;
  logic             [    NUM_CLASSES-1:0] class_freed;
  logic                                   a1_accept;
  logic                                   a1_retry;
  logic                                   a1_resend_hit;
  logic                                   a1_resend_head;
  logic                                   a1_resend_error;
  logic                                   a1_needs_link;
  logic                                   a1_needs_notice;
  logic                                   a1_takes;

  link_source_e                           link_source;
  logic             [    NUM_ENTRIES-1:0] link_target;
  lhn_trk_req_t                           link_req;
  logic                                   link_claim;
  logic             [LINE_ADDR_WIDTH-1:0] other_line;
  logic             [    NUM_ENTRIES-1:0] binv_match;
  logic             [    NUM_ENTRIES-1:0] other_match;
  logic             [    NUM_ENTRIES-1:0] line_match;
  logic             [    NUM_ENTRIES-1:0] tail_match;
  logic             [    NUM_ENTRIES-1:0] head_match;
  logic                                   tail_found;
  logic                                   tail_releasing;
  logic                                   head_found;
  logic                                   head_active;
  lhn_trk_view_t                          head_view;
  logic                                   linking;

  // ---------------------------------------------------------------------------
  // Entry classes
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      is_free[index] = (entry_view[index].phase == PHASE_FREE);
      is_reserved[index] = (entry_view[index].phase == PHASE_RESERVED);
      is_releasing[index] = (entry_view[index].phase == PHASE_RELEASE);
      is_linked[index]    = !((entry_view[index].phase == PHASE_FREE) ||
                              (entry_view[index].phase == PHASE_RESERVED) ||
                              (entry_view[index].phase == PHASE_PARKED));
      is_active[index] = entry_view[index].looked_up || (entry_view[index].phase == PHASE_PASS);
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup backlog
  // ---------------------------------------------------------------------------

  // A newcomer is also held while 16 heads wait for their lookup, because
  // taking it would not start its lookup sooner
  always_comb begin
    waiting_count = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      is_waiting[index] = entry_view[index].head && (entry_view[index].phase == PHASE_LOOKUP);
      waiting_count     = waiting_count + (ENTRY_WIDTH + 1)'(is_waiting[index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      backlog_full_q <= 1'b0;
    end else begin
      backlog_full_q <= waiting_count >= (ENTRY_WIDTH + 1)'(BacklogLimit);
    end
  end

  // A grant takes its entry ahead of a request in the same cycle. An eviction
  // borrows a general entry only while no general request waits for a grant.
  assign free_general = is_free & GENERAL_POOL & ~grant_reserve;
  assign free_evict   = is_free & EVICT_POOL & ~grant_reserve;
  assign free_binv    = is_free & BINV_POOL;
  assign pick_general = lowest(free_general);
  assign pick_borrow  = retry_queued[CLASS_GENERAL] ? '0 : pick_general;
  assign pick_evict   = (|free_evict) ? lowest(free_evict) : pick_borrow;
  assign pick_binv    = lowest(free_binv);
  assign free_maint   = is_free & MaintPool;
  assign pick_maint   = lowest(free_maint);

  // ---------------------------------------------------------------------------
  // Request stage
  // ---------------------------------------------------------------------------

  lhn_skid #(
      .WIDTH($bits(lhn_req_msg_t))
  ) u_req_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_push),
      .in_ready (req_ready),
      .in_data  (fab_trk_req),
      .out_valid(a1_valid),
      .out_ready(a1_done),
      .out_data (a1_msg)
  );

  // The fabric's ready leaves a flop of its own, which is the buffer's ready
  // for the next cycle gated by the init flag, because the slice border leaves
  // no time for logic after the flop. Ready rises one cycle after the flag.
  assign req_push     = fab_trk_req_valid && req_ready_q;
  assign req_out_free = !a1_valid || a1_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      req_ready_q <= 1'b0;
    end else begin
      req_ready_q <= init_done && (req_out_free || (req_ready && !req_push));
    end
  end

  assign trk_fab_req_ready = req_ready_q;

  always_comb begin
    a1_req             = '0;
    a1_req.opcode      = a1_msg.req.opcode;
    a1_req.atomic_op   = a1_msg.req.atomic_op;
    a1_req.atomic_size = a1_msg.req.atomic_size;
    a1_req.line_addr   = a1_msg.req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    a1_req.offset      = a1_msg.req.addr[LINE_OFFSET_WIDTH-1:0];
    a1_req.src_port    = a1_msg.src_port;
    a1_req.txn_id      = a1_msg.req.txn_id;
  end

  assign a1_class = class_of(a1_msg.req.opcode);
  assign a1_newcomer = !a1_msg.req.resend;
  assign pick_request = (a1_class == CLASS_EVICT) ? pick_evict : pick_general;

  // A retried request of the class not yet linked may be for this line
  assign a1_line_busy = retry_line_pending && retry_waiting[a1_class];

  // Retried requests of the class wait for a grant, unless the held newcomer claims
  assign a1_fifo_clear = !retry_queued[a1_class] || hold_claim[a1_class];

  assign hold_expired = (hold_count_q == HoldCountWidth'(HoldCycles));
  assign a1_backlog = backlog_full_q && !hold_expired;

  assign a1_accept = a1_newcomer && !a1_backlog && !a1_line_busy && a1_fifo_clear &&
                     (|pick_request);

  // Holding is useful only while an entry of the class can free without a request
  assign a1_may_hold = !hold_expired && !a1_line_busy && class_live[a1_class] &&
                       !class_idle[a1_class];

  assign a1_hold = a1_valid && a1_newcomer && !a1_accept && (a1_backlog || a1_may_hold);
  assign a1_retry = a1_newcomer && !a1_accept && !a1_hold;

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      reserved_match[index] = is_reserved[index] &&
                              (entry_view[index].retry_class == a1_class) &&
                              (entry_view[index].req.src_port == a1_msg.src_port) &&
                              (entry_view[index].req.txn_id == a1_msg.req.txn_id);
    end
  end

  assign a1_resend_hit = !a1_newcomer && (|reserved_match);
  assign a1_resend_head  = a1_resend_hit && link_head_valid[a1_class] &&
                           reserved_match[link_head_entry[a1_class]];
  assign a1_resend_error = !a1_newcomer && !a1_resend_hit;

  assign a1_needs_link = a1_accept || a1_resend_head;
  assign a1_needs_notice = a1_retry || a1_resend_error;
  assign a1_takes = a1_accept || a1_resend_hit;

  // ---------------------------------------------------------------------------
  // Hold of newcomers
  // ---------------------------------------------------------------------------

  // The eviction class's pool takes in the general entries only while no
  // general request waits for a grant or is held
  always_comb begin
    class_live[CLASS_GENERAL] = |(is_linked & GENERAL_POOL);
    class_live[CLASS_EVICT]    = (|(is_linked & EVICT_POOL)) ||
                                 (!retry_queued[CLASS_GENERAL] && (|(is_linked & GENERAL_POOL)));
    class_freed[CLASS_GENERAL] = |(is_free & GENERAL_POOL);
    class_freed[CLASS_EVICT]   = (|(is_free & EVICT_POOL)) ||
                                 (!retry_queued[CLASS_GENERAL] && !hold_general &&
                                  (|(is_free & GENERAL_POOL)));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count_q <= '0;
      held_q       <= 1'b0;
    end else begin
      held_q <= a1_hold;
      if (a1_done) begin
        hold_count_q <= '0;
      end else if (a1_hold) begin
        hold_count_q <= hold_count_q + 1'b1;
      end
    end
  end

  // Cycles since an entry of the class was last free. A class that frees
  // entries more slowly than this retries its newcomers at once, so that
  // they do not sit in the ports' shared REQ slots.
  logic [NUM_CLASSES-1:0][IdleCountWidth-1:0] idle_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_q <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (class_freed[class_index]) begin
          idle_q[class_index] <= '0;
        end else if (!class_idle[class_index]) begin
          idle_q[class_index] <= idle_q[class_index] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      class_idle[class_index] = (idle_q[class_index] == IdleCountWidth'(IdleCycles));
    end
  end

  // Freed entries go in turn to the retry FIFO and to a held newcomer
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (retry_granted[class_index]) begin
          turn_q[class_index] <= 1'b1;
        end else if (a1_done && a1_accept && (a1_class == lhn_retry_class_e'(class_index))) begin
          turn_q[class_index] <= 1'b0;
        end
      end
    end
  end

  // A claim is made only in a cycle in which the request stage owns the link
  // CAM, so a free entry of the class is always taken by the newcomer
  assign link_free = !binv_valid_q && !defer_valid_q && !(maint_trk_req_valid && (|free_maint));

  // A newcomer held for the backlog can find its line busy when the backlog
  // clears. It is retried in that cycle, so it must not claim the entry.
  // The newcomer also claims without its turn while the class's reservation
  // queue is full, because no grant can take the entry then.
  always_comb begin
    hold_claim = '0;
    if (a1_valid && held_q && !backlog_full_q && !a1_line_busy && link_free) begin
      hold_claim[a1_class] = turn_q[a1_class] || reserve_full[a1_class];
    end
  end

  assign hold_general = a1_valid && held_q && !backlog_full_q && (a1_class == CLASS_GENERAL);

  // ---------------------------------------------------------------------------
  // Back-invalidation stage
  // ---------------------------------------------------------------------------

  assign trk_pipe_binv_avail = !binv_valid_q && (|free_binv);
  assign binv_load = pipe_trk_binv_valid && trk_pipe_binv_avail;
  assign binv_pending = binv_valid_q;
  assign binv_pending_line = binv_q.line_addr;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      binv_valid_q <= 1'b0;
    end else if (binv_load) begin
      binv_valid_q <= 1'b1;
    end else if ((link_source == LINK_BINV) && !binv_stall) begin
      binv_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (binv_load) begin
      binv_q <= pipe_trk_binv;
    end
  end

  // ---------------------------------------------------------------------------
  // Deferred resends
  // ---------------------------------------------------------------------------

  // A resend that arrived early waits parked until it reaches the head of its grant order
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      defer_ready[class_index] = link_head_valid[class_index] &&
                                 (entry_view[link_head_entry[class_index]].phase == PHASE_PARKED);
    end
  end

  assign defer_load       = !defer_valid_q && (|defer_ready);
  assign defer_load_class = defer_ready[CLASS_GENERAL] ? CLASS_GENERAL : CLASS_EVICT;
  assign defer_load_entry = link_head_entry[defer_load_class];
  assign defer_load_req   = entry_view[defer_load_entry].req;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      defer_valid_q <= 1'b0;
    end else if (defer_load) begin
      defer_valid_q <= 1'b1;
    end else if (link_source == LINK_DEFER) begin
      defer_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (defer_load) begin
      defer_entry_q <= defer_load_entry;
      defer_class_q <= defer_load_class;
      defer_req_q   <= defer_load_req;
    end
  end

  // ---------------------------------------------------------------------------
  // Link CAM
  // ---------------------------------------------------------------------------

  // One link per cycle: back-invalidation, deferred resend, maintenance, then
  // the request stage. A maintenance entry links at most twice per CLEAN, so
  // requests lose little to it.
  always_comb begin
    if (binv_valid_q) begin
      link_source = LINK_BINV;
    end else if (defer_valid_q) begin
      link_source = LINK_DEFER;
    end else if (maint_trk_req_valid && (|free_maint)) begin
      link_source = LINK_MAINT;
    end else if (a1_valid && a1_needs_link) begin
      link_source = LINK_REQUEST;
    end else begin
      link_source = LINK_NONE;
    end
  end

  always_comb begin
    link_req    = a1_req;
    link_target = a1_accept ? pick_request : reserved_match;
    link_claim  = 1'b0;
    case (link_source)
      LINK_BINV: begin
        link_req           = '0;
        link_req.opcode    = OP_BINV;
        link_req.line_addr = binv_q.line_addr;
        link_target        = pick_binv;
        link_claim         = binv_q.claim;
      end
      LINK_DEFER: begin
        link_req    = defer_req_q;
        link_target = decode(defer_entry_q);
      end
      LINK_MAINT: begin
        link_req    = maint_req;
        link_target = pick_maint;
      end
      default: begin
      end
    endcase
  end

  // The back-invalidation line is compared straight from its register, and
  // the link source picks among the matches after the compare. This keeps the
  // source select off the claim block and the pass pick, which missed the
  // clock behind it.
  always_comb begin
    if (defer_valid_q) begin
      other_line = defer_req_q.line_addr;
    end else if (maint_trk_req_valid && (|free_maint)) begin
      other_line = maint_trk_req_line;
    end else begin
      other_line = a1_req.line_addr;
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      binv_match[index] = is_linked[index] && (entry_view[index].req.line_addr == binv_q.line_addr);
      other_match[index] = is_linked[index] && (entry_view[index].req.line_addr == other_line);
    end
  end

  assign line_match = binv_valid_q ? binv_match : other_match;

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      tail_match[index] = line_match[index] && !entry_view[index].succ_valid;
      head_match[index] = line_match[index] && entry_view[index].head;
    end
  end

  assign tail_found     = |tail_match;
  assign tail_releasing = |(tail_match & is_releasing);
  assign head_found     = |head_match;
  assign head_active    = |(head_match & is_active);

  always_comb begin
    head_view = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (head_match[index]) begin
        head_view = head_view | entry_view[index];
      end
    end
  end

  // A claim lands behind an entry that is leaving, so it waits one cycle for the entry to go
  assign binv_stall = link_claim && head_found && (|(head_match & is_releasing));

  assign linking = (link_source != LINK_NONE) && !((link_source == LINK_BINV) && binv_stall);

  always_comb begin
    link_en         = '0;
    link_head       = 1'b1;
    link_succ_valid = 1'b0;
    link_succ       = '0;
    succ_en         = '0;
    succ_entry      = encode(link_target);
    unhead_en       = '0;

    if (linking) begin
      link_en = link_target;
      if (link_claim && head_found) begin
        if (head_active) begin
          // Behind the entry that has looked up, ahead of those that have not
          link_head       = 1'b0;
          link_succ_valid = head_view.succ_valid;
          link_succ       = head_view.succ;
          succ_en         = head_match;
        end else begin
          link_head       = 1'b1;
          link_succ_valid = 1'b1;
          link_succ       = encode(head_match);
          unhead_en       = head_match;
        end
      end else if (tail_found) begin
        link_head = tail_releasing;
        succ_en   = tail_releasing ? '0 : tail_match;
      end
    end
  end

  // Entries on a line being claimed are held back so the claim sees them still idle
  assign claim_block = ((binv_valid_q && binv_q.claim) ? binv_match : '0) | maint_block;

  assign new_valid   = linking && link_head && !maint_new_block;
  assign new_entry   = encode(link_target);
  assign new_req     = link_req;

  always_comb begin
    link_pop = '0;
    if (link_source == LINK_DEFER) begin
      link_pop[defer_class_q] = 1'b1;
    end else if ((link_source == LINK_REQUEST) && a1_resend_head) begin
      link_pop[a1_class] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Request stage completion
  // ---------------------------------------------------------------------------

  // A parked resend needs no CAM but shares the take bus with a back-invalidation
  always_comb begin
    a1_done = a1_valid && !a1_hold;
    if (a1_needs_link && (link_source != LINK_REQUEST)) begin
      a1_done = 1'b0;
    end
    if (a1_needs_notice && !notice_ready) begin
      a1_done = 1'b0;
    end
    if (a1_takes && !a1_needs_link &&
        ((link_source == LINK_BINV) || (link_source == LINK_MAINT))) begin
      a1_done = 1'b0;
    end
  end

  always_comb begin
    take_en        = '0;
    take_req       = a1_req;
    take_way_valid = 1'b0;
    take_way       = binv_q.sf_way;
    if ((link_source == LINK_BINV) && linking) begin
      take_en        = pick_binv;
      take_req       = link_req;
      take_way_valid = 1'b1;
    end else if (link_source == LINK_MAINT) begin
      take_en  = pick_maint;
      take_req = link_req;
    end else if (a1_done && a1_takes) begin
      take_en = a1_accept ? pick_request : reserved_match;
    end
  end

  assign retry_push_valid   = a1_done && a1_retry;
  assign retry_push_class   = a1_class;
  assign retry_push_id      = '{port: a1_msg.src_port, txn_id: a1_msg.req.txn_id};

  assign notice_valid       = a1_valid && a1_needs_notice;
  assign notice.opcode      = a1_retry ? RSPO_RETRY : RSPO_ERROR;
  assign notice.port        = a1_msg.src_port;
  assign notice.txn_id      = a1_msg.req.txn_id;
  assign notice.retry_class = a1_class;

  assign resend_error       = a1_done && a1_resend_error;
  assign resend_error_req   = a1_msg;

  // ---------------------------------------------------------------------------
  // Maintenance entries and issue hold
  // ---------------------------------------------------------------------------

  always_comb begin
    maint_req           = '0;
    maint_req.opcode    = maint_trk_req_inv ? OP_CLEAN_INV : OP_CLEAN;
    maint_req.line_addr = maint_trk_req_line;
  end

  assign trk_maint_req_ready = (link_source == LINK_MAINT);
  assign trk_maint_idle      = (free_maint == MaintPool);

  // The walker holds lookups of one group of four set indices, one per bank,
  // and may stop or bank-block every pick
  // for a cycle to make room for its own passes
  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      hold_match[index]   = maint_trk_hold_valid &&
                            (entry_view[index].req.line_addr[SLC_SET_WIDTH-1:BANK_WIDTH] ==
                             maint_trk_hold_group);
      window_match[index] = hold_match[index] && (entry_view[index].looked_up ||
                                                  (entry_view[index].phase == PHASE_PASS));
      maint_block[index] = maint_trk_stall ||
          maint_trk_bank_block[bank_of(entry_view[index].req.line_addr)] ||
          (hold_match[index] && (entry_view[index].phase == PHASE_LOOKUP));
    end
  end

  // Both candidate lines are checked and the link source picks after, as for the CAM
  assign binv_new_block = walk_blocks(
      binv_q.line_addr, maint_trk_bank_block, maint_trk_hold_valid, maint_trk_hold_group
  );
  assign other_new_block = walk_blocks(
      other_line, maint_trk_bank_block, maint_trk_hold_valid, maint_trk_hold_group
  );
  assign maint_new_block = maint_trk_stall || (binv_valid_q ? binv_new_block : other_new_block);

  // Entries of the held set that have looked up or have a pass in flight
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= 1'b0;
    end else begin
      window_q <= |window_match;
    end
  end

  assign trk_maint_window = window_q;

  // ---------------------------------------------------------------------------
  // Walk block of a new head
  // ---------------------------------------------------------------------------

  function automatic logic walk_blocks(
      input logic [LINE_ADDR_WIDTH-1:0] line, input logic [NUM_BANKS-1:0] bank_block,
      input logic hold_valid, input logic [SLC_SET_WIDTH-BANK_WIDTH-1:0] hold_group);
    return bank_block[bank_of(line)] ||
        (hold_valid && (line[SLC_SET_WIDTH-1:BANK_WIDTH] == hold_group));
  endfunction

endmodule
