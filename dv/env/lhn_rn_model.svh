// -----------------------------------------------------------------------------
// lhn_rn_model.svh
// MOESI requester model with a private cache
// -----------------------------------------------------------------------------

typedef enum int {
  OPH_QUEUED,
  OPH_SENT,
  OPH_RETRIED,
  OPH_DATA,
  OPH_FINAL,
  OPH_DONE
} lhn_op_phase_e;

// One request of the requester, from issue to its end
class lhn_rn_op;
  int            txn_id;
  lhn_req_t      req;
  lhn_opcode_e   op;
  lhn_laddr_t    line;
  lhn_op_phase_e phase;
  longint        issue_cycle;
  longint        accept_cycle;
  longint        first_accept;
  longint        first_beat_cycle;
  longint        done_cycle;
  longint        wr_go_cycle;
  int            retries;
  int            beats;
  lhn_line_t     rdata;
  bit [1:0]      rpoison;
  bit [1:0]      rerr;
  lhn_cstate_e   rstate;
  int            htid;
  lhn_line_t     wdata;
  bit [63:0]     wbe;
  bit [1:0]      wpoison;
  bit [127:0]    operand;
  bit [63:0]     old_value;
  bit            old_poison;
  bit            old_err;
  bit            got_error;
  bit            got_fail;
  bit            expect_error;
  bit            raw;
  bit            store_after;
  bit            done;
  lhn_cstate_e   from_state;

  function string str();
    return $sformatf("%0s txn %0d line %0s", op.name(), txn_id, lhn_addr_str(line));
  endfunction
endclass

class lhn_rn_line;
  lhn_cstate_e state;
  lhn_line_t   data;
  bit [1:0]    poison;
endclass

class lhn_rn_snoop;
  lhn_snp_t msg;
  longint   due;
  longint   cycle;
endclass

