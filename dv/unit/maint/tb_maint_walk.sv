// -----------------------------------------------------------------------------
// tb_maint_walk.sv
// Maintenance walk against pipeline, tracker and memory stand-ins
// -----------------------------------------------------------------------------

// Stand-ins read only the fields of the records they need
/* verilator lint_off UNUSEDSIGNAL */
// Stand-in processes keep their scratch values in blocking assignments
/* verilator lint_off BLKSEQ */

module tb_maint_walk;
  import lhn_pkg::*;

  localparam int WatchdogCycles = 3_000_000;
  localparam int TagValues = 64;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                                          clk;
  logic                                          rst_n;
  logic           [          SLICE_ID_WIDTH-1:0] slice_id;
  lhn_slice_cfg_t                                cfg;
  logic                                          trk_pass_valid;
  lhn_pipe_busy_t                                pipe_busy;
  logic                                          walk_pass_valid;
  lhn_pass_t                                     walk_pass;
  logic                                          walk_set_valid;
  lhn_walk_set_t                                 walk_set;
  logic                                          hold_valid;
  logic           [SLC_SET_WIDTH-BANK_WIDTH-1:0] hold_group;
  logic                                          stall;
  logic           [               NUM_BANKS-1:0] bank_block;
  logic                                          window;
  logic                                          pass_armed;
  logic                                          req_valid;
  logic           [         LINE_ADDR_WIDTH-1:0] req_line;
  logic                                          req_inv;
  logic                                          req_ready;
  logic                                          maint_idle;
  logic                                          drain_mark;
  logic                                          drained;
  logic                                          busy;
  logic                                          done;
  logic           [             SLC_SET_WIDTH:0] walked;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  lhn_maint_walk u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .strap_slice_id       (slice_id),
      .cfg_maint_cfg        (cfg),
      .trk_pipe_pass_valid  (trk_pass_valid),
      .pipe_maint_busy      (pipe_busy),
      .maint_pipe_pass_valid(walk_pass_valid),
      .maint_pipe_pass      (walk_pass),
      .pipe_maint_walk_valid(walk_set_valid),
      .pipe_maint_walk      (walk_set),
      .maint_trk_hold_valid (hold_valid),
      .maint_trk_hold_group (hold_group),
      .maint_trk_stall      (stall),
      .maint_trk_bank_block (bank_block),
      .trk_maint_window     (window),
      .maint_trk_pass_armed (pass_armed),
      .maint_trk_req_valid  (req_valid),
      .maint_trk_req_line   (req_line),
      .maint_trk_req_inv    (req_inv),
      .trk_maint_req_ready  (req_ready),
      .trk_maint_idle       (maint_idle),
      .maint_mem_drain_mark (drain_mark),
      .mem_maint_drained    (drained),
      .maint_cfg_busy       (busy),
      .maint_cfg_done       (done),
      .maint_cfg_walked     (walked)
  );

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  int errors;
  int cycle;
  int last_groups;
  int last_passes;

  function automatic int urand(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  task automatic fail(input string message);
    errors++;
    $display("ERROR at cycle %0d: %0s", cycle, message);
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // ---------------------------------------------------------------------------
  // Array contents, fixed during a walk
  // ---------------------------------------------------------------------------

  bit                                slc_valid[SLC_SETS][SLC_WAYS];
  bit                                slc_dirty[SLC_SETS][SLC_WAYS];
  bit            [SLC_TAG_WIDTH-1:0] slc_tag  [SLC_SETS][SLC_WAYS];
  bit                                sf_valid [ SF_SETS][ SF_WAYS];
  lhn_sf_state_e                     sf_state [ SF_SETS][ SF_WAYS];
  bit            [ SF_TAG_WIDTH-1:0] sf_tag   [ SF_SETS][ SF_WAYS];

  // Slice of a line by the address map, XOR of PA[7+2k:6+2k] for k = 0 to 20
  function automatic int map_slice(input logic [LINE_ADDR_WIDTH-1:0] line);
    logic [1:0] fold;
    fold = '0;
    for (int k = 0; k < LINE_ADDR_WIDTH / 2; k++) fold ^= line[2*k+:2];
    return int'(fold);
  endfunction

  // Tags are drawn from a few values, so that ranges cut through the lines.
  // Two tag bits are then set so that every line belongs to the slice.
  task automatic fill_arrays(input int percent);
    lhn_sf_state_e states[3] = '{SF_S, SF_O, SF_U};
    for (int set = 0; set < SLC_SETS; set++) begin
      for (int way = 0; way < SLC_WAYS; way++) begin
        slc_valid[set][way] = urand(100) < percent;
        slc_dirty[set][way] = urand(2) == 0;
        slc_tag[set][way]   = SLC_TAG_WIDTH'(urand(TagValues));
        slc_tag[set][way][1:0] ^= 2'(map_slice(
            {slc_tag[set][way], SLC_SET_WIDTH'(set)}
        ) ^ int'(slice_id));
      end
    end
    for (int set = 0; set < SF_SETS; set++) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        sf_valid[set][way] = urand(100) < percent;
        sf_state[set][way] = sf_valid[set][way] ? states[urand(3)] : SF_I;
        sf_tag[set][way]   = SF_TAG_WIDTH'(urand(TagValues));
        sf_tag[set][way][2:1] ^= 2'(map_slice(
            {sf_tag[set][way], SF_SET_WIDTH'(set)}
        ) ^ int'(slice_id));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Pipeline stand-in: P1 to P4, and the set read by a walk pass in P3
  // ---------------------------------------------------------------------------

  logic [                4:1]                      stage_valid;
  logic [                4:1]                      stage_walk;
  logic [                4:1][LINE_ADDR_WIDTH-1:0] stage_line;
  logic [LINE_ADDR_WIDTH-1:0]                      trk_pass_line;

  always_comb begin
    pipe_busy = '0;
    for (int slot = 0; slot < 3; slot++) begin
      pipe_busy.set_valid[slot] = stage_valid[slot+1];
      pipe_busy.set[slot]       = slc_set_of(stage_line[slot+1]);
    end
    if (stage_valid[3]) begin
      pipe_busy.bank_block = NUM_BANKS'(1) << bank_of(stage_line[3]);
    end
  end

  always_comb begin
    int sf_set;
    int slc_set;
    walk_set_valid     = stage_valid[3] && stage_walk[3];
    walk_set           = '0;
    walk_set.line_addr = stage_line[3];
    sf_set             = int'(sf_set_of(stage_line[3]));
    slc_set            = int'(slc_set_of(stage_line[3]));
    for (int way = 0; way < SF_WAYS; way++) begin
      walk_set.sf_valid[way]       = sf_valid[sf_set][way];
      walk_set.sf_entry[way].state = sf_state[sf_set][way];
      walk_set.sf_entry[way].tag   = sf_tag[sf_set][way];
    end
    for (int way = 0; way < SLC_WAYS; way++) begin
      walk_set.slc_valid[way]     = slc_valid[slc_set][way];
      walk_set.slc_tag[way].valid = slc_valid[slc_set][way];
      walk_set.slc_tag[way].dirty = slc_dirty[slc_set][way];
      walk_set.slc_tag[way].tag   = slc_tag[slc_set][way];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
      stage_walk  <= '0;
    end else begin
      stage_valid <= {stage_valid[3:1], trk_pass_valid || walk_pass_valid};
      stage_walk  <= {stage_walk[3:1], walk_pass_valid};
      stage_line  <= {stage_line[3:1], walk_pass_valid ? walk_pass.line_addr : trk_pass_line};
    end
  end

  // Pass rules at the pipeline input
  always @(posedge clk) begin
    if (rst_n && (trk_pass_valid || walk_pass_valid)) begin
      logic [LINE_ADDR_WIDTH-1:0] line;
      line = walk_pass_valid ? walk_pass.line_addr : trk_pass_line;
      if (trk_pass_valid && walk_pass_valid) fail("walk pass issued with a tracker pass");
      if (pipe_busy.bank_block[bank_of(line)]) fail("pass to the bank that P4 writes");
      for (int slot = 0; slot < 3; slot++) begin
        if (pipe_busy.set_valid[slot] && (pipe_busy.set[slot] == slc_set_of(line))) begin
          fail($sformatf("pass to busy set %0d", slc_set_of(line)));
        end
      end
    end
  end

  // SLC and SF sets read by walk passes
  int visited[SLC_SETS];
  int sf_visited[SF_SETS];

  always @(posedge clk) begin
    if (rst_n && walk_pass_valid) begin
      visited[slc_set_of(walk_pass.line_addr)]++;
      sf_visited[sf_set_of(walk_pass.line_addr)]++;
    end
  end

  // ---------------------------------------------------------------------------
  // Tracker stand-in
  // ---------------------------------------------------------------------------

  int trk_load;
  int window_left;
  int window_total;
  bit window_forced;
  int stalls;
  logic [SLC_SET_WIDTH-BANK_WIDTH-1:0] last_hold_group;
  logic last_hold_valid;

  // A pick in cycle c is on the pass register in c + 1. The pick avoids the
  // held set, the blocked banks and the sets that will still be busy.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_pass_valid <= 1'b0;
      trk_pass_line  <= '0;
    end else begin
      logic [LINE_ADDR_WIDTH-1:0] line;
      logic                       pick;
      line = LINE_ADDR_WIDTH'(urand(1 << 20));
      pick = (urand(100) < trk_load) && !stall && !bank_block[bank_of(line)];
      if (hold_valid && (line[SLC_SET_WIDTH-1:BANK_WIDTH] == hold_group)) pick = 1'b0;
      if (stage_valid[1] && (slc_set_of(stage_line[1]) == slc_set_of(line))) pick = 1'b0;
      if (stage_valid[2] && (slc_set_of(stage_line[2]) == slc_set_of(line))) pick = 1'b0;
      if (trk_pass_valid && (slc_set_of(trk_pass_line) == slc_set_of(line))) pick = 1'b0;
      if (walk_pass_valid && (slc_set_of(walk_pass.line_addr) == slc_set_of(line))) pick = 1'b0;
      if (stage_valid[2] && (bank_of(stage_line[2]) == bank_of(line))) pick = 1'b0;
      trk_pass_valid <= pick;
      trk_pass_line  <= line;
      if (stall) stalls++;
    end
  end

  // Entries of the held group keep the window open for a few cycles after each hold
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window          <= 1'b0;
      window_left     <= 0;
      last_hold_valid <= 1'b0;
      last_hold_group <= '0;
    end else begin
      last_hold_valid <= hold_valid;
      last_hold_group <= hold_group;
      if (hold_valid && (!last_hold_valid || (last_hold_group != hold_group)) && (trk_load != 0)) begin
        window_left = urand(4) == 0 ? 1 + urand(12) : 0;
        window_total += window_left;
      end
      window <= hold_valid && ((window_left > 0) || window_forced);
      if (window_left > 0) window_left--;
    end
  end

  always @(posedge clk) begin
    if (rst_n && walk_pass_valid && window) begin
      fail("walk pass issued while the held group has entries in flight");
    end
  end

  // Two maintenance entries, each busy for a while after it is taken
  int entry_left[MAINT_ENTRIES];
  int ready_percent;
  int taken[logic [LINE_ADDR_WIDTH-1:0]];
  int taken_count;

  always_comb begin
    maint_idle = 1'b1;
    for (int index = 0; index < MAINT_ENTRIES; index++) begin
      if (entry_left[index] != 0) maint_idle = 1'b0;
    end
  end

  always @(negedge clk) begin
    logic free;
    free = 1'b0;
    for (int index = 0; index < MAINT_ENTRIES; index++) begin
      if (entry_left[index] == 0) free = 1'b1;
    end
    req_ready <= rst_n && req_valid && free && (urand(100) < ready_percent);
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < MAINT_ENTRIES; index++) entry_left[index] <= 0;
    end else begin
      logic placed;
      placed = 1'b0;
      for (int index = 0; index < MAINT_ENTRIES; index++) begin
        if (entry_left[index] != 0) begin
          entry_left[index] <= entry_left[index] - 1;
        end else if (req_ready && !placed) begin
          entry_left[index] <= 2 + urand(25);
          placed = 1'b1;
        end
      end
      if (req_ready) begin
        if (req_inv != (cfg.maint_op != MAINT_CLEAN)) fail("request kind does not follow OP");
        if (taken.exists(req_line)) taken[req_line]++;
        else taken[req_line] = 1;
        taken_count++;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Memory stand-in: the marked writes take a while to answer
  // ---------------------------------------------------------------------------

  int   drain_left;
  bit   marked;
  logic done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_left <= 0;
      marked     <= 1'b0;
    end else if (cfg.maint_start) begin
      marked <= 1'b0;
    end else if (drain_mark) begin
      drain_left <= urand(60);
      marked     <= 1'b1;
      if (!maint_idle || req_valid) fail("drain marked before the last entry left");
    end else if (drain_left > 0) begin
      drain_left <= drain_left - 1;
    end
  end

  assign drained = (drain_left == 0);

  always @(posedge clk) begin
    done_q <= done;
    if (rst_n && done && !done_q && (!marked || (drain_left != 0))) begin
      fail($sformatf(
           "done before the marked writes drained (marked %0d, left %0d)", marked, drain_left));
    end
  end

  // ---------------------------------------------------------------------------
  // Operations
  // ---------------------------------------------------------------------------

  function automatic bit in_range(input logic [LINE_ADDR_WIDTH-1:0] line, input lhn_maint_op_e op,
                                  input logic [LINE_ADDR_WIDTH-1:0] base,
                                  input logic [LINE_ADDR_WIDTH-1:0] limit);
    return (op == MAINT_FLUSH) || ((line >= base) && (line < limit));
  endfunction

  // Every line that the walk must hand to an entry, counted per candidate
  function automatic void expected_lines(
      input lhn_maint_op_e op, input logic [LINE_ADDR_WIDTH-1:0] base,
      input logic [LINE_ADDR_WIDTH-1:0] limit, ref int expected[logic [LINE_ADDR_WIDTH-1:0]]);
    bit invalidate;
    invalidate = (op != MAINT_CLEAN);
    expected.delete();
    for (int set = 0; set < SLC_SETS; set++) begin
      for (int way = 0; way < SLC_WAYS; way++) begin
        logic [LINE_ADDR_WIDTH-1:0] line;
        line = {slc_tag[set][way], SLC_SET_WIDTH'(set)};
        if (slc_valid[set][way] && (invalidate || slc_dirty[set][way]) && in_range(
                line, op, base, limit
            )) begin
          if (expected.exists(line)) expected[line]++;
          else expected[line] = 1;
        end
      end
    end
    for (int set = 0; set < SF_SETS; set++) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        logic [LINE_ADDR_WIDTH-1:0] line;
        line = {sf_tag[set][way], SF_SET_WIDTH'(set)};
        if (sf_valid[set][way] && (invalidate || (sf_state[set][way] != SF_S)) && in_range(
                line, op, base, limit
            )) begin
          if (expected.exists(line)) expected[line]++;
          else expected[line] = 1;
        end
      end
    end
  endfunction

  // Set indices the walk must read: whole groups, from the group of the
  // slice's first line in the range to that of its last, wrapping. A FLUSH, a
  // range that spans the index space or one whose indices wrap inside one
  // group reads every group. The lines are found by a search here. Halves
  // gets bit h set when SF sets t + 1,024 * h must be read, which is both
  // halves unless every line of the slice in the range lies in one half.
  function automatic int expected_sets(
      input lhn_maint_op_e op, input logic [LINE_ADDR_WIDTH-1:0] base,
      input logic [LINE_ADDR_WIDTH-1:0] limit, output bit sets[SLC_SETS], output int halves);
    longint first;
    longint last;
    int     first_set;
    int     last_set;
    int     groups;
    foreach (sets[set]) sets[set] = 1'b0;
    halves = 3;
    if (op == MAINT_FLUSH) begin
      foreach (sets[set]) sets[set] = 1'b1;
      return SLC_SETS / 4;
    end
    first = -1;
    last  = -1;
    for (
        longint line = longint'(base); line < longint'(limit) && line < longint'(base) + 8; line++
    ) begin
      if (map_slice(LINE_ADDR_WIDTH'(line)) == int'(slice_id)) begin
        first = line;
        break;
      end
    end
    for (
        longint line = longint'(limit) - 1;
        line >= longint'(base) && line >= longint'(limit) - 8;
        line--
    ) begin
      if (map_slice(LINE_ADDR_WIDTH'(line)) == int'(slice_id)) begin
        last = line;
        break;
      end
    end
    if (first < 0) return 0;
    if (last - first < longint'(SLC_SETS)) begin
      halves = 0;
      for (longint line = first; line <= last; line++) begin
        if (map_slice(LINE_ADDR_WIDTH'(line)) == int'(slice_id)) begin
          halves |= 1 << int'((line / longint'(SLC_SETS)) % 2);
        end
      end
    end
    first_set = int'(first % longint'(SLC_SETS));
    last_set  = int'(last % longint'(SLC_SETS));
    if ((last - first >= longint'(SLC_SETS)) || ((first_set / 4 == last_set / 4) && (last_set < first_set))) begin
      groups = SLC_SETS / 4;
    end else begin
      groups = ((last_set / 4 - first_set / 4 + SLC_SETS / 4) % (SLC_SETS / 4)) + 1;
    end
    for (int group = 0; group < groups; group++) begin
      for (int bank = 0; bank < 4; bank++) sets[((first_set/4+group)%(SLC_SETS/4))*4+bank] = 1'b1;
    end
    return groups;
  endfunction

  task automatic run_op(input lhn_maint_op_e op, input logic [LINE_ADDR_WIDTH-1:0] base,
                        input logic [LINE_ADDR_WIDTH-1:0] limit, input bit empty,
                        output int cycles);
    int expected[logic [LINE_ADDR_WIDTH-1:0]];
    bit sets[SLC_SETS];
    int groups;
    int halves;
    int passes;
    int start_cycle;
    expected_lines(op, base, limit, expected);
    groups = empty ? 0 : expected_sets(op, base, limit, sets, halves);
    if (empty) foreach (sets[set]) sets[set] = 1'b0;
    passes = (halves == 3) ? 2 : 1;
    last_groups = groups;
    last_passes = passes;
    taken.delete();
    taken_count = 0;
    foreach (visited[set]) visited[set] = 0;
    foreach (sf_visited[set]) sf_visited[set] = 0;

    @(negedge clk);
    cfg.maint_start = 1'b1;
    cfg.maint_op    = op;
    cfg.maint_base  = base;
    cfg.maint_limit = limit;
    start_cycle     = cycle;
    @(negedge clk);
    cfg.maint_start = 1'b0;
    if (!busy || done) fail("not busy after the start");
    while (!done) @(negedge clk);

    cycles = cycle - start_cycle;
    $display(
        "%0s slice %0d base %0h limit %0h: %0d groups, %0d passes per index, %0d entries in %0d cycles, %0d stall cycles",
        op.name(), slice_id, base, limit, groups, passes, taken_count, cycles, stalls);
    if (busy) fail("busy and done together");
    if (walked != (SLC_SET_WIDTH + 1)'(4 * groups)) begin
      fail($sformatf("%0d set indices walked, %0d expected", walked, 4 * groups));
    end
    foreach (sets[set]) begin
      if (visited[set] != (sets[set] ? passes : 0)) begin
        fail($sformatf(
             "set %0d read by %0d walk passes, %0d expected",
             set,
             visited[set],
             sets[set] ? passes : 0
             ));
      end
      for (int half = 0; half < 2; half++) begin
        int sf_set;
        int sf_expected;
        sf_set = half * SLC_SETS + set;
        sf_expected = (sets[set] && ((halves >> half) & 1) != 0) ? 1 : 0;
        if (sf_visited[sf_set] != sf_expected) begin
          fail($sformatf(
               "SF set %0d read by %0d walk passes, %0d expected",
               sf_set,
               sf_visited[sf_set],
               sf_expected
               ));
        end
      end
    end
    foreach (expected[line]) begin
      if (!taken.exists(line) || (taken[line] != expected[line])) begin
        fail($sformatf(
             "line %0h: %0d entries expected, %0d made",
             line,
             expected[line],
             taken.exists(
                 line
             ) ? taken[line] : 0
             ));
      end
    end
    foreach (taken[line]) begin
      if (!expected.exists(line)) fail($sformatf("line %0h: entry made outside the walk", line));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  int seed;
  int cycles;

  // An idle slice walks a group of four set indices in 14 cycles with two
  // passes per index and in 10 with one, and ends within 100 more
  localparam int GroupCyclesTwo = 14;
  localparam int GroupCyclesOne = 10;

  task automatic check_idle_time(input int walk_cycles);
    int group_cycles;
    group_cycles = (last_passes == 2) ? GroupCyclesTwo : GroupCyclesOne;
    if ((walk_cycles < group_cycles * last_groups) ||
        (walk_cycles > group_cycles * last_groups + 100)) begin
      fail($sformatf(
           "idle walk of %0d groups, %0d passes per index, took %0d cycles",
           last_groups,
           last_passes,
           walk_cycles
           ));
    end
  endtask

  // A held group whose entry never finishes, as after a COMP_ACK that never
  // comes, keeps the walk waiting with no pass issued until the entry goes
  task automatic missing_ack_wait(input int wait_cycles);
    logic [LINE_ADDR_WIDTH-1:0] line;
    logic [SLC_SET_WIDTH-BANK_WIDTH-1:0] group;
    fill_arrays(0);
    line  = LINE_ADDR_WIDTH'(urand(1 << 20)) << 2;
    group = line[SLC_SET_WIDTH-1:BANK_WIDTH];
    foreach (visited[set]) visited[set] = 0;
    window_forced = 1'b1;
    @(negedge clk);
    cfg.maint_start = 1'b1;
    cfg.maint_op    = MAINT_CLEAN_INV;
    cfg.maint_base  = line;
    cfg.maint_limit = line + 4;
    @(negedge clk);
    cfg.maint_start = 1'b0;
    repeat (wait_cycles) @(negedge clk);
    if (!busy || done || (walked != 0)) begin
      fail(
          $sformatf(
          "walk did not wait on the held group (busy %0d, done %0d, walked %0d)", busy, done, walked
          ));
    end
    if (!hold_valid || (hold_group != group)) fail("held group released while its entry is live");
    foreach (visited[set]) begin
      if (visited[set] != 0) fail($sformatf("set %0d read while the held group waited", set));
    end
    window_forced = 1'b0;
    while (!done) @(negedge clk);
    if (walked != (SLC_SET_WIDTH + 1)'(4))
      fail($sformatf("%0d set indices walked, 4 expected", walked));
    $display("held group waited %0d cycles and the walk then finished", wait_cycles);
  endtask

  // One line, one 4 KiB page, a range across the end of the index space, a
  // range of exactly the index space and one whose indices wrap inside a group
  task automatic range_walks(input lhn_maint_op_e op, input bit idle);
    logic [LINE_ADDR_WIDTH-1:0] page;
    logic [LINE_ADDR_WIDTH-1:0] wrap;
    int                         wrap_set;
    page = LINE_ADDR_WIDTH'(urand(TagValues << (SLC_SET_WIDTH - 6))) << 6;
    wrap_set = SLC_SETS - 40 + urand(30);
    wrap = (LINE_ADDR_WIDTH'(urand(TagValues - 1)) << SLC_SET_WIDTH) + LINE_ADDR_WIDTH'(wrap_set);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      slice_id = SLICE_ID_WIDTH'(slice);
      fill_arrays(idle ? 0 : 20);
      run_op(op, page + 7, page + 8, 1'b0, cycles);
      if (idle) check_idle_time(cycles);
      run_op(op, page, page + 64, 1'b0, cycles);
      if (idle) check_idle_time(cycles);
      run_op(op, wrap, wrap + 100, 1'b0, cycles);
      if (idle) check_idle_time(cycles);
      run_op(op, page + 3, page + 3 + LINE_ADDR_WIDTH'(SLC_SETS), 1'b0, cycles);
      if (idle) check_idle_time(cycles);
      run_op(op, page + 3, page + 3 + LINE_ADDR_WIDTH'(SLC_SETS - 2), 1'b0, cycles);
      if (idle) check_idle_time(cycles);
    end
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    errors        = 0;
    cycle         = 0;
    stalls        = 0;
    window_total  = 0;
    window_forced = 1'b0;
    trk_load      = 0;
    ready_percent = 100;
    cfg           = '0;
    slice_id      = SLICE_ID_WIDTH'(seed % NUM_SLICES);
    rst_n         = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Idle slice, empty arrays: the walk rate alone, four set indices in 14 cycles
    fill_arrays(0);
    run_op(MAINT_FLUSH, '0, '0, 1'b0, cycles);
    if ((cycles < 14 * SLC_SETS / 4) || (cycles > 14 * SLC_SETS / 4 + 100)) begin
      fail($sformatf("idle walk took %0d cycles", cycles));
    end

    // Busy pipeline and slow entries
    fill_arrays(20);
    trk_load      = 70;
    ready_percent = 50;
    run_op(MAINT_CLEAN, '0, '1, 1'b0, cycles);
    run_op(MAINT_CLEAN_INV, LINE_ADDR_WIDTH'(20 << SLC_SET_WIDTH),
           LINE_ADDR_WIDTH'((40 << SLC_SET_WIDTH) + 300), 1'b0, cycles);

    // Full pipeline
    fill_arrays(5);
    trk_load      = 100;
    ready_percent = 80;
    run_op(MAINT_FLUSH, LINE_ADDR_WIDTH'(5), LINE_ADDR_WIDTH'(2), 1'b0, cycles);
    run_op(MAINT_CLEAN, LINE_ADDR_WIDTH'(300), LINE_ADDR_WIDTH'(300), 1'b1, cycles);
    run_op(MAINT_CLEAN_INV, LINE_ADDR_WIDTH'(9), LINE_ADDR_WIDTH'(3), 1'b1, cycles);

    // Ranges on an idle slice, timed, then under traffic
    trk_load      = 0;
    ready_percent = 100;
    range_walks(MAINT_CLEAN, 1'b1);
    trk_load      = 70;
    ready_percent = 60;
    range_walks(MAINT_CLEAN_INV, 1'b0);
    range_walks(MAINT_CLEAN, 1'b0);

    // A held group that waits far longer than any transaction
    trk_load      = 0;
    ready_percent = 100;
    missing_ack_wait(20_000);

    $display("%0d cycles of held-set window in total", window_total);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

endmodule
