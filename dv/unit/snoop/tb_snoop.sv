// -----------------------------------------------------------------------------
// tb_snoop.sv
// Snoop engine testbench with a snoop-table response model
// -----------------------------------------------------------------------------

// Loop integers and records index arrays and fields narrower than themselves
/* verilator lint_off UNUSEDSIGNAL */

module tb_snoop;
  import lhn_pkg::*;

  localparam logic [SLICE_ID_WIDTH-1:0] Slice = 2'd2;
  localparam int unsigned Ports = NUM_REQ_PORTS;
  localparam int unsigned Entries = NUM_ENTRIES;
  localparam int unsigned DoneTimeout = 64;
  localparam int unsigned WatchdogCycles = 5000;

  // ---------------------------------------------------------------------------
  // Clock, reset and settings
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned seed;
  int unsigned requests_total;
  int unsigned ready_pct;
  int unsigned stray_pct;
  int unsigned request_pct;
  int unsigned bad_state_pct;
  int unsigned owner_dirty_pct;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", requests_total)) requests_total = 3000;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("stray_pct=%d", stray_pct)) stray_pct = 3;
    if (!$value$plusargs("request_pct=%d", request_pct)) request_pct = 40;
    if (!$value$plusargs("bad_state_pct=%d", bad_state_pct)) bad_state_pct = 3;
    if (!$value$plusargs("owner_dirty_pct=%d", owner_dirty_pct)) owner_dirty_pct = 30;
  end

  // ---------------------------------------------------------------------------
  // Random numbers, the same sequence in every simulator
  // ---------------------------------------------------------------------------

  logic [63:0] rng_q;

  function automatic logic [31:0] rand32();
    rng_q ^= rng_q << 13;
    rng_q ^= rng_q >> 7;
    rng_q ^= rng_q << 17;
    return rng_q[47:16];
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : (rand32() % limit);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                              pipe_snp_req_valid;
  lhn_snp_req_t                      pipe_snp_req;
  logic                              snp_fab_snp_valid;
  lhn_snp_msg_t                      snp_fab_snp;
  logic                              fab_snp_snp_ready;
  logic                              fab_snp_rsp_valid;
  lhn_rspi_msg_t                     fab_snp_rsp;
  logic                              fab_snp_dat_valid;
  lhn_dati_msg_t                     fab_snp_dat;
  logic                              snp_trk_dat_valid;
  lhn_dati_msg_t                     snp_trk_dat;
  logic                              trk_snp_dat_ready;
  logic                              bench_dat_valid;
  lhn_dati_msg_t                     bench_dat;
  logic                              snp_trk_done_valid;
  logic            [ENTRY_WIDTH-1:0] snp_trk_done_entry;
  lhn_snp_result_t                   snp_trk_done_result;
  logic            [PORT_ID_WIDTH-1:0] snp_trk_done_port;
  lhn_ras_event_t                    snp_cfg_event;

  lhn_snoop u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .strap_slice_id     (Slice),
      .pipe_snp_req_valid (pipe_snp_req_valid),
      .pipe_snp_req       (pipe_snp_req),
      .snp_fab_snp_valid  (snp_fab_snp_valid),
      .snp_fab_snp        (snp_fab_snp),
      .fab_snp_snp_ready  (fab_snp_snp_ready),
      .fab_snp_rsp_valid  (fab_snp_rsp_valid),
      .fab_snp_rsp        (fab_snp_rsp),
      .fab_snp_dat_valid  (fab_snp_dat_valid),
      .fab_snp_dat        (fab_snp_dat),
      .snp_trk_dat_valid  (snp_trk_dat_valid),
      .snp_trk_dat        (snp_trk_dat),
      .trk_snp_dat_ready  (trk_snp_dat_ready),
      .snp_trk_done_valid (snp_trk_done_valid),
      .snp_trk_done_entry (snp_trk_done_entry),
      .snp_trk_done_result(snp_trk_done_result),
      .snp_trk_done_port  (snp_trk_done_port),
      .snp_cfg_event      (snp_cfg_event)
  );

  // The slice puts the engine's stand-in beats ahead of the fabric's, and the
  // engine counts the beats that the tracker takes
  assign fab_snp_dat_valid = (snp_trk_dat_valid && trk_snp_dat_ready) ||
                             (bench_dat_valid && !snp_trk_dat_valid);
  assign fab_snp_dat       = snp_trk_dat_valid ? snp_trk_dat : bench_dat;

  // ---------------------------------------------------------------------------
  // Reference model of the requesters' snoop table
  // ---------------------------------------------------------------------------

  typedef struct packed {
    lhn_cstate_e next;
    logic        data;
    logic        fwd;
  } answer_t;

  function automatic answer_t snoop_answer(input lhn_snp_opcode_e opcode, input lhn_cstate_e prior);
    answer_t answer;
    answer.next = CS_I;
    answer.data = 1'b0;
    answer.fwd  = 1'b0;
    unique case (opcode)
      SNP_FWD_SHARED: begin
        answer.fwd  = prior inside {CS_M, CS_O, CS_E};
        answer.next = (prior == CS_M) ? CS_O : ((prior == CS_E) ? CS_S : prior);
      end
      SNP_FWD_UNIQUE: begin
        answer.fwd = prior inside {CS_M, CS_O, CS_E};
      end
      SNP_INV: begin
      end
      SNP_INV_DATA: begin
        answer.data = prior inside {CS_M, CS_O};
      end
      SNP_ONCE: begin
        answer.data = prior inside {CS_M, CS_O, CS_E};
        answer.next = prior;
      end
      SNP_CLEAN: begin
        answer.data = prior inside {CS_M, CS_O};
        answer.next = (prior == CS_M) ? CS_E : ((prior == CS_O) ? CS_S : prior);
      end
      default: begin
      end
    endcase
    return answer;
  endfunction

  // New states allowed after each snoop, and the state the home takes for one
  // that is not allowed
  function automatic bit state_allowed(input lhn_snp_opcode_e opcode, input lhn_cstate_e state);
    unique case (opcode)
      SNP_FWD_SHARED: return state inside {CS_I, CS_S, CS_O};
      SNP_ONCE:       return state inside {CS_I, CS_E, CS_M, CS_O};
      SNP_CLEAN:      return state inside {CS_I, CS_S, CS_E};
      default:        return state == CS_I;
    endcase
  endfunction

  function automatic lhn_cstate_e state_taken(input lhn_snp_opcode_e opcode,
                                              input lhn_cstate_e state);
    if (state_allowed(opcode, state)) return state;
    return (opcode inside {SNP_FWD_SHARED, SNP_ONCE, SNP_CLEAN}) ? CS_O : CS_I;
  endfunction

  function automatic lhn_cstate_e illegal_state(input lhn_snp_opcode_e opcode);
    lhn_cstate_e state;
    do begin
      state = lhn_cstate_e'(below(8));
    end while (state_allowed(opcode, state));
    return state;
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard state per entry
  // ---------------------------------------------------------------------------

  bit              active      [Entries];
  lhn_snp_req_t    request     [Entries];
  answer_t         answer      [Entries] [Ports];
  bit              primary_sent[Entries];
  bit              inv_sent    [Entries];
  bit              rsp_left    [Entries] [Ports];
  int unsigned     beats_left  [Entries];
  int unsigned     standin_left[Entries];
  bit              standin_beat[Entries];
  lhn_snp_result_t expected    [Entries];
  longint unsigned settled_at  [Entries];

  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    logic [3:0]             port;
    logic                   beat;
    logic [31:0]            release_at;
  } item_t;

  item_t rsp_pool[$];
  item_t dat_pool[$];
  bit    beat0_done [Entries][Ports];
  bit    bad_answer [Entries][Ports];
  bit    missing_answer [Entries][Ports];

  typedef struct packed {
    logic [PORT_ID_WIDTH-1:0]   port;
    logic [7:0]                 syndrome;
    logic [PA_WIDTH-1:0]        addr;
    lhn_opcode_e                opcode;
    logic [RAS_EXTRA_WIDTH-1:0] extra;
  } event_want_t;

  event_want_t     event_expect    [$];
  int unsigned     bad_states;
  int unsigned     owners_missing;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned     errors;
  int unsigned     issued;
  int unsigned     completed;
  int unsigned     strays;
  int unsigned     protocol_errors;
  int unsigned     two_message;
  bit              bench_held;

  function automatic bit all_delivered(input int entry);
    for (int port = 0; port < Ports; port++) begin
      if (rsp_left[entry][port]) return 1'b0;
    end
    return (beats_left[entry] == 0) && (standin_left[entry] == 0) &&
           ((request[entry].targets == '0) || primary_sent[entry]) &&
           ((request[entry].inv_targets == '0) || inv_sent[entry]);
  endfunction

  function automatic lhn_cstate_e random_owner_state();
    int unsigned pick;
    pick = below(20);
    if (pick == 0) return CS_I;
    if (pick < 8) return CS_M;
    if (pick < 14) return CS_O;
    return CS_E;
  endfunction

  function automatic lhn_cstate_e random_any_state();
    unique case (below(
        5
    ))
      0: return CS_I;
      1: return CS_S;
      2: return CS_E;
      3: return CS_M;
      default: return CS_O;
    endcase
  endfunction

  // Build a request and the expected outcome from the model
  task automatic new_request(input int entry);
    lhn_snp_req_t    req;
    lhn_cstate_e     prior  [Ports];
    lhn_snp_result_t result;
    int unsigned     owner;

    req.entry       = ENTRY_WIDTH'(entry);
    req.req_opcode  = lhn_opcode_e'(below(16));
    req.opcode      = lhn_snp_opcode_e'(below(6));
    req.owner_dirty = chance(owner_dirty_pct);
    req.line_addr   = {10'(rand32()), rand32()};
    req.fwd_port    = PORT_ID_WIDTH'(below(17));
    req.fwd_txn_id  = TXN_ID_WIDTH'(below(64));
    req.targets     = '0;
    req.inv_targets = '0;

    for (int port = 0; port < Ports; port++) begin
      prior[port] = CS_I;
    end

    if (req.opcode == SNP_INV) begin
      while (req.targets == '0) begin
        req.targets = NUM_REQ_PORTS'(rand32()) & NUM_REQ_PORTS'(rand32());
        if (chance(20)) req.targets = '1;
      end
      for (int port = 0; port < Ports; port++) begin
        if (req.targets[port]) prior[port] = random_any_state();
      end
    end else begin
      owner              = below(Ports);
      req.targets[owner] = 1'b1;
      prior[owner]       = random_owner_state();
      if (chance(50)) begin
        req.inv_targets = NUM_REQ_PORTS'(rand32()) & ~req.targets;
        if (chance(10)) req.inv_targets = ~req.targets;
      end
      for (int port = 0; port < Ports; port++) begin
        if (req.inv_targets[port]) prior[port] = chance(85) ? CS_S : CS_I;
      end
    end

    result.any_data     = 1'b0;
    result.forwarded    = 1'b0;
    result.dirty        = 1'b0;
    result.protocol_err = 1'b0;
    result.owner_state  = CS_I;
    result.holders_left = '0;
    beats_left[entry]   = 0;
    standin_left[entry] = 0;
    standin_beat[entry] = 1'b0;

    for (int port = 0; port < Ports; port++) begin
      rsp_left[entry][port]   = 1'b0;
      beat0_done[entry][port] = 1'b0;
      answer[entry][port]     = '0;
      if (req.targets[port] || req.inv_targets[port]) begin
        answer_t         reply;
        lhn_snp_opcode_e answered;
        lhn_cstate_e     taken;
        bit              bad_state;
        bit              owner_missing;
        answered = req.targets[port] ? req.opcode : SNP_INV;
        reply    = snoop_answer(answered, prior[port]);
        if (chance(bad_state_pct)) reply.next = illegal_state(answered);
        taken         = state_taken(answered, reply.next);
        bad_state     = !state_allowed(answered, reply.next);
        owner_missing = req.targets[port] && req.owner_dirty && !reply.data &&
                        (req.opcode inside {SNP_INV_DATA, SNP_CLEAN});
        answer[entry][port] = reply;
        rsp_left[entry][port] = 1'b1;
        result.any_data |= reply.data || owner_missing;
        result.forwarded |= reply.fwd;
        if (taken != CS_I) result.holders_left[port] = 1'b1;
        if (reply.data) beats_left[entry] += BEATS_PER_LINE;
        if (owner_missing) standin_left[entry] += BEATS_PER_LINE;
        if (req.targets[port]) begin
          unique case (req.opcode)
            SNP_INV_DATA, SNP_CLEAN: result.dirty |= reply.data || owner_missing;
            SNP_ONCE: result.dirty |= reply.data && (taken inside {CS_M, CS_O});
            SNP_FWD_SHARED: result.dirty |= taken == CS_O;
            default: ;
          endcase
          if ((req.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE}) && !reply.data && !reply.fwd) begin
            result.protocol_err = 1'b1;
          end
          if (taken != CS_I) result.owner_state = taken;
        end
        bad_answer[entry][port]     = bad_state;
        missing_answer[entry][port] = owner_missing;
        if (bad_state) bad_states++;
        if (owner_missing) owners_missing++;
      end
    end

    request[entry]      = req;
    expected[entry]     = result;
    active[entry]       = 1'b1;
    primary_sent[entry] = 1'b0;
    inv_sent[entry]     = 1'b0;
    settled_at[entry]   = 0;
    if (result.protocol_err) protocol_errors++;
    if ((req.targets != '0) && (req.inv_targets != '0)) two_message++;
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus and checks, one step per clock
  // ---------------------------------------------------------------------------

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  task automatic take_message();
    int                               entry;
    lhn_snp_req_t                     req;
    logic         [NUM_REQ_PORTS-1:0] copy_to;

    entry = int'(snp_fab_snp.snp.htid[ENTRY_WIDTH-1:0]);
    req   = request[entry];
    if (!active[entry] || (snp_fab_snp.snp.htid[HTID_WIDTH-1:ENTRY_WIDTH] != Slice)) begin
      fail($sformatf("snoop for idle entry %0d", entry));
      return;
    end
    if ((snp_fab_snp.snp.line_addr != req.line_addr) || (snp_fab_snp.snp.fwd_port != req.fwd_port) ||
        (snp_fab_snp.snp.fwd_txn_id != req.fwd_txn_id)) begin
      fail($sformatf("snoop fields wrong for entry %0d", entry));
    end
    if (!primary_sent[entry] && (req.targets != '0)) begin
      if ((snp_fab_snp.snp.opcode != req.opcode) || (snp_fab_snp.targets != req.targets)) begin
        fail($sformatf(
             "first snoop of entry %0d is %0d to %h, expected %0d to %h",
             entry,
             snp_fab_snp.snp.opcode,
             snp_fab_snp.targets,
             req.opcode,
             req.targets
             ));
      end
      primary_sent[entry] = 1'b1;
    end else if (!inv_sent[entry] && (req.inv_targets != '0)) begin
      if ((snp_fab_snp.snp.opcode != SNP_INV) || (snp_fab_snp.targets != req.inv_targets)) begin
        fail($sformatf(
             "invalidation of entry %0d is %0d to %h, expected INV to %h",
             entry,
             snp_fab_snp.snp.opcode,
             snp_fab_snp.targets,
             req.inv_targets
             ));
      end
      inv_sent[entry] = 1'b1;
    end else begin
      fail($sformatf("extra snoop for entry %0d", entry));
      return;
    end

    // The fabric copies the message to each target, and each answers on its own time
    copy_to = snp_fab_snp.targets;
    for (int port = 0; port < Ports; port++) begin
      if (copy_to[port]) begin
        item_t item;
        item.entry      = ENTRY_WIDTH'(entry);
        item.port       = 4'(port);
        item.beat       = 1'b0;
        item.release_at = 32'(cycle + below(24));
        rsp_pool.push_back(item);
        if (answer[entry][port].data) begin
          item.release_at = 32'(cycle + below(24));
          dat_pool.push_back(item);
          item.beat       = 1'b1;
          item.release_at = 32'(cycle + below(30));
          dat_pool.push_back(item);
        end
      end
    end
  endtask

  task automatic check_done();
    int entry;
    entry = int'(snp_trk_done_entry);
    if (!active[entry]) begin
      fail($sformatf("done for idle entry %0d", entry));
      return;
    end
    if (!all_delivered(entry)) begin
      fail($sformatf("done for entry %0d before every response and beat", entry));
    end
    if (snp_trk_done_result !== expected[entry]) begin
      fail($sformatf("entry %0d result %p, expected %p", entry, snp_trk_done_result, expected[entry]
           ));
    end
    // A single-target snoop names its target, the port blamed for a missing forward
    if (($countones(request[entry].targets) == 1)
        && ((snp_trk_done_port >= PORT_ID_WIDTH'(16))
            || !request[entry].targets[snp_trk_done_port[3:0]])) begin
      fail($sformatf("entry %0d done port %0d, target %h", entry, snp_trk_done_port,
                     request[entry].targets));
    end
    active[entry] = 1'b0;
    completed++;
    last_progress = cycle;
  endtask

  // Pick one released item at random, keeping each responder's beat 0 ahead of its beat 1
  function automatic int pick_item(ref item_t pool[$], input bit data_pool);
    int candidates[$];
    for (int index = 0; index < pool.size(); index++) begin
      if ((64'(pool[index].release_at) <= cycle) &&
          (!data_pool || !pool[index].beat || beat0_done[pool[index].entry][pool[index].port])) begin
        candidates.push_back(index);
      end
    end
    if (candidates.size() == 0) return -1;
    return candidates[below(candidates.size())];
  endfunction

  task automatic drive_inputs();
    int index;
    int entry;

    pipe_snp_req_valid <= 1'b0;
    fab_snp_rsp_valid  <= 1'b0;
    fab_snp_snp_ready  <= chance(ready_pct);
    trk_snp_dat_ready  <= chance(ready_pct);

    // New snoop request for an idle entry
    if ((issued < requests_total) && chance(request_pct)) begin
      int idle[$];
      for (int candidate = 0; candidate < Entries; candidate++) begin
        if (!active[candidate]) idle.push_back(candidate);
      end
      if (idle.size() != 0) begin
        entry = idle[below(idle.size())];
        new_request(entry);
        pipe_snp_req_valid <= 1'b1;
        pipe_snp_req       <= request[entry];
        issued++;
      end
    end

    // One response per cycle, or now and then a response nobody waits for
    index = pick_item(rsp_pool, 1'b0);
    if (chance(stray_pct) || ((index < 0) && chance(stray_pct))) begin
      lhn_rspi_msg_t stray;
      int unsigned port;
      int unsigned stray_entry;
      logic [SLICE_ID_WIDTH-1:0] stray_slice;
      stray_entry = below(Entries);
      port        = below(NUM_PORTS);
      stray_slice = chance(10) ? SLICE_ID_WIDTH'(Slice + 1) : Slice;
      if ((stray_slice != Slice) || (port >= Ports) || !active[stray_entry] ||
          !rsp_left[stray_entry][port]) begin
        stray.rsp.opcode       = RSPI_SNP_RESP;
        stray.rsp.htid         = {stray_slice, ENTRY_WIDTH'(stray_entry)};
        stray.rsp.new_state    = CS_I;
        stray.rsp.data_to_home = 1'b0;
        stray.rsp.forwarded    = 1'b0;
        stray.src_port         = PORT_ID_WIDTH'(port);
        fab_snp_rsp_valid <= 1'b1;
        fab_snp_rsp       <= stray;
        event_expect.push_back('{PORT_ID_WIDTH'(port), CAUSE_SNP_RESP_UNEXP, '0, lhn_opcode_e'('0),
                                 '0});
        strays++;
        index = -1;
      end
    end
    if (index >= 0) begin
      item_t         item;
      lhn_rspi_msg_t message;
      item = rsp_pool[index];
      rsp_pool.delete(index);
      message.rsp.opcode       = RSPI_SNP_RESP;
      message.rsp.htid         = {Slice, item.entry};
      message.rsp.new_state    = answer[item.entry][item.port].next;
      message.rsp.data_to_home = answer[item.entry][item.port].data;
      message.rsp.forwarded    = answer[item.entry][item.port].fwd;
      message.src_port         = PORT_ID_WIDTH'(item.port);
      fab_snp_rsp_valid <= 1'b1;
      fab_snp_rsp       <= message;
      rsp_left[item.entry][item.port] = 1'b0;
      if (bad_answer[item.entry][item.port] || missing_answer[item.entry][item.port]) begin
        event_expect.push_back('{
            PORT_ID_WIDTH'(item.port),
            bad_answer[item.entry][item.port] ? CAUSE_BAD_SNP_STATE : CAUSE_OWNER_NO_DATA,
            {request[item.entry].line_addr, LINE_OFFSET_WIDTH'(0)},
            request[item.entry].req_opcode,
            RAS_EXTRA_WIDTH'(bad_answer[item.entry][item.port] &&
                             missing_answer[item.entry][item.port])
        });
      end
      if (all_delivered(int'(item.entry))) settled_at[item.entry] = cycle;
    end

    // One data beat per cycle, mixed with write beats that must not count. A
    // beat that lost its cycle to a stand-in beat is offered again.
    if (bench_dat_valid && bench_held) begin
      index = -1;
    end else begin
      bench_dat_valid <= 1'b0;
      index = pick_item(dat_pool, 1'b1);
    end
    if (index >= 0) begin
      item_t         item;
      lhn_dati_msg_t beat;
      item = dat_pool[index];
      dat_pool.delete(index);
      beat            = '0;
      beat.dat.opcode = DAT_SNOOP;
      beat.dat.htid   = {Slice, item.entry};
      beat.dat.beat   = item.beat;
      beat.dat.be     = '1;
      beat.dat.data   = {8{rand32()}};
      beat.src_port   = PORT_ID_WIDTH'(item.port);
      bench_dat_valid <= 1'b1;
      bench_dat       <= beat;
      beats_left[item.entry]--;
      if (!item.beat) beat0_done[item.entry][item.port] = 1'b1;
      if (all_delivered(int'(item.entry))) settled_at[item.entry] = cycle;
    end else if (!(bench_dat_valid && bench_held) && chance(10)) begin
      lhn_dati_msg_t beat;
      beat            = '0;
      beat.dat.opcode = chance(50) ? DAT_WRITE : DAT_FWD;
      beat.dat.htid   = {Slice, ENTRY_WIDTH'(below(Entries))};
      beat.dat.beat   = 1'(below(2));
      beat.src_port   = PORT_ID_WIDTH'(below(Ports));
      bench_dat_valid <= 1'b1;
      bench_dat       <= beat;
    end
  endtask

  task automatic check_event();
    event_want_t want;
    if (event_expect.size() == 0) begin
      fail("event without a stray or faulty response");
      return;
    end
    want = event_expect.pop_front();
    if ((snp_cfg_event.err_class != ERR_PROTOCOL) || (snp_cfg_event.port != want.port) ||
        (snp_cfg_event.syndrome != want.syndrome) || (snp_cfg_event.slice != Slice) ||
        (snp_cfg_event.addr != want.addr) || (snp_cfg_event.opcode != want.opcode) ||
        (snp_cfg_event.extra != want.extra)) begin
      fail($sformatf("event %p, expected %p", snp_cfg_event, want));
    end
  endtask

  // Stand-in beats, beat 0 then beat 1 of an entry whose O owner sent no data
  task automatic check_standin();
    int entry;
    entry = int'(snp_trk_dat.dat.htid[ENTRY_WIDTH-1:0]);
    if ((snp_trk_dat.dat.htid[HTID_WIDTH-1:ENTRY_WIDTH] != Slice) || !active[entry] ||
        (standin_left[entry] == 0)) begin
      fail($sformatf("stand-in beat for entry %0d that expects none", entry));
      return;
    end
    if ((snp_trk_dat.dat.opcode != DAT_SNOOP) || !snp_trk_dat.dat.poison ||
        (snp_trk_dat.dat.data != '0) || (snp_trk_dat.dat.be != '1) ||
        (snp_trk_dat.dat.beat != standin_beat[entry])) begin
      fail($sformatf("stand-in beat %p for entry %0d", snp_trk_dat.dat, entry));
    end
    standin_beat[entry] = !standin_beat[entry];
    standin_left[entry]--;
    if (all_delivered(entry)) settled_at[entry] = cycle;
  endtask

  // ---------------------------------------------------------------------------
  // Main loop
  // ---------------------------------------------------------------------------

  initial begin
    rng_q              = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    rst_n              = 1'b0;
    pipe_snp_req_valid = 1'b0;
    pipe_snp_req       = '0;
    fab_snp_snp_ready  = 1'b0;
    fab_snp_rsp_valid  = 1'b0;
    fab_snp_rsp        = '0;
    bench_dat_valid    = 1'b0;
    bench_dat          = '0;
    trk_snp_dat_ready  = 1'b0;
    cycle              = 0;
    bad_states         = 0;
    owners_missing     = 0;
    last_progress      = 0;
    errors             = 0;
    issued             = 0;
    completed          = 0;
    strays             = 0;
    protocol_errors    = 0;
    two_message        = 0;
    for (int entry = 0; entry < Entries; entry++) begin
      active[entry] = 1'b0;
      for (int port = 0; port < Ports; port++) begin
        rsp_left[entry][port] = 1'b0;
      end
    end

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;

    forever begin
      @(posedge clk);
      cycle++;

      bench_held = snp_trk_dat_valid;
      if (snp_fab_snp_valid && fab_snp_snp_ready) take_message();
      if (snp_trk_done_valid) check_done();
      if (snp_trk_dat_valid && trk_snp_dat_ready) check_standin();
      if (snp_cfg_event.valid) check_event();

      for (int entry = 0; entry < Entries; entry++) begin
        if (active[entry] && (settled_at[entry] != 0) && (cycle > settled_at[entry] + 64'(DoneTimeout))) begin
          fail($sformatf("entry %0d not done %0d cycles after its last response", entry, DoneTimeout
               ));
          active[entry] = 1'b0;
        end
      end

      drive_inputs();

      if ((issued == requests_total) && (completed == requests_total) && (rsp_pool.size() == 0) &&
          (dat_pool.size() == 0)) begin
        break;
      end
      if (cycle > last_progress + 64'(WatchdogCycles)) begin
        fail($sformatf("watchdog: no snoop completed for %0d cycles", WatchdogCycles));
        break;
      end
      if (errors > 20) break;
    end

    // Records leave two cycles after the answer that the last step drove
    repeat (4) begin
      @(posedge clk);
      if (snp_cfg_event.valid) check_event();
      pipe_snp_req_valid <= 1'b0;
      fab_snp_rsp_valid  <= 1'b0;
      bench_dat_valid    <= 1'b0;
    end
    if (event_expect.size() != 0)
      fail($sformatf("%0d stray or faulty responses not logged", event_expect.size()));

    $display("tb_snoop: %0d snoops, %0d with two messages, %0d protocol errors, %0d strays",
             completed, two_message, protocol_errors, strays);
    $display("tb_snoop: %0d answers with a disallowed state, %0d owners without data",
             bad_states, owners_missing);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