class lhn_rn_model;

  // ---------------------------------------------------------------------------
  // Setup
  // ---------------------------------------------------------------------------

  int                 port;
  virtual lhn_rn_if   vif;
  lhn_env_cfg         cfg;
  lhn_rng             rng;
  lhn_serial_checker  chk;
  lhn_laddr_t         footprint[$];
  bit                 random_on;

  // Misbehaviour for protocol error tests
  bit                 snoop_no_data;
  bit                 allow_stray_snoops;

  // The next bad_state_left snoops of opcode bad_state_op report state
  // bad_state, and the copy takes the state that the home substitutes. The
  // next owner_no_data_left INV_DATA or CLEAN snoops of an O copy are
  // answered without data.
  int                 bad_state_left;
  lhn_snp_opcode_e    bad_state_op;
  logic [2:0]         bad_state;
  int                 owner_no_data_left;

  // Cycles added to every snoop answer, for directed races, and cycles by
  // which the data beats of an answer to the home follow its SNP_RESP
  int                 snoop_hold;
  int                 snoop_data_hold;
  longint             dati_hold_until;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  lhn_rn_line         cache[lhn_laddr_t];
  lhn_rn_op           by_id[NUM_TXN_IDS];
  lhn_rn_op           by_line[lhn_laddr_t];
  lhn_rn_op           retry_q[NUM_SLICES][2][$];
  lhn_rn_op           req_q[$];
  lhn_rspi_t          rspi_q[$];
  lhn_rn_op           rspi_end[$];
  lhn_dat_t           dati_q[$];
  lhn_rn_op           dati_end[$];
  longint             dati_fwd_snoop[$];
  lhn_rn_snoop        snp_q[$];
  int                 reuse_err[$];
  int                 req_credits;
  int                 rspi_credits;
  int                 dati_credits;
  int                 low_snp;
  int                 low_rsp;
  int                 low_dat;
  bit                 snp_ready;
  bit                 rsp_ready;
  bit                 dat_ready;
  int                 fills_pending;
  longint             first_credit[3];
  int                 credit_count[3];
  longint             last_credit[3];
  bit                 credit_gap;

  // Counts and last measured times
  longint             issued;
  longint             completed;
  longint             snoops;
  longint             stray_snoops;
  longint             beats_in;
  longint             beats_out;
  longint             last_fwd_snoop_cycle;
  longint             last_fwd_beat_cycle;
  longint             last_snp_resp_cycle;
  longint             store_seq;

  function new(int port_id, virtual lhn_rn_if link, lhn_env_cfg env_cfg, lhn_serial_checker line_checker,
               longint unsigned seed);
    port = port_id;
    vif  = link;
    cfg  = env_cfg;
    chk  = line_checker;
    rng  = new(seed * 131 + longint'(port_id) + 7);
    reset();
  endfunction

  function void reset();
    cache.delete();
    by_line.delete();
    foreach (by_id[i]) by_id[i] = null;
    foreach (retry_q[s, c]) retry_q[s][c].delete();
    req_q.delete();
    rspi_q.delete();
    rspi_end.delete();
    dati_q.delete();
    dati_hold_until = 0;
    dati_end.delete();
    dati_fwd_snoop.delete();
    snp_q.delete();
    reuse_err.delete();
    req_credits   = 0;
    rspi_credits  = 0;
    dati_credits  = 0;
    low_snp       = 0;
    low_rsp       = 0;
    low_dat       = 0;
    snp_ready     = 1'b0;
    rsp_ready     = 1'b0;
    dat_ready     = 1'b0;
    fills_pending = 0;
    credit_gap    = 1'b0;
    foreach (first_credit[k]) begin
      first_credit[k] = -1;
      credit_count[k] = 0;
      last_credit[k]  = -1;
    end
    random_on = 1'b0;
  endfunction

  function void fail(string msg);
    lhn_log::error($sformatf("requester %0d: %0s", port, msg));
  endfunction

  function int outstanding();
    int count;
    count = 0;
    foreach (by_id[i]) if (by_id[i] != null) count++;
    return count;
  endfunction

  function bit idle();
    return outstanding() == 0 && req_q.size() == 0 && rspi_q.size() == 0 && dati_q.size() == 0 &&
           snp_q.size() == 0;
  endfunction

  function lhn_cstate_e state_of(lhn_laddr_t line);
    return cache.exists(line) ? cache[line].state : CS_I;
  endfunction

  function void set_state(lhn_laddr_t line, lhn_cstate_e state, string why);
    bit evicting;
    evicting = by_line.exists(line) && lhn_is_eviction(by_line[line].op);
    if (state == CS_I) begin
      if (cache.exists(line)) cache.delete(line);
    end else begin
      if (!cache.exists(line)) cache[line] = new();
      cache[line].state = state;
    end
    chk.state_change(port, line, state, evicting, why);
  endfunction

  // Drops a line without a message, against obligation 7, for the test of
  // a CLEAN answered from I
  function void drop_silently(lhn_laddr_t line);
    set_state(line, CS_I, "dropped silently");
    chk.forget_dirty(line);
  endfunction

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  function int free_id();
    int start;
    start = int'(rng.below(NUM_TXN_IDS));
    for (int k = 0; k < NUM_TXN_IDS; k++) begin
      int id;
      id = (start + k) % NUM_TXN_IDS;
      if (by_id[id] == null) begin
        foreach (reuse_err[i]) if (reuse_err[i] == id) id = -1;
        if (id >= 0) return id;
      end
    end
    return -1;
  endfunction

  // Queues a request that keeps the obligations
  function lhn_rn_op issue(lhn_opcode_e op, lhn_laddr_t line, int offset = 0);
    lhn_rn_op o;
    int       id;
    if (by_line.exists(line)) begin
      fail($sformatf("second request for line %0s while %0s is outstanding", lhn_addr_str(line),
                     by_line[line].str()));
      return null;
    end
    id = free_id();
    if (id < 0) return null;
    o                 = new();
    o.txn_id          = id;
    o.op              = op;
    o.line            = line;
    o.phase           = OPH_QUEUED;
    o.issue_cycle     = lhn_clock::now;
    o.first_accept    = -1;
    o.from_state      = state_of(line);
    o.htid            = -1;
    o.req             = '0;
    o.req.addr        = lhn_addr_of(line) | PA_WIDTH'(offset);
    o.req.opcode      = op;
    o.req.txn_id      = TXN_ID_WIDTH'(id);
    o.req.atomic_op   = ATOMIC_ADD;
    o.req.atomic_size = ATOMIC_SIZE_64;
    by_id[id]         = o;
    by_line[line]     = o;
    req_q.push_back(o);
    issued++;
    if (lhn_is_eviction(op)) begin
      chk.state_change(port, line, state_of(line), 1'b1, $sformatf("port %0d issues %0s", port, op.name()));
    end
    if ((op == OP_RD_SHARED || op == OP_RD_UNIQUE) && state_of(line) == CS_I) fills_pending++;
    return o;
  endfunction

  // Queues any request as given, for protocol error tests
  function lhn_rn_op issue_raw(lhn_req_t req, bit expect_error);
    lhn_rn_op o;
    int       id;
    id             = int'(req.txn_id);
    o              = new();
    o.txn_id       = id;
    o.op           = req.opcode;
    o.line         = req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    o.phase        = OPH_QUEUED;
    o.req          = req;
    o.raw          = 1'b1;
    o.expect_error = expect_error;
    o.first_accept = -1;
    o.issue_cycle  = lhn_clock::now;
    if (by_id[id] != null) begin
      reuse_err.push_back(id);
    end else begin
      by_id[id] = o;
    end
    req_q.push_back(o);
    return o;
  endfunction

  function lhn_rn_op issue_write(lhn_laddr_t line, bit full, lhn_line_t data, bit [63:0] be);
    lhn_rn_op o;
    o = issue(full ? OP_WR_UNIQUE_FULL : OP_WR_UNIQUE_PTL, line);
    if (o == null) return null;
    o.wdata = data;
    o.wbe   = full ? '1 : be;
    return o;
  endfunction

  function lhn_rn_op issue_atomic(lhn_laddr_t line, int offset, lhn_atomic_op_e aop,
                                  lhn_atomic_size_e size, bit [127:0] operand);
    lhn_rn_op o;
    o = issue(OP_ATOMIC, line, offset);
    if (o == null) return null;
    o.req.atomic_op   = aop;
    o.req.atomic_size = size;
    o.operand         = operand;
    return o;
  endfunction

  function lhn_opcode_e eviction_for(lhn_cstate_e state);
    if (state == CS_M || state == CS_O) return OP_WB_DIRTY;
    return rng.chance(int'(cfg.wb_clean_pct)) ? OP_WB_CLEAN : OP_EVICT;
  endfunction

  function lhn_rn_op evict(lhn_laddr_t line);
    if (!cache.exists(line)) return null;
    return issue(eviction_for(cache[line].state), line);
  endfunction

  // ---------------------------------------------------------------------------
  // Local accesses
  // ---------------------------------------------------------------------------

  function void load(lhn_laddr_t line);
    if (!cache.exists(line)) return;
    chk.load(port, line, cache[line].data, cache[line].poison);
  endfunction

  function void store(lhn_laddr_t line);
    lhn_rn_line l;
    int         word;
    if (!cache.exists(line)) return;
    l = cache[line];
    if (l.state != CS_E && l.state != CS_M) begin
      fail($sformatf("store to line %0s in state %0s", lhn_addr_str(line), l.state.name()));
      return;
    end
    if (l.state == CS_E) set_state(line, CS_M, $sformatf("port %0d stores", port));
    store_seq++;
    word = int'(rng.below(WORDS_PER_LINE));
    l.data[word*64+:64] = {8'(port), 24'(store_seq), 32'(rng.next())};
    if (rng.chance(30)) l.data[((word + 1) % WORDS_PER_LINE)*64+:64] = rng.next();
    chk.store(port, line, l.data);
  endfunction

  // Writes one chosen 64-bit word of a line held in E or M
  function void store_value(lhn_laddr_t line, int word, bit [63:0] value);
    lhn_rn_line l;
    if (!cache.exists(line) || !(cache[line].state inside {CS_E, CS_M})) begin
      fail($sformatf("store to line %0s, which is not held in E or M", lhn_addr_str(line)));
      return;
    end
    l = cache[line];
    if (l.state == CS_E) set_state(line, CS_M, $sformatf("port %0d stores", port));
    l.data[word*64+:64] = value;
    chk.store(port, line, l.data);
  endfunction

  // ---------------------------------------------------------------------------
  // Random traffic
  // ---------------------------------------------------------------------------

  function int occupied();
    return cache.num() + fills_pending;
  endfunction

  function void random_step();
    lhn_laddr_t     line;
    lhn_cstate_e    state;
    int             weights[];
    lhn_rn_action_e choice;
    if (footprint.size() == 0 || !rng.chance(int'(cfg.issue_pct))) return;
    line = footprint[rng.below(footprint.size())];
    if (by_line.exists(line)) return;
    state = state_of(line);
    weights = new[ACT_COUNT];
    foreach (weights[i]) weights[i] = 0;
    case (state)
      CS_I: begin
        weights[ACT_RD_SHARED] = cfg.weight[ACT_RD_SHARED];
        weights[ACT_RD_UNIQUE] = cfg.weight[ACT_RD_UNIQUE];
        weights[ACT_WR_PTL]    = cfg.weight[ACT_WR_PTL];
        weights[ACT_WR_FULL]   = cfg.weight[ACT_WR_FULL];
        weights[ACT_ATOMIC]    = cfg.atomics ? cfg.weight[ACT_ATOMIC] : 0;
      end
      CS_S: begin
        weights[ACT_LOAD]      = cfg.weight[ACT_LOAD];
        weights[ACT_UPGRADE]   = cfg.weight[ACT_UPGRADE];
        weights[ACT_RD_UNIQUE] = cfg.weight[ACT_RD_UNIQUE];
        weights[ACT_EVICT]     = cfg.weight[ACT_EVICT];
      end
      CS_O: begin
        weights[ACT_LOAD]      = cfg.weight[ACT_LOAD];
        weights[ACT_UPGRADE]   = cfg.weight[ACT_UPGRADE];
        weights[ACT_EVICT]     = cfg.weight[ACT_EVICT];
      end
      default: begin
        weights[ACT_LOAD]      = cfg.weight[ACT_LOAD];
        weights[ACT_STORE]     = cfg.weight[ACT_STORE];
        weights[ACT_EVICT]     = cfg.weight[ACT_EVICT];
      end
    endcase
    choice = lhn_rn_action_e'(rng.pick(weights));
    if (int'(choice) < 0) return;
    if (choice != ACT_LOAD && choice != ACT_STORE && outstanding() >= int'(cfg.max_outstanding)) return;
    case (choice)
      ACT_LOAD:  load(line);
      ACT_STORE: store(line);
      ACT_EVICT: void'(evict(line));
      ACT_UPGRADE: begin
        lhn_rn_op o;
        o = issue(OP_UPGRADE, line);
        if (o != null) o.store_after = 1'b1;
      end
      ACT_RD_SHARED, ACT_RD_UNIQUE: begin
        lhn_rn_op o;
        if (state == CS_I && occupied() >= int'(cfg.cache_lines)) begin
          make_room();
          return;
        end
        o = issue(choice == ACT_RD_SHARED ? OP_RD_SHARED : OP_RD_UNIQUE, line);
        if (o != null && choice == ACT_RD_UNIQUE) o.store_after = rng.chance(70);
      end
      ACT_WR_PTL, ACT_WR_FULL: begin
        bit [63:0] be;
        be = random_be();
        void'(issue_write(line, choice == ACT_WR_FULL, rng.line(), be));
      end
      ACT_ATOMIC: begin
        lhn_atomic_size_e size;
        int               offset;
        size   = rng.chance(50) ? ATOMIC_SIZE_32 : ATOMIC_SIZE_64;
        offset = int'(rng.below(LINE_BYTES / lhn_atomic_bytes(size))) * lhn_atomic_bytes(size);
        void'(issue_atomic(line, offset, lhn_atomic_op_e'(rng.below(10)), size,
                           {rng.next(), rng.chance(50) ? 64'(rng.below(4)) : rng.next()}));
      end
      default: ;
    endcase
  endfunction

  function bit [63:0] random_be();
    bit [63:0] be;
    case (rng.below(5))
      0: be = rng.next();
      1: be = 64'hFF << (8 * rng.below(8));
      2: be = {32'h0, 32'hFFFF_FFFF};
      3: be = {32'hFFFF_FFFF, 32'h0};
      default: be = rng.next() & rng.next();
    endcase
    return be;
  endfunction

  // Evicts a line that has no request outstanding
  function void make_room();
    lhn_laddr_t candidates[$];
    foreach (cache[line]) if (!by_line.exists(line)) candidates.push_back(line);
    if (candidates.size() == 0) return;
    void'(evict(candidates[rng.below(candidates.size())]));
  endfunction

  // Every line leaves with an eviction, so memory and the SLC hold the final values
  function void evict_all();
    foreach (cache[line]) if (!by_line.exists(line)) void'(evict(line));
  endfunction

  // ---------------------------------------------------------------------------
  // Snoops
  // ---------------------------------------------------------------------------

  function void answer_snoop(lhn_rn_snoop s);
    lhn_laddr_t  line;
    lhn_cstate_e state;
    lhn_cstate_e next;
    lhn_cstate_e reported;
    lhn_cstate_e fwd_state;
    bit          to_home;
    bit          fwd;
    bit          expected;
    bit          lost;
    lhn_rspi_t   rsp;
    lhn_rn_line  l;
    line      = s.msg.line_addr;
    state     = state_of(line);
    next      = state;
    to_home   = 1'b0;
    fwd       = 1'b0;
    fwd_state = CS_S;
    expected  = 1'b1;
    lost      = 1'b0;
    snoops++;
    case (s.msg.opcode)
      SNP_FWD_SHARED: begin
        case (state)
          CS_M, CS_O: begin next = CS_O; fwd = 1'b1; end
          CS_E:       begin next = CS_S; fwd = 1'b1; end
          default:    expected = 1'b0;
        endcase
      end
      SNP_FWD_UNIQUE: begin
        case (state)
          CS_M, CS_O: begin next = CS_I; fwd = 1'b1; fwd_state = CS_M; end
          CS_E:       begin next = CS_I; fwd = 1'b1; fwd_state = CS_E; end
          default:    expected = 1'b0;
        endcase
      end
      SNP_INV: begin
        next     = CS_I;
        expected = state != CS_I;
      end
      SNP_INV_DATA: begin
        next     = CS_I;
        to_home  = state == CS_M || state == CS_O;
        expected = state != CS_I;
      end
      SNP_ONCE: begin
        if (state inside {CS_M, CS_O, CS_E}) to_home = 1'b1;
        else expected = 1'b0;
      end
      SNP_CLEAN: begin
        case (state)
          CS_M:    begin next = CS_E; to_home = 1'b1; end
          CS_O:    begin next = CS_S; to_home = 1'b1; end
          CS_E:    ;
          default: expected = 1'b0;
        endcase
      end
      default: expected = 1'b0;
    endcase

    // A snoop the line's state cannot explain is answered from the state it has
    if (!expected) begin
      stray_snoops++;
      if (!allow_stray_snoops) begin
        fail($sformatf("%0s for line %0s held in %0s", s.msg.opcode.name(), lhn_addr_str(line), state.name()));
      end
      if (state == CS_I) next = CS_I;
      to_home = 1'b0;
      fwd     = 1'b0;
    end

    if (snoop_no_data && (fwd || to_home) && s.msg.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_ONCE}) begin
      fwd     = 1'b0;
      to_home = 1'b0;
      next    = CS_I;
      lost    = 1'b1;
    end

    // Answer errors of the protocol error tests
    reported = next;
    if (bad_state_left > 0 && s.msg.opcode == bad_state_op) begin
      bad_state_left--;
      reported = lhn_cstate_e'(bad_state);
      next     = (s.msg.opcode inside {SNP_FWD_SHARED, SNP_ONCE, SNP_CLEAN}) ? CS_O : CS_I;
    end
    if (owner_no_data_left > 0 && state == CS_O && s.msg.opcode inside {SNP_INV_DATA, SNP_CLEAN}) begin
      owner_no_data_left--;
      to_home = 1'b0;
    end

    l = cache.exists(line) ? cache[line] : null;
    if (to_home && snoop_data_hold > 0) dati_hold_until = lhn_clock::now + longint'(snoop_data_hold);
    if (fwd || to_home) begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        lhn_dat_t beat;
        beat          = '0;
        beat.opcode   = fwd ? DAT_FWD : DAT_SNOOP;
        beat.htid     = s.msg.htid;
        beat.beat     = 1'(b);
        beat.be       = '1;
        beat.data     = l.data[b*256+:256];
        beat.poison   = l.poison[b];
        if (fwd) begin
          beat.tgt_port = s.msg.fwd_port;
          beat.txn_id   = s.msg.fwd_txn_id;
          beat.state    = fwd_state;
        end
        dati_q.push_back(beat);
        dati_fwd_snoop.push_back((fwd && b == 0) ? s.cycle : -1);
        dati_end.push_back(null);
      end
    end
    if (next != state) set_state(line, next, $sformatf("port %0d answers %0s", port, s.msg.opcode.name()));
    if (lost) chk.forget_dirty(line);
    rsp              = '0;
    rsp.opcode       = RSPI_SNP_RESP;
    rsp.htid         = s.msg.htid;
    rsp.new_state    = reported;
    rsp.data_to_home = to_home;
    rsp.forwarded    = fwd;
    rspi_q.push_back(rsp);
    rspi_end.push_back(null);
  endfunction

  // ---------------------------------------------------------------------------
  // Answers from the home
  // ---------------------------------------------------------------------------

  function void finish(lhn_rn_op o);
    o.done       = 1'b1;
    o.phase      = OPH_DONE;
    o.done_cycle = lhn_clock::now;
    if (by_id[o.txn_id] == o) by_id[o.txn_id] = null;
    if (!o.raw && by_line.exists(o.line) && by_line[o.line] == o) by_line.delete(o.line);
    completed++;
  endfunction

  // The request ends, and its txn_id and line are free, once its last
  // message has been sent
  // A request whose last message is on the link has ended
  function void sent_last(lhn_rn_op o);
    finish(o);
    if (o.got_fail && o.store_after) begin
      lhn_rn_op again;
      again = issue(OP_RD_UNIQUE, o.line);
      if (again != null) again.store_after = 1'b1;
    end
  endfunction

  function void ack(lhn_rn_op o);
    lhn_rspi_t rsp;
    rsp        = '0;
    rsp.opcode = RSPI_COMP_ACK;
    rsp.htid   = HTID_WIDTH'(o.htid);
    rspi_q.push_back(rsp);
    rspi_end.push_back(o);
    o.phase = OPH_FINAL;
  endfunction

  function void send_beats(lhn_rn_op o, lhn_line_t data, bit [63:0] be, bit [1:0] poison, int count);
    for (int b = 0; b < count; b++) begin
      lhn_dat_t beat;
      beat        = '0;
      beat.opcode = DAT_WRITE;
      beat.htid   = HTID_WIDTH'(o.htid);
      beat.beat   = 1'(b);
      beat.be     = be[b*32+:32];
      beat.data   = data[b*256+:256];
      beat.poison = poison[b];
      dati_q.push_back(beat);
      dati_fwd_snoop.push_back(-1);
      dati_end.push_back(null);
    end
  endfunction

  function void on_rspo(lhn_rspo_t m);
    lhn_rn_op o;
    int       slice;
    int       cls;
    if (m.opcode == RSPO_CRD_GRANT) begin
      slice = int'(m.slice);
      cls   = int'(m.retry_class);
      if (retry_q[slice][cls].size() == 0) begin
        fail($sformatf("CRD_GRANT slice %0d class %0d with no retried request", slice, cls));
        return;
      end
      o             = retry_q[slice][cls].pop_front();
      o.req.resend  = 1'b1;
      o.phase       = OPH_QUEUED;
      if (cfg.resend_behind_new) req_q.push_back(o);
      else req_q.push_front(o);
      return;
    end
    if (m.opcode == RSPO_ERROR) begin
      foreach (reuse_err[i]) begin
        if (reuse_err[i] == int'(m.txn_id)) begin
          reuse_err.delete(i);
          return;
        end
      end
    end
    o = by_id[m.txn_id];
    if (o == null) begin
      fail($sformatf("%0s for txn %0d, which is not outstanding", m.opcode.name(), m.txn_id));
      return;
    end
    case (m.opcode)
      RSPO_RETRY: begin
        if (o.phase != OPH_SENT) fail($sformatf("RETRY for %0s in phase %0s", o.str(), o.phase.name()));
        o.retries++;
        o.phase = OPH_RETRIED;
        retry_q[m.slice][m.retry_class].push_back(o);
      end
      RSPO_ERROR: begin
        // A write whose base data failed in memory ends in RSPO_ERROR
        if (!o.expect_error && !(cfg.mem_err_pct > 0 && o.op == OP_WR_UNIQUE_PTL)) begin
          fail($sformatf("RSPO_ERROR for %0s", o.str()));
        end
        o.got_error = 1'b1;
        if ((o.op == OP_RD_SHARED || o.op == OP_RD_UNIQUE) && state_of(o.line) == CS_I && !o.raw) fills_pending--;
        if (!o.raw && lhn_is_eviction(o.op)) set_state(o.line, state_of(o.line), "eviction ended");
        finish(o);
      end
      RSPO_COMP: begin
        o.htid = int'(m.htid);
        if (o.op == OP_UPGRADE) begin
          if (state_of(o.line) == CS_I) begin
            fail($sformatf("COMP for %0s whose copy is %0s", o.str(), state_of(o.line).name()));
          end else begin
            set_state(o.line, m.state, $sformatf("port %0d upgrade granted", port));
          end
          ack(o);
          if (o.store_after && (m.state == CS_M || m.state == CS_E)) store(o.line);
        end else if (lhn_is_eviction(o.op)) begin
          by_line.delete(o.line);
          set_state(o.line, CS_I, $sformatf("port %0d eviction completed", port));
          finish(o);
        end else if ((o.op == OP_WR_UNIQUE_PTL || o.op == OP_WR_UNIQUE_FULL) && o.phase == OPH_FINAL) begin
          finish(o);
        end else begin
          fail($sformatf("COMP for %0s", o.str()));
        end
      end
      RSPO_COMP_FAIL: begin
        o.htid = int'(m.htid);
        if (o.op != OP_UPGRADE) fail($sformatf("COMP_FAIL for %0s", o.str()));
        if (state_of(o.line) != CS_I) fail($sformatf("COMP_FAIL for %0s while its copy is %0s",
                                                      o.str(), state_of(o.line).name()));
        o.got_fail = 1'b1;
        ack(o);
      end
      RSPO_WR_GO: begin
        o.htid        = int'(m.htid);
        o.wr_go_cycle = lhn_clock::now;
        if (lhn_is_eviction(o.op)) begin
          lhn_rn_line l;
          l = cache.exists(o.line) ? cache[o.line] : null;
          if (l == null) begin
            fail($sformatf("WR_GO for %0s whose line is no longer held", o.str()));
            send_beats(o, '0, '1, 2'b00, BEATS_PER_LINE);
          end else begin
            send_beats(o, l.data, '1, l.poison, BEATS_PER_LINE);
          end
          dati_end[dati_end.size()-1] = o;
          o.phase = OPH_FINAL;
          set_state(o.line, CS_I, $sformatf("port %0d writeback sent", port));
        end else if (o.op == OP_WR_UNIQUE_PTL || o.op == OP_WR_UNIQUE_FULL) begin
          send_beats(o, o.wdata, o.wbe, o.wpoison, BEATS_PER_LINE);
          o.phase = OPH_FINAL;
        end else if (o.op == OP_ATOMIC) begin
          send_beats(o, {384'h0, o.operand}, '1, o.wpoison, 1);
          o.phase = OPH_FINAL;
        end else begin
          fail($sformatf("WR_GO for %0s", o.str()));
        end
      end
      default: fail($sformatf("RSP out opcode %0d", m.opcode));
    endcase
  endfunction

  function void on_dato(lhn_dat_t d);
    lhn_rn_op o;
    beats_in++;
    o = by_id[d.txn_id];
    if (o == null) begin
      fail($sformatf("DAT out beat for txn %0d, which is not outstanding", d.txn_id));
      return;
    end
    if (o.op == OP_ATOMIC) begin
      if (o.phase != OPH_FINAL) fail($sformatf("old value for %0s before its operand", o.str()));
      o.old_value  = d.data[63:0];
      o.old_poison = d.poison;
      o.old_err    = d.resp_err;
      o.first_beat_cycle = lhn_clock::now;
      finish(o);
      return;
    end
    if (o.op != OP_RD_SHARED && o.op != OP_RD_UNIQUE) begin
      fail($sformatf("DAT out beat for %0s", o.str()));
      return;
    end
    if (o.phase == OPH_RETRIED) fail($sformatf("data for %0s while it waits for a credit grant", o.str()));
    if (int'(d.beat) != o.beats) fail($sformatf("beat %0d of %0s out of order", d.beat, o.str()));
    if (o.beats == 0) begin
      o.first_beat_cycle = lhn_clock::now;
      o.rstate           = d.state;
      o.htid             = int'(d.htid);
      o.phase            = OPH_DATA;
    end
    o.rdata[int'(d.beat)*256+:256] = d.data;
    o.rpoison[d.beat]             = d.poison;
    o.rerr[d.beat]                = d.resp_err;
    o.beats++;
    if (o.beats < BEATS_PER_LINE) return;

    // Both beats in: install the granted state
    if (o.from_state == CS_I) fills_pending--;
    if (o.rerr != 0) begin
      if (o.rstate != CS_I) fail($sformatf("%0s failed with state %0s", o.str(), o.rstate.name()));
      if (state_of(o.line) != CS_I) set_state(o.line, CS_I, $sformatf("port %0d read failed", port));
    end else begin
      bit legal;
      legal = (o.op == OP_RD_SHARED) ? (o.rstate == CS_S || o.rstate == CS_E)
                                     : (o.rstate == CS_E || o.rstate == CS_M);
      if (!legal) begin
        fail($sformatf("%0s granted %0s", o.str(), o.rstate.name()));
      end else begin
        chk.fill(port, o.line, o.rdata, o.rpoison);
        if (!cache.exists(o.line)) cache[o.line] = new();
        cache[o.line].data   = o.rdata;
        cache[o.line].poison = o.rpoison;
        set_state(o.line, o.rstate, $sformatf("port %0d granted %0s", port, o.rstate.name()));
      end
    end
    ack(o);
    if (o.store_after && (o.rstate == CS_E || o.rstate == CS_M)) store(o.line);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  function bit ready_draw(int percent, ref int low_run);
    bit value;
    value = rng.chance(percent);
    if (!value) low_run++;
    if (low_run > int'(cfg.ready_low_max)) value = 1'b1;
    if (value) low_run = 0;
    return value;
  endfunction

  function void drive();
    lhn_rn_op o;
    if (vif.rst_n !== 1'b1 || !lhn_clock::active) begin
      vif.rn_hn_req_valid = 1'b0;
      vif.rn_hn_rsp_valid = 1'b0;
      vif.rn_hn_dat_valid = 1'b0;
      vif.rn_hn_req       = '0;
      vif.rn_hn_rsp       = '0;
      vif.rn_hn_dat       = '0;
      vif.rn_hn_snp_ready = 1'b0;
      vif.rn_hn_rsp_ready = 1'b0;
      vif.rn_hn_dat_ready = 1'b0;
      snp_ready = 1'b0;
      rsp_ready = 1'b0;
      dat_ready = 1'b0;
      return;
    end

    while (snp_q.size() > 0 && snp_q[0].due <= lhn_clock::now) answer_snoop(snp_q.pop_front());
    if (random_on) random_step();

    // Credited links
    vif.rn_hn_req_valid = 1'b0;
    if (req_q.size() > 0 && req_credits > 0) begin
      o                   = req_q.pop_front();
      vif.rn_hn_req_valid = 1'b1;
      vif.rn_hn_req       = o.req;
      req_credits--;
      o.accept_cycle      = lhn_clock::now;
      if (o.first_accept < 0) o.first_accept = lhn_clock::now;
      o.phase             = OPH_SENT;
    end
    vif.rn_hn_rsp_valid = 1'b0;
    if (rspi_q.size() > 0 && rspi_credits > 0) begin
      lhn_rn_op  ended;
      lhn_rspi_t sent;
      sent                = rspi_q.pop_front();
      vif.rn_hn_rsp_valid = 1'b1;
      vif.rn_hn_rsp       = sent;
      ended               = rspi_end.pop_front();
      rspi_credits--;
      if (sent.opcode == RSPI_SNP_RESP) last_snp_resp_cycle = lhn_clock::now;
      if (ended != null) sent_last(ended);
    end
    vif.rn_hn_dat_valid = 1'b0;
    if (dati_q.size() > 0 && dati_credits > 0 && lhn_clock::now >= dati_hold_until) begin
      longint fwd_snoop;
      vif.rn_hn_dat_valid = 1'b1;
      vif.rn_hn_dat       = dati_q.pop_front();
      fwd_snoop           = dati_fwd_snoop.pop_front();
      o                   = dati_end.pop_front();
      if (o != null) sent_last(o);
      if (fwd_snoop >= 0) begin
        last_fwd_snoop_cycle = fwd_snoop;
        last_fwd_beat_cycle  = lhn_clock::now;
      end
      dati_credits--;
      beats_out++;
    end

    // Ready on outbound links, low for a bounded time
    snp_ready = ready_draw(int'(cfg.snp_ready_pct), low_snp);
    rsp_ready = ready_draw(int'(cfg.rsp_ready_pct), low_rsp);
    dat_ready = ready_draw(int'(cfg.dat_ready_pct), low_dat);
    vif.rn_hn_snp_ready = snp_ready;
    vif.rn_hn_rsp_ready = rsp_ready;
    vif.rn_hn_dat_ready = dat_ready;
  endfunction

  function void count_credit(int link, int limit, ref int credits);
    credits++;
    if (credits > limit) fail($sformatf("link %0d returned more than its %0d credits", link, limit));
    if (first_credit[link] < 0) first_credit[link] = lhn_clock::now;
    if (credit_count[link] < limit && last_credit[link] >= 0 && lhn_clock::now != last_credit[link] + 1) begin
      credit_gap = 1'b1;
    end
    credit_count[link]++;
    last_credit[link] = lhn_clock::now;
  endfunction

  function void sample();
    if (vif.rst_n !== 1'b1) return;
    if (vif.hn_rn_req_credit === 1'b1) count_credit(0, REQ_CREDITS, req_credits);
    if (vif.hn_rn_rsp_credit === 1'b1) count_credit(1, RSPI_CREDITS, rspi_credits);
    if (vif.hn_rn_dat_credit === 1'b1) count_credit(2, DATI_CREDITS, dati_credits);
    if (vif.hn_rn_snp_valid === 1'b1 && snp_ready) begin
      lhn_rn_snoop s;
      s       = new();
      s.msg   = vif.hn_rn_snp;
      s.cycle = lhn_clock::now;
      s.due   = lhn_clock::now + 1 + longint'(snoop_hold) + longint'(rng.below(cfg.snp_delay_max + 1));
      if (snp_q.size() > 0 && s.due < snp_q[snp_q.size()-1].due) s.due = snp_q[snp_q.size()-1].due;
      snp_q.push_back(s);
    end
    if (vif.hn_rn_rsp_valid === 1'b1 && rsp_ready) on_rspo(vif.hn_rn_rsp);
    if (vif.hn_rn_dat_valid === 1'b1 && dat_ready) on_dato(vif.hn_rn_dat);
  endfunction

endclass
