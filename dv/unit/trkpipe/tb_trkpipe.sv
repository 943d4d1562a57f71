// -----------------------------------------------------------------------------
// tb_trkpipe.sv
// Tracker issue and pipeline under same-set and same-bank streams
// -----------------------------------------------------------------------------

// Model functions take whole records and read parts of them
/* verilator lint_off UNUSEDSIGNAL */
module tb_trkpipe;

  import lhn_pkg::*;
  import lhn_trk_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int History = 8;
  localparam int InitLimit = 4000;
  localparam int DrainLimit = 4000;
  localparam int MaxLines = 64;
  localparam logic [1:0] SliceId = 2'd3;

  // Stage timing of the pipeline, counted from the cycle a pass is presented:
  // its P1 read follows one cycle later and its P4 write four cycles later
  localparam int SetHold = 3;
  localparam int BankDistance = 3;

  // ---------------------------------------------------------------------------
  // Clock, reset and units under test
  // ---------------------------------------------------------------------------

  logic                                   clk;
  logic                                   rst_n;

  lhn_trk_view_t    [    NUM_ENTRIES-1:0] entry_view;
  logic             [    NUM_ENTRIES-1:0] link_en;
  logic             [    NUM_ENTRIES-1:0] claim_block;
  logic                                   new_valid;
  logic             [    ENTRY_WIDTH-1:0] new_entry;
  lhn_trk_req_t                           new_req;
  logic             [    NUM_ENTRIES-1:0] pass_en;

  logic                                   pipe_init_done;
  lhn_slice_cfg_t                         cfg_pipe_cfg;
  logic                                   pipe_cfg_inj_done;
  logic                                   trk_pipe_pass_valid;
  lhn_pass_t                              trk_pipe_pass;
  lhn_pipe_busy_t                         pipe_trk_busy;
  logic                                   pipe_trk_result_valid;
  lhn_pass_result_t                       pipe_trk_result;
  logic                                   pipe_trk_lock_valid;
  logic             [   SF_SET_WIDTH-1:0] pipe_trk_lock_set;
  lhn_lock_mask_t                         trk_pipe_lock;
  logic                                   pipe_trk_cam_valid;
  logic             [LINE_ADDR_WIDTH-1:0] pipe_trk_cam_line;
  logic                                   trk_pipe_cam_hit;
  logic                                   trk_pipe_binv_avail;
  logic                                   pipe_trk_binv_valid;
  lhn_binv_req_t                          pipe_trk_binv;
  logic                                   binv_pending;
  logic             [LINE_ADDR_WIDTH-1:0] binv_pending_line;
  logic                                   pipe_snp_req_valid;
  lhn_snp_req_t                           pipe_snp_req;
  logic                                   pipe_mem_rd_valid;
  lhn_mem_rd_req_t                        pipe_mem_rd;
  logic                                   mem_pipe_wbb_avail;
  logic             [ WBB_SLOT_WIDTH-1:0] mem_pipe_wbb_slot;
  logic                                   pipe_mem_wbb_alloc_valid;
  logic             [LINE_ADDR_WIDTH-1:0] pipe_mem_wbb_alloc_line;
  logic                                   pipe_da_req_valid;
  lhn_da_req_t                            pipe_da_req;
  logic             [      NUM_BANKS-1:0] da_pipe_space;
  lhn_ras_event_t                         pipe_cfg_sf_corr_event;
  lhn_ras_event_t                         pipe_cfg_sf_uncorr_event;
  lhn_ras_event_t                         pipe_cfg_tag_corr_event;
  lhn_ras_event_t                         pipe_cfg_tag_uncorr_event;
  logic                                   walk_armed;
  logic                                   walk_valid;
  logic             [LINE_ADDR_WIDTH-1:0] walk_line;
  lhn_pass_t                              walk_pass;
  logic                                   pipe_pass_valid;
  lhn_pass_t                              pipe_pass;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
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
      .walk_pass_armed    (walk_armed),
      .walk_pass_valid    (walk_valid),
      .walk_pass_set      (walk_line[SLC_SET_WIDTH-1:0]),
      .pass_en            (pass_en),
      .trk_pipe_pass_valid(trk_pipe_pass_valid),
      .trk_pipe_pass      (trk_pipe_pass)
  );

  lhn_trk_query u_query (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_view         (entry_view),
      .binv_pending       (binv_pending),
      .binv_pending_line  (binv_pending_line),
      .pipe_trk_cam_valid (pipe_trk_cam_valid),
      .pipe_trk_cam_line  (pipe_trk_cam_line),
      .trk_pipe_cam_hit   (trk_pipe_cam_hit),
      .pipe_trk_lock_valid(pipe_trk_lock_valid),
      .pipe_trk_lock_set  (pipe_trk_lock_set),
      .trk_pipe_lock      (trk_pipe_lock)
  );

  // Walk passes of a maintenance engine stand-in share the pipeline's input
  // slot, and the sets they read are not checked here
  logic          unused_walk_valid;
  lhn_walk_set_t unused_walk;

  always_comb begin
    walk_pass           = '0;
    walk_pass.kind      = PASS_WALK;
    walk_pass.opcode    = OP_CLEAN;
    walk_pass.line_addr = walk_line;
  end

  assign pipe_pass_valid = trk_pipe_pass_valid || walk_valid;
  assign pipe_pass       = walk_valid ? walk_pass : trk_pipe_pass;

  lhn_pipe u_pipe (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .strap_slice_id          (SliceId),
      .pipe_init_done          (pipe_init_done),
      .cfg_pipe_cfg            (cfg_pipe_cfg),
      .pipe_cfg_inj_done       (pipe_cfg_inj_done),
      .trk_pipe_pass_valid     (pipe_pass_valid),
      .trk_pipe_pass           (pipe_pass),
      .pipe_trk_busy           (pipe_trk_busy),
      .pipe_trk_result_valid   (pipe_trk_result_valid),
      .pipe_trk_result         (pipe_trk_result),
      .pipe_maint_walk_valid   (unused_walk_valid),
      .pipe_maint_walk         (unused_walk),
      .pipe_trk_lock_valid     (pipe_trk_lock_valid),
      .pipe_trk_lock_set       (pipe_trk_lock_set),
      .trk_pipe_lock           (trk_pipe_lock),
      .pipe_trk_cam_valid      (pipe_trk_cam_valid),
      .pipe_trk_cam_line       (pipe_trk_cam_line),
      .trk_pipe_cam_hit        (trk_pipe_cam_hit),
      .trk_pipe_binv_avail     (trk_pipe_binv_avail),
      .pipe_trk_binv_valid     (pipe_trk_binv_valid),
      .pipe_trk_binv           (pipe_trk_binv),
      .pipe_snp_req_valid      (pipe_snp_req_valid),
      .pipe_snp_req            (pipe_snp_req),
      .pipe_mem_rd_valid       (pipe_mem_rd_valid),
      .pipe_mem_rd             (pipe_mem_rd),
      .mem_pipe_wbb_avail      (mem_pipe_wbb_avail),
      .mem_pipe_wbb_slot       (mem_pipe_wbb_slot),
      .pipe_mem_wbb_alloc_valid(pipe_mem_wbb_alloc_valid),
      .pipe_mem_wbb_alloc_line (pipe_mem_wbb_alloc_line),
      .pipe_da_req_valid       (pipe_da_req_valid),
      .pipe_da_req             (pipe_da_req),
      .da_pipe_space           (da_pipe_space),
      .pipe_cfg_sf_corr_event  (pipe_cfg_sf_corr_event),
      .pipe_cfg_sf_uncorr_event(pipe_cfg_sf_uncorr_event),
      .pipe_cfg_tag_corr_event (pipe_cfg_tag_corr_event),
      .pipe_cfg_tag_uncorr_event(pipe_cfg_tag_uncorr_event)
  );

  // ---------------------------------------------------------------------------
  // Knobs and counters
  // ---------------------------------------------------------------------------

  int new_percent;
  int space_percent;
  int wbb_percent;
  int claim_percent;
  int walk_percent;
  int work_max;
  int wake_max;
  bit traffic_on;

  int errors;
  int cycle;
  int passes;
  int lookups;
  int completions;
  int replays;
  int binvs;
  int claims;
  int bypasses;
  int set_waits;
  int bank_waits;
  int walks;
  int walk_waits;
  int allocated;
  int released;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'($urandom_range(0, high - low));
  endfunction

  function automatic bit chance(int percent);
    return int'($urandom_range(0, 99)) < percent;
  endfunction

  function automatic logic [NUM_BANKS-1:0] bank_chance(int percent);
    logic [NUM_BANKS-1:0] bits;
    for (int bank = 0; bank < NUM_BANKS; bank++) bits[bank] = chance(percent);
    return bits;
  endfunction

  // ---------------------------------------------------------------------------
  // Line pool
  // ---------------------------------------------------------------------------

  logic [LINE_ADDR_WIDTH-1:0] lines     [MaxLines];
  int                         num_lines;

  function automatic void add_line(int sf_set, int tag);
    lines[num_lines] = LINE_ADDR_WIDTH'((longint'(tag) << SF_SET_WIDTH) | longint'(sf_set));
    num_lines++;
  endfunction

  function automatic logic [SLC_SET_WIDTH-1:0] set_of(logic [LINE_ADDR_WIDTH-1:0] line);
    return line[SLC_SET_WIDTH-1:0];
  endfunction

  function automatic logic [BANK_WIDTH-1:0] bank_in(logic [LINE_ADDR_WIDTH-1:0] line);
    return line[BANK_WIDTH-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Entry model
  // ---------------------------------------------------------------------------

  // Behavioural entries: one request per line, a pass at a time, ways recorded
  // from results. A claiming back-invalidation joins the line's chain.
  lhn_trk_phase_e                       phase          [NUM_ENTRIES];
  bit                                   head           [NUM_ENTRIES];
  bit                                   succ_valid     [NUM_ENTRIES];
  int                                   succ           [NUM_ENTRIES];
  bit                                   looked_up      [NUM_ENTRIES];
  bit                                   complete_pass  [NUM_ENTRIES];
  bit                                   need_complete  [NUM_ENTRIES];
  int                                   timer          [NUM_ENTRIES];
  lhn_trk_req_t                         req            [NUM_ENTRIES];
  bit                                   sf_way_valid   [NUM_ENTRIES];
  logic           [   SF_WAY_WIDTH-1:0] sf_way         [NUM_ENTRIES];
  bit                                   slc_way_valid  [NUM_ENTRIES];
  logic           [  SLC_WAY_WIDTH-1:0] slc_way        [NUM_ENTRIES];
  bit                                   buf_dirty      [NUM_ENTRIES];
  int                                   pass_cycle     [NUM_ENTRIES];
  lhn_wake_e                            wake           [NUM_ENTRIES];
  int                                   last_free;
  int                                   last_binv_free;
  int                                   linking;
  int                                   claimed;

  // Passes presented to the pipeline, by cycle
  bit                                   shown_valid    [    History];
  bit                                   shown_walk     [    History];
  logic           [LINE_ADDR_WIDTH-1:0] shown_line     [    History];

  function automatic int slot_of(int at);
    return (at % History + History) % History;
  endfunction

  function automatic bit shown(int at);
    return (at >= 0) && shown_valid[slot_of(at)];
  endfunction

  function automatic bit live(int index);
    return (phase[index] != PHASE_FREE) && (phase[index] != PHASE_RESERVED);
  endfunction

  function automatic bit line_live(logic [LINE_ADDR_WIDTH-1:0] line);
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (live(index) && (req[index].line_addr == line)) return 1;
    end
    return (linking >= 0) && (req[linking].line_addr == line);
  endfunction

  // Whether the pipeline's victim CAM query of the next cycle reads this line
  function automatic bit victim_query_next(logic [LINE_ADDR_WIDTH-1:0] line);
    logic [SF_WAYS-1:0] ways;
    logic [SF_WAYS-1:0] pick;
    logic [SF_TAG_WIDTH-1:0] tag;
    if (!u_pipe.valid_p2 || !lhn_pipe_pkg::sf_victim_needed(
            u_pipe.pass_p2.kind,
            u_pipe.pass_p2.opcode,
            u_pipe.pass_p2.sf_way_valid,
            u_pipe.sf_view_p2.hit,
            u_pipe.sf_view_p2.valid,
            u_pipe.sf_view_p2.uncorrectable,
            u_pipe.lock_p2.sf_lock
        )) begin
      return 0;
    end
    ways = lhn_pipe_pkg::sf_victim_ways(u_pipe.sf_view_p2.valid, u_pipe.sf_view_p2.uncorrectable,
                                        u_pipe.lock_p2.sf_lock);
    pick = lhn_pipe_pkg::sf_victim_pick(ways, u_pipe.lfsr_q[SF_WAY_WIDTH-1:0]);
    tag = '0;
    for (int way = 0; way < SF_WAYS; way++) begin
      if (pick[way]) tag |= u_pipe.sf_entry_p2[way].tag;
    end
    return {tag, sf_set_of(u_pipe.pass_p2.line_addr)} == line;
  endfunction

  function automatic lhn_opcode_e pick_opcode(output int port);
    int pick;
    pick = rand_range(0, 99);
    port = rand_range(0, NUM_REQ_PORTS - 1);
    if (pick < 28) return OP_RD_SHARED;
    if (pick < 42) return OP_RD_UNIQUE;
    if (pick < 48) return OP_UPGRADE;
    if (pick < 58) return OP_WB_DIRTY;
    if (pick < 66) return OP_WB_CLEAN;
    if (pick < 74) return OP_EVICT;
    if (pick < 78) return OP_CLEAN;
    if (pick < 82) return OP_CLEAN_INV;
    if (rand_range(0, 1) == 1) port = NUM_REQ_PORTS;
    if (pick < 90) return OP_READ_ONCE;
    if (pick < 95) return OP_WR_UNIQUE_FULL;
    return OP_WR_UNIQUE_PTL;
  endfunction

  function automatic int free_entry(int first, int count);
    int start;
    start = rand_range(0, count - 1);
    for (int step = 0; step < count; step++) begin
      int index;
      index = first + (start + step) % count;
      if ((phase[index] == PHASE_FREE) && (index != linking)) return index;
    end
    return -1;
  endfunction

  function automatic lhn_trk_view_t view_of(int index);
    lhn_trk_view_t view;
    view               = '0;
    view.phase         = phase[index];
    view.complete_pass = complete_pass[index];
    view.head          = live(index) && head[index];
    view.succ_valid    = succ_valid[index];
    view.succ          = ENTRY_WIDTH'(succ[index]);
    view.looked_up     = looked_up[index];
    view.req           = req[index];
    view.sf_way_valid  = sf_way_valid[index];
    view.sf_way        = sf_way[index];
    view.slc_way_valid = slc_way_valid[index];
    view.slc_way       = slc_way[index];
    view.buf_dirty     = buf_dirty[index];
    return view;
  endfunction

  // ---------------------------------------------------------------------------
  // Independent issue rules
  // ---------------------------------------------------------------------------

  // A pass presented at cycle t must not meet a set written after its read, nor
  // a bank whose P4 write falls in its P1 read
  function automatic bit unsafe_at(logic [LINE_ADDR_WIDTH-1:0] line, int at);
    for (int back = 1; back <= SetHold; back++) begin
      if (shown(at - back) && (set_of(shown_line[slot_of(at-back)]) == set_of(line))) return 1;
    end
    return shown(
        at - BankDistance
    ) && (bank_in(
        shown_line[slot_of(at-BankDistance)]
    ) == bank_in(
        line
    ));
  endfunction

  // The tracker holds a pick exactly when the pass would meet one in flight,
  // or when it is on the set of the next pass of an armed walk
  function automatic bit walk_holds(logic [LINE_ADDR_WIDTH-1:0] line);
    return walk_armed && (set_of(walk_line) == set_of(line));
  endfunction

  function automatic bit may_hold(logic [LINE_ADDR_WIDTH-1:0] line, int now);
    return unsafe_at(line, now + 1) || walk_holds(line);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle model
  // ---------------------------------------------------------------------------

  function automatic void check_issue();
    bit                         could_go;
    int                         candidate;
    logic [LINE_ADDR_WIDTH-1:0] line;

    if (trk_pipe_pass_valid) begin
      if (unsafe_at(trk_pipe_pass.line_addr, cycle)) begin
        fail($sformatf(
             "pass of entry %0d on line %h meets a pass in flight",
             trk_pipe_pass.entry,
             trk_pipe_pass.line_addr
             ));
      end
      if (!shown(
              cycle
          ) || (shown_line[slot_of(
              cycle
          )] != trk_pipe_pass.line_addr) || (pass_cycle[trk_pipe_pass.entry] != cycle - 1)) begin
        fail($sformatf("pass of entry %0d was not picked in the cycle before", trk_pipe_pass.entry
             ));
      end
    end else if (shown(cycle) && !shown_walk[slot_of(cycle)]) begin
      fail("picked pass did not reach the pipeline");
    end
    if (walk_valid && (trk_pipe_pass_valid || !shown_walk[slot_of(cycle)])) begin
      fail("walk pass issued in a cycle that was not free");
    end

    // A ready head that no rule holds must go
    could_go  = 0;
    candidate = -1;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (entry_view[index].head && !claim_block[index] &&
          ((entry_view[index].phase == PHASE_LOOKUP) ||
           (entry_view[index].phase == PHASE_COMPLETE))) begin
        line = entry_view[index].req.line_addr;
        if (!may_hold(line, cycle)) begin
          could_go  = 1;
          candidate = index;
        end else if (!unsafe_at(line, cycle + 1)) begin
          walk_waits++;
        end else if (unsafe_at(line, cycle + 1)) begin
          if (shown(
                  cycle + 1 - BankDistance
              ) && (bank_in(
                  shown_line[slot_of(cycle+1-BankDistance)]
              ) == bank_in(
                  line
              ))) begin
            bank_waits++;
          end else begin
            set_waits++;
          end
        end
      end
    end
    if (new_valid && !may_hold(new_req.line_addr, cycle)) begin
      could_go  = 1;
      candidate = int'(new_entry);
    end
    if (could_go && (pass_en == '0)) begin
      fail($sformatf("no pass picked although entry %0d was free to go", candidate));
    end
    if (!$onehot0(pass_en)) fail("more than one pass picked");
  endfunction

  function automatic void record_pass();
    int index;
    shown_valid[slot_of(cycle+1)] = 1'b0;
    shown_walk[slot_of(cycle+1)]  = 1'b0;
    for (index = 0; index < NUM_ENTRIES; index++) begin
      if (pass_en[index]) begin
        if (!((entry_view[index].head && ((phase[index] == PHASE_LOOKUP) ||
                                          (phase[index] == PHASE_COMPLETE))) ||
              (new_valid && (new_entry == ENTRY_WIDTH'(index))))) begin
          fail($sformatf("entry %0d picked in phase %s", index, phase[index].name()));
        end
        if (new_valid && (new_entry == ENTRY_WIDTH'(index))) bypasses++;
        shown_valid[slot_of(cycle+1)] = 1'b1;
        shown_line[slot_of(cycle+1)]  = req[index].line_addr;
        pass_cycle[index]             = cycle;
        passes++;
        if (complete_pass[index]) completions++;
        else lookups++;
        phase[index] = PHASE_PASS;
      end
    end
  endfunction

  function automatic void take_result();
    int index;
    if (!pipe_trk_result_valid) return;
    if (pipe_trk_result.kind == PASS_WALK) return;
    index = int'(pipe_trk_result.entry);
    if (phase[index] != PHASE_PASS) begin
      fail($sformatf("result for entry %0d in phase %s", index, phase[index].name()));
      return;
    end
    if (pass_cycle[index] != cycle - 5) begin
      fail($sformatf(
           "result for entry %0d %0d cycles after its pick", index, cycle - pass_cycle[index]));
    end
    if (pipe_trk_result.sf_way_valid) begin
      sf_way_valid[index] = 1'b1;
      sf_way[index]       = pipe_trk_result.sf_way;
    end
    if (pipe_trk_result.slc_way_valid) begin
      slc_way_valid[index] = 1'b1;
      slc_way[index]       = pipe_trk_result.slc_way;
    end
    if (pipe_trk_result.replay) begin
      replays++;
      wake[index]  = pipe_trk_result.wake;
      phase[index] = PHASE_REPLAY;
      timer[index] = rand_range(1, wake_max);
      if (event_seen(index, pass_cycle[index])) begin
        phase[index] = complete_pass[index] ? PHASE_COMPLETE : PHASE_LOOKUP;
      end
    end else begin
      if (!complete_pass[index]) begin
        need_complete[index] = pipe_trk_result.need_complete;
        looked_up[index]     = 1'b1;
      end else begin
        need_complete[index] = 1'b0;
      end
      phase[index] = PHASE_WORK;
      timer[index] = rand_range(1, work_max);
    end
  endfunction

  // Way and entry waits end on a release, the memory and data array waits on a
  // random event
  function automatic bit event_seen(int index, int since);
    case (wake[index])
      WAKE_SF_WAY, WAKE_SLC_WAY: return last_free >= since;
      WAKE_BINV_FREE:            return last_binv_free >= since;
      default:                   return 0;
    endcase
  endfunction

  function automatic bit timed_wake(int index);
    return (wake[index] == WAKE_WBB_FREE) || (wake[index] == WAKE_DA_SPACE);
  endfunction

  function automatic void advance_entries();
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (phase[index] == PHASE_RELEASE) begin
        phase[index] = PHASE_FREE;
        if (succ_valid[index]) head[succ[index]] = 1'b1;
        last_free = cycle;
        if ((index >= BINV_FIRST) && (index < BINV_FIRST + BINV_ENTRIES)) last_binv_free = cycle;
        released++;
      end
    end
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (phase[index] == PHASE_REPLAY) begin
        if (timed_wake(index)) begin
          if (timer[index] > 0) timer[index]--;
        end
        if (event_seen(index, cycle) || (timed_wake(index) && (timer[index] == 0))) begin
          phase[index] = complete_pass[index] ? PHASE_COMPLETE : PHASE_LOOKUP;
        end
      end else if (phase[index] == PHASE_WORK) begin
        if (timer[index] > 0) timer[index]--;
        if (timer[index] == 0) begin
          if (need_complete[index]) begin
            need_complete[index] = 1'b0;
            complete_pass[index] = 1'b1;
            buf_dirty[index]     = chance(30);
            phase[index]         = PHASE_COMPLETE;
          end else begin
            phase[index] = PHASE_RELEASE;
          end
        end
      end
    end
  endfunction

  function automatic void start_entry(int index, lhn_trk_req_t request, bit is_binv,
                                      logic [SF_WAY_WIDTH-1:0] way);
    req[index]           = request;
    head[index]          = 1'b1;
    succ_valid[index]    = 1'b0;
    succ[index]          = 0;
    looked_up[index]     = 1'b0;
    complete_pass[index] = 1'b0;
    need_complete[index] = 1'b0;
    sf_way_valid[index]  = is_binv;
    sf_way[index]        = way;
    slc_way_valid[index] = 1'b0;
    slc_way[index]       = '0;
    buf_dirty[index]     = 1'b0;
    linking              = index;
    allocated++;
    if (is_binv) binvs++;
  endfunction

  // Linking takes one cycle: the head is visible to the bypass while its entry still shows free
  function automatic void link_new();
    lhn_trk_req_t request;
    int           index;
    int           port;
    int           pick;
    if (linking >= 0) begin
      if (!(pass_en[linking])) phase[linking] = PHASE_LOOKUP;
      linking = -1;
    end
    claimed = -1;

    if (pipe_trk_binv_valid) begin
      index = free_entry(BINV_FIRST, BINV_ENTRIES);
      if (index < 0) begin
        fail("back-invalidation with no entry free");
        return;
      end
      if (!pipe_trk_binv.claim && line_live(pipe_trk_binv.line_addr)) begin
        fail($sformatf("back-invalidation of live line %h without a claim", pipe_trk_binv.line_addr
             ));
      end
      request           = '0;
      request.opcode    = OP_BINV;
      request.line_addr = pipe_trk_binv.line_addr;
      request.src_port  = PORT_ID_WIDTH'(NUM_REQ_PORTS);
      start_entry(index, request, 1'b1, pipe_trk_binv.sf_way);
      claim_line(index);
      return;
    end

    if (!traffic_on || !chance(new_percent)) return;
    index = free_entry(GENERAL_FIRST, GENERAL_ENTRIES + EVICT_ENTRIES);
    if (index < 0) return;
    pick = rand_range(0, num_lines - 1);
    if (line_live(lines[pick])) return;

    // A line that a victim query reads now or next cycle would not see this entry yet
    if (pipe_trk_cam_valid && (pipe_trk_cam_line == lines[pick])) return;
    if (victim_query_next(lines[pick])) return;
    request           = '0;
    request.opcode    = pick_opcode(port);
    request.line_addr = lines[pick];
    request.src_port  = PORT_ID_WIDTH'(port);
    request.txn_id    = TXN_ID_WIDTH'($urandom);
    start_entry(index, request, 1'b0, '0);
  endfunction

  // A claim goes behind a head that has looked up, and ahead of one that has not
  function automatic void claim_line(int index);
    for (int other = 0; other < NUM_ENTRIES; other++) begin
      if ((other != index) && live(
              other
          ) && head[other] && (phase[other] != PHASE_RELEASE) &&
              (req[other].line_addr == req[index].line_addr)) begin
        claimed = other;
        if (looked_up[other] || (phase[other] == PHASE_PASS)) begin
          head[index]       = 1'b0;
          succ_valid[index] = succ_valid[other];
          succ[index]       = succ[other];
          succ_valid[other] = 1'b1;
          succ[other]       = index;
        end else begin
          head[other]       = 1'b0;
          succ_valid[index] = 1'b1;
          succ[index]       = other;
        end
        claims++;
      end
    end
  endfunction

  // The walk stand-in arms on a random set and issues in a free slot that
  // meets no pass in flight, by the same rules as a tracker pass
  function automatic void walk_step();
    logic [LINE_ADDR_WIDTH-1:0] line;
    bit                         armed;
    bit                         issue;
    armed = walk_armed;
    line  = walk_line;
    if (!walk_armed || walk_valid) begin
      armed = traffic_on && chance(walk_percent);
      if (armed && (num_lines > 0)) begin
        line = LINE_ADDR_WIDTH'(lines[rand_range(0, num_lines-1)][SF_SET_WIDTH-1:0]);
      end
    end
    issue = armed && !shown(cycle + 1) && !unsafe_at(line, cycle + 1);
    if (issue) begin
      shown_valid[slot_of(cycle+1)] = 1'b1;
      shown_walk[slot_of(cycle+1)]  = 1'b1;
      shown_line[slot_of(cycle+1)]  = line;
      walks++;
    end
    walk_valid <= issue;
    walk_armed <= armed;
    walk_line  <= line;
  endfunction

  function automatic void drive_inputs();
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      entry_view[index]  <= view_of(index);
      claim_block[index] <= live(index) && ((index == claimed) || chance(claim_percent));
    end
    binv_pending        <= pipe_trk_binv_valid;
    binv_pending_line   <= pipe_trk_binv.line_addr;
    link_en             <= (linking >= 0) ? decode(ENTRY_WIDTH'(linking)) : '0;
    new_valid           <= (linking >= 0);
    new_entry           <= (linking >= 0) ? ENTRY_WIDTH'(linking) : '0;
    new_req             <= (linking >= 0) ? req[linking] : '0;
    da_pipe_space       <= bank_chance(space_percent);
    mem_pipe_wbb_avail  <= chance(wbb_percent);
    mem_pipe_wbb_slot   <= WBB_SLOT_WIDTH'($urandom);
    trk_pipe_binv_avail <= (free_entry(BINV_FIRST, BINV_ENTRIES) >= 0);
  endfunction

  // The model reads the values of the ending cycle and drives the next one's, as flops would
  always @(posedge clk) begin
    if (rst_n && pipe_init_done) begin
      check_issue();
      record_pass();
      take_result();
      advance_entries();
      link_new();
      walk_step();
      drive_inputs();
    end
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  // One SLC set split over its two SF sets, more tags than ways
  task automatic lines_same_set();
    for (int tag = 1; tag <= 20; tag++) begin
      add_line(37, tag);
      add_line(37 + 1024, tag + 40);
    end
  endtask

  // Eight SLC sets of one bank
  task automatic lines_same_bank();
    for (int set = 0; set < 8; set++) begin
      for (int tag = 1; tag <= 5; tag++) add_line(2 + 4 * set + 1024 * (tag % 2), tag);
    end
  endtask

  // Two sets on each bank, adjacent sets back to back
  task automatic lines_mixed();
    for (int set = 0; set < 8; set++) begin
      for (int tag = 1; tag <= 6; tag++) add_line(100 + set + 1024 * (tag % 2), tag + 8 * set);
    end
  endtask

  function automatic bit model_idle();
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (phase[index] != PHASE_FREE) return 0;
    end
    return linking < 0;
  endfunction

  task automatic run(int cycles);
    int waited;
    traffic_on = 1;
    repeat (cycles) @(posedge clk);
    traffic_on = 0;
    waited = 0;
    space_percent = 100;
    wbb_percent = 100;
    claim_percent = 0;
    while (!model_idle()) begin
      @(posedge clk);
      waited++;
      if (waited > DrainLimit) begin
        for (int index = 0; index < NUM_ENTRIES; index++) begin
          if (phase[index] != PHASE_FREE) begin
            $display("entry %0d %s line %h %s head %0b wake %s", index, phase[index].name(),
                     req[index].line_addr, req[index].opcode.name(), head[index],
                     wake[index].name());
          end
        end
        fail("entries did not drain");
        break;
      end
    end
  endtask

  function automatic void require(bit condition, string what);
    if (!condition) fail({"stream did not exercise ", what});
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    int    seed;
    int    cycles;
    int    waited;
    errors         = 0;
    cycle          = 0;
    num_lines      = 0;
    linking        = -1;
    claimed        = -1;
    last_free      = -100;
    last_binv_free = -100;
    traffic_on     = 0;
    new_percent    = 60;
    space_percent  = 85;
    wbb_percent    = 80;
    claim_percent  = 3;
    walk_percent   = 0;
    walk_armed     = 1'b0;
    walk_valid     = 1'b0;
    walk_line      = '0;
    work_max       = 12;
    wake_max       = 16;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      phase[index]      = PHASE_FREE;
      pass_cycle[index] = -100;
      head[index]       = 1'b0;
      succ_valid[index] = 1'b0;
      looked_up[index]  = 1'b0;
      req[index]        = '0;
    end
    for (int slot = 0; slot < History; slot++) begin
      shown_valid[slot] = 1'b0;
      shown_walk[slot]  = 1'b0;
    end
    if (!$value$plusargs("test=%s", test)) test = "same_set";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));

    rst_n        = 1'b0;
    cfg_pipe_cfg = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) entry_view[index] = '0;
    link_en             = '0;
    claim_block         = '0;
    new_valid           = 1'b0;
    new_entry           = '0;
    new_req             = '0;
    trk_pipe_binv_avail = 1'b0;
    binv_pending        = 1'b0;
    binv_pending_line   = '0;
    mem_pipe_wbb_avail  = 1'b1;
    mem_pipe_wbb_slot   = '0;
    da_pipe_space       = '1;
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    waited = 0;
    while (!pipe_init_done) begin
      @(negedge clk);
      waited++;
      if (waited > InitLimit) $fatal(1, "pipeline initialization never finished");
    end

    case (test)
      "same_set": begin
        lines_same_set();
        run(cycles);
        require(binvs > 0, "back-invalidations");
        require(set_waits > 0, "set holds");
      end
      "same_bank": begin
        lines_same_bank();
        run(cycles);
        require(bank_waits > 0, "bank holds");
      end
      "mixed": begin
        lines_mixed();
        run(cycles);
        require(bank_waits > 0, "bank holds");
        require(set_waits > 0, "set holds");
      end
      "walk": begin
        lines_mixed();
        walk_percent = 30;
        run(cycles);
        require(walks > 0, "walk passes");
        require(walk_waits > 0, "holds for an armed walk");
        require(set_waits > 0, "set holds");
      end
      default: fail({"unknown test ", test});
    endcase
    require(completions > 0, "completion passes");
    require(replays > 0, "replays");
    require(bypasses > 0, "bypass picks");

    repeat (8) @(posedge clk);
    $display("%0d passes (%0d lookups, %0d completions, %0d bypasses), %0d replays,", passes,
             lookups, completions, bypasses, replays);
    $display("%0d back-invalidations (%0d claims), %0d entries used, %0d set waits, %0d bank waits",
             binvs, claims, allocated, set_waits, bank_waits);
    $display("%0d walk passes, %0d waits for an armed walk", walks, walk_waits);
    $display("%0d cycles, %0.2f passes per cycle", cycle, real'(passes) / real'(cycle));
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  initial begin
    #20_000_000;
    $fatal(1, "watchdog: simulation time limit");
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
