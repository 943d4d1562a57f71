// -----------------------------------------------------------------------------
// tb_pipe.sv
// Slice pipeline testbench with a behavioural tracker
// -----------------------------------------------------------------------------

// Model functions take whole integers and records and read parts of them
/* verilator lint_off UNUSEDSIGNAL */
module tb_pipe;

  import lhn_pkg::*;
  import tb_pipe_ref_pkg::*;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------

  localparam int MaxLines = 64;
  localparam int Ports = 17;
  localparam int Cores = 6;
  localparam int IdleLimit = 4000;
  localparam int FirstBinvEntry = 58;
  localparam int FirstMaintEntry = 62;

  // ---------------------------------------------------------------------------
  // Clock, reset and design under test
  // ---------------------------------------------------------------------------

  logic                                   clk;
  logic                                   rst_n;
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
  logic [NUM_BANKS-1:0]                   da_pipe_space;
  lhn_ras_event_t                         pipe_cfg_sf_corr_event;
  lhn_ras_event_t                         pipe_cfg_sf_uncorr_event;
  lhn_ras_event_t                         pipe_cfg_tag_corr_event;
  lhn_ras_event_t                         pipe_cfg_tag_uncorr_event;
  logic             [ SLICE_ID_WIDTH-1:0] strap_slice_id;
  logic                                   pipe_maint_walk_valid;
  lhn_walk_set_t                          unused_walk_set;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  lhn_pipe u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .strap_slice_id          (strap_slice_id),
      .pipe_init_done          (pipe_init_done),
      .cfg_pipe_cfg            (cfg_pipe_cfg),
      .pipe_cfg_inj_done       (pipe_cfg_inj_done),
      .trk_pipe_pass_valid     (trk_pipe_pass_valid),
      .trk_pipe_pass           (trk_pipe_pass),
      .pipe_trk_busy           (pipe_trk_busy),
      .pipe_trk_result_valid   (pipe_trk_result_valid),
      .pipe_trk_result         (pipe_trk_result),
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
      .pipe_maint_walk_valid   (pipe_maint_walk_valid),
      .pipe_maint_walk         (unused_walk_set),
      .pipe_cfg_sf_corr_event  (pipe_cfg_sf_corr_event),
      .pipe_cfg_sf_uncorr_event(pipe_cfg_sf_uncorr_event),
      .pipe_cfg_tag_corr_event (pipe_cfg_tag_corr_event),
      .pipe_cfg_tag_uncorr_event(pipe_cfg_tag_uncorr_event)
  );

  // ---------------------------------------------------------------------------
  // Checks and counters
  // ---------------------------------------------------------------------------

  int             errors;
  int             cycle;
  int             last_progress;
  int             finished;
  int             row_count               [ ROW_COUNT];
  int             fail_count              [FAIL_COUNT];
  int             replays;
  int             binv_requests;
  int             claims;
  int             victims;
  int             dirty_victims;
  int             bypasses;

  bit             pipe_cfg_inj_done_seen;
  int             pipe_cfg_inj_done_count;
  lhn_ras_event_t sf_events               [         $];
  lhn_ras_event_t tag_events              [         $];

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
  endfunction

  // ---------------------------------------------------------------------------
  // Knobs
  // ---------------------------------------------------------------------------

  int                                new_percent;
  int                                da_space_percent;
  int                                space_draw;
  int                                wbb_avail_percent;
  int                                binv_avail_percent;
  int                                mem_err_percent;
  int                                no_data_percent;
  int                                io_percent;
  int                                internal_percent;
  int                                work_max;
  int                                self_lock_percent;
  bit                                expect_no_ecc;
  bit                                trace;

  // ---------------------------------------------------------------------------
  // Line model
  // ---------------------------------------------------------------------------

  int                                num_lines;
  logic        [LINE_ADDR_WIDTH-1:0] line_addr          [MaxLines];
  sf_t                               ref_sf             [MaxLines];
  bit                                ref_slc_valid      [MaxLines];
  bit                                ref_slc_dirty      [MaxLines];
  int                                sf_way_of          [MaxLines];
  int                                slc_way_of         [MaxLines];
  int                                line_txn           [MaxLines];
  int                                binv_waiting       [MaxLines];
  lhn_cstate_e                       cache              [   Ports] [MaxLines];
  logic        [               14:0] plru_ref           [int];

  function automatic int sf_set_index(int line);
    return int'(line_addr[line][SF_SET_WIDTH-1:0]);
  endfunction

  function automatic int slc_set_index(int line);
    return int'(line_addr[line][SLC_SET_WIDTH-1:0]);
  endfunction

  function automatic int line_index(logic [LINE_ADDR_WIDTH-1:0] addr);
    for (int line = 0; line < num_lines; line++) begin
      if (line_addr[line] == addr) return line;
    end
    return -1;
  endfunction

  function automatic int sf_line_at(int set, int way);
    for (int line = 0; line < num_lines; line++) begin
      if ((sf_set_index(line) == set) && (sf_way_of[line] == way)) return line;
    end
    return -1;
  endfunction

  function automatic int slc_line_at(int set, int way);
    for (int line = 0; line < num_lines; line++) begin
      if ((slc_set_index(line) == set) && (slc_way_of[line] == way)) return line;
    end
    return -1;
  endfunction

  // Lines: {tag, set}, with several lines per set so that sets and banks are shared
  function automatic void add_line(int set, int tag);
    line_addr[num_lines] = {SF_TAG_WIDTH'(tag), SF_SET_WIDTH'(set)};
    ref_sf[num_lines] = sf_empty();
    ref_slc_valid[num_lines] = 0;
    ref_slc_dirty[num_lines] = 0;
    sf_way_of[num_lines] = -1;
    slc_way_of[num_lines] = -1;
    line_txn[num_lines] = -1;
    binv_waiting[num_lines] = -1;
    for (int port = 0; port < Ports; port++) cache[port][num_lines] = CS_I;
    num_lines++;
  endfunction

  // ---------------------------------------------------------------------------
  // Pseudo-LRU model
  // ---------------------------------------------------------------------------

  // Each node points to the less recently used half; 1 means the upper half of the ways
  function automatic logic [14:0] plru_ref_touch(logic [14:0] tree, int way);
    int node;
    int low;
    int size;
    node = 0;
    low  = 0;
    size = 16;
    while (size > 1) begin
      size = size / 2;
      if (way < low + size) begin
        tree[node] = 1'b1;
        node = 2 * node + 1;
      end else begin
        tree[node] = 1'b0;
        low = low + size;
        node = 2 * node + 2;
      end
    end
    return tree;
  endfunction

  function automatic int plru_ref_victim(logic [14:0] tree, logic [15:0] allowed);
    int node;
    int low;
    int size;
    bit lower_any;
    bit upper_any;
    node = 0;
    low  = 0;
    size = 16;
    while (size > 1) begin
      size = size / 2;
      lower_any = 0;
      upper_any = 0;
      for (int way = low; way < low + size; way++) lower_any |= allowed[way];
      for (int way = low + size; way < low + 2 * size; way++) upper_any |= allowed[way];
      if ((tree[node] && upper_any) || !lower_any) begin
        low  = low + size;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
    end
    return low;
  endfunction

  // ---------------------------------------------------------------------------
  // Tracker model
  // ---------------------------------------------------------------------------

  typedef enum int {
    ST_FREE,
    ST_READY,
    ST_IN_PIPE,
    ST_WORK,
    ST_WAKE
  } stage_e;

  typedef struct {
    stage_e          stage;
    lhn_pass_kind_e  kind;
    int              line;
    lhn_opcode_e     opcode;
    int              port;
    logic [5:0]      txn_id;
    int              ready_at;
    lhn_wake_e       wake;
    bit              sf_way_valid;
    int              sf_way;
    bit              slc_way_valid;
    int              slc_way;
    expect_t         e;
    bit              need_complete;
    lhn_snp_result_t snoop;
    bit              mem_err;
    bit              no_data;
    bit              from_memory;
    sf_t             sf_final;
    lhn_cstate_e     requester_final;
    bit              set_requester;
  } txn_t;

  typedef struct {
    int             entry;
    lhn_pass_kind_e kind;
    int             issued;
    lhn_lock_mask_t lock;
    bit             cam;
    int             cam_line;
    bit             cam_hit;
  } flight_t;

  txn_t           txn           [NUM_ENTRIES];
  int             entries;
  int             issue_cycle   [NUM_ENTRIES];
  int             result_cycle  [NUM_ENTRIES];
  int             read_cycle    [NUM_ENTRIES];
  bit             model_running;
  int             line_txn_last;
  int             ways;
  flight_t        flight        [          $];
  lhn_lock_mask_t lock_next;
  bit             cam_next;

  function automatic int free_entry(int first, int last);
    int start;
    start = first + int'($urandom_range(0, last - first));
    for (int offset = 0; offset <= last - first; offset++) begin
      int entry;
      entry = first + ((start - first + offset) % (last - first + 1));
      if (txn[entry].stage == ST_FREE) return entry;
    end
    return -1;
  endfunction

  function automatic bit binv_entry_free();
    for (int entry = FirstBinvEntry; entry < FirstMaintEntry; entry++) begin
      if (txn[entry].stage == ST_FREE) return 1;
    end
    return 0;
  endfunction

  // Locks of the SF set queried, from every live entry but the passing one
  function automatic lhn_lock_mask_t locks_of(int sf_set, int passing);
    lhn_lock_mask_t mask;
    mask = '0;
    for (int entry = 0; entry < entries; entry++) begin
      if ((txn[entry].stage != ST_FREE) && (entry != passing)) begin
        if (txn[entry].sf_way_valid && (sf_set_index(txn[entry].line) == sf_set)) begin
          mask.sf_lock[txn[entry].sf_way] = 1'b1;
        end
        if (txn[entry].slc_way_valid && (slc_set_index(
                txn[entry].line
            ) == (sf_set % SLC_SETS))) begin
          mask.slc_lock[txn[entry].slc_way] = 1'b1;
        end
      end
    end
    return mask;
  endfunction

  function automatic lhn_pass_t pass_of(int entry);
    lhn_pass_t pass;
    pass               = '0;
    pass.kind          = txn[entry].kind;
    pass.entry         = ENTRY_WIDTH'(entry);
    pass.opcode        = txn[entry].opcode;
    pass.line_addr     = line_addr[txn[entry].line];
    pass.src_port      = PORT_ID_WIDTH'(txn[entry].port);
    pass.txn_id        = txn[entry].txn_id;
    pass.sf_way_valid  = txn[entry].sf_way_valid;
    pass.sf_way        = SF_WAY_WIDTH'(txn[entry].sf_way);
    pass.slc_way_valid = txn[entry].slc_way_valid;
    pass.slc_way       = SLC_WAY_WIDTH'(txn[entry].slc_way);
    if (txn[entry].kind == PASS_COMPLETE) begin
      pass.snoop   = txn[entry].snoop;
      pass.mem_err = txn[entry].mem_err;
    end
    return pass;
  endfunction

  function automatic bit pass_blocked(lhn_pass_t pass);
    if (pipe_trk_busy.bank_block[bank_of(pass.line_addr)]) return 1;
    for (int slot = 0; slot < PIPE_BUSY_SLOTS; slot++) begin
      if (pipe_trk_busy.set_valid[slot] && (pipe_trk_busy.set[slot] == slc_set_of(
              pass.line_addr
          ))) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic txn_t empty_txn();
    txn_t blank;
    blank.stage           = ST_FREE;
    blank.kind            = PASS_LOOKUP;
    blank.line            = 0;
    blank.opcode          = OP_RD_SHARED;
    blank.port            = 0;
    blank.txn_id          = '0;
    blank.ready_at        = 0;
    blank.wake            = WAKE_NONE;
    blank.sf_way_valid    = 0;
    blank.sf_way          = 0;
    blank.slc_way_valid   = 0;
    blank.slc_way         = 0;
    blank.e               = expect_row(ROW_B0, 0, sf_empty(), 0, 0);
    blank.need_complete   = 0;
    blank.snoop           = '0;
    blank.mem_err         = 0;
    blank.no_data         = 0;
    blank.from_memory     = 0;
    blank.sf_final        = sf_empty();
    blank.requester_final = CS_I;
    blank.set_requester   = 0;
    return blank;
  endfunction

  function automatic void start_txn(int entry, int line, lhn_opcode_e opcode, int port, int delay);
    txn[entry]          = empty_txn();
    txn[entry].stage    = ST_READY;
    txn[entry].kind     = PASS_LOOKUP;
    txn[entry].line     = line;
    txn[entry].opcode   = opcode;
    txn[entry].port     = port;
    txn[entry].txn_id   = 6'($urandom);
    txn[entry].ready_at = cycle + delay;
    txn[entry].sf_way   = 0;
    txn[entry].slc_way  = 0;
    line_txn[line]      = entry;
  endfunction

  // A new back-invalidation entry runs behind the line's active entry, if it has one
  function automatic void start_binv(int entry, int line, int way);
    txn[entry]              = empty_txn();
    txn[entry].kind         = PASS_LOOKUP;
    txn[entry].line         = line;
    txn[entry].opcode       = OP_BINV;
    txn[entry].port         = 0;
    txn[entry].sf_way_valid = 1;
    txn[entry].sf_way       = way;
    txn[entry].ready_at     = cycle + 1;
    if (line_txn[line] >= 0) begin
      txn[entry].stage   = ST_WAKE;
      txn[entry].wake    = WAKE_NONE;
      binv_waiting[line] = entry;
    end else begin
      txn[entry].stage = ST_READY;
      line_txn[line]   = entry;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Transaction end
  // ---------------------------------------------------------------------------

  function automatic void end_txn(int entry);
    int line;
    int sf_set;
    bit was_binv;
    line = txn[entry].line;
    sf_set = sf_set_index(line);
    was_binv = (txn[entry].opcode == OP_BINV);
    ref_sf[line] = txn[entry].sf_final;
    if (txn[entry].set_requester && (txn[entry].port < 16)) begin
      cache[txn[entry].port][line] = txn[entry].requester_final;
    end
    txn[entry].stage = ST_FREE;
    line_txn[line]   = -1;
    finished++;
    last_progress = cycle;

    // Ways of lines that this entry left invalid are free once its locks go
    for (int other = 0; other < num_lines; other++) begin
      if ((ref_sf[other].state == SF_I) && (line_txn[other] < 0)) sf_way_of[other] = -1;
      if (!ref_slc_valid[other] && (line_txn[other] < 0)) slc_way_of[other] = -1;
    end

    // Entries that replayed on this set or on a back-invalidation entry
    for (int other = 0; other < entries; other++) begin
      if ((txn[other].stage == ST_WAKE) && (((txn[other].wake == WAKE_SF_WAY) && (sf_set_index(
              txn[other].line
          ) == sf_set)) || ((txn[other].wake == WAKE_BINV_FREE) && was_binv))) begin
        txn[other].stage = ST_READY;
        txn[other].ready_at = cycle + 1;
      end
    end

    // A back-invalidation that waited behind this entry starts now
    if (binv_waiting[line] >= 0) begin
      int binv;
      binv = binv_waiting[line];
      binv_waiting[line] = -1;
      txn[binv].stage = ST_READY;
      txn[binv].ready_at = cycle + 1;
      line_txn[line] = binv;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // SLC fill prediction
  // ---------------------------------------------------------------------------

  typedef struct {
    bit hit;
    bit new_way;
    int way;
    int victim;
  } fill_t;

  function automatic fill_t predict_fill(int line, logic [15:0] locked);
    fill_t        fill;
    int           set;
    logic  [15:0] free;
    set  = slc_set_index(line);
    fill = '{hit: 0, new_way: 0, way: -1, victim: -1};
    if (ref_slc_valid[line]) begin
      fill.hit = 1;
      fill.way = slc_way_of[line];
      return fill;
    end
    free = '0;
    for (int way = 0; way < ways; way++) free[way] = (slc_line_at(set, way) < 0) && !locked[way];
    if (free != 0) begin
      for (int way = ways - 1; way >= 0; way--) if (free[way]) fill.way = way;
    end else if (!(&locked)) begin
      if (!plru_ref.exists(set)) plru_ref[set] = '0;
      fill.way = plru_ref_victim(plru_ref[set], ~locked);
      fill.victim = slc_line_at(set, fill.way);
    end
    fill.new_way = (fill.way >= 0);
    return fill;
  endfunction

  function automatic void touch(int line, int way);
    int set;
    set = slc_set_index(line);
    if (!plru_ref.exists(set)) plru_ref[set] = '0;
    plru_ref[set] = plru_ref_touch(plru_ref[set], way);
  endfunction

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  function automatic void expect_quiet(string where);
    if (pipe_snp_req_valid) fail({where, ": unexpected snoop request"});
    if (pipe_mem_rd_valid) fail({where, ": unexpected memory read"});
    if (pipe_da_req_valid) fail({where, ": unexpected data array read"});
    if (pipe_mem_wbb_alloc_valid) fail({where, ": unexpected write-back slot"});
    if (pipe_trk_binv_valid) fail({where, ": unexpected back-invalidation request"});
  endfunction

  function automatic void check_port_dest(int entry, lhn_port_dest_t port, lhn_cstate_e grant,
                                          bit grant_known, string where);
    if (port.tgt_port != PORT_ID_WIDTH'(txn[entry].port)) fail({where, ": wrong target port"});
    if (port.txn_id != txn[entry].txn_id) fail({where, ": wrong transaction ID"});
    if (port.htid != htid_of(strap_slice_id, ENTRY_WIDTH'(entry))) fail({where, ": wrong HTID"});
    if (grant_known && (port.state != grant)) begin
      fail($sformatf("%s: beats carry state %s, expected %s", where, port.state.name(), grant.name()
           ));
    end
  endfunction

  // Victim eviction expected with a fill: slot and read of a dirty victim
  function automatic bit victim_needs_slot(fill_t fill);
    return (fill.victim >= 0) && ref_slc_dirty[fill.victim];
  endfunction

  function automatic void check_victim(int entry, fill_t fill, string where);
    if (victim_needs_slot(fill)) begin
      if (!pipe_mem_wbb_alloc_valid) fail({where, ": dirty victim without a write-back slot"});
      else if (pipe_mem_wbb_alloc_line != line_addr[fill.victim])
        fail({where, ": wrong victim line"});
      if (!pipe_da_req_valid || (pipe_da_req.dest != DEST_WBB)) begin
        fail({where, ": dirty victim not read into the write-back buffer"});
      end else begin
        if (int'(pipe_da_req.way) != fill.way) fail({where, ": victim read from the wrong way"});
        if (pipe_da_req.wbb_slot != mem_pipe_wbb_slot)
          fail({where, ": victim read to the wrong slot"});
        if (pipe_da_req.set != slc_set_of(line_addr[txn[entry].line]))
          fail({where, ": victim read from the wrong set"});
      end
    end else if (pipe_mem_wbb_alloc_valid && (txn[entry].e.slc != SLC_CLEAN_DIRTY) &&
                 (txn[entry].e.slc != SLC_FLUSH)) begin
      fail({where, ": write-back slot without a dirty victim"});
    end
  endfunction

  function automatic void apply_fill(int line, fill_t fill, bit dirty);
    if (fill.victim >= 0) begin
      victims++;
      if (ref_slc_dirty[fill.victim]) dirty_victims++;
      ref_slc_valid[fill.victim] = 0;
      ref_slc_dirty[fill.victim] = 0;
      slc_way_of[fill.victim] = -1;
    end
    slc_way_of[line] = fill.way;
    ref_slc_valid[line] = 1;
    ref_slc_dirty[line] = fill.hit ? (ref_slc_dirty[line] || dirty) : dirty;
    touch(line, fill.way);
  endfunction

  // ---------------------------------------------------------------------------
  // Lookup result
  // ---------------------------------------------------------------------------

  function automatic void lookup_result(int entry, flight_t pass_flight);
    int                      line;
    int                      port;
    sf_t                     sf;
    expect_t                 e;
    string                   where;
    bit                      sf_alloc;
    bit                      alloc_ok;
    int                      alloc_way;
    logic             [15:0] sf_free;
    logic             [15:0] sf_valid_unlocked;
    fill_t                   fill;
    bit                      fill_wanted;
    bit                      da_wanted;
    bit                      wbb_wanted;
    bit                      slc_hit;
    lhn_pass_result_t        r;

    r = pipe_trk_result;
    line = txn[entry].line;
    port = txn[entry].port;
    sf = ref_sf[line];
    e = expect_row(
        classify(
            txn[entry].opcode, port, sf, ref_slc_valid[line]
        ),
        port,
        sf,
        ref_slc_valid[line],
        ref_slc_dirty[line]
    );
    slc_hit = ref_slc_valid[line];
    where = $sformatf(
        "entry %0d %s line %h port %0d row %s",
        entry,
        txn[entry].opcode.name(),
        line_addr[line],
        port,
        e.row.name()
    );

    if (trace) begin
      $display("%0d: %s replay=%0b wake=%s seen %s p=%h o=%0d slc=%0b/%0b", cycle, where, r.replay,
               r.wake.name(), r.sf_state.name(), r.sf_presence, r.sf_owner, r.slc_hit, r.slc_dirty);
    end

    // State the lookup saw
    if (r.sf_state != sf.state) begin
      fail($sformatf("%s: SF state %s, expected %s", where, r.sf_state.name(), sf.state.name()));
    end else if (sf.state != SF_I) begin
      if (r.sf_presence != sf.holders)
        fail($sformatf("%s: presence %h, expected %h", where, r.sf_presence, sf.holders));
      if (((sf.state == SF_O) || (sf.state == SF_U)) && (int'(r.sf_owner) != sf.owner)) begin
        fail($sformatf("%s: owner %0d, expected %0d", where, r.sf_owner, sf.owner));
      end
    end
    if (r.slc_hit != slc_hit)
      fail($sformatf("%s: SLC hit %0b, expected %0b", where, r.slc_hit, slc_hit));
    if (r.slc_dirty != (slc_hit && ref_slc_dirty[line])) fail({where, ": SLC dirty bit"});

    // SF way for R1 and R5
    sf_alloc = (e.row == ROW_R1) || (e.row == ROW_R5);
    sf_free = '0;
    sf_valid_unlocked = '0;
    alloc_way = -1;
    for (int way = 0; way < ways; way++) begin
      int holder;
      holder = sf_line_at(sf_set_index(line), way);
      sf_free[way] = (holder < 0) && !pass_flight.lock.sf_lock[way];
      sf_valid_unlocked[way] = (holder >= 0) && !pass_flight.lock.sf_lock[way];
    end
    for (int way = ways - 1; way >= 0; way--) if (sf_free[way]) alloc_way = way;
    alloc_ok = !sf_alloc || (alloc_way >= 0);

    // SLC way for fills
    fill_wanted = (e.slc == SLC_WRITE_DIRTY) || (e.slc == SLC_WRITE_CLEAN);
    fill = predict_fill(line, pass_flight.lock.slc_lock);
    da_wanted = 0;
    wbb_wanted = 0;
    if (fill_wanted && !fill.hit && victim_needs_slot(fill)) begin
      da_wanted  = 1;
      wbb_wanted = 1;
    end
    if ((e.data == DATA_HOME) && slc_hit) da_wanted = 1;
    if (((e.slc == SLC_CLEAN_DIRTY) || (e.slc == SLC_FLUSH)) && slc_hit && ref_slc_dirty[line]) begin
      da_wanted  = 1;
      wbb_wanted = 1;
    end

    // Replays
    if (!alloc_ok) begin
      bit binv_expected;
      binv_expected = !txn[entry].sf_way_valid && (sf_valid_unlocked != 0);
      if (!r.replay) begin
        fail($sformatf(
             "%s: allocation with no free way did not replay (took way %0d, locks %h, reserved %0b/%0d)",
             where,
             r.sf_way,
             pass_flight.lock.sf_lock,
             txn[entry].sf_way_valid,
             txn[entry].sf_way
             ));
        return;
      end
      if (binv_expected != pass_flight.cam)
        fail({where, ": CAM query does not match the victim path"});
      if (binv_expected) begin
        int victim;
        victim = line_index(pipe_trk_binv.line_addr);
        if ((victim < 0) || (sf_set_index(
                victim
            ) != sf_set_index(
                line
            )) || !sf_valid_unlocked[sf_way_of[victim]] ||
                (sf_way_of[victim] != int'(pipe_trk_binv.sf_way))) begin
          fail({where, ": back-invalidation victim is not a valid unlocked way of the set"});
        end
        if (line_addr[pass_flight.cam_line] != pipe_trk_binv.line_addr)
          fail({where, ": CAM line differs from the victim"});
        if (pipe_trk_binv_valid != trk_pipe_binv_avail)
          fail({where, ": back-invalidation request versus availability"});
        if (pipe_trk_binv_valid && (pipe_trk_binv.claim != pass_flight.cam_hit))
          fail({where, ": claim does not follow the CAM hit"});
        if (r.wake != (trk_pipe_binv_avail ? WAKE_SF_WAY : WAKE_BINV_FREE))
          fail({where, ": wrong wake for the victim path"});
        if (trk_pipe_binv_avail) begin
          int binv;
          if (!r.sf_way_valid || (r.sf_way != pipe_trk_binv.sf_way))
            fail({where, ": victim way not recorded"});
          binv = free_entry(FirstBinvEntry, FirstMaintEntry - 1);
          if ((binv >= 0) && (victim >= 0)) begin
            binv_requests++;
            if (pipe_trk_binv.claim) claims++;
            start_binv(binv, victim, int'(pipe_trk_binv.sf_way));
          end
        end
      end else begin
        if (pipe_trk_binv_valid) fail({where, ": back-invalidation without a victim"});
        if (r.wake != WAKE_SF_WAY)
          fail({where, ": wrong wake while every way is locked or reserved"});
      end
      replays++;
      txn[entry].stage = ST_WAKE;
      txn[entry].wake = r.wake;
      txn[entry].ready_at = cycle + 20 + int'($urandom_range(0, 40));
      txn[entry].sf_way_valid = r.sf_way_valid;
      txn[entry].sf_way = int'(r.sf_way);
      txn[entry].slc_way_valid = r.slc_way_valid;
      txn[entry].slc_way = int'(r.slc_way);
      return;
    end
    if (pass_flight.cam) fail({where, ": CAM query although a way was free"});
    if (pipe_trk_binv_valid) fail({where, ": back-invalidation request although a way was free"});

    if ((wbb_wanted && !mem_pipe_wbb_avail) || (da_wanted && !da_pipe_space[bank_of(line_addr[line])])) begin
      lhn_wake_e wake;
      wake = (wbb_wanted && !mem_pipe_wbb_avail) ? WAKE_WBB_FREE : WAKE_DA_SPACE;
      if (!r.replay || (r.wake != wake)) begin
        fail($sformatf(
             "%s: expected replay with %s, got replay %0b wake %s",
             where,
             wake.name(),
             r.replay,
             r.wake.name()
             ));
      end
      expect_quiet(where);
      replays++;
      txn[entry].stage = ST_WAKE;
      txn[entry].wake = wake;
      txn[entry].ready_at = cycle + 1 + int'($urandom_range(0, 8));
      return;
    end
    if (r.replay) begin
      fail($sformatf("%s: unexpected replay with %s", where, r.wake.name()));
      return;
    end

    // Result fields
    if (r.protocol_err != e.error) fail({where, ": protocol error flag"});
    begin
      lhn_resp_e resp;
      resp = e.resp;
      if ((e.row == ROW_E2) && !fill.new_way) resp = RESP_COMP;
      if (r.resp != resp)
        fail($sformatf("%s: response %s, expected %s", where, r.resp.name(), resp.name()));
    end
    if (e.grant_known && (r.grant != e.grant)) begin
      fail($sformatf("%s: grant %s, expected %s", where, r.grant.name(), e.grant.name()));
    end
    if (r.wait_ack != e.wait_ack) fail({where, ": wait_ack"});
    if (r.snoop_sent != e.snoop) fail({where, ": snoop_sent"});
    txn[entry].from_memory   = (e.data == DATA_HOME) && !slc_hit;
    txn[entry].need_complete = e.complete || (e.complete_if_memory && txn[entry].from_memory);
    if (r.need_complete != txn[entry].need_complete) fail({where, ": need_complete"});
    begin
      lhn_data_src_e source;
      case (e.data)
        DATA_HOME: source = slc_hit ? SRC_SLC : SRC_MEM;
        DATA_SNOOP: source = SRC_SNOOP;
        DATA_FORWARD: source = SRC_FWD;
        default: source = SRC_NONE;
      endcase
      if (r.data_src != source)
        fail($sformatf("%s: data source %s, expected %s", where, r.data_src.name(), source.name()));
    end

    // Snoops
    if (pipe_snp_req_valid != e.snoop) begin
      fail({where, ": snoop request presence"});
    end else if (e.snoop) begin
      if (pipe_snp_req.opcode != e.snoop_opcode)
        fail($sformatf(
             "%s: snoop %s, expected %s", where, pipe_snp_req.opcode.name(), e.snoop_opcode.name()
             ));
      if (pipe_snp_req.targets != e.targets)
        fail($sformatf("%s: targets %h, expected %h", where, pipe_snp_req.targets, e.targets));
      if (pipe_snp_req.inv_targets != e.inv_targets)
        fail($sformatf(
             "%s: INV targets %h, expected %h", where, pipe_snp_req.inv_targets, e.inv_targets));
      if (pipe_snp_req.entry != ENTRY_WIDTH'(entry)) fail({where, ": snoop entry"});
      if (pipe_snp_req.line_addr != line_addr[line]) fail({where, ": snoop line"});
      if ((e.data == DATA_FORWARD) && ((pipe_snp_req.fwd_port != PORT_ID_WIDTH'(port)) ||
                                       (pipe_snp_req.fwd_txn_id != txn[entry].txn_id))) begin
        fail({where, ": forward destination"});
      end
    end

    // Data reads
    if ((e.data == DATA_HOME) && slc_hit) begin
      if (!pipe_da_req_valid) begin
        fail({where, ": SLC hit without a data array read"});
      end else begin
        if (pipe_da_req.dest != (e.via_buffer ? DEST_BUF : DEST_PORT))
          fail({where, ": data array destination"});
        if (int'(pipe_da_req.way) != slc_way_of[line]) fail({where, ": data array way"});
        if (pipe_da_req.set != slc_set_of(line_addr[line])) fail({where, ": data array set"});
        if (pipe_da_req.entry != ENTRY_WIDTH'(entry)) fail({where, ": data array entry"});
        if (pipe_da_req.dest == DEST_PORT)
          check_port_dest(entry, pipe_da_req.port, e.grant, e.grant_known, where);
      end
    end
    if (pipe_mem_rd_valid != ((e.data == DATA_HOME) && !slc_hit)) begin
      fail({where, ": memory read presence"});
    end else if (pipe_mem_rd_valid) begin
      if (pipe_mem_rd.dest != (e.via_buffer ? DEST_BUF : DEST_PORT))
        fail({where, ": memory read destination"});
      if (pipe_mem_rd.line_addr != line_addr[line]) fail({where, ": memory read line"});
      if (pipe_mem_rd.entry != ENTRY_WIDTH'(entry)) fail({where, ": memory read entry"});
      if (pipe_mem_rd.dest == DEST_PORT)
        check_port_dest(entry, pipe_mem_rd.port, e.grant, e.grant_known, where);
    end
    if (!da_wanted && pipe_da_req_valid) fail({where, ": unexpected data array read"});

    // SLC work
    if (fill_wanted) begin
      bit writes;
      writes = fill.hit ? (e.slc == SLC_WRITE_DIRTY) : fill.new_way;
      if (r.slc_fill != writes) begin
        fail($sformatf(
             "%s: slc_fill %0b mem_write %0b way %0d, expected fill %0b (hit %0b, way %0d) with locks %h",
             where,
             r.slc_fill,
             r.mem_write,
             r.slc_way,
             writes,
             fill.hit,
             fill.way,
             pass_flight.lock.slc_lock
             ));
      end
      if (r.mem_write != ((e.slc == SLC_WRITE_DIRTY) && !fill.hit && !fill.new_way))
        fail({where, ": mem_write"});
      if (writes && (!r.slc_way_valid || (int'(r.slc_way) != fill.way))) begin
        fail($sformatf("%s: fill way %0d, expected %0d", where, r.slc_way, fill.way));
      end
      if (writes && !fill.hit) check_victim(entry, fill, where);
      else if (pipe_mem_wbb_alloc_valid) fail({where, ": write-back slot without a victim"});
      if (writes) begin
        apply_fill(line, fill, e.slc == SLC_WRITE_DIRTY);
      end else if (!fill.hit) begin
        bypasses++;
      end
    end else begin
      if (r.slc_fill || r.mem_write) fail({where, ": fill or memory write without a fill row"});
      if (((e.slc == SLC_CLEAN_DIRTY) || (e.slc == SLC_FLUSH)) && slc_hit && ref_slc_dirty[line]) begin
        if (!pipe_mem_wbb_alloc_valid || (pipe_mem_wbb_alloc_line != line_addr[line]))
          fail({where, ": dirty SLC line not written back"});
        if (!pipe_da_req_valid || (pipe_da_req.dest != DEST_WBB) || (int'(pipe_da_req.way) != slc_way_of[line]))
          fail({where, ": dirty SLC line not read out"});
      end else if (pipe_mem_wbb_alloc_valid) begin
        fail({where, ": unexpected write-back slot"});
      end
    end
    if (slc_hit && ((e.slc == SLC_READ_HIT) || (e.slc == SLC_TAKE_HIT) || (e.slc == SLC_CLEAN_DIRTY) ||
                    (e.slc == SLC_LOCK_HIT) ||
                    (e.slc == SLC_FLUSH)) && (!r.slc_way_valid || (int'(r.slc_way) != slc_way_of[line]))) begin
      fail({where, ": SLC way of the hit not recorded"});
    end
    if ((e.row inside {ROW_W4, ROW_A2, ROW_A3, ROW_A4}) && !slc_hit && r.slc_way_valid)
      fail({where, ": SLC way recorded on a miss before the owner answered"});

    // SF way recorded
    if (sf_alloc) begin
      if (!r.sf_way_valid || (int'(r.sf_way) != alloc_way)) begin
        fail($sformatf("%s: SF way %0d, expected first free way %0d", where, r.sf_way, alloc_way));
      end
      sf_way_of[line] = alloc_way;
    end else if (sf.state != SF_I) begin
      if (!r.sf_way_valid || (int'(r.sf_way) != sf_way_of[line]))
        fail({where, ": SF way of the hit not recorded"});
    end

    row_count[e.row]++;
    txn[entry].e = e;
    txn[entry].sf_way_valid = r.sf_way_valid;
    txn[entry].sf_way = int'(r.sf_way);
    txn[entry].slc_way_valid = r.slc_way_valid;
    txn[entry].slc_way = int'(r.slc_way);
    apply_lookup(entry);
  endfunction

  // ---------------------------------------------------------------------------
  // Effects of a lookup on the model
  // ---------------------------------------------------------------------------

  function automatic void apply_lookup(int entry);
    int                 line;
    int                 port;
    expect_t            e;
    sf_t                sf;
    sf_t                next;
    logic        [15:0] me;
    lhn_cstate_e        owner_was;
    bit                 any_data;
    bit                 forwarded;
    bit                 dirty;
    logic        [15:0] left;

    line = txn[entry].line;
    port = txn[entry].port;
    e    = txn[entry].e;
    sf   = ref_sf[line];
    me   = bit_of(port);
    next = sf;
    owner_was = (sf.state != SF_I) ? cache[sf.owner][line] : CS_I;

    // Snoop answers
    any_data = 0;
    forwarded = 0;
    dirty = 0;
    left = '0;
    txn[entry].no_data = 0;
    if (e.snoop) begin
      for (int target = 0; target < ways; target++) begin
        if (e.targets[target] || e.inv_targets[target]) begin
          snoop_answer_t   a;
          lhn_snp_opcode_e opcode;
          opcode = e.targets[target] ? e.snoop_opcode : SNP_INV;
          a = answer(opcode, cache[target][line]);
          if (((opcode == SNP_FWD_SHARED) || (opcode == SNP_FWD_UNIQUE) || (opcode == SNP_ONCE)) &&
              (int'($urandom_range(
                  0, 99
              )) < no_data_percent)) begin
            // The holder answers without data and reports either its state or I
            txn[entry].no_data = 1;
            a.forwarded = 0;
            a.data_home = 0;
            a.next = ($urandom_range(0, 1) == 1) ? cache[target][line] : CS_I;
          end
          if (a.data_home) any_data = 1;
          if (a.forwarded) forwarded = 1;
          if ((a.data_home || a.forwarded) && a.dirty) dirty = 1;
          if (a.next != CS_I) left[target] = 1;
          if (e.targets[target]) txn[entry].snoop.owner_state = a.next;
          cache[target][line] = a.next;
        end
      end
    end
    txn[entry].snoop.any_data = any_data;
    txn[entry].snoop.forwarded = forwarded;
    txn[entry].snoop.dirty = dirty;
    txn[entry].snoop.protocol_err = txn[entry].no_data;
    txn[entry].snoop.holders_left = left;
    txn[entry].mem_err = txn[entry].from_memory && (int'($urandom_range(0, 99)) < mem_err_percent)
        && (txn[entry].opcode inside {OP_RD_SHARED, OP_RD_UNIQUE});
    if (txn[entry].no_data) fail_count[FAIL_FWD_NO_DATA]++;
    if (txn[entry].mem_err) fail_count[FAIL_MEM_READ]++;

    // Requester state and SF after the transaction
    txn[entry].set_requester   = 1;
    txn[entry].requester_final = (port < 16) ? cache[port][line] : CS_I;
    case (e.row)
      ROW_R1, ROW_R5, ROW_R6, ROW_R8: begin
        next = sf_unique(port);
        txn[entry].requester_final = e.grant;
      end
      ROW_R2: begin
        next.holders = sf.holders | me;
        txn[entry].requester_final = CS_S;
      end
      ROW_R3, ROW_R4: begin
        if (txn[entry].no_data) begin
          next = sf_follow(sf, txn[entry].snoop.owner_state);
        end else begin
          next.holders = sf.holders | me;
          if (txn[entry].snoop.owner_state != CS_O) begin
            next.state = SF_S;
            next.owner = 0;
          end else begin
            next.state = SF_O;
          end
          txn[entry].requester_final = CS_S;
        end
      end
      ROW_R7, ROW_R9: begin
        if (txn[entry].no_data) begin
          next = sf_follow(sf, txn[entry].snoop.owner_state);
        end else begin
          next = sf_unique(port);
          txn[entry].requester_final = ((owner_was == CS_M) || (owner_was == CS_O)) ? CS_M : CS_E;
        end
      end
      ROW_U1, ROW_U2, ROW_U3: begin
        next = sf_unique(port);
        txn[entry].requester_final = e.grant;
      end
      ROW_E1, ROW_E2, ROW_E3, ROW_E4, ROW_E6: begin
        next = sf_remove(sf, port);
        txn[entry].requester_final = CS_I;
      end
      ROW_E5: begin
        txn[entry].requester_final = CS_I;
      end
      ROW_W1, ROW_W2, ROW_W3, ROW_W4, ROW_W5, ROW_W6, ROW_A1, ROW_A2, ROW_A3, ROW_A4,
      ROW_B0, ROW_B1, ROW_B2, ROW_B3, ROW_I1, ROW_I2, ROW_I3: begin
        next = sf_empty();
      end
      ROW_O2, ROW_O3: begin
        if (txn[entry].no_data) next = sf_follow(sf, txn[entry].snoop.owner_state);
      end
      ROW_C2: begin
        next.state = SF_S;
        next.owner = 0;
      end
      default: begin
      end
    endcase
    if (txn[entry].mem_err) begin
      next = sf_remove(next, port);
      txn[entry].requester_final = CS_I;
    end
    txn[entry].sf_final = next;

    // A way that the lookup itself leaves invalid is free at once in the array, though it
    // stays locked until the entry ends. Rows with a completion pass and memory errors
    // write in the completion.
    if ((next.state == SF_I) && !txn[entry].mem_err && !e.complete) begin
      sf_way_of[line] = -1;
    end

    // SLC changes made by the lookup itself
    case (e.slc)
      SLC_READ_HIT: if (ref_slc_valid[line]) touch(line, slc_way_of[line]);
      SLC_TAKE_HIT: begin
        ref_slc_valid[line] = 0;
        ref_slc_dirty[line] = 0;
      end
      SLC_CLEAN_DIRTY: ref_slc_dirty[line] = 0;
      SLC_FLUSH: begin
        ref_slc_valid[line] = 0;
        ref_slc_dirty[line] = 0;
      end
      default: begin
      end
    endcase

    txn[entry].stage = ST_WORK;
    txn[entry].kind = txn[entry].need_complete ? PASS_COMPLETE : PASS_LOOKUP;
    txn[entry].ready_at = cycle + 1 + int'($urandom_range(0, work_max));
  endfunction

  // ---------------------------------------------------------------------------
  // Completion result
  // ---------------------------------------------------------------------------

  function automatic void complete_result(int entry, flight_t pass_flight);
    int               line;
    string            where;
    lhn_pass_result_t r;
    bit               data;
    fill_t            fill;
    bit               writeback;
    bit               base_read;
    bit               victim_read;
    bit               slc_read;

    r = pipe_trk_result;
    line = txn[entry].line;
    data = txn[entry].snoop.any_data;
    where = $sformatf(
        "entry %0d completion of %s line %h row %s",
        entry,
        txn[entry].opcode.name(),
        line_addr[line],
        txn[entry].e.row.name()
    );
    if (trace) begin
      $display(
          "%0d: %s replay=%0b snoop any=%0b fwd=%0b err=%0b owner=%s left=%h mem_err=%0b final %s p=%h o=%0d",
          cycle, where, r.replay, txn[entry].snoop.any_data, txn[entry].snoop.forwarded,
          txn[entry].snoop.protocol_err, txn[entry].snoop.owner_state.name(),
          txn[entry].snoop.holders_left, txn[entry].mem_err, txn[entry].sf_final.state.name(),
          txn[entry].sf_final.holders, txn[entry].sf_final.owner);
    end

    if (pipe_snp_req_valid || pipe_trk_binv_valid)
      fail({where, ": snoop or back-invalidation from a completion"});
    if (r.need_complete || r.wait_ack || (r.resp != RESP_NONE))
      fail({where, ": completion asks for more"});

    fill = '{hit: 0, new_way: 0, way: -1, victim: -1};
    writeback = 0;
    base_read = 0;
    case (txn[entry].opcode)
      OP_BINV: begin
        if (data) fill = predict_fill(line, pass_flight.lock.slc_lock);
      end
      OP_WR_UNIQUE_PTL, OP_ATOMIC: begin
        // W2 and W3 took their SLC way at lookup, and A2 read its base there
        if (!(txn[entry].e.row inside {ROW_W2, ROW_W3})) begin
          fill = predict_fill(line, pass_flight.lock.slc_lock);
          base_read = !data && (txn[entry].e.row != ROW_A2);
        end
      end
      OP_CLEAN, OP_CLEAN_INV: begin
        writeback = !data && ref_slc_valid[line] && ref_slc_dirty[line];
      end
      default: begin
      end
    endcase
    victim_read = victim_needs_slot(fill) && fill.new_way;
    slc_read = base_read && fill.hit;

    if ((victim_read && !mem_pipe_wbb_avail) || (writeback && !mem_pipe_wbb_avail)) begin
      if (!r.replay || (r.wake != WAKE_WBB_FREE))
        fail({where, ": expected replay for a write-back slot"});
      expect_quiet(where);
      replays++;
      txn[entry].stage = ST_WAKE;
      txn[entry].wake = WAKE_WBB_FREE;
      txn[entry].ready_at = cycle + 1 + int'($urandom_range(0, 8));
      return;
    end
    if ((victim_read || writeback || slc_read) && !da_pipe_space[bank_of(line_addr[line])]) begin
      if (!r.replay || (r.wake != WAKE_DA_SPACE))
        fail({where, ": expected replay for data array space"});
      expect_quiet(where);
      replays++;
      txn[entry].stage = ST_WAKE;
      txn[entry].wake = WAKE_DA_SPACE;
      txn[entry].ready_at = cycle + 1 + int'($urandom_range(0, 8));
      return;
    end
    if (r.replay) begin
      fail({where, ": unexpected replay"});
      return;
    end

    // Base read of a write or atomic whose owner answered without data
    if (pipe_mem_rd_valid != (base_read && !fill.hit)) begin
      fail({where, ": memory read presence"});
    end else if (pipe_mem_rd_valid) begin
      if (pipe_mem_rd.dest != DEST_BUF) fail({where, ": memory read destination"});
      if (pipe_mem_rd.line_addr != line_addr[line]) fail({where, ": memory read line"});
      if (pipe_mem_rd.entry != ENTRY_WIDTH'(entry)) fail({where, ": memory read entry"});
    end
    if (slc_read) begin
      if (!pipe_da_req_valid || (pipe_da_req.dest != DEST_BUF)) begin
        fail({where, ": base not read from the SLC hit into the buffer"});
      end else begin
        if (int'(pipe_da_req.way) != slc_way_of[line]) fail({where, ": data array way"});
        if (pipe_da_req.set != slc_set_of(line_addr[line])) fail({where, ": data array set"});
        if (pipe_da_req.entry != ENTRY_WIDTH'(entry)) fail({where, ": data array entry"});
      end
    end

    case (txn[entry].opcode)
      OP_BINV: begin
        if (data) begin
          if (fill.hit || fill.new_way) begin
            if (!r.slc_fill || r.mem_write) fail({where, ": dirty data not written into the SLC"});
            if (!r.slc_way_valid || (int'(r.slc_way) != fill.way))
              fail($sformatf("%s: fill way %0d, expected %0d", where, r.slc_way, fill.way));
            if (!fill.hit) check_victim(entry, fill, where);
            apply_fill(line, fill, 1);
          end else begin
            if (r.slc_fill || !r.mem_write)
              fail({where, ": dirty data not sent to memory with every way locked"});
            bypasses++;
          end
        end else if (r.slc_fill || r.mem_write || pipe_da_req_valid || pipe_mem_wbb_alloc_valid) begin
          fail({where, ": work without snoop data"});
        end
      end
      OP_WR_UNIQUE_PTL, OP_ATOMIC: begin
        if (txn[entry].e.row inside {ROW_W2, ROW_W3}) begin
          if (r.slc_fill || r.mem_write || pipe_da_req_valid || pipe_mem_wbb_alloc_valid)
            fail({where, ": SLC work in the completion of a write that filled at lookup"});
        end else if (fill.hit || fill.new_way) begin
          if (!r.slc_fill || r.mem_write) fail({where, ": written line not stored in the SLC"});
          if (!r.slc_way_valid || (int'(r.slc_way) != fill.way))
            fail($sformatf("%s: fill way %0d, expected %0d", where, r.slc_way, fill.way));
          if (!fill.hit) check_victim(entry, fill, where);
          else if (pipe_mem_wbb_alloc_valid) fail({where, ": write-back slot without a victim"});
          apply_fill(line, fill, 1);
        end else begin
          if (r.slc_fill || !r.mem_write)
            fail({where, ": written line not sent to memory with every way locked"});
          if (pipe_mem_wbb_alloc_valid) fail({where, ": write-back slot without a victim"});
          bypasses++;
        end
        if (pipe_da_req_valid && !slc_read && !victim_read)
          fail({where, ": unexpected data array read"});
      end
      OP_CLEAN, OP_CLEAN_INV: begin
        if (r.mem_write != data) fail({where, ": owner data to memory"});
        if (r.slc_fill) fail({where, ": fill from a clean"});
        if (writeback) begin
          if (!pipe_mem_wbb_alloc_valid || (pipe_mem_wbb_alloc_line != line_addr[line]))
            fail({where, ": dirty SLC line not written back"});
          if (!pipe_da_req_valid || (pipe_da_req.dest != DEST_WBB) || (int'(pipe_da_req.way) != slc_way_of[line]))
            fail({where, ": dirty SLC line not read out"});
        end else if (pipe_mem_wbb_alloc_valid || pipe_da_req_valid) begin
          fail({where, ": unexpected write-back"});
        end
        if (data || (txn[entry].opcode == OP_CLEAN_INV)) begin
          ref_slc_valid[line] = 0;
          ref_slc_dirty[line] = 0;
        end else begin
          ref_slc_dirty[line] = 0;
        end
      end
      default: begin
        if (r.slc_fill || r.mem_write || pipe_da_req_valid || pipe_mem_wbb_alloc_valid)
          fail({where, ": work from a read completion"});
      end
    endcase
    if (r.slc_way_valid) begin
      txn[entry].slc_way_valid = 1;
      txn[entry].slc_way = int'(r.slc_way);
    end
    // A way that the completion leaves invalid is free in the array from now on
    if (txn[entry].sf_final.state == SF_I) sf_way_of[line] = -1;

    txn[entry].kind = PASS_LOOKUP;
    txn[entry].need_complete = 0;
    txn[entry].stage = ST_WORK;
    txn[entry].ready_at = cycle + 1 + int'($urandom_range(0, 3));
  endfunction

  // ---------------------------------------------------------------------------
  // New requests
  // ---------------------------------------------------------------------------

  function automatic lhn_opcode_e core_opcode(lhn_cstate_e state);
    int pick;
    pick = int'($urandom_range(0, 99));
    case (state)
      CS_I: begin
        if (pick < 38) return OP_RD_SHARED;
        if (pick < 66) return OP_RD_UNIQUE;
        if (pick < 76) return OP_ATOMIC;
        if (pick < 84) return OP_UPGRADE;
        if (pick < 90) return OP_EVICT;
        if (pick < 95) return OP_WB_CLEAN;
        return OP_WB_DIRTY;
      end
      CS_S: begin
        if (pick < 4) return OP_RD_SHARED;
        if (pick < 22) return OP_RD_UNIQUE;
        if (pick < 50) return OP_UPGRADE;
        if (pick < 76) return OP_WB_CLEAN;
        return OP_EVICT;
      end
      CS_E: begin
        if (pick < 40) return OP_WB_CLEAN;
        if (pick < 76) return OP_EVICT;
        if (pick < 80) return OP_UPGRADE;
        if (pick < 90) return OP_RD_SHARED;
        return OP_RD_UNIQUE;
      end
      CS_M: begin
        if (pick < 88) return OP_WB_DIRTY;
        if (pick < 94) return OP_RD_SHARED;
        return OP_RD_UNIQUE;
      end
      default: begin
        if (pick < 40) return OP_UPGRADE;
        if (pick < 78) return OP_WB_DIRTY;
        if (pick < 85) return OP_EVICT;
        if (pick < 92) return OP_WB_CLEAN;
        if (pick < 96) return OP_RD_SHARED;
        return OP_RD_UNIQUE;
      end
    endcase
  endfunction

  function automatic void new_request();
    int line;
    int pick;
    int entry;
    line = int'($urandom_range(0, num_lines - 1));
    if ((line_txn[line] >= 0) || (binv_waiting[line] >= 0)) return;
    pick = int'($urandom_range(0, 99));
    if (pick < internal_percent) begin
      int kind;
      kind = int'($urandom_range(0, 2));
      if (kind == 2) begin
        // A back-invalidation can also find its line gone, as a claimed one does
        entry = free_entry(FirstBinvEntry, FirstMaintEntry - 1);
        if (entry >= 0)
          start_binv(entry, line, (sf_way_of[line] >= 0) ? sf_way_of[line] : int'($urandom_range(
                     0, SF_WAYS - 1)));
      end else if (kind < 2) begin
        entry = free_entry(FirstMaintEntry, NUM_ENTRIES - 1);
        if (entry >= 0) start_txn(entry, line, (kind == 0) ? OP_CLEAN : OP_CLEAN_INV, 0, 0);
      end
    end else if (pick < internal_percent + io_percent) begin
      int op;
      entry = free_entry(0, FirstBinvEntry - 1);
      op = int'($urandom_range(0, 99));
      if (entry >= 0) begin
        start_txn(entry, line,
                  (op < 45) ? OP_READ_ONCE : (op < 75) ? OP_WR_UNIQUE_PTL : OP_WR_UNIQUE_FULL,
                  IO_PORT_ID, int'($urandom_range(0, 2)));
      end
    end else begin
      int core;
      core = int'($urandom_range(0, Cores - 1));
      // A store to an E copy is silent
      if ((cache[core][line] == CS_E) && ($urandom_range(0, 3) == 0)) begin
        cache[core][line] = CS_M;
        return;
      end
      entry = free_entry(0, FirstBinvEntry - 1);
      if (entry >= 0)
        start_txn(entry, line, core_opcode(cache[core][line]), core, int'($urandom_range(0, 2)));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One cycle of the tracker model
  // ---------------------------------------------------------------------------

  bit issue_enable;
  bit create_enable;

  task automatic tick();
    @(negedge clk);
    cycle++;
    trk_pipe_lock = lock_next;
    trk_pipe_cam_hit = cam_next;
    lock_next = '0;
    cam_next = 0;
    // One draw per cycle as for the other resources, offset per bank so that the banks differ
    space_draw = int'($urandom_range(0, 99));
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      da_pipe_space[bank] = ((space_draw + bank * 100 / NUM_BANKS) % 100) < da_space_percent;
    end
    mem_pipe_wbb_avail = (int'($urandom_range(0, 99)) < wbb_avail_percent);
    mem_pipe_wbb_slot = WBB_SLOT_WIDTH'($urandom);
    trk_pipe_binv_avail = (int'($urandom_range(0, 99)) < binv_avail_percent) && binv_entry_free();
    trk_pipe_pass_valid = 1'b0;
    #1;

    // Lock query of the pass in P1
    if (pipe_trk_lock_valid) begin
      int index;
      index = -1;
      foreach (flight[slot]) if (flight[slot].issued == cycle - 1) index = slot;
      if (index < 0) begin
        fail("lock query without a pass in P1");
      end else begin
        if (pipe_trk_lock_set != sf_set_of(line_addr[txn[flight[index].entry].line]))
          fail("lock query for the wrong set");
        // The passing entry's own locks may or may not be sent. Either way no lock on a way
        // that the passing entry has recorded itself holds it back.
        lock_next = (int'($urandom_range(0, 99)) < self_lock_percent) ? locks_of(
            int'(pipe_trk_lock_set), -1) : locks_of(int'(pipe_trk_lock_set), flight[index].entry);
        flight[index].lock = lock_next;
        if (txn[flight[index].entry].sf_way_valid)
          flight[index].lock.sf_lock[txn[flight[index].entry].sf_way] = 1'b0;
        if (txn[flight[index].entry].slc_way_valid)
          flight[index].lock.slc_lock[txn[flight[index].entry].slc_way] = 1'b0;
      end
    end

    // Address CAM query of the pass in P3
    if (pipe_trk_cam_valid) begin
      int index;
      int cam_line;
      index = -1;
      foreach (flight[slot]) if (flight[slot].issued == cycle - 3) index = slot;
      cam_line = line_index(pipe_trk_cam_line);
      if ((index < 0) || (cam_line < 0)) begin
        fail("CAM query without a pass in P3 or for an unknown line");
      end else begin
        flight[index].cam = 1;
        flight[index].cam_line = cam_line;
        flight[index].cam_hit = (line_txn[cam_line] >= 0) || (binv_waiting[cam_line] >= 0);
        cam_next = flight[index].cam_hit;
      end
    end

    if (pipe_da_req_valid) read_cycle[pipe_da_req.entry] = cycle;

    // Result of the pass in P4
    if (pipe_trk_result_valid) begin
      flight_t f;
      result_cycle[pipe_trk_result.entry] = cycle;
      if (flight.size() == 0) begin
        fail("result without a pass");
      end else begin
        f = flight.pop_front();
        if (f.issued != cycle - 4)
          fail($sformatf("result %0d cycles after its pass", cycle - f.issued));
        if (int'(pipe_trk_result.entry) != f.entry) fail("result for the wrong entry");
        if (pipe_trk_result.kind != f.kind) fail("result of the wrong kind");
        if (f.kind == PASS_COMPLETE) complete_result(f.entry, f);
        else lookup_result(f.entry, f);
      end
    end else begin
      expect_quiet("no result");
    end

    if (expect_no_ecc && (pipe_cfg_sf_corr_event.valid || pipe_cfg_sf_uncorr_event.valid ||
                          pipe_cfg_tag_corr_event.valid || pipe_cfg_tag_uncorr_event.valid))
      fail("unexpected ECC event");

    // Work ends
    for (int entry = 0; entry < entries; entry++) begin
      if ((txn[entry].stage == ST_WORK) && (txn[entry].ready_at <= cycle)) begin
        if (txn[entry].kind == PASS_COMPLETE) txn[entry].stage = ST_READY;
        else end_txn(entry);
      end
      if ((txn[entry].stage == ST_WAKE) && (txn[entry].wake != WAKE_NONE) &&
          (txn[entry].ready_at <= cycle)) begin
        txn[entry].stage = ST_READY;
      end
    end

    if (create_enable && (int'($urandom_range(0, 99)) < new_percent)) new_request();

    // Issue one ready pass that the hazard list allows
    if (issue_enable) begin
      int start;
      start = int'($urandom_range(0, entries - 1));
      for (int offset = 0; offset < entries; offset++) begin
        int entry;
        entry = (start + offset) % entries;
        if ((txn[entry].stage == ST_READY) && (txn[entry].ready_at <= cycle) && !pass_blocked(
                pass_of(entry)
            )) begin
          flight_t f;
          trk_pipe_pass_valid = 1'b1;
          trk_pipe_pass = pass_of(entry);
          issue_cycle[entry] = cycle;
          txn[entry].stage = ST_IN_PIPE;
          f = '{
              entry: entry,
              kind: txn[entry].kind,
              issued: cycle,
              lock: '0,
              cam: 0,
              cam_line: -1,
              cam_hit: 0
          };
          flight.push_back(f);
          break;
        end
      end
    end

    if (cycle - last_progress > IdleLimit) begin
      $error("watchdog: no transaction finished for %0d cycles", IdleLimit);
      $fatal(1, "watchdog");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reset and run helpers
  // ---------------------------------------------------------------------------

  task automatic reset_block();
    rst_n = 1'b0;
    trk_pipe_pass_valid = 1'b0;
    trk_pipe_pass = '0;
    trk_pipe_lock = '0;
    trk_pipe_cam_hit = 1'b0;
    trk_pipe_binv_avail = 1'b0;
    mem_pipe_wbb_avail = 1'b1;
    mem_pipe_wbb_slot = '0;
    da_pipe_space = '1;
    cfg_pipe_cfg = '0;
    flight.delete();
    lock_next = '0;
    cam_next  = 0;
    for (int entry = 0; entry < entries; entry++) txn[entry].stage = ST_FREE;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic wait_init();
    int waited;
    waited = 0;
    while (!pipe_init_done) begin
      sync();
      waited++;
      if (waited > 2000) $fatal(1, "initialization never finished");
    end
    last_progress = cycle;
  endtask

  // Tests act after the model's work of the cycle, so that the two never race
  task automatic sync();
    @(negedge clk);
    #2;
  endtask

  function automatic bit model_idle();
    for (int entry = 0; entry < entries; entry++) if (txn[entry].stage != ST_FREE) return 0;
    return flight.size() == 0;
  endfunction

  task automatic run_random(int transactions);
    int target;
    target = finished + transactions;
    create_enable = 1;
    issue_enable = 1;
    while (finished < target) sync();
    create_enable = 0;
    drain();
  endtask

  task automatic drain();
    issue_enable = 1;
    do sync(); while (!model_idle());
  endtask

  // Runs one request to completion with no other traffic
  task automatic run_one(int line, lhn_opcode_e opcode, int port);
    int entry;
    entry = free_entry(
        opcode == OP_BINV ? FirstBinvEntry : 0,
        opcode == OP_BINV ? FirstMaintEntry - 1 : FirstBinvEntry - 1
    );
    line_txn_last = entry;
    if (opcode == OP_BINV) start_binv(entry, line, sf_way_of[line]);
    else start_txn(entry, line, opcode, port, 0);
    drain();
  endtask

  function automatic void set_knobs(int space, int wbb, int binv);
    da_space_percent   = space;
    wbb_avail_percent  = wbb;
    binv_avail_percent = binv;
  endfunction

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_table();
    // Three lines in SF set 5, two in SF set 1029 (SLC set 5), more sets on every bank
    for (int tag = 1; tag <= 3; tag++) add_line(5, tag);
    for (int tag = 1; tag <= 2; tag++) add_line(1029, tag);
    for (int tag = 4; tag <= 6; tag++) add_line(6, tag);
    for (int tag = 7; tag <= 8; tag++) add_line(9, tag);
    add_line(300, 9);
    add_line(511, 10);
    add_line(2047, 11);
    add_line(1000, 12);
    set_knobs(85, 80, 100);
    run_random(6000);
    report_rows(1);
  endtask

  task automatic test_hazard();
    lhn_pass_t pass;
    // Busy slots of one lookup, then bank slots
    add_line(12, 1);
    add_line(16, 2);
    add_line(12 + 1024, 3);
    create_enable = 0;
    issue_enable  = 1;
    start_txn(0, 0, OP_RD_SHARED, 1, 0);
    do sync(); while (txn[0].stage == ST_READY);
    issue_enable = 0;
    for (int step = 1; step <= 4; step++) begin
      sync();
      if (cycle != issue_cycle[0] + step)
        fail($sformatf("directed pass issued at %0d, now %0d", issue_cycle[0], cycle));
      pass = pass_of(0);
      if ((step <= 3) != pass_blocked(pass))
        fail($sformatf("same set busy %0b %0d cycles after the pass", pass_blocked(pass), step));
      pass.line_addr = line_addr[2];
      if ((step <= 3) != pass_blocked(pass))
        fail($sformatf(
             "other SF half of the SLC set busy %0b %0d cycles after the pass",
             pass_blocked(
                 pass
             ),
             step
             ));
      pass.line_addr = line_addr[1];
      if ((step == 3) != pass_blocked(pass))
        fail($sformatf("same bank blocked %0b %0d cycles after the pass", pass_blocked(pass), step
             ));
    end
    issue_enable = 1;
    drain();

    // Dense traffic on few sets of one bank
    for (int tag = 4; tag <= 8; tag++) add_line(12, tag);
    for (int tag = 9; tag <= 12; tag++) add_line(16, tag);
    for (int tag = 13; tag <= 15; tag++) add_line(20, tag);
    for (int tag = 16; tag <= 17; tag++) add_line(12 + 1024, tag);
    new_percent = 100;
    work_max = 3;
    set_knobs(100, 100, 100);
    run_random(5000);
    report_rows(0);
  endtask

  task automatic test_slc_victim();
    int victim_line;
    int writer;
    // Twenty lines of SLC set 40 (SF sets 40 and 1064, ten each)
    for (int tag = 1; tag <= 10; tag++) add_line(40, tag);
    for (int tag = 11; tag <= 20; tag++) add_line(40 + 1024, tag);
    set_knobs(100, 100, 100);
    create_enable = 0;

    // Line 0 is filled and read by core 1 (E, then modified) before lines 1 to 15 fill
    // the set, so that line 0 is the pseudo-LRU victim of the next fill
    work_max = 30;
    run_one(0, OP_WR_UNIQUE_FULL, IO_PORT_ID);
    run_one(0, OP_RD_SHARED, 1);
    cache[1][0] = CS_M;
    for (int line = 1; line < 16; line++) run_one(line, OP_WR_UNIQUE_FULL, IO_PORT_ID);
    if (victims != 0) fail("victim before the set was full");
    if (!ref_slc_valid[0]) fail("line 0 left the SLC on a read");

    // The fill of line 16 evicts line 0 in its own pass, and core 1's writeback of line 0
    // follows at once: it must miss and take another way
    victim_line =
        slc_line_at(slc_set_index(0), plru_ref_victim(plru_ref[slc_set_index(16)], 16'hffff));
    if (victim_line != 0) fail($sformatf("pseudo-LRU victim is line %0d, not line 0", victim_line));
    writer = free_entry(0, FirstBinvEntry - 1);
    start_txn(writer, 16, OP_WR_UNIQUE_FULL, IO_PORT_ID, 0);
    start_txn(free_entry(0, FirstBinvEntry - 1), victim_line, OP_WB_DIRTY, 1, 1);
    drain();
    if (row_count[ROW_E1] != 1) fail("the writeback was not answered by row E1");
    if (dirty_victims < 1) fail("dirty victim not written back in the choosing pass");
    if (!ref_slc_valid[victim_line] || (slc_way_of[victim_line] == slc_way_of[16]))
      fail("writeback and fill share a way");

    // Reverse order: core 2 holds line 0 modified, and reads of the other lines make its
    // way the pseudo-LRU victim. Its writeback hits and locks that way, and the fill of a
    // line outside the SLC that follows at once must take another way.
    run_one(victim_line, OP_RD_SHARED, 2);
    cache[2][victim_line] = CS_M;
    for (int line = 0; line < 20; line++) begin
      if ((line != victim_line) && ref_slc_valid[line]) run_one(line, OP_READ_ONCE, IO_PORT_ID);
    end
    if (plru_ref_victim(plru_ref[slc_set_index(0)], 16'hffff) != slc_way_of[victim_line]) begin
      fail("line 0 is not the pseudo-LRU victim before its writeback");
    end
    begin
      int fill_line;
      fill_line = -1;
      for (int line = 19; line >= 0; line--) if (!ref_slc_valid[line]) fill_line = line;
      start_txn(free_entry(0, FirstBinvEntry - 1), victim_line, OP_WB_DIRTY, 2, 0);
      start_txn(free_entry(0, FirstBinvEntry - 1), fill_line, OP_WR_UNIQUE_FULL, IO_PORT_ID, 1);
      drain();
      if (slc_way_of[fill_line] == slc_way_of[victim_line])
        fail("fill took the way of a live writeback");
    end

    // Every way locked: sixteen reads of SLC lines are held before their ends. A write of a
    // line outside the SLC then bypasses it to memory, and so does the dirty data that a
    // back-invalidation takes from core 3.
    begin
      int held;
      int in_work;
      int bypass_before;
      int dirty_line;
      int write_line;
      mem_err_percent = 0;
      no_data_percent = 0;
      dirty_line = -1;
      write_line = -1;
      for (int line = 19; line >= 0; line--) begin
        if (!ref_slc_valid[line]) begin
          write_line = dirty_line;
          dirty_line = line;
        end
      end
      if (write_line < 0) fail("fewer than two lines outside the SLC");
      run_one(dirty_line, OP_RD_UNIQUE, 3);
      cache[3][dirty_line] = CS_M;
      held = 0;
      for (int line = 0; line < 20 && held < 16; line++) begin
        if (ref_slc_valid[line] && (line_txn[line] < 0)) begin
          start_txn(free_entry(0, FirstBinvEntry - 1), line, OP_READ_ONCE, IO_PORT_ID, 0);
          held++;
        end
      end
      if (held != 16) fail($sformatf("%0d SLC lines to hold, expected 16", held));
      in_work = 0;
      for (int step = 0; (step < 400) && (in_work < held); step++) begin
        sync();
        in_work = 0;
        for (int entry = 0; entry < entries - (NUM_ENTRIES - FirstBinvEntry); entry++) begin
          if ((txn[entry].stage == ST_WORK) && (txn[entry].opcode == OP_READ_ONCE)) begin
            txn[entry].ready_at = cycle + 500;
            in_work++;
          end
        end
      end
      bypass_before = bypasses;
      start_txn(free_entry(0, FirstBinvEntry - 1), write_line, OP_WR_UNIQUE_FULL, IO_PORT_ID, 0);
      start_binv(free_entry(FirstBinvEntry, FirstMaintEntry - 1), dirty_line,
                 sf_way_of[dirty_line]);
      for (int step = 0; step < 60; step++) sync();
      if (bypasses != bypass_before + 2) begin
        fail("write or back-invalidation data with every SLC way locked did not go to memory");
      end
      for (int entry = 0; entry < entries - (NUM_ENTRIES - FirstBinvEntry); entry++) begin
        if (txn[entry].stage == ST_WORK) txn[entry].ready_at = cycle;
      end
      work_max = 12;
      mem_err_percent = 6;
      no_data_percent = 4;
      drain();
    end

    // Random traffic, mostly writes so that the set keeps evicting, with replays on
    // write-back slots and data array space
    set_knobs(70, 60, 100);
    io_percent = 45;
    run_random(4000);
    report_rows(0);
    if ((victims < 20) || (dirty_victims < 10)) fail("too few SLC victims in the random phase");
  endtask

  task automatic test_sf_victim();
    // Twenty-four lines of SF set 77: the SF set overflows and back-invalidations start
    for (int tag = 1; tag <= 24; tag++) add_line(77, tag);
    add_line(78, 30);
    set_knobs(100, 100, 70);
    internal_percent = 4;
    io_percent = 10;
    run_random(5000);
    if (binv_requests == 0) fail("no back-invalidation requested");
    if (claims == 0) fail("no claimed back-invalidation");
    $display("back-invalidations %0d, of which claims %0d, replays %0d", binv_requests, claims,
             replays);
    report_rows(0);
  endtask

  task automatic test_ecc();
    int way;
    int events;
    create_enable = 0;
    add_line(100, 1);
    add_line(100, 2);
    add_line(300, 3);
    set_knobs(100, 100, 100);
    mem_err_percent = 0;
    no_data_percent = 0;
    expect_no_ecc   = 0;

    // One SF bit: the next SF write is core 3's allocation of line 0. Reads of the set are
    // stale evictions from core 9, which take one pass and write nothing.
    arm(INJ_SF, 0);
    run_one(0, OP_RD_SHARED, 3);
    if (!pipe_cfg_inj_done_seen) fail("injection not reported done");
    way = sf_way_of[0];
    for (int repeat_read = 0; repeat_read < 2; repeat_read++) begin
      expect_event(events, 0, OP_EVICT, 9, ERR_SF_CORR, way, code_column(0), 1'b1);
      if (events != 1) fail($sformatf("corrected SF error reported %0d times on one read", events));
    end

    // A write of the way repairs it
    run_one(0, OP_RD_SHARED, 4);
    expect_event(events, 0, OP_EVICT, 9, ERR_SF_CORR, way, 0, 1'b1);
    if (events != 0) fail("SF error still reported after the way was written");

    // Two SF bits: the next write is core 5's allocation of line 1, an SLC hit without a
    // completion pass, and the read that finds the error invalidates the way, so the line is
    // untracked from then on
    run_one(1, OP_WR_UNIQUE_FULL, IO_PORT_ID);
    arm(INJ_SF, 1);
    run_one(1, OP_RD_SHARED, 5);
    if (row_count[ROW_R1] != 2) fail("the read of line 1 took a completion pass");
    way = sf_way_of[1];
    ref_sf[1] = sf_empty();
    sf_way_of[1] = -1;
    cache[5][1] = CS_I;
    expect_event(events, 1, OP_EVICT, 9, ERR_SF_UNCORR, way, code_column(0) ^ code_column(1), 1'b1);
    if (events != 1) fail("uncorrectable SF error not reported");
    expect_event(events, 1, OP_EVICT, 9, ERR_SF_UNCORR, way, 0, 1'b1);
    if (events != 0) fail("invalidated SF way still in error");

    // One tag bit: the next tag write is the fill of line 2
    arm(INJ_TAG, 0);
    run_one(2, OP_WR_UNIQUE_FULL, IO_PORT_ID);
    way = slc_way_of[2];
    expect_event(events, 2, OP_READ_ONCE, IO_PORT_ID, ERR_TAG_CORR, way, code_column(0), 1'b0);
    if (events != 1) fail("corrected tag error not reported");

    // Two tag bits: the next tag write is the refill of line 2 in its hit way, and the read
    // that finds the error sees an SLC miss
    arm(INJ_TAG, 1);
    run_one(2, OP_WR_UNIQUE_FULL, IO_PORT_ID);
    ref_slc_valid[2] = 0;
    ref_slc_dirty[2] = 0;
    slc_way_of[2] = -1;
    expect_event(events, 2, OP_READ_ONCE, IO_PORT_ID, ERR_TAG_UNCORR, way, code_column(0
                 ) ^ code_column(1), 1'b0);
    if (events != 1) fail("uncorrectable tag error not reported");
    expect_event(events, 2, OP_READ_ONCE, IO_PORT_ID, ERR_TAG_UNCORR, way, 0, 1'b0);
    if (events != 0) fail("invalidated tag way still in error");

    // Injection waits for ARM to fall before it can be armed again
    load_arming(INJ_SF, 1'b0);
    pipe_cfg_inj_done_seen = 0;
    run_one(2, OP_RD_SHARED, 6);
    run_one(2, OP_EVICT, 6);
    cfg_pipe_cfg.inj_arm = 1'b0;
    expect_no_ecc = 1;
    run_one(2, OP_READ_ONCE, IO_PORT_ID);
    expect_no_ecc = 0;
    if (pipe_cfg_inj_done_count != 5)
      fail($sformatf("%0d injections made, expected 5", pipe_cfg_inj_done_count));

    // The SLC data array's injection is not the pipeline's
    load_arming(INJ_DATA, 1'b0);
    run_one(0, OP_WR_UNIQUE_FULL, IO_PORT_ID);
    cfg_pipe_cfg.inj_arm = 1'b0;
    if (pipe_cfg_inj_done_count != 5) fail("pipeline injected for the data array");
    expect_no_ecc = 1;
    run_one(0, OP_READ_ONCE, IO_PORT_ID);
  endtask

  // ---------------------------------------------------------------------------
  // Injection armed again while ARM stays set
  // ---------------------------------------------------------------------------

  // Slots of the pass sequence, one issue cycle each from RearmFirstIssue cycles
  // after the arming. A write slot writes the chosen array of its own empty set
  // in way 0, a read slot is an SLC hit that writes neither array.
  typedef enum int {
    SLOT_WRITE,
    SLOT_READ,
    SLOT_IDLE
  } slot_e;

  localparam int RearmSlots = 8;
  localparam int RearmFirstIssue = 2;
  localparam int RearmSetBase = 600;
  localparam int RearmBefore = 3;
  localparam int RearmAfter = 7;
  localparam int NoPulse = -1000;

  int rearm_write  [RearmSlots];
  int rearm_hits   [RearmSlots];
  int rearm_done   [$];
  int inj_done_at  [$];

  function automatic slot_e rearm_slot(int slot);
    case (slot)
      0, 2, 3, 6, 7: return SLOT_WRITE;
      1, 4: return SLOT_READ;
      default: return SLOT_IDLE;
    endcase
  endfunction

  // One run of the sequence from reset, with ARM held set from the arming and a
  // second load pulse the given number of cycles after it. Gives the write cycle
  // of each write slot, the done cycles and the errors read back from each slot.
  task automatic rearm_run(lhn_inj_array_e array, int pulse);
    int armed_at;
    int entry_of[RearmSlots];
    bit pulsed;

    reset_block();
    wait_init();
    num_lines = 0;
    plru_ref.delete();
    expect_no_ecc = 1;
    for (int slot = 0; slot < RearmSlots; slot++) add_line(RearmSetBase + slot, slot + 1);

    // SF writes are allocations by SLC hits, tag writes are fills
    for (int slot = 0; slot < RearmSlots; slot++) begin
      if ((rearm_slot(slot) == SLOT_READ) ||
          ((rearm_slot(slot) == SLOT_WRITE) && (array == INJ_SF))) begin
        run_one(slot, OP_WR_UNIQUE_FULL, IO_PORT_ID);
      end
    end

    // Arming, the sequence and the second pulse
    inj_done_at.delete();
    armed_at = cycle;
    load_arming(array, 1'b0);
    for (int slot = 0; slot < RearmSlots; slot++) begin
      entry_of[slot] = -1;
      if (rearm_slot(slot) != SLOT_IDLE) begin
        lhn_opcode_e opcode;
        int          port;
        opcode = OP_READ_ONCE;
        port   = IO_PORT_ID;
        if (rearm_slot(slot) == SLOT_WRITE) begin
          opcode = (array == INJ_SF) ? OP_RD_SHARED : OP_WR_UNIQUE_FULL;
          port   = (array == INJ_SF) ? 1 : IO_PORT_ID;
        end
        entry_of[slot] = free_entry(0, FirstBinvEntry - 1);
        start_txn(entry_of[slot], slot, opcode, port, RearmFirstIssue + slot);
      end
    end
    pulsed = (pulse == NoPulse);
    fork
      begin
        if (!pulsed) begin
          while (cycle < armed_at + pulse) sync();
          cfg_pipe_cfg.inj_load = 1'b1;
          sync();
          cfg_pipe_cfg.inj_load = 1'b0;
          pulsed = 1;
        end
      end
      begin
        drain();
      end
    join
    cfg_pipe_cfg.inj_arm = 1'b0;
    if (!pulsed) fail("load pulse not given");

    // The same sequence on every run
    for (int slot = 0; slot < RearmSlots; slot++) begin
      rearm_write[slot] = -1;
      if (entry_of[slot] >= 0) begin
        if (issue_cycle[entry_of[slot]] != armed_at + RearmFirstIssue + slot)
          fail($sformatf("slot %0d issued %0d cycles after the arming", slot,
                         issue_cycle[entry_of[slot]] - armed_at));
        if (rearm_slot(slot) == SLOT_WRITE)
          rearm_write[slot] = result_cycle[entry_of[slot]] - armed_at;
      end
    end
    rearm_done.delete();
    foreach (inj_done_at[index]) rearm_done.push_back(inj_done_at[index] - armed_at);

    // One bit inverted in way 0 of each slot that took an injection
    expect_no_ecc = 0;
    for (int slot = 0; slot < RearmSlots; slot++) begin
      rearm_hits[slot] = 0;
      if (rearm_slot(slot) != SLOT_WRITE) continue;
      if (array == INJ_SF) begin
        expect_event(rearm_hits[slot], slot, OP_EVICT, 9, ERR_SF_CORR, sf_way_of[slot],
                     code_column(0), 1'b1);
      end else begin
        expect_event(rearm_hits[slot], slot, OP_READ_ONCE, IO_PORT_ID, ERR_TAG_CORR,
                     slc_way_of[slot], code_column(0), 1'b0);
      end
    end
    expect_no_ecc = 1;
  endtask

  // Expected injections of one run. The arming comes before every write, and the
  // pulse starts a new arming that the next write in or after its cycle takes.
  function automatic void rearm_check(lhn_inj_array_e array, int pulse, string label);
    bit used;
    bit pending_pulse;
    int expected_done[$];
    string made;
    string seen;
    string wanted;
    used = 0;
    pending_pulse = (pulse != NoPulse);
    made = "";
    for (int slot = 0; slot < RearmSlots; slot++) begin
      bit inject;
      if (rearm_slot(slot) != SLOT_WRITE) continue;
      if (pending_pulse && (pulse <= rearm_write[slot])) begin
        used = 0;
        pending_pulse = 0;
      end
      inject = !used;
      used = 1;
      if (inject) expected_done.push_back(rearm_write[slot] + 1);
      if (rearm_hits[slot] != int'(inject)) begin
        fail($sformatf("%s %s: slot %0d, written %0d cycles after the arming, read back %0d errors, expected %0d",
                       array.name(), label, slot, rearm_write[slot], rearm_hits[slot],
                       int'(inject)));
      end
      if (rearm_hits[slot] != 0) made = {made, $sformatf(" %0d", rearm_write[slot])};
    end
    seen   = "";
    wanted = "";
    foreach (rearm_done[index]) seen = {seen, $sformatf(" %0d", rearm_done[index])};
    foreach (expected_done[index]) wanted = {wanted, $sformatf(" %0d", expected_done[index])};
    if (seen != wanted) begin
      fail($sformatf("%s %s: done at cycles%s after the arming, expected%s", array.name(), label,
                     seen, wanted));
    end
    $display("%s %s: injections written at cycles%s after the arming", array.name(), label, made);
  endfunction

  task automatic test_inj_rearm();
    lhn_inj_array_e arrays[2];
    arrays[0] = INJ_SF;
    arrays[1] = INJ_TAG;
    create_enable = 0;
    set_knobs(100, 100, 100);
    mem_err_percent = 0;
    no_data_percent = 0;
    foreach (arrays[index]) begin
      int first;

      // Without a second pulse the first write takes the only injection
      rearm_run(arrays[index], NoPulse);
      rearm_check(arrays[index], NoPulse, "no pulse");
      if (rearm_done.size() == 0) begin
        fail($sformatf("%s: no injection made, so the pulse runs cannot be placed",
                       arrays[index].name()));
        continue;
      end
      first = rearm_done[0] - 1;

      // The pulse from a few cycles before that injection to a few after it
      for (int offset = -RearmBefore; offset <= RearmAfter; offset++) begin
        rearm_run(arrays[index], first + offset);
        rearm_check(arrays[index], first + offset,
                    $sformatf("pulse at injection %s%0d", (offset < 0) ? "-" : "+",
                              (offset < 0) ? -offset : offset));
      end
    end
  endtask

  // SF way lost between the lookup and the completion pass. Rows W2, W3 and A2
  // must still do the work that their lookup planned, and rows W4 and A3 are
  // run the same way for contrast.
  typedef struct {
    lhn_opcode_e opcode;
    int          port;
    bit          owned;
    row_e        row;
  } lost_case_t;

  task automatic test_sf_lost();
    lost_case_t cases[5];
    cases[0] = '{OP_WR_UNIQUE_PTL, IO_PORT_ID, 1'b0, ROW_W2};
    cases[1] = '{OP_WR_UNIQUE_PTL, IO_PORT_ID, 1'b1, ROW_W3};
    cases[2] = '{OP_ATOMIC, 3, 1'b0, ROW_A2};
    cases[3] = '{OP_WR_UNIQUE_PTL, IO_PORT_ID, 1'b1, ROW_W4};
    cases[4] = '{OP_ATOMIC, 3, 1'b1, ROW_A3};
    create_enable = 0;
    set_knobs(100, 100, 100);
    mem_err_percent = 0;
    no_data_percent = 0;
    expect_no_ecc   = 0;
    foreach (cases[index]) add_line(400 + 7 * index, 20 + index);

    foreach (cases[index]) begin
      lost_case_t c;
      int         entry;
      int         way;
      int         events;
      int         row_before;
      c = cases[index];

      // Holders: S(1, 2), O(1, 2) or U(1). Row W2 finds the line in the SLC.
      if (index == 0) run_one(index, OP_WR_UNIQUE_FULL, IO_PORT_ID);
      if (c.owned) begin
        run_one(index, OP_RD_UNIQUE, 1);
        cache[1][index] = CS_M;
        if (c.row != ROW_W4) run_one(index, OP_RD_SHARED, 2);
      end else begin
        run_one(index, OP_RD_SHARED, 1);
        run_one(index, OP_RD_SHARED, 2);
      end

      // The lookup runs, then the stored code word of the line's way loses two bits
      row_before = row_count[c.row];
      entry = free_entry(0, FirstBinvEntry - 1);
      way = sf_way_of[index];
      start_txn(entry, index, c.opcode, c.port, 0);
      do sync(); while (!((txn[entry].stage == ST_WORK) && (txn[entry].kind == PASS_COMPLETE)));
      txn[entry].ready_at = cycle + 4;
      sync();
      if (row_count[c.row] != row_before + 1)
        fail($sformatf("lookup did not take row %s", c.row.name()));
      sf_events.delete();
      corrupt_sf(line_addr[index], way, SF_CODE_WIDTH'(2'b11));
      drain();
      repeat (2) sync();

      // The completion pass reports the lost way once
      events = check_events(sf_events, index, c.opcode, c.port, ERR_SF_UNCORR, way,
                            code_column(0) ^ code_column(1), 1'b1);
      if (events != 1)
        fail($sformatf("row %s: lost SF way reported %0d times", c.row.name(), events));
      if (ref_sf[index].state != SF_I) fail($sformatf("row %s: SF not left in I", c.row.name()));
      $display("row %s: lost SF way %0d reported, completion checked", c.row.name(), way);
    end
    report_rows(0);
  endtask

  // Stored SF code word flipped in place, as a fault after its last write would
  logic [LINE_ADDR_WIDTH-1:0] corrupt_line;
  int                         corrupt_way;
  logic [  SF_CODE_WIDTH-1:0] corrupt_mask;
  event                       corrupt_now;

  task automatic corrupt_sf(logic [LINE_ADDR_WIDTH-1:0] line, int way,
                            logic [SF_CODE_WIDTH-1:0] mask);
    corrupt_line = line;
    corrupt_way  = way;
    corrupt_mask = mask;
    ->corrupt_now;
    #1;
  endtask

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_corrupt_bank
    for (genvar way = 0; way < SF_WAYS; way++) begin : g_corrupt_way
      always @(corrupt_now) begin
        if ((bank_of(corrupt_line) == BANK_WIDTH'(bank)) && (corrupt_way == way)) begin
          u_dut.u_arrays.g_bank[bank].g_sf_way[way].u_sf_ram.g_flop.memory_q[
              corrupt_line[SF_SET_WIDTH-1:BANK_WIDTH]] ^= corrupt_mask;
        end
      end
    end
  end

  // This testbench issues no walk pass
  always @(posedge clk) begin
    if (rst_n && pipe_maint_walk_valid) begin
      fail("walk set reported without a walk pass");
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (pipe_cfg_inj_done) begin
        pipe_cfg_inj_done_seen  <= 1'b1;
        pipe_cfg_inj_done_count <= pipe_cfg_inj_done_count + 1;
        inj_done_at.push_back(cycle);
      end
      if (pipe_cfg_sf_uncorr_event.valid) sf_events.push_back(pipe_cfg_sf_uncorr_event);
      if (pipe_cfg_sf_corr_event.valid) sf_events.push_back(pipe_cfg_sf_corr_event);
      if (pipe_cfg_tag_uncorr_event.valid) tag_events.push_back(pipe_cfg_tag_uncorr_event);
      if (pipe_cfg_tag_corr_event.valid) tag_events.push_back(pipe_cfg_tag_corr_event);
    end
  end

  // A write of INJ_CTRL with ARM = 1, with the load pulse in the first cycle of the arming
  task automatic load_arming(lhn_inj_array_e array, bit double_bit);
    cfg_pipe_cfg.inj_arm    = 1'b1;
    cfg_pipe_cfg.inj_array  = array;
    cfg_pipe_cfg.inj_double = double_bit;
    cfg_pipe_cfg.inj_load   = 1'b1;
    fork
      begin
        @(negedge clk);
        cfg_pipe_cfg.inj_load = 1'b0;
      end
    join_none
  endtask

  task automatic arm(lhn_inj_array_e array, bit double_bit);
    load_arming(array, double_bit);
    pipe_cfg_inj_done_seen = 0;
    fork
      begin
        wait (pipe_cfg_inj_done);
        @(negedge clk);
        cfg_pipe_cfg.inj_arm = 1'b0;
      end
    join_none
  endtask

  // One request, then the number of events of the class seen, each checked
  function automatic int check_events(lhn_ras_event_t events[$], int line, lhn_opcode_e opcode,
                                      int port, lhn_err_class_e err_class, int way,
                                      logic [6:0] syndrome, bit sf_array);
    int count;
    count = 0;
    while (events.size() > 0) begin
      lhn_ras_event_t ev;
      ev = events.pop_front();
      if (ev.err_class != err_class) begin
        fail($sformatf("ECC event class %s, expected %s", ev.err_class.name(), err_class.name()));
        continue;
      end
      count += 1 + int'(ev.extra);
      if (int'(ev.way) != way) fail($sformatf("ECC event way %0d, expected %0d", ev.way, way));
      if (ev.syndrome != {1'b0, syndrome})
        fail($sformatf("ECC event syndrome %h, expected %h", ev.syndrome, syndrome));
      if (ev.addr != {line_addr[line], 6'b0}) fail("ECC event address");
      if (ev.set != (sf_array ? sf_set_of(
              line_addr[line]
          ) : SF_SET_WIDTH'(slc_set_of(
              line_addr[line]
          ))))
        fail("ECC event set");
      if (ev.slice != strap_slice_id) fail("ECC event slice");
      if (int'(ev.port) != port) fail("ECC event port");
      if (ev.opcode != opcode) fail("ECC event opcode");
    end
    return count;
  endfunction

  task automatic expect_event(output int count, input int line, input lhn_opcode_e opcode,
                              input int port, input lhn_err_class_e err_class, input int way,
                              input logic [6:0] syndrome, input bit sf_array);
    sf_events.delete();
    tag_events.delete();
    run_one(line, opcode, port);
    repeat (2) sync();
    if (sf_array) begin
      count = check_events(sf_events, line, opcode, port, err_class, way, syndrome, 1'b1);
      if (tag_events.size() != 0) fail("tag event during an SF error check");
    end else begin
      count = check_events(tag_events, line, opcode, port, err_class, way, syndrome, 1'b0);
      if (sf_events.size() != 0) fail("SF event during a tag error check");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Initialization and latency
  // ---------------------------------------------------------------------------

  task automatic test_init();
    int waited;
    // A reset in the middle of initialization starts it again
    repeat (200) sync();
    if (pipe_init_done) fail("initialization done after 200 cycles");
    rst_n = 1'b0;
    sync();
    rst_n  = 1'b1;
    waited = 0;
    while (!pipe_init_done) begin
      sync();
      waited++;
      if (waited > 2000) $fatal(1, "initialization never finished");
    end
    $display("initialization took %0d cycles after reset", waited);
    if ((waited < 512) || (waited > 600)) fail($sformatf("initialization took %0d cycles", waited));
    last_progress = cycle;

    // Every set reads back empty with good check bits
    expect_no_ecc = 1;
    for (int index = 0; index < 48; index++) begin
      add_line(1 + index * 41, int'($urandom_range(1, 1000)));
    end
    add_line(0, 0);
    add_line(SF_SETS - 1, 0);
    for (int line = 0; line < num_lines; line++) begin
      start_txn(free_entry(0, FirstBinvEntry - 1), line, OP_READ_ONCE, IO_PORT_ID, 0);
      if (line % 16 == 15) drain();
    end
    drain();
    if (row_count[ROW_O1] != num_lines) fail("a read after initialization found a line");
  endtask

  task automatic test_latency();
    int to_result;
    int to_read;
    add_line(200, 1);
    set_knobs(100, 100, 100);
    create_enable = 0;
    run_one(0, OP_WR_UNIQUE_FULL, IO_PORT_ID);

    // SLC-hit RD_SHARED in SF state I
    run_one(0, OP_RD_SHARED, 7);
    to_result = result_cycle[line_txn_last] - issue_cycle[line_txn_last];
    to_read   = read_cycle[line_txn_last] - issue_cycle[line_txn_last];
    $display("SLC-hit RD_SHARED: pass to result %0d cycles, pass to data array read %0d cycles",
             to_result, to_read);
    if (row_count[ROW_R1] != 1) fail("latency read was not an SLC hit in SF state I");
    if (to_result > 5) fail("result later than 5 cycles after the pass");
    if (to_read > 4) fail("data array read later than the 4-cycle budget");
  endtask

  // ---------------------------------------------------------------------------
  // Report
  // ---------------------------------------------------------------------------

  function automatic void report_rows(bit require_all);
    string line;
    line = "rows:";
    for (int row = 0; row < ROW_COUNT; row++) begin
      row_e name;
      name = row_e'(row);
      line = {line, $sformatf(" %s=%0d", name.name(), row_count[row])};
    end
    $display("%s", line);
    for (int row = 0; row < ROW_COUNT; row++) begin
      row_e name;
      name = row_e'(row);
      if (require_all && (row_count[row] == 0))
        fail($sformatf("row %s never reached", name.name()));
    end
    $display(
        "memory read errors %0d, forwards without data %0d, replays %0d, victims %0d (dirty %0d), bypasses %0d",
        fail_count[FAIL_MEM_READ], fail_count[FAIL_FWD_NO_DATA], replays, victims, dirty_victims,
        bypasses);
    if (require_all && ((fail_count[FAIL_MEM_READ] == 0) || (fail_count[FAIL_FWD_NO_DATA] == 0))) begin
      fail("failure cases never reached");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Main
  // ---------------------------------------------------------------------------

  initial begin
    string test;
    int    seed;
    // A run-time bound keeps the model's loops over entries rolled up
    entries = NUM_ENTRIES;
    ways = SF_WAYS;
    errors = 0;
    cycle = 0;
    finished = 0;
    num_lines = 0;
    new_percent = 40;
    io_percent = 20;
    internal_percent = 12;
    mem_err_percent = 6;
    no_data_percent = 4;
    work_max = 12;
    self_lock_percent = 30;
    expect_no_ecc = 1;
    create_enable = 0;
    issue_enable = 1;
    strap_slice_id = 2'd2;
    if (!$value$plusargs("test=%s", test)) test = "table";
    trace = $test$plusargs("trace");
    model_running = 1;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_block();
    if (test == "init") begin
      test_init();
    end else begin
      wait_init();
      case (test)
        "table": test_table();
        "hazard": test_hazard();
        "slc_victim": test_slc_victim();
        "sf_victim": test_sf_victim();
        "ecc": test_ecc();
        "sf_lost": test_sf_lost();
        "inj_rearm": test_inj_rearm();
        "latency": test_latency();
        default: fail({"unknown test ", test});
      endcase
    end
    repeat (5) @(negedge clk);
    $display("%0d transactions, %0d cycles", finished, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

  // The tracker model runs once per cycle after reset
  initial begin
    wait (model_running);
    forever tick();
  end

  // Cycle limit for every test
  initial begin
    #50_000_000;
    $fatal(1, "watchdog: simulation time limit");
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
