// -----------------------------------------------------------------------------
// lhn_ref_home.svh
// Transaction-level reference home and scoreboard
// -----------------------------------------------------------------------------

typedef class lhn_serial_checker;
typedef class lhn_mem_store;

class lhn_ref_home;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  lhn_ref_line  lines[lhn_laddr_t];
  lhn_ref_txn   by_id[NUM_REQ_PORTS][NUM_TXN_IDS];
  int           port_err_q[NUM_REQ_PORTS][$];
  lhn_ref_snoop snoop_out[NUM_REQ_PORTS][int];
  lhn_ref_txn   wait_ack[NUM_REQ_PORTS][int];
  lhn_ref_txn   wait_wdata[NUM_REQ_PORTS][int];
  lhn_ref_txn   live[$];

  // Memory reads by HTID: line and whether the read failed
  lhn_laddr_t   mem_rd_line[int];
  bit           mem_rd_err[int];
  lhn_laddr_t   io_base_line[int];
  bit [63:0]    io_base_be[int];
  longint       mem_rd_cycle[int];

  // Distinct lines filled into each SLC set, keyed by slice and set
  bit           slc_filled[int][lhn_laddr_t];

  // Maintenance walk in progress
  bit           walk_open;
  lhn_laddr_t   walk_base;
  lhn_laddr_t   walk_limit;
  bit           walk_all;

  // Lines with an SF entry, keyed by slice and SF set
  bit           sf_lines[int][lhn_laddr_t];

  // I/O line operations by burst
  lhn_io_wop    io_writes[int][$];
  lhn_io_rop    io_reads[int][$];

  lhn_serial_checker chk;
  lhn_mem_store      store;
  bit           strict_order;
  bit           check_mem_writes;

  // Messages a test sends on purpose that the home must drop
  int           allow_dat[NUM_REQ_PORTS];
  int           allow_ack[NUM_REQ_PORTS];
  int           allow_snp_resp[NUM_REQ_PORTS];

  // Snoop answer errors found, in order
  lhn_snp_error snp_errors[$];

  // Double-bit data injections armed, and the transactions and memory
  // writes that may have read the data array, by slice: the cycle of each
  // and the last SLC write of its line before it
  lhn_inj_token inj_tokens[$];
  longint       array_reads[NUM_SLICES][$];
  longint       array_read_written[NUM_SLICES][$];

  // Counts
  int           serial;
  int           act_serial;
  int           io_serial;
  int           row_hits[string];
  int           retries;
  int           grants;
  int           resends;
  int           max_retries;
  int           port_errors;
  longint       io_owner_checks;
  longint       io_dirty_checks;
  longint       io_landed_checks;
  longint       completions;
  longint       last_progress;

  function new();
    strict_order     = 1'b1;
    check_mem_writes = 1'b1;
    reset();
  endfunction

  function void reset();
    lines.delete();
    foreach (by_id[p, i]) by_id[p][i] = null;
    foreach (port_err_q[p]) port_err_q[p].delete();
    snp_errors.delete();
    inj_tokens.delete();
    foreach (array_reads[s]) array_reads[s].delete();
    foreach (array_read_written[s]) array_read_written[s].delete();
    foreach (snoop_out[p]) snoop_out[p].delete();
    foreach (wait_ack[p]) wait_ack[p].delete();
    foreach (wait_wdata[p]) wait_wdata[p].delete();
    foreach (allow_dat[p]) begin
      allow_dat[p]      = 0;
      allow_ack[p]      = 0;
      allow_snp_resp[p] = 0;
    end
    live.delete();
    mem_rd_line.delete();
    mem_rd_err.delete();
    io_base_line.delete();
    io_base_be.delete();
    mem_rd_cycle.delete();
    slc_filled.delete();
    sf_lines.delete();
    io_writes.delete();
    io_reads.delete();
    last_progress = lhn_clock::now;
  endfunction

  function lhn_ref_line get_line(lhn_laddr_t line);
    if (!lines.exists(line)) lines[line] = new(line, (store != null) ? store.read(line) : lhn_mem_default(line));
    return lines[line];
  endfunction

  function void fail(string msg);
    lhn_log::error(msg);
  endfunction

  function void progress();
    completions++;
    last_progress = lhn_clock::now;
  endfunction

  function int outstanding();
    int count;
    count = live.size();
    foreach (io_writes[b]) count += io_writes[b].size();
    foreach (io_reads[b]) count += io_reads[b].size();
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // SLC set occupancy
  // ---------------------------------------------------------------------------

  function int slc_key(lhn_laddr_t line);
    return lhn_slice_of_line(line) * SLC_SETS + int'(slc_set_of(line));
  endfunction

  // With at most 16 distinct lines ever filled into a set, no line of it has
  // been evicted, so presence in the SLC is known
  function bit slc_set_sure(lhn_laddr_t line);
    int key;
    key = slc_key(line);
    if (!slc_filled.exists(key)) return 1'b1;
    return slc_filled[key].num() <= SLC_WAYS;
  endfunction

  // A copy filled while a walk runs may be cleaned or dropped by the walk
  // unseen (rows C1 and I1), so it is not sure until the walk has finished
  function void slc_fill(lhn_ref_line rec, lhn_slc_e state);
    int key;
    key = slc_key(rec.line);
    slc_filled[key][rec.line] = 1'b1;
    rec.slc_written   = lhn_clock::now;
    rec.view.slc      = state;
    rec.view.slc_sure = !walk_covers(rec.line);
  endfunction

  // A dropped copy takes the poison of its vanish words with it
  function void slc_drop(lhn_ref_line rec);
    lhn_ref_value values[$];
    rec.view.slc      = SLC_ABSENT;
    rec.view.slc_sure = 1'b1;
    if (!has_vanish(rec.home)) return;
    foreach (rec.home[i]) values.push_back(vanished(rec.home[i]));
    set_home(rec, values);
  endfunction

  function bit has_vanish(lhn_ref_value values[$]);
    foreach (values[i]) if (values[i].vanish != 0) return 1'b1;
    return 1'b0;
  endfunction

  function lhn_ref_value vanished(lhn_ref_value value);
    lhn_ref_value other;
    other        = value.copy();
    other.poison = value.poison & ~value.vanish;
    other.vanish = '0;
    return other;
  endfunction

  // A victim eviction or a walk may have dropped a clean copy unseen
  function void drop_unseen(lhn_ref_line rec, ref lhn_ref_value values[$]);
    int count;
    if (slc_set_sure(rec.line) && rec.view.slc_sure && !walk_covers(rec.line)) return;
    count = values.size();
    for (int i = 0; i < count; i++) if (values[i].vanish != 0) add_unique(values, vanished(values[i]));
  endfunction

  // Maintenance walks lines unseen, so SLC presence in its range is unknown.
  // The touch at a walk's start opens the walk, and the touch with the same
  // range after its done closes it.
  function void maint_touch(lhn_laddr_t base, lhn_laddr_t limit, bit all);
    foreach (lines[a]) begin
      if (all || (a >= base && a < limit)) lines[a].view.slc_sure = 1'b0;
    end
    if (walk_open && walk_base == base && walk_limit == limit && walk_all == all) begin
      walk_open = 1'b0;
    end else begin
      walk_open  = 1'b1;
      walk_base  = base;
      walk_limit = limit;
      walk_all   = all;
    end
  endfunction

  function bit walk_covers(lhn_laddr_t line);
    return walk_open && (walk_all || (line >= walk_base && line < walk_limit));
  endfunction

  // ---------------------------------------------------------------------------
  // Home values
  // ---------------------------------------------------------------------------

  function bit preds_in(lhn_io_wop op, lhn_ref_value value);
    foreach (op.preds[i]) if (!value.has(op.preds[i])) return 1'b0;
    return 1'b1;
  endfunction

  function void add_unique(ref lhn_ref_value set[$], input lhn_ref_value value);
    foreach (set[i]) if (set[i].same(value)) return;
    set.push_back(value);
  endfunction

  // The home values of a line, with any I/O write that may have landed unseen.
  // An I/O write lands unseen only while no private cache holds the line.
  function void expanded(lhn_ref_line rec, bit allow, ref lhn_ref_value result[$]);
    int prior_size;
    result.delete();
    foreach (rec.home[i]) result.push_back(rec.home[i]);
    if (!allow || rec.io_float.size() == 0) return;
    do begin
      prior_size = result.size();
      for (int i = 0; i < prior_size; i++) begin
        foreach (rec.io_float[k]) begin
          if (!result[i].has(rec.io_float[k].serial) && preds_in(rec.io_float[k], result[i])) begin
            add_unique(result, rec.io_float[k].apply(result[i]));
          end
        end
      end
      if (result.size() > 64) begin
        fail($sformatf("line %0s: more than 64 candidate values from concurrent I/O writes",
                       lhn_addr_str(rec.line)));
        return;
      end
    end while (result.size() != prior_size);
  endfunction

  // An I/O write whose owner has sent its data home (rows W3 and W4) may land
  // before its B response, as the owner's data with the written bytes over it.
  // The act may still be ambiguous then, as in expanded().
  function void landed_over_owner(lhn_ref_line rec, ref lhn_ref_value result[$]);
    lhn_ref_value owned[$];
    lhn_ref_value values[$];
    int           prior_size;
    if (rec.act == null || !(rec.act.kind inside {AK_IO_WRITE, AK_UNKNOWN}) || rec.io_float.size() == 0) return;
    foreach (rec.act.snoops[p]) begin
      lhn_ref_snoop snoop;
      snoop = rec.act.snoops[p];
      if (snoop == null || !snoop.done() || !snoop.rsp.data_to_home) continue;
      foreach (rec.home[i]) begin
        lhn_ref_value value;
        value         = value_of(snoop.data, snoop.poison);
        value.applied = rec.home[i].applied;
        add_unique(owned, value);
      end
    end
    foreach (owned[i]) values.push_back(owned[i]);
    do begin
      prior_size = values.size();
      for (int i = 0; i < prior_size; i++) begin
        foreach (rec.io_float[k]) begin
          if (!values[i].has(rec.io_float[k].serial) && preds_in(rec.io_float[k], values[i])) begin
            add_unique(values, rec.io_float[k].apply(values[i]));
          end
        end
      end
    end while (values.size() != prior_size && values.size() <= 64);

    // The owner's data never lands without a write over it
    for (int i = owned.size(); i < values.size(); i++) result.push_back(values[i]);
  endfunction

  function void set_home(lhn_ref_line rec, ref lhn_ref_value values[$]);
    rec.home.delete();
    foreach (values[i]) add_unique(rec.home, values[i]);
    if (lhn_trace::on(rec.line)) begin
      foreach (rec.home[i]) lhn_trace::note(rec.line, $sformatf("model value %0d of %0d: %0s", i + 1,
                                                                rec.home.size(),
                                                                rec.home[i].str()));
    end
    note_home(rec);
  endfunction

  // Keeps the timeline for I/O reads and the values memory writes may carry
  function void note_home(lhn_ref_line rec);
    int live_io;
    rec.float_noted = float_may_land(rec);
    foreach (rec.home[i]) begin
      rec.past.push_back(rec.home[i].copy());
      rec.past_cycle.push_back(lhn_clock::now);
      rec.past_float.push_back(rec.float_noted);
      add_unique(rec.written, rec.home[i].copy());
    end
    while (rec.written.size() > 64) void'(rec.written.pop_front());
    live_io = rec.io_reads.size();
    while (rec.past.size() > (live_io > 0 ? 512 : 8)) begin
      void'(rec.past.pop_front());
      void'(rec.past_cycle.pop_front());
      void'(rec.past_float.pop_front());
    end
    retire_floats(rec);
  endfunction

  // An I/O write held by every candidate is no longer floating
  function void retire_floats(lhn_ref_line rec);
    for (int k = rec.io_float.size() - 1; k >= 0; k--) begin
      bit everywhere;
      everywhere = 1'b1;
      foreach (rec.home[i]) if (!rec.home[i].has(rec.io_float[k].serial)) everywhere = 1'b0;
      if (everywhere) begin
        rec.io_float[k].settled = lhn_clock::now;
        rec.io_float.delete(k);
      end
    end
  endfunction

  // An open I/O write lands with no message while no private cache holds the
  // line, and in the data write of its own transaction at home
  function bit float_may_land(lhn_ref_line rec);
    return rec.view.sf == SF_I || (rec.act != null && rec.act.kind inside {AK_IO_WRITE, AK_UNKNOWN});
  endfunction

  // The home values are noted again when that changes for a line being read,
  // so that each past value knows whether an open write could land over it.
  // The reference home calls it for the line it checks, and the environment
  // after every cycle.
  function void follow_float(lhn_ref_line rec);
    if (rec.io_reads.size() == 0 || float_may_land(rec) == rec.float_noted) return;
    note_home(rec);
  endfunction

  function void follow_floats();
    foreach (io_reads[b]) foreach (io_reads[b][i]) follow_float(get_line(io_reads[b][i].line));
  endfunction

  // Read data from home must be one of the line's values; the match narrows
  // them. Poison that no value holds is taken from double-bit injections
  // armed before the data left, and only on a read of the data array (a
  // read_cycle of -1 is none).
  function bit match_home(lhn_ref_line rec, lhn_line_t data, bit [1:0] poison, bit allow_float,
                          string what, longint read_cycle = -1);
    lhn_ref_value all[$];
    lhn_ref_value keep[$];
    string        text;
    expanded(rec, allow_float, all);
    drop_unseen(rec, all);
    foreach (all[i]) if (all[i].matches_line(data, poison)) keep.push_back(all[i]);
    if (keep.size() == 0 && read_cycle >= 0 && poison != 0) injected_match(rec, all, data, poison, read_cycle, what, keep);
    if (keep.size() == 0) begin
      text = "";
      foreach (all[i]) if (i < 4) text = {text, " ", all[i].str()};
      fail($sformatf("%0s: line %0s data %0s poison %02b is no legal value; expected one of%0s",
                     what, lhn_addr_str(rec.line), lhn_line_str(data), poison, text));
      return 1'b0;
    end
    set_home(rec, keep);
    return 1'b1;
  endfunction

  // Clean data from a private copy, which may hold the poison of an injected
  // word whose SLC copy has been dropped since. A WB_CLEAN stores every word
  // of its poisoned beats poisoned, as vanish words, because memory holds
  // the line clean.
  function bit match_copy(lhn_ref_line rec, lhn_line_t data, bit [1:0] poison, bit written, string what);
    lhn_ref_value all[$];
    lhn_ref_value keep[$];
    lhn_ref_value stored[$];
    if (!rec.injected) return match_home(rec, data, poison, 1'b0, what);
    expanded(rec, 1'b0, all);
    drop_unseen(rec, all);
    foreach (all[i]) if (all[i].matches_line(data, poison)) keep.push_back(all[i]);
    if (keep.size() == 0) foreach (all[i]) if (all[i].matches_copy(data, poison)) keep.push_back(all[i]);
    if (keep.size() == 0) return match_home(rec, data, poison, 1'b0, what);
    foreach (keep[i]) begin
      lhn_ref_value value;
      value = keep[i].copy();
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        bit [3:0] added;
        added = ~value.poison[b*4+:4] & ~value.unknown[b*4+:4];
        if (!written || !poison[b]) continue;
        value.poison[b*4+:4] |= added;
        value.vanish[b*4+:4] |= added;
      end
      add_unique(stored, value);
    end
    set_home(rec, stored);
    return 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Data injections
  // ---------------------------------------------------------------------------

  function lhn_inj_token inj_arm(int slice);
    lhn_inj_token token;
    token       = new();
    token.slice = slice;
    token.armed = lhn_clock::now;
    token.bound = 1'b0;
    token.beat  = -1;
    inj_tokens.push_back(token);
    return token;
  endfunction

  function bit inj_fits(lhn_inj_token token, lhn_ref_line rec, longint read_cycle);
    return token.slice == lhn_slice_of_line(rec.line) && !token.bound && inj_reaches(token.armed, rec.slc_written,
                                                                                       read_cycle);
  endfunction

  function int inj_free(lhn_ref_line rec, longint read_cycle);
    int count;
    count = 0;
    foreach (inj_tokens[i]) if (inj_fits(inj_tokens[i], rec, read_cycle)) count++;
    return count;
  endfunction

  function int inj_bound();
    int count;
    count = 0;
    foreach (inj_tokens[i]) if (inj_tokens[i].bound) count++;
    return count;
  endfunction

  // The oldest free injection of the slice takes the beat
  function void inj_bind(lhn_ref_line rec, int beat, longint read_cycle);
    foreach (inj_tokens[i]) begin
      lhn_inj_token token;
      token = inj_tokens[i];
      if (!inj_fits(token, rec, read_cycle)) continue;
      token.bound  = 1'b1;
      token.line   = rec.line;
      token.beat   = beat;
      token.seen   = read_cycle;
      rec.injected = 1'b1;
      lhn_log::info(1, $sformatf("line %0s beat %0d shows the injection armed in slice %0d at cycle %0d",
                                 lhn_addr_str(rec.line), beat, token.slice, token.armed));
      return;
    end
  endfunction

  // A beat poisoned where no value holds poison takes one free injection of
  // the line's slice, which corrupts exactly one word. The fewest beats that
  // explain the read are taken. Each word of such a beat stays a candidate,
  // because the specification does not say which words a beat write writes.
  function void injected_match(lhn_ref_line rec, ref lhn_ref_value all[$], input lhn_line_t data,
                               input bit [1:0] poison, input longint read_cycle, input string what,
                               ref lhn_ref_value keep[$]);
    int       free;
    int       best;
    bit [1:0] best_fresh;
    free = inj_free(rec, read_cycle);
    best = BEATS_PER_LINE + 1;
    best_fresh = '0;
    foreach (all[i]) begin
      bit [1:0]     fresh;
      lhn_ref_value probe;
      lhn_ref_value variants[$];
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        fresh[b] = poison[b] && all[i].unknown[b*4+:4] == 0 && all[i].poison[b*4+:4] == 0;
      end
      if (fresh == 0 || $countones(fresh) > free || $countones(fresh) > best) continue;
      probe = all[i].copy();
      for (int b = 0; b < BEATS_PER_LINE; b++) if (fresh[b]) probe.poison[b*4] = 1'b1;
      if (!probe.matches_line(data, poison)) continue;
      if ($countones(fresh) < best) begin
        keep.delete();
        best       = $countones(fresh);
        best_fresh = fresh;
      end
      variants.push_back(all[i].copy());
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        int count;
        if (!fresh[b]) continue;
        count = variants.size();
        for (int v = 0; v < count; v++) begin
          for (int w = b * 4; w < b * 4 + 4; w++) begin
            lhn_ref_value value;
            value           = variants[v].copy();
            value.poison[w] = 1'b1;
            value.vanish[w] = 1'b1;
            variants.push_back(value);
          end
        end
        variants = variants[count:$];
      end
      foreach (variants[v]) add_unique(keep, variants[v]);
    end
    // The caller reports a read that no injection explains
    if (keep.size() == 0) begin
      lhn_log::info(1, $sformatf("%0s: line %0s beat poison %02b, which no value holds and no free double-bit injection of slice %0d explains (%0d free after the line's last SLC write at cycle %0d)",
                                 what, lhn_addr_str(rec.line), poison, lhn_slice_of_line(rec.line), free, rec.slc_written));
      return;
    end
    for (int b = 0; b < BEATS_PER_LINE; b++) if (best_fresh[b]) inj_bind(rec, b, read_cycle);
  endfunction

  function void note_array_read(lhn_laddr_t line);
    array_reads[lhn_slice_of_line(line)].push_back(lhn_clock::now);
    array_read_written[lhn_slice_of_line(line)].push_back(get_line(line).slc_written);
  endfunction

  function lhn_ref_value value_of(lhn_line_t data, bit [1:0] beat_poison);
    lhn_ref_value value;
    value = new(data);
    for (int b = 0; b < BEATS_PER_LINE; b++) value.poison[b*4+:4] = {4{beat_poison[b]}};
    return value;
  endfunction

  // A back-invalidation or maintenance transaction writes its owner's data
  // as soon as it arrives, but may stay open here until a snoop that another
  // outcome expects is ruled out (try_close). The data is therefore a value
  // of the line from its arrival for I/O reads and memory writes.
  function void owner_data_home(lhn_ref_snoop sn);
    lhn_ref_line  rec;
    lhn_ref_value value;
    if (!sn.rsp.data_to_home || sn.act == null || !(sn.act.kind inside {AK_BINV, AK_MAINT})) return;
    rec   = get_line(sn.line);
    value = value_of(sn.data, sn.poison);
    rec.past.push_back(value.copy());
    rec.past_cycle.push_back(lhn_clock::now);
    rec.past_float.push_back(float_may_land(rec));
    add_unique(rec.written, value);
    while (rec.written.size() > 64) void'(rec.written.pop_front());
    if (lhn_trace::on(rec.line)) begin
      lhn_trace::note(rec.line, $sformatf("model owner data at home: %0s", value.str()));
    end
  endfunction

  // Owner data replaces the home value; the I/O writes it holds carry over
  function void home_from_owner(lhn_ref_line rec, lhn_line_t data, bit [1:0] beat_poison);
    lhn_ref_value values[$];
    foreach (rec.home[i]) begin
      lhn_ref_value value;
      value         = value_of(data, beat_poison);
      value.applied = rec.home[i].applied;
      add_unique(values, value);
    end
    set_home(rec, values);
  endfunction

  // ---------------------------------------------------------------------------
  // Port events
  // ---------------------------------------------------------------------------

  function bit port_illegal(int port, lhn_req_t req);
    if (req.opcode >= 4'hA) return 1'b1;
    if (req.opcode == OP_READ_ONCE && port < NUM_REQ_PORTS) return 1'b1;
    if (req.opcode == OP_ATOMIC) begin
      if (req.atomic_op > ATOMIC_CAS) return 1'b1;
      if (req.atomic_size == ATOMIC_SIZE_32 && req.addr[1:0] != 0) return 1'b1;
      if (req.atomic_size == ATOMIC_SIZE_64 && req.addr[2:0] != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void on_req(int port, lhn_req_t req);
    lhn_ref_txn  t;
    lhn_ref_line rec;
    int          id;
    id = int'(req.txn_id);
    lhn_log::info(2, $sformatf("REQ port %0d %0s txn %0d addr %012h resend %0d", port, req.opcode.name(),
                               req.txn_id, req.addr, req.resend));
    if (lhn_trace::on(req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH])) begin
      lhn_trace::note(req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH],
                      $sformatf("REQ port %0d %0s txn %0d addr %012h resend %0d", port, req.opcode.name(),
                                req.txn_id, req.addr, req.resend));
    end
    t  = by_id[port][id];
    if (req.resend) begin
      if (t == null || !t.waiting_grant) begin
        port_err_q[port].push_back(id);
        return;
      end
      t.waiting_grant = 1'b0;
      t.resent        = 1'b1;
      t.stamp         = lhn_clock::now;
      resends++;
      return;
    end
    if (t != null || port_illegal(port, req)) begin
      port_err_q[port].push_back(id);
      return;
    end
    serial++;
    t = new(serial, port, req, lhn_clock::now);
    by_id[port][id] = t;
    live.push_back(t);
    rec = get_line(t.line);
    rec.pending.push_back(t);
  endfunction

  function void end_txn(lhn_ref_txn t);
    if (t.ended) return;
    t.ended     = 1'b1;
    t.end_cycle = lhn_clock::now;
    if (by_id[t.port][int'(t.req.txn_id)] == t) by_id[t.port][int'(t.req.txn_id)] = null;
    foreach (live[i]) begin
      if (live[i] == t) begin
        live.delete(i);
        break;
      end
    end
    progress();
  endfunction

  function void on_rspo(int port, lhn_rspo_t msg);
    lhn_ref_txn t;
    int         id;
    id = int'(msg.txn_id);
    lhn_log::info(2, $sformatf("RSP out port %0d %0s txn %0d htid %02h state %0s", port, msg.opcode.name(),
                               msg.txn_id, msg.htid, msg.state.name()));
    case (msg.opcode)
      RSPO_CRD_GRANT: begin
        bit found;
        found = 1'b0;
        for (int i = 0; i < NUM_TXN_IDS; i++) begin
          t = by_id[port][i];
          if (t != null && t.waiting_grant && lhn_slice_of_line(t.line) == int'(msg.slice) &&
              (t.is_eviction() ? CLASS_EVICT : CLASS_GENERAL) == msg.retry_class) found = 1'b1;
        end
        if (!found) fail($sformatf("port %0d: CRD_GRANT slice %0d class %0s with no retried request",
                                   port, msg.slice, msg.retry_class.name()));
        grants++;
        return;
      end
      RSPO_ERROR: begin
        for (int i = 0; i < port_err_q[port].size(); i++) begin
          if (port_err_q[port][i] == id) begin
            port_err_q[port].delete(i);
            port_errors++;
            progress();
            return;
          end
        end
      end
      default: ;
    endcase
    t = by_id[port][id];
    if (t != null && lhn_trace::on(t.line)) begin
      lhn_trace::note(t.line, $sformatf("RSP out port %0d %0s txn %0d htid %02h state %0s", port, msg.opcode.name(),
                                        msg.txn_id, msg.htid, msg.state.name()));
    end
    if (t == null) begin
      fail($sformatf("port %0d: %0s for txn_id %0d, which has no outstanding request (lost or duplicated)",
                     port, msg.opcode.name(), id));
      return;
    end
    case (msg.opcode)
      RSPO_RETRY: begin
        lhn_retry_class_e expect_class;
        expect_class = t.is_eviction() ? CLASS_EVICT : CLASS_GENERAL;
        if (t.answered || t.waiting_grant || t.act != null) begin
          fail($sformatf("RETRY for %0s, which was already answered or is active", t.str()));
        end
        if (t.committed) unserve(t);
        if (t.resent) fail($sformatf("RETRY for the resend of %0s; a resend is never retried", t.str()));
        if (int'(msg.slice) != lhn_slice_of_line(t.line) || msg.retry_class != expect_class) begin
          fail($sformatf("RETRY for %0s names slice %0d class %0s, expected slice %0d class %0s",
                         t.str(), msg.slice, msg.retry_class.name(), lhn_slice_of_line(t.line),
                         expect_class.name()));
        end
        t.waiting_grant = 1'b1;
        t.was_retried   = 1'b1;
        t.overtaken_by.delete();
        t.retries++;
        retries++;
        if (t.retries > max_retries) max_retries = t.retries;
      end
      RSPO_ERROR:     answer(t, ANS_ERROR, msg.htid, CS_I);
      RSPO_COMP:      answer(t, ANS_COMP, msg.htid, msg.state);
      RSPO_COMP_FAIL: answer(t, ANS_COMP_FAIL, msg.htid, msg.state);
      RSPO_WR_GO:     answer(t, ANS_WR_GO, msg.htid, msg.state);
      default: fail($sformatf("port %0d: RSP out opcode %0d is not defined", port, msg.opcode));
    endcase
  endfunction

  // A final answer of a request at its own port
  function void answer(lhn_ref_txn t, lhn_ans_e kind, logic [HTID_WIDTH-1:0] htid, lhn_cstate_e state);
    bit is_write;
    is_write = t.op == OP_WR_UNIQUE_PTL || t.op == OP_WR_UNIQUE_FULL;
    if (t.waiting_grant) begin
      fail($sformatf("%0s answered %0s while waiting for its credit grant", t.str(), kind.name()));
      return;
    end

    // The completion of a write follows its WR_GO
    if (is_write && t.wrgo) begin
      if (kind != ANS_COMP && kind != ANS_ERROR) begin
        fail($sformatf("%0s answered %0s after WR_GO", t.str(), kind.name()));
      end
      if (t.wbeats < BEATS_PER_LINE) fail($sformatf("%0s completed before its data was sent", t.str()));
      t.final_seen = 1'b1;
      t.final_err  = kind == ANS_ERROR;
      if (t.committed) check_write_final(t);
      end_txn(t);
      return;
    end
    if (t.answered) begin
      fail($sformatf("%0s answered twice (%0s, then %0s)", t.str(), t.ans.name(), kind.name()));
      return;
    end
    t.answered     = 1'b1;
    t.ans          = kind;
    t.answer_cycle = lhn_clock::now;
    if (kind != ANS_ERROR) t.htid = int'(htid);

    // Fields of RSP out
    if (kind == ANS_COMP) begin
      if (t.op == OP_UPGRADE) begin
        if (state != CS_E && state != CS_M) fail($sformatf("%0s: COMP of UPGRADE with state %0s", t.str(), state.name()));
      end else if (state != CS_I) begin
        fail($sformatf("%0s: COMP with state %0s, expected I", t.str(), state.name()));
      end
      t.rstate = state;
    end

    case (kind)
      ANS_WR_GO: begin
        if (!(is_write || t.is_eviction() || t.op == OP_ATOMIC)) fail($sformatf("WR_GO for %0s", t.str()));
        t.wrgo = 1'b1;
        wait_wdata[t.port][t.htid] = t;
      end
      ANS_COMP, ANS_COMP_FAIL: begin
        if (t.op == OP_UPGRADE) begin
          wait_ack[t.port][t.htid] = t;
        end else if (t.is_eviction() && kind == ANS_COMP) begin
          end_txn(t);
        end else begin
          fail($sformatf("%0s answered %0s", t.str(), kind.name()));
        end
      end
      ANS_ERROR: end_txn(t);
      default: ;
    endcase
    activate(t);
  endfunction

  function void on_dato(int port, lhn_dat_t dat);
    lhn_ref_txn t;
    int         beat;
    lhn_log::info(2, $sformatf("DAT out port %0d %0s txn %0d htid %02h beat %0d state %0s", port, dat.opcode.name(),
                               dat.txn_id, dat.htid, dat.beat, dat.state.name()));
    t = by_id[port][int'(dat.txn_id)];
    if (int'(dat.tgt_port) != port) fail($sformatf("port %0d: DAT out beat names tgt_port %0d", port, dat.tgt_port));
    if (t != null && lhn_trace::on(t.line)) begin
      lhn_trace::note(t.line,
                      $sformatf("DAT out port %0d %0s txn %0d htid %02h beat %0d %0s poison %0d err %0d be %08h %064h",
                                port, dat.opcode.name(), dat.txn_id, dat.htid, dat.beat, dat.state.name(),
                                dat.poison, dat.resp_err, dat.be, dat.data));
    end
    if (t == null) begin
      fail($sformatf("port %0d: DAT out %0s for txn_id %0d, which has no outstanding request",
                     port, dat.opcode.name(), dat.txn_id));
      return;
    end
    if (dat.opcode != DAT_READ && dat.opcode != DAT_FWD) begin
      fail($sformatf("%0s: DAT out opcode %0s", t.str(), dat.opcode.name()));
      return;
    end

    // Old value of an atomic
    if (t.op == OP_ATOMIC) begin
      if (!t.wrgo || t.wbeats == 0 || t.final_seen) begin
        fail($sformatf("%0s: old-value beat out of turn", t.str()));
        return;
      end
      if (dat.beat != 1'b0 || dat.opcode != DAT_READ) fail($sformatf("%0s: old-value beat is not DAT_READ beat 0", t.str()));
      t.final_seen = 1'b1;
      t.old_data   = dat.data;
      t.old_be     = dat.be;
      t.old_poison = dat.poison;
      t.old_err    = dat.resp_err;
      if (t.committed) check_atomic_final(t);
      end_txn(t);
      return;
    end

    if (t.op != OP_RD_SHARED && t.op != OP_RD_UNIQUE) begin
      fail($sformatf("%0s: unexpected DAT out beat", t.str()));
      return;
    end
    beat = int'(dat.beat);
    if (t.beat_seen[beat]) fail($sformatf("%0s: beat %0d received twice", t.str(), beat));
    if (beat == 1 && !t.beat_seen[0]) fail($sformatf("%0s: beat 1 before beat 0", t.str()));
    if (dat.be != '1) fail($sformatf("%0s: line beat with byte enables %08h", t.str(), dat.be));
    t.beat_seen[beat]         = 1'b1;
    t.rdata[beat*256+:256]    = dat.data;
    t.rpoison[beat]           = dat.poison;
    t.rerr[beat]              = dat.resp_err;
    if (t.beats == 0) begin
      t.first_beat_cycle = lhn_clock::now;
      t.rstate           = dat.state;
      t.rfwd             = dat.opcode == DAT_FWD;
      t.htid             = int'(dat.htid);
    end else if (dat.state != t.rstate || (dat.opcode == DAT_FWD) != t.rfwd || int'(dat.htid) != t.htid) begin
      fail($sformatf("%0s: the two beats differ in state, opcode or htid", t.str()));
    end
    if (dat.opcode == DAT_FWD && dat.resp_err) fail($sformatf("%0s: forwarded beat with resp_err", t.str()));
    t.beats++;
    if (t.beats == 1) begin
      if (t.answered) fail($sformatf("%0s: data after another answer", t.str()));
      t.answered     = 1'b1;
      t.ans          = ANS_DATA;
      t.answer_cycle = lhn_clock::now;
      activate(t);
    end
    if (t.rfwd) check_forwarded_beat(t, beat);
    if (t.beats == BEATS_PER_LINE) begin
      wait_ack[t.port][t.htid] = t;
      if (t.act != null) try_close(t.act);
    end
  endfunction

  // A forwarded beat is passed on unchanged from the owner
  function void check_forwarded_beat(lhn_ref_txn t, int beat);
    lhn_ref_snoop sn;
    sn = null;
    if (t.act != null) begin
      foreach (t.act.snoops[p]) begin
        if (t.act.snoops[p] != null && t.act.snoops[p].msg.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE}) begin
          sn = t.act.snoops[p];
        end
      end
    end
    if (sn == null || sn.fwd_beats <= beat) begin
      fail($sformatf("%0s: forwarded beat %0d with no matching beat from an owner", t.str(), beat));
      return;
    end
    if (t.rdata[beat*256+:256] != sn.fwd_data[beat*256+:256] || t.rpoison[beat] != sn.fwd_poison[beat] ||
        t.rstate != sn.fwd_state) begin
      fail($sformatf("%0s: forwarded beat %0d changed on its way from port %0d", t.str(), beat, sn.port));
    end
  endfunction

  function void on_snp(int port, lhn_snp_t snp);
    lhn_ref_line  rec;
    lhn_ref_act   a;
    lhn_ref_snoop sn;
    int           htid;
    lhn_log::info(2, $sformatf("SNP port %0d %0s line %0s htid %02h", port, snp.opcode.name(),
                               lhn_addr_str(snp.line_addr), snp.htid));
    if (lhn_trace::on(snp.line_addr)) begin
      lhn_trace::note(snp.line_addr, $sformatf("SNP port %0d %0s htid %02h fwd port %0d txn %0d", port,
                                               snp.opcode.name(), snp.htid, snp.fwd_port, snp.fwd_txn_id));
    end
    rec  = get_line(snp.line_addr);
    htid = int'(snp.htid);
    if (snoop_out[port].exists(htid)) begin
      fail($sformatf("port %0d: second snoop with htid %02h while the first is unanswered", port, htid));
    end
    a = rec.act;
    if (a != null && !(a.htid == htid && a.snoops[port] == null &&
                       (!any_complete(a) || snoop_expected(a, port, snp.opcode)))) begin
      force_close(rec);
      a = null;
    end
    if (a == null) begin
      a = act_from_snoop(rec, port, snp);
      if (a == null) return;
    end
    sn       = new();
    sn.line  = rec.line;
    sn.port  = port;
    sn.htid  = htid;
    sn.msg   = snp;
    sn.act   = a;
    sn.cycle = lhn_clock::now;
    sn.done_cycle = -1;
    a.snoops[port]       = sn;
    a.snp_seen[port]     = 1'b1;
    snoop_out[port][htid] = sn;
    check_consistent(a);
  endfunction

  // New states that an answer may report for its snoop
  function bit snp_state_allowed(lhn_snp_opcode_e op, lhn_cstate_e state);
    case (op)
      SNP_FWD_SHARED: return state == CS_I || state == CS_S || state == CS_O;
      SNP_ONCE:       return state == CS_I || state == CS_E || state == CS_M || state == CS_O;
      SNP_CLEAN:      return state == CS_I || state == CS_S || state == CS_E;
      default:        return state == CS_I;
    endcase
  endfunction

  // Opcode of the transaction that sent a snoop, or -1 for an I/O write
  // whose opcode the reference does not know
  function int act_opcode(lhn_ref_act a);
    if (a.txn != null) return int'(a.txn.op);
    if (a.kind == AK_IO_WRITE || a.kind == AK_UNKNOWN) return -1;
    return int'(a.op);
  endfunction

  function bit is_o_owner(lhn_ref_act a, lhn_laddr_t line, int port);
    lhn_ref_line rec;
    foreach (a.worlds[i]) begin
      if (a.worlds[i].view.sf == SF_O && a.worlds[i].view.owner == port) return 1'b1;
    end
    rec = get_line(line);
    return !a.worlds_built && rec.view.sf == SF_O && rec.view.owner == port;
  endfunction

  // Snoop answer errors. A disallowed state is taken as I or O, and an O
  // owner that answers INV_DATA or CLEAN without data is taken as having
  // sent two poisoned beats of zero.
  function void screen_answer(int port, lhn_ref_snoop sn);
    lhn_snp_error e;
    e        = new();
    e.port   = port;
    e.line   = sn.line;
    e.opcode = act_opcode(sn.act);
    e.cycle  = lhn_clock::now;
    if (!snp_state_allowed(sn.msg.opcode, sn.rsp.new_state)) begin
      e.cause = PERR_BAD_SNP_STATE;
      snp_errors.push_back(e);
      e = e.copy();
      sn.rsp.new_state = (sn.msg.opcode inside {SNP_FWD_SHARED, SNP_ONCE, SNP_CLEAN}) ? CS_O : CS_I;
      sn.replaced      = 1'b1;
    end
    if (sn.msg.opcode inside {SNP_INV_DATA, SNP_CLEAN} && !sn.rsp.data_to_home && is_o_owner(sn.act, sn.line, port)) begin
      e.cause = PERR_OWNER_NO_DATA;
      snp_errors.push_back(e);
      sn.rsp.data_to_home = 1'b1;
      sn.data             = '0;
      sn.poison           = '1;
      sn.data_beats       = BEATS_PER_LINE;
    end
  endfunction

  function void on_rspi(int port, lhn_rspi_t rsp);
    lhn_ref_snoop sn;
    lhn_ref_txn   t;
    int           htid;
    lhn_log::info(2, $sformatf("RSP in port %0d %0s htid %02h state %0s", port, rsp.opcode.name(), rsp.htid,
                               rsp.new_state.name()));
    htid = int'(rsp.htid);
    if (rsp.opcode == RSPI_SNP_RESP) begin
      if (!snoop_out[port].exists(htid) || snoop_out[port][htid].resp_seen) begin
        if (allow_snp_resp[port] > 0) begin
          allow_snp_resp[port]--;
          return;
        end
        fail($sformatf("port %0d: SNP_RESP htid %02h with no snoop outstanding", port, htid));
        return;
      end
      sn           = snoop_out[port][htid];
      if (lhn_trace::on(sn.line)) begin
        lhn_trace::note(sn.line, $sformatf("RSP in port %0d SNP_RESP htid %02h %0s to home %0d forwarded %0d",
                                           port, htid, rsp.new_state.name(), rsp.data_to_home, rsp.forwarded));
      end
      sn.resp_seen = 1'b1;
      sn.rsp       = rsp;
      screen_answer(port, sn);
      if (sn.done()) begin
        sn.done_cycle = lhn_clock::now;
        snoop_out[port].delete(htid);
        owner_data_home(sn);
      end
      check_consistent(sn.act);
      try_close(sn.act);
      return;
    end
    if (!wait_ack[port].exists(htid)) begin
      if (allow_ack[port] > 0) begin
        allow_ack[port]--;
        return;
      end
      fail($sformatf("port %0d: COMP_ACK htid %02h that no transaction expects", port, htid));
      return;
    end
    t     = wait_ack[port][htid];
    if (lhn_trace::on(t.line)) begin
      lhn_trace::note(t.line, $sformatf("RSP in port %0d COMP_ACK htid %02h", port, htid));
    end
    t.ack = 1'b1;
    wait_ack[port].delete(htid);
    end_txn(t);
    if (t.act != null) try_close(t.act);
    else if (!t.committed) fail($sformatf("%0s acknowledged before it was served", t.str()));
  endfunction

  function void on_dati(int port, lhn_dat_t dat);
    lhn_ref_txn   t;
    lhn_ref_snoop sn;
    int           htid;
    int           beat;
    htid = int'(dat.htid);
    beat = int'(dat.beat);
    case (dat.opcode)
      DAT_WRITE: begin
        if (!wait_wdata[port].exists(htid)) begin
          if (allow_dat[port] > 0) begin
            allow_dat[port]--;
            return;
          end
          fail($sformatf("port %0d: DAT_WRITE htid %02h that no transaction expects", port, htid));
          return;
        end
        t = wait_wdata[port][htid];
        if (lhn_trace::on(t.line)) begin
          lhn_trace::note(t.line, $sformatf("DAT in port %0d DAT_WRITE htid %02h beat %0d poison %0d be %08h %064h",
                                            port, htid, beat, dat.poison, dat.be, dat.data));
        end
        if (t.op == OP_ATOMIC) begin
          if (beat != 0) fail($sformatf("%0s: operand on beat 1", t.str()));
          t.operand    = dat.data[127:0];
          t.wpoison[0] = dat.poison;
          t.wbeats     = 1;
          wait_wdata[port].delete(htid);
        end else begin
          if (beat != t.wbeats) fail($sformatf("%0s: write beat %0d out of order", t.str(), beat));
          if ((t.is_eviction() || t.op == OP_WR_UNIQUE_FULL) && dat.be != '1) begin
            fail($sformatf("%0s: write beat with byte enables %08h", t.str(), dat.be));
          end
          t.wdata[beat*256+:256] = dat.data;
          t.wbe[beat*32+:32]     = (t.op == OP_WR_UNIQUE_FULL) ? '1 : dat.be;
          t.wpoison[beat]        = dat.poison;
          t.wbeats++;
          if (t.wbeats == BEATS_PER_LINE) begin
            wait_wdata[port].delete(htid);
            if (t.is_eviction()) end_txn(t);
          end
        end
        if (t.act != null) try_close(t.act);
      end
      DAT_SNOOP, DAT_FWD: begin
        if (!snoop_out[port].exists(htid)) begin
          if (allow_dat[port] > 0) begin
            allow_dat[port]--;
            return;
          end
          fail($sformatf("port %0d: %0s htid %02h with no snoop outstanding", port, dat.opcode.name(), htid));
          return;
        end
        sn = snoop_out[port][htid];
        if (lhn_trace::on(sn.line)) begin
          lhn_trace::note(sn.line, $sformatf("DAT in port %0d %0s htid %02h beat %0d poison %0d %064h", port,
                                             dat.opcode.name(), htid, beat, dat.poison, dat.data));
        end
        if (dat.opcode == DAT_SNOOP) begin
          if (beat != sn.data_beats) fail($sformatf("port %0d: snoop data beat %0d out of order", port, beat));
          sn.data[beat*256+:256] = dat.data;
          sn.poison[beat]        = dat.poison;
          sn.data_beats++;
        end else begin
          if (!(sn.msg.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE})) begin
            fail($sformatf("port %0d: DAT_FWD answers a %0s", port, sn.msg.opcode.name()));
          end
          if (dat.tgt_port != sn.msg.fwd_port || dat.txn_id != sn.msg.fwd_txn_id) begin
            fail($sformatf("port %0d: DAT_FWD to port %0d txn %0d, snoop asked for port %0d txn %0d",
                           port, dat.tgt_port, dat.txn_id, sn.msg.fwd_port, sn.msg.fwd_txn_id));
          end
          if (beat != sn.fwd_beats) fail($sformatf("port %0d: forwarded beat %0d out of order", port, beat));
          if (dat.be != '1 || dat.resp_err) fail($sformatf("port %0d: DAT_FWD fields be %08h resp_err %0d",
                                                          port, dat.be, dat.resp_err));
          if (sn.fwd_beats == 0) sn.fwd_first_cycle = lhn_clock::now;
          sn.fwd_data[beat*256+:256] = dat.data;
          sn.fwd_poison[beat]        = dat.poison;
          sn.fwd_state               = dat.state;
          sn.fwd_beats++;
        end
        if (sn.done()) begin
          sn.done_cycle = lhn_clock::now;
          snoop_out[port].delete(htid);
          owner_data_home(sn);
        end
        try_close(sn.act);
      end
      default: fail($sformatf("port %0d: DAT in opcode %0s", port, dat.opcode.name()));
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Memory events
  // ---------------------------------------------------------------------------

  function void on_mem_read(int slice, int id, lhn_laddr_t line, bit err);
    int          htid;
    lhn_ref_line rec;
    htid              = slice * NUM_ENTRIES + (id % NUM_ENTRIES);
    mem_rd_line[htid]  = line;
    mem_rd_err[htid]   = err;
    mem_rd_cycle[htid] = lhn_clock::now;
    if (err) begin
      rec = get_line(line);
      rec.mem_err_cycle.push_back(lhn_clock::now);
      rec.mem_err_htid.push_back(htid);
    end
    late_base_read(htid, line, err);
  endfunction

  // The base read of a write or atomic may end after the WR_GO that committed
  // it, so a failed one poisons the stored result and the answer afterwards
  function void late_base_read(int htid, lhn_laddr_t line, bit err);
    lhn_ref_line  rec;
    bit [7:0]     words;
    if (io_base_line.exists(htid) && io_base_line[htid] == line) begin
      bit [63:0] be;
      get_line(line).slc_written = lhn_clock::now;
      be = io_base_be[htid];
      io_base_line.delete(htid);
      io_base_be.delete(htid);
      if (err) poison_home(get_line(line), ~lhn_words_whole(be));
      return;
    end
    foreach (live[i]) begin
      lhn_ref_txn t;
      t = live[i];
      if (!t.base_pending || t.htid != htid || t.line != line || t.final_seen) continue;
      t.base_pending = 1'b0;
      get_line(line).slc_written = lhn_clock::now;
      if (!err) return;
      rec = get_line(line);
      if (t.op == OP_ATOMIC) begin
        words            = '1;
        t.exp_old_err    = 1'b1;
        t.exp_old_poison = 1'b1;
        t.exp_olds.delete();
        t.exp_old_any    = 1'b1;
      end else begin
        words              = ~lhn_words_whole(t.wbe);
        t.expect_write_err = 1'b1;
      end
      poison_home(rec, words);
      return;
    end
  endfunction

  function void poison_home(lhn_ref_line rec, bit [7:0] words);
    lhn_ref_value values[$];
    foreach (rec.home[k]) begin
      lhn_ref_value value;
      value         = rec.home[k].copy();
      value.poison  |= words;
      value.unknown |= words;
      values.push_back(value);
    end
    set_home(rec, values);
  endfunction

  // A memory write carries a value the line has held at home
  function void on_mem_write(int slice, lhn_laddr_t line, lhn_line_t data);
    lhn_ref_line rec;
    bit          found;
    rec   = get_line(line);
    note_array_read(line);
    found = 1'b0;
    foreach (rec.written[i]) if (rec.written[i].matches_bytes(data, '1)) found = 1'b1;
    if (!found && check_mem_writes) begin
      fail($sformatf("slice %0d: memory write of line %0s with data %0s, which the line never held at home",
                     slice, lhn_addr_str(line), lhn_line_str(data)));
    end

    // Poison does not reach memory, so a later read may return the word clean
    foreach (rec.home[i]) rec.home[i].unknown |= rec.home[i].poison;
  endfunction

  // A failed write leaves memory as it was, so a later fill from memory may
  // return the older value
  function void on_mem_write_failed(lhn_laddr_t line, lhn_line_t kept);
    lhn_ref_line  rec;
    lhn_ref_value values[$];
    rec = get_line(line);
    foreach (rec.home[i]) values.push_back(rec.home[i]);
    values.push_back(value_of(kept, 2'b00));
    set_home(rec, values);
  endfunction

  // The memory read of a request, made by its entry after its acceptance
  function bit mem_read_of(lhn_ref_txn t, lhn_laddr_t line, output bit err);
    err = 1'b0;
    if (t == null || t.htid < 0 || !mem_rd_line.exists(t.htid) || mem_rd_line[t.htid] != line) return 1'b0;
    if (mem_rd_cycle[t.htid] < t.stamp) return 1'b0;
    err = mem_rd_err[t.htid];
    return 1'b1;
  endfunction

  function bit mem_seen_of(lhn_ref_txn t, lhn_laddr_t line);
    bit err;
    return mem_read_of(t, line, err);
  endfunction

  function void mem_read_consume(int htid, lhn_laddr_t line);
    if (mem_rd_line.exists(htid) && mem_rd_line[htid] == line) begin
      mem_rd_line.delete(htid);
      mem_rd_err.delete(htid);
      mem_rd_cycle.delete(htid);
    end
  endfunction

  function bit mem_err_since(lhn_ref_line rec, longint start);
    foreach (rec.mem_err_cycle[i]) if (rec.mem_err_cycle[i] >= start) return 1'b1;
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // I/O port line operations
  // ---------------------------------------------------------------------------

  function lhn_io_wop io_write_line(int burst, int axi_id, lhn_laddr_t line, bit [63:0] be,
                                    lhn_line_t data, int pred_burst);
    lhn_io_wop op;
    op        = new();
    io_serial++;
    op.serial = io_serial;
    op.burst  = burst;
    op.axi_id = axi_id;
    op.line   = line;
    op.be     = be;
    op.data   = data;
    if (pred_burst >= 0 && io_writes.exists(pred_burst)) begin
      for (int i = 0; i < io_writes[pred_burst].size(); i++) begin
        if (io_writes[pred_burst][i].line == line) op.preds.push_back(io_writes[pred_burst][i].serial);
      end
    end
    io_writes[burst].push_back(op);
    if (lhn_trace::on(line)) begin
      lhn_trace::note(line, $sformatf("I/O write burst %0d id %0d op %0d be %016h %0128h", burst, axi_id, op.serial,
                                      be, data));
    end
    lhn_log::info(2, $sformatf("I/O write burst %0d id %0d line %0s be %016h op %0d", burst, axi_id,
                               lhn_addr_str(line), be, op.serial));
    return op;
  endfunction

  function void io_write_begin(int burst);
    if (!io_writes.exists(burst)) return;
    for (int i = 0; i < io_writes[burst].size(); i++) begin
      lhn_ref_line rec;
      io_writes[burst][i].start = lhn_clock::now;
      rec = get_line(io_writes[burst][i].line);
      rec.io_float.push_back(io_writes[burst][i]);
      foreach (rec.io_reads[k]) rec.io_reads[k].wops.push_back(io_writes[burst][i]);

      // The write may land in the SLC at any time from now
      rec.view.slc_sure = 1'b0;
    end
  endfunction

  // A write burst has its B response: every line of it has landed
  function void io_write_end(int burst, bit slverr, bit expect_slverr);
    bit err_seen;
    err_seen = 1'b0;
    if (!io_writes.exists(burst)) begin
      if (slverr != expect_slverr) fail($sformatf("I/O write burst %0d: response %0s", burst, slverr ? "SLVERR" : "OKAY"));
      progress();
      return;
    end
    for (int i = 0; i < io_writes[burst].size(); i++) begin
      lhn_io_wop   op;
      lhn_ref_line rec;
      op  = io_writes[burst][i];
      rec = get_line(op.line);
      if (lhn_trace::on(op.line)) begin
        lhn_trace::note(op.line, $sformatf("I/O B burst %0d op %0d %0s", burst, op.serial,
                                           slverr ? "SLVERR" : "OKAY"));
      end
      if (mem_err_since(rec, op.start)) err_seen = 1'b1;
      if (rec.act != null) begin
        op.end_deferred = 1'b1;
        rec.io_end_deferred.push_back(op);
      end else begin
        finish_wop(rec, op);
      end
    end
    if (slverr && !err_seen && !expect_slverr) fail($sformatf("I/O write burst %0d answered SLVERR with no error to report", burst));
    if (!slverr && expect_slverr) fail($sformatf("I/O write burst %0d answered OKAY, SLVERR expected", burst));
    io_writes.delete(burst);
    progress();
  endfunction

  function void finish_wop(lhn_ref_line rec, lhn_io_wop op);
    lhn_ref_value keep[$];
    op.ended = 1'b1;
    lhn_log::info(2, $sformatf("I/O write op %0d on line %0s ends, SF %0s, %0d candidates, first %0s, op data %016h",
                               op.serial, lhn_addr_str(rec.line), rec.view.str(), rec.home.size(),
                               rec.home[0].str(), op.data[511:448]));
    foreach (rec.home[i]) begin
      if (rec.home[i].has(op.serial)) begin
        keep.push_back(rec.home[i]);
      end else if (rec.view.sf == SF_I && preds_in(op, rec.home[i])) begin
        keep.push_back(op.apply(rec.home[i]));
      end
    end
    if (keep.size() == 0) begin
      fail($sformatf("line %0s: I/O write of burst %0d completed but no legal value holds it",
                     lhn_addr_str(rec.line), op.burst));
      return;
    end
    set_home(rec, keep);

    // A failed base read leaves the words not written whole poisoned
    if (!op.full() && mem_err_since(rec, op.start)) poison_home(rec, ~lhn_words_whole(op.be));
    op.settled = lhn_clock::now;
    foreach (rec.io_float[k]) begin
      if (rec.io_float[k] == op) begin
        rec.io_float.delete(k);
        break;
      end
    end
    rec.view.slc      = SLC_DIRTY;
    rec.view.slc_sure = 1'b0;
  endfunction

  function lhn_io_rop io_read_line(int burst, lhn_laddr_t line);
    lhn_io_rop   op;
    lhn_ref_line rec;
    op        = new();
    io_serial++;
    op.serial = io_serial;
    op.burst  = burst;
    op.line   = line;
    op.start  = lhn_clock::now;
    rec       = get_line(line);
    foreach (rec.io_float[k]) op.wops.push_back(rec.io_float[k]);
    rec.io_reads.push_back(op);
    io_reads[burst].push_back(op);
    follow_float(rec);
    return op;
  endfunction

  // Bytes of one I/O read beat must be legal for the line during the read.
  // While a tracked copy holds the line dirty, the value at home is stale
  // and only the copy's values are legal. The line is read by one READ_ONCE,
  // so every beat of it must match one and the same value.
  function void io_read_bytes(lhn_io_rop op, bit [63:0] mask, lhn_line_t data, bit slverr);
    lhn_ref_line  rec;
    lhn_ref_value legal[$];
    lhn_ref_value landed[$];
    lhn_ref_value now_values[$];
    lhn_ref_value owner_values[$];
    lhn_line_t    check_data;
    bit [63:0]    check_mask;
    bit           ok;
    int           first;
    int           dirty;
    bit           stale;
    rec   = get_line(op.line);
    stale = 1'b0;
    follow_float(rec);
    if (lhn_trace::on(op.line)) begin
      lhn_trace::note(op.line, $sformatf("I/O read burst %0d bytes %016h %0128h%0s", op.burst, mask, data,
                                         slverr ? " SLVERR" : ""));
    end

    // Dirty copies
    dirty = (chk != null) ? chk.dirty_window(op.line, op.start, owner_values) : -1;
    if (!op.owner_seen) begin
      op.owner_seen   = 1'b1;
      op.owned        = dirty == 2;
      op.owner_values = owner_values;
    end
    if (op.owned) begin
      io_read_owned(op, mask, data, slverr);
      return;
    end

    // Values at home from those current when the read began, left out where
    // a dirty copy had taken the line over for the whole time that they were
    // current during the read. Every value noted in the last cycle before
    // the read began is taken, as the values of one cycle are alternatives.
    first = 0;
    foreach (rec.past_cycle[i]) if (rec.past_cycle[i] < op.start) first = i;
    while (first > 0 && rec.past_cycle[first-1] == rec.past_cycle[first]) first--;
    for (int i = first; i < rec.past.size(); i++) begin
      longint from_cycle;
      longint to_cycle;
      from_cycle = (rec.past_cycle[i] > op.start) ? rec.past_cycle[i] : op.start;
      to_cycle   = lhn_clock::now;
      for (int k = i + 1; k < rec.past.size(); k++) begin
        if (rec.past_cycle[k] > rec.past_cycle[i]) begin
          to_cycle = rec.past_cycle[k];
          break;
        end
      end
      if (dirty < 0 || chk.home_current(op.line, rec.past_cycle[i], from_cycle, to_cycle)) begin
        legal.push_back(rec.past[i]);
        if (rec.past_float[i]) landed_between(rec, op, rec.past[i], from_cycle, to_cycle, landed);
      end else begin
        stale = 1'b1;
      end
    end
    foreach (owner_values[i]) legal.push_back(owner_values[i]);
    if (stale) io_dirty_checks++;

    // An I/O write whose snoops have been answered may land before the
    // reference sees it end, because its data write sends no message
    if (dirty < 0 || !chk.dirty_now(op.line)) begin
      expanded(rec, float_may_land(rec), now_values);
      landed_over_owner(rec, now_values);
      foreach (now_values[i]) legal.push_back(now_values[i]);
    end
    foreach (op.once_values[i]) legal.push_back(op.once_values[i]);
    ok = 1'b0;
    if (slverr) begin
      if (mem_err_since(rec, op.start) || op.once_failed) ok = 1'b1;
      foreach (legal[i]) if (legal[i].poison != 0 || legal[i].unknown != 0) ok = 1'b1;
      foreach (landed[i]) if (landed[i].poison != 0 || landed[i].unknown != 0) ok = 1'b1;
      if (!ok) fail($sformatf("I/O read of line %0s answered SLVERR with no error or poison", lhn_addr_str(op.line)));
      return;
    end
    check_data = lhn_merge(op.seen_data, data, mask);
    check_mask = op.seen_mask | mask;
    foreach (legal[i]) begin
      if ((legal[i].poison & ~legal[i].unknown) == 0 && legal[i].matches_bytes(check_data, check_mask)) ok = 1'b1;
    end

    // Counted where only an open write landed over a past value explains it
    if (!ok) begin
      foreach (landed[i]) begin
        if ((landed[i].poison & ~landed[i].unknown) == 0 && landed[i].matches_bytes(check_data, check_mask)) ok = 1'b1;
      end
      if (ok) io_landed_checks++;
    end
    if (!ok) begin
      fail($sformatf("I/O read of line %0s returned %0s on bytes %016h, which the line never held during the read; last value %0s%0s",
                     lhn_addr_str(op.line), lhn_line_str(check_data), check_mask, rec.home[0].str(),
                     stale ? " at home, with values that dirty copies had made stale left out" : ""));
    end
    op.seen_data = check_data;
    op.seen_mask = check_mask;
  endfunction

  // A past value with the I/O writes that were open while it was current
  // landed over it, in any order that keeps each AXI ID's order. A write
  // lands whole on its line, so a value holds all of its bytes or none.
  function void landed_between(lhn_ref_line rec, lhn_io_rop op, lhn_ref_value base, longint from_cycle,
                               longint to_cycle, ref lhn_ref_value landed[$]);
    lhn_io_wop    open[$];
    lhn_ref_value values[$];
    int           prior_size;
    foreach (op.wops[k]) begin
      if (op.wops[k].start <= to_cycle && (op.wops[k].settled < 0 || op.wops[k].settled >= from_cycle)) begin
        open.push_back(op.wops[k]);
      end
    end
    if (open.size() == 0) return;
    values.push_back(base);
    do begin
      prior_size = values.size();
      for (int i = 0; i < prior_size; i++) begin
        foreach (open[k]) begin
          if (!values[i].has(open[k].serial) && preds_in(open[k], values[i])) add_unique(values, open[k].apply(values[i]));
        end
      end
      if (values.size() > 64) begin
        fail($sformatf("line %0s: more than 64 candidate values from I/O writes open during a read",
                       lhn_addr_str(rec.line)));
        return;
      end
    end while (values.size() != prior_size);
    for (int i = 1; i < values.size(); i++) landed.push_back(values[i]);
  endfunction

  // A dirty copy that the home tracks held the line from before the read
  // began, so the read met an owner or unique holder at the head of the
  // line's order and was served by its ONCE (rows O2 and O3). Every beat of
  // the line must carry one and the same value that the copy held during
  // the read, and SLVERR needs a ONCE answered without data or a poisoned
  // copy.
  function void io_read_owned(lhn_io_rop op, bit [63:0] mask, lhn_line_t data, bit slverr);
    lhn_ref_value keep[$];
    string        text;
    bit           ok;
    io_owner_checks++;
    if (slverr) begin
      ok = op.once_failed;
      foreach (op.owner_values[i]) if (op.owner_values[i].poison != 0) ok = 1'b1;
      if (!ok) begin
        fail($sformatf("I/O read of line %0s answered SLVERR while%0s held it dirty, with no error or poison",
                       lhn_addr_str(op.line), chk.dirty_holders(op.line)));
      end
      return;
    end
    foreach (op.owner_values[i]) begin
      if (op.owner_values[i].poison == 0 && op.owner_values[i].matches_bytes(data, mask)) keep.push_back(op.owner_values[i]);
    end
    if (keep.size() == 0) begin
      text = "";
      foreach (op.owner_values[i]) if (i < 4) text = {text, " ", op.owner_values[i].str()};
      fail($sformatf("I/O read of line %0s returned %0s on bytes %016h, not the data of its dirty owner (%0s); expected one of%0s",
                     lhn_addr_str(op.line), lhn_line_str(data), mask, chk.dirty_holders(op.line), text));
      return;
    end
    op.owner_values = keep;
  endfunction

  function void io_read_end(int burst);
    if (!io_reads.exists(burst)) return;
    for (int i = 0; i < io_reads[burst].size(); i++) begin
      lhn_ref_line rec;
      rec = get_line(io_reads[burst][i].line);
      io_reads[burst][i].ended = 1'b1;
      foreach (rec.io_reads[k]) begin
        if (rec.io_reads[k] == io_reads[burst][i]) begin
          rec.io_reads.delete(k);
          break;
        end
      end
    end
    io_reads.delete(burst);
    progress();
  endfunction

  // ---------------------------------------------------------------------------
  // Transactions at home
  // ---------------------------------------------------------------------------

  function lhn_ref_act new_act(lhn_ref_line rec, int htid, lhn_act_kind_e kind);
    lhn_ref_act a;
    a        = new();
    act_serial++;
    a.serial = act_serial;
    a.line   = rec.line;
    a.htid   = htid;
    a.kind   = kind;
    a.start  = lhn_clock::now;
    a.req    = REQ_INTERNAL;
    rec.act  = a;
    return a;
  endfunction

  function void bind_txn(lhn_ref_act a, lhn_ref_txn t, bit check_order = 1'b1);
    a.kind = AK_CORE;
    a.txn  = t;
    a.req  = t.port;
    a.op   = t.op;
    t.act  = a;
    if (check_order) order_check(get_line(t.line), t);
  endfunction

  // Same-line requests are served in stamp order unless retried. An older
  // request not yet served may have a RETRY still on its way to its port, so
  // the order is judged when its first answer arrives.
  function void order_check(lhn_ref_line rec, lhn_ref_txn t);
    if (!strict_order || t.was_retried) return;
    foreach (rec.pending[i]) begin
      lhn_ref_txn u;
      u = rec.pending[i];
      if (u == t || u.committed || u.waiting_grant || u.was_retried || u.act != null || u.parked) continue;
      if (u.is_eviction()) continue;
      if (u.older_than(t)) u.overtaken_by.push_back(t);
    end
  endfunction

  function void order_settle(lhn_ref_txn u);
    foreach (u.overtaken_by[i]) begin
      fail($sformatf("line %0s: %0s was served before the older %0s", lhn_addr_str(u.line),
                     u.overtaken_by[i].str(), u.str()));
    end
    u.overtaken_by.delete();
  endfunction

  // Answers that can reach the port after the next transaction has started
  function bit lagging(lhn_ref_txn t);
    return (t.is_eviction() && t.ans == ANS_COMP) || t.ans == ANS_ERROR;
  endfunction

  // The request's first answer places it in the line's order
  function void activate(lhn_ref_txn t);
    lhn_ref_line rec;
    lhn_ref_act  a;
    rec = get_line(t.line);
    if (t.ans != ANS_ERROR) order_settle(t);
    else t.overtaken_by.delete();
    if (t.committed) begin
      if (t.dec != null && !t.dec.answer_ok(t.ans)) begin
        fail($sformatf("%0s answered %0s, expected %0s", t.str(), t.ans.name(), t.dec.str()));
      end
      return;
    end
    if (t.act != null) begin
      check_consistent(t.act);
      try_close(t.act);
      return;
    end
    a = rec.act;
    if (a != null) begin
      // Snoops of an entry that the request reuses may belong to an I/O write
      if (a.kind == AK_UNKNOWN && a.htid == t.htid && snoops_like(t)) begin
        if (binds(a, t)) begin
          check_consistent(a);
          try_close(a);
          return;
        end
      end
      if (lagging(t)) begin
        t.parked = 1'b1;
        return;
      end
      force_close(rec);
    end
    a = new_act(rec, t.htid, AK_CORE);
    bind_txn(a, t);
    build_worlds(a);
    check_consistent(a);
    try_close(a);
  endfunction

  // Binds an unattributed transaction to a request if its snoops fit the
  // request's outcome. A snoop sent before the request was accepted belongs
  // to an earlier transaction that used the same entry.
  function bit binds(lhn_ref_act a, lhn_ref_txn t);
    bit ok;
    foreach (a.snoops[p]) if (a.snoops[p] != null && a.snoops[p].cycle < t.stamp) return 1'b0;
    bind_txn(a, t, 1'b0);
    build_worlds(a);
    ok = 1'b0;
    foreach (a.worlds[i]) if (consistent(a, a.worlds[i])) ok = 1'b1;
    if (ok || get_line(t.line).io_float.size() == 0) begin
      order_check(get_line(t.line), t);
      return 1'b1;
    end
    a.kind = AK_UNKNOWN;
    a.txn  = null;
    a.req  = REQ_INTERNAL;
    t.act  = null;
    a.worlds.delete();
    a.worlds_built = 1'b0;
    return 1'b0;
  endfunction

  function bit snoops_like(lhn_ref_txn t);
    return t.op inside {OP_RD_UNIQUE, OP_UPGRADE, OP_WR_UNIQUE_PTL, OP_WR_UNIQUE_FULL, OP_ATOMIC};
  endfunction

  // A snoop that opens a new transaction on its line
  function lhn_ref_act act_from_snoop(lhn_ref_line rec, int port, lhn_snp_t snp);
    lhn_ref_act a;
    lhn_ref_txn t;
    lhn_ref_txn cands[$];
    int         entry;
    entry = int'(snp.htid[ENTRY_WIDTH-1:0]);
    case (snp.opcode)
      SNP_FWD_SHARED, SNP_FWD_UNIQUE: begin
        t = (int'(snp.fwd_port) < NUM_REQ_PORTS) ? by_id[snp.fwd_port[REQ_ID_WIDTH-1:0]][snp.fwd_txn_id] : null;
        if (t == null || t.line != rec.line || t.committed || t.act != null || t.waiting_grant) begin
          fail($sformatf("port %0d: %0s of line %0s for port %0d txn %0d, which has no request waiting on that line",
                         port, snp.opcode.name(), lhn_addr_str(rec.line), snp.fwd_port, snp.fwd_txn_id));
          return null;
        end
        a = new_act(rec, int'(snp.htid), AK_CORE);
        bind_txn(a, t);
      end
      SNP_ONCE: begin
        if (rec.io_reads.size() == 0) begin
          fail($sformatf("port %0d: ONCE for line %0s with no I/O read of it", port, lhn_addr_str(rec.line)));
          return null;
        end
        a     = new_act(rec, int'(snp.htid), AK_IO_READ);
        a.req = REQ_IO;
        a.op  = OP_READ_ONCE;
        a.rop = rec.io_reads[0];
        foreach (rec.io_reads[i]) begin
          if (rec.io_reads[i].once_values.size() == 0) begin
            a.rop = rec.io_reads[i];
            break;
          end
        end
      end
      SNP_CLEAN: begin
        if (entry < MAINT_FIRST) fail($sformatf("port %0d: CLEAN from entry %0d outside the maintenance pool", port, entry));
        a    = new_act(rec, int'(snp.htid), AK_MAINT);
        a.op = OP_CLEAN;
      end
      default: begin
        if (entry >= BINV_FIRST && entry < MAINT_FIRST) begin
          a    = new_act(rec, int'(snp.htid), AK_BINV);
          a.op = OP_BINV;
        end else if (entry >= MAINT_FIRST) begin
          a    = new_act(rec, int'(snp.htid), AK_MAINT);
          a.op = OP_CLEAN_INV;
        end else begin
          foreach (rec.pending[i]) begin
            t = rec.pending[i];
            if (!t.committed && !t.waiting_grant && t.act == null && !t.parked && snoops_like(t) &&
                t.port != port) cands.push_back(t);
          end
          if (cands.size() == 1 && rec.io_float.size() == 0) begin
            a = new_act(rec, int'(snp.htid), AK_CORE);
            bind_txn(a, cands[0]);
          end else if (cands.size() == 0 && rec.io_float.size() > 0) begin
            a     = new_act(rec, int'(snp.htid), AK_IO_WRITE);
            a.req = REQ_IO;
          end else if (cands.size() == 0) begin
            fail($sformatf("port %0d: %0s of line %0s from entry %0d with no request to serve",
                           port, snp.opcode.name(), lhn_addr_str(rec.line), entry));
            a = new_act(rec, int'(snp.htid), AK_UNKNOWN);
          end else begin
            a = new_act(rec, int'(snp.htid), AK_UNKNOWN);
          end
        end
      end
    endcase
    if (a.kind != AK_UNKNOWN) build_worlds(a);
    return a;
  endfunction

  // ---------------------------------------------------------------------------
  // Candidate orders
  // ---------------------------------------------------------------------------

  function lhn_line_view base_view(lhn_ref_line rec);
    lhn_line_view view;
    view          = rec.view.copy();
    view.slc_sure = rec.view.slc_sure && slc_set_sure(rec.line);
    return view;
  endfunction

  // Evictions whose answer is a COMP may have been served before this
  // transaction without a visible trace. Each world assumes a set of them.
  function void build_worlds(lhn_ref_act a);
    lhn_ref_line rec;
    lhn_ref_txn  free[$];
    int          choices;
    lhn_io_wop   wops[$];
    rec = get_line(a.line);
    a.worlds.delete();
    foreach (rec.pending[i]) begin
      lhn_ref_txn e;
      e = rec.pending[i];
      if (e == a.txn || !e.is_eviction() || e.committed || e.waiting_grant || e.act != null) continue;
      if (!rec.view.pres[e.port]) continue;
      free.push_back(e);
    end
    if (a.kind == AK_IO_WRITE) begin
      foreach (rec.io_float[k]) wops.push_back(rec.io_float[k]);
    end else begin
      wops.push_back(null);
    end
    choices = (free.size() <= 5) ? (1 << free.size()) : 2;
    for (int count = 0; count <= free.size(); count++) begin
      for (int mask = 0; mask < choices; mask++) begin
        lhn_ref_txn order[$];
        int         bits;
        bits = 0;
        if (free.size() <= 5) begin
          for (int i = 0; i < free.size(); i++) if (mask[i]) bits++;
        end else begin
          bits = (mask == 0) ? 0 : free.size();
        end
        if (bits != count) continue;
        for (int i = 0; i < free.size(); i++) begin
          if ((free.size() <= 5) ? mask[i] : (mask != 0)) order.push_back(free[i]);
        end
        order.sort() with (item.stamp * 32 + longint'(item.port));
        foreach (wops[k]) add_world(a, rec, order, wops[k]);
      end
    end

    // Worlds that keep the stamp order are tried first, and of those the
    // ones that serve fewer evictions, so that both simulators pick the same
    if (strict_order && a.kind == AK_CORE && !a.txn.was_retried) begin
      foreach (a.worlds[i]) a.worlds[i].disorder = disorder(a, a.worlds[i], free);
      a.worlds.sort() with (item.disorder * 64 + item.applied.size());
    end
    a.worlds_built = 1'b1;
    if (a.worlds.size() == 0) begin
      fail($sformatf("%0s: no legal order of the evictions waiting on the line", a.str()));
    end
  endfunction

  function int disorder(lhn_ref_act a, lhn_ref_world w, ref lhn_ref_txn floating[$]);
    int count;
    count = 0;
    foreach (floating[i]) begin
      bit applied;
      applied = 1'b0;
      foreach (w.applied[k]) if (w.applied[k] == floating[i]) applied = 1'b1;

      // A resent eviction holds the stamp of its resend, where it takes its place
      if (floating[i].older_than(a.txn) != applied) count++;
    end
    return count;
  endfunction

  function void add_world(lhn_ref_act a, lhn_ref_line rec, ref lhn_ref_txn order[$], input lhn_io_wop wop);
    lhn_ref_world w;
    w      = new();
    w.view = base_view(rec);
    foreach (order[i]) begin
      lhn_decision d;
      d = lhn_decide(w.view, order[i].port, order[i].op);
      if (!d.answer_ok(ANS_COMP)) return;
      if (order[i].answered && !d.answer_ok(order[i].ans)) return;
      w.applied.push_back(order[i]);
      w.applied_dec.push_back(d);
      if (!d.stale) w.view.remove(order[i].port);
    end
    if (wop != null) begin
      w.dec = lhn_decide(w.view, REQ_IO, wop.full() ? OP_WR_UNIQUE_FULL : OP_WR_UNIQUE_PTL);
      a.wop_choices.push_back(wop);
    end else begin
      w.dec = lhn_decide(w.view, a.req, a.op);
    end
    w.wop_index = (wop != null) ? a.wop_choices.size() - 1 : -1;
    a.worlds.push_back(w);
  endfunction

  // Whether everything seen of the transaction fits world w
  function bit consistent(lhn_ref_act a, lhn_ref_world w);
    lhn_decision d;
    lhn_hview_e  after;
    lhn_ref_txn  t;
    bit          no_data_fwd;
    d           = w.dec;
    no_data_fwd = 1'b0;

    // A retried eviction is served only after its resend
    foreach (w.applied[k]) begin
      if (w.applied[k].waiting_grant || (w.applied[k].resent && w.applied[k].stamp > a.start)) return 1'b0;
    end
    foreach (a.snoops[p]) begin
      lhn_ref_snoop sn;
      sn = a.snoops[p];
      if (sn == null) continue;
      if (!d.snoop_ok(p, sn.msg.opcode)) return 1'b0;
      if (sn.msg.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE} && a.txn != null &&
          (int'(sn.msg.fwd_port) != a.txn.port || sn.msg.fwd_txn_id != a.txn.req.txn_id)) return 1'b0;
      if (sn.resp_seen) begin
        if (!lhn_snoop_answer_ok(w.view.hv[p], sn.msg.opcode, sn.rsp, after, sn.replaced)) begin
          // A forward or ONCE answered without data is the snooped port's error
          if (sn.msg.opcode inside {SNP_FWD_SHARED, SNP_FWD_UNIQUE, SNP_ONCE} &&
              !sn.rsp.forwarded && !sn.rsp.data_to_home) no_data_fwd = 1'b1;
          else return 1'b0;
        end
      end
    end
    if (a.kind != AK_CORE) return 1'b1;
    t = a.txn;
    if (!t.answered) return 1'b1;
    if (t.ans == ANS_ERROR) return d.err || no_data_fwd;
    if (no_data_fwd) return 1'b0;
    if (!d.answer_ok(t.ans)) return 1'b0;

    // An answer sent after answers follows every snoop answer and its data
    if (d.dsrc != DSRC_FWD && t.ans != ANS_COMP_FAIL) begin
      foreach (a.snoops[p]) begin
        if (!d.snp_tgt[p]) continue;
        if (a.snoops[p] == null || a.snoops[p].done_cycle < 0 || a.snoops[p].done_cycle > t.answer_cycle) return 1'b0;
      end
    end
    if (t.ans == ANS_DATA) begin
      if (t.rfwd != (d.dsrc == DSRC_FWD)) return 1'b0;
      if (t.rerr != 0) return d.dsrc == DSRC_HOME && t.rstate == CS_I;
      if (!d.grant_ok[t.rstate]) return 1'b0;
    end
    if (t.ans == ANS_COMP && t.op == OP_UPGRADE && !d.grant_ok[t.rstate]) return 1'b0;
    return 1'b1;
  endfunction

  function bit complete(lhn_ref_act a, lhn_ref_world w);
    lhn_ref_txn t;
    if (!consistent(a, w)) return 1'b0;
    foreach (a.snoops[p]) begin
      if (w.dec.snp_tgt[p] && (a.snoops[p] == null || !a.snoops[p].done())) begin
        // A forward answered without data ends the read with ERROR
        if (!(a.txn != null && a.txn.ans == ANS_ERROR && a.snoops[p] != null && a.snoops[p].resp_seen)) return 1'b0;
      end
    end
    if (a.kind == AK_UNKNOWN) return 1'b0;
    if (a.kind != AK_CORE) return 1'b1;
    t = a.txn;
    if (!t.answered) return 1'b0;
    if (t.ans == ANS_ERROR) return 1'b1;
    case (t.op)
      OP_RD_SHARED, OP_RD_UNIQUE: return t.beats == BEATS_PER_LINE && t.ack;
      OP_UPGRADE:                 return t.ack;
      OP_WB_DIRTY, OP_WB_CLEAN, OP_EVICT: return t.ans == ANS_COMP || t.wbeats == BEATS_PER_LINE;
      OP_ATOMIC:                  return t.wrgo && t.wbeats == 1;
      default:                    return t.wrgo && t.wbeats == BEATS_PER_LINE;
    endcase
  endfunction

  function bit any_complete(lhn_ref_act a);
    foreach (a.worlds[i]) if (complete(a, a.worlds[i])) return 1'b1;
    return 1'b0;
  endfunction

  function bit snoop_expected(lhn_ref_act a, int port, lhn_snp_opcode_e op);
    if (a.kind == AK_UNKNOWN) return op == SNP_INV || op == SNP_INV_DATA;
    foreach (a.worlds[i]) if (a.worlds[i].dec.snoop_ok(port, op)) return 1'b1;
    return 1'b0;
  endfunction

  function void check_consistent(lhn_ref_act a);
    bit ok;
    if (a == null || !a.worlds_built || a.failed) return;
    ok = 1'b0;
    foreach (a.worlds[i]) if (consistent(a, a.worlds[i])) ok = 1'b1;
    if (!ok) begin
      a.failed = 1'b1;
      fail($sformatf("%0s does not follow the outcome tables: from SF %0s expected %0s; seen %0s",
                     a.str(), a.worlds[0].view.str(), a.worlds[0].dec.str(), seen_str(a)));
    end
  endfunction

  function string seen_str(lhn_ref_act a);
    string text;
    text = "";
    if (a.txn != null && a.txn.answered) begin
      text = $sformatf("answer %0s", a.txn.ans.name());
      if (a.txn.ans == ANS_DATA) text = {text, $sformatf(" %0s state %0s resp_err %02b",
                                                         a.txn.rfwd ? "DAT_FWD" : "DAT_READ",
                                                         a.txn.rstate.name(), a.txn.rerr)};
      if (a.txn.ans == ANS_COMP && a.txn.op == OP_UPGRADE) text = {text, " state ", a.txn.rstate.name()};
    end
    foreach (a.snoops[p]) begin
      if (a.snoops[p] != null) text = {text, $sformatf(" %0s->%0d", a.snoops[p].msg.opcode.name(), p)};
    end
    return text;
  endfunction

  // Whether another outcome still fits what was seen and waits for a snoop
  // that has not yet reached its port
  function bit snoop_may_follow(lhn_ref_act a, lhn_ref_world done_world);
    foreach (a.worlds[i]) begin
      lhn_ref_world w;
      w = a.worlds[i];
      if (w == done_world || !consistent(a, w) || complete(a, w)) continue;
      foreach (a.snoops[p]) if (w.dec.snp_tgt[p] && a.snoops[p] == null) return 1'b1;
    end
    return 1'b0;
  endfunction

  // A back-invalidation, maintenance transaction or I/O write sends no answer
  // that could decide between its outcomes. While one outcome is complete and
  // another still waits for a snoop copy held back by its port's SNP ready, it
  // stays open until that snoop arrives or the line's next transaction begins.
  function void try_close(lhn_ref_act a);
    if (a == null || a.closed || !a.worlds_built) return;
    foreach (a.worlds[i]) begin
      if (complete(a, a.worlds[i])) begin
        if (a.kind inside {AK_BINV, AK_MAINT, AK_IO_WRITE} && snoop_may_follow(a, a.worlds[i])) return;
        commit(a, a.worlds[i]);
        return;
      end
    end
  endfunction

  // The next transaction has begun, so the open one has ended
  function void force_close(lhn_ref_line rec);
    lhn_ref_act a;
    a = rec.act;
    if (a == null) return;
    if (a.kind == AK_UNKNOWN) begin
      if (rec.io_float.size() == 0) begin
        fail($sformatf("%0s: snoops that no request or I/O write explains", a.str()));
        rec.act  = null;
        a.closed = 1'b1;
        return;
      end
      a.kind = AK_IO_WRITE;
      a.req  = REQ_IO;
      build_worlds(a);
    end
    if (!a.worlds_built) build_worlds(a);
    foreach (a.worlds[i]) begin
      if (complete(a, a.worlds[i])) begin
        commit(a, a.worlds[i]);
        return;
      end
    end
    if (!a.failed) begin
      fail($sformatf("%0s: another transaction on the line began before it completed; expected %0s; seen %0s",
                     a.str(), a.worlds.size() > 0 ? a.worlds[0].dec.str() : "none", seen_str(a)));
    end
    a.failed = 1'b1;
    commit(a, a.worlds.size() > 0 ? a.worlds[0] : null);
  endfunction

  // ---------------------------------------------------------------------------
  // Commit
  // ---------------------------------------------------------------------------

  function void remove_pending(lhn_ref_line rec, lhn_ref_txn t);
    foreach (rec.pending[i]) begin
      if (rec.pending[i] == t) begin
        rec.pending.delete(i);
        return;
      end
    end
  endfunction

  // A RETRY shows that an eviction taken as served by an earlier transaction
  // was not, because a retried request takes its place only when its resend
  // is allocated. The holder is put back as it was, and an open transaction
  // on the line has its outcomes built again from that view.
  function void unserve(lhn_ref_txn t);
    lhn_ref_line  rec;
    lhn_line_view v;
    rec = get_line(t.line);
    if (!t.served_unseen) begin
      fail($sformatf("RETRY for %0s, which was already served", t.str()));
      return;
    end
    lhn_log::info(2, $sformatf("%0s retried after it was taken as served (row %0s); holder put back",
                               t.str(), t.dec.row));
    if (row_hits.exists(t.dec.row)) row_hits[t.dec.row]--;
    t.committed     = 1'b0;
    t.served_unseen = 1'b0;
    t.dec           = null;
    rec.pending.push_back(t);
    if (t.hv_saved) begin
      v = rec.view;
      if (v.pres[t.port] || v.sf == SF_U || (v.sf != SF_I && t.hv_before != HV_S)) begin
        fail($sformatf("%0s: retried after it was taken as served, and its holder cannot be put back into SF %0s",
                       t.str(), v.str()));
      end else if (v.sf == SF_I && t.sf_before == SF_U) begin
        v.make_unique(t.port, t.hv_before);
      end else begin
        if (v.sf == SF_I) v.sf = SF_S;
        v.pres[t.port] = 1'b1;
        v.hv[t.port]   = HV_S;
      end
    end
    t.hv_saved = 1'b0;
    note_sf(rec);
    if (rec.act != null && rec.act.worlds_built && !rec.act.closed) begin
      build_worlds(rec.act);
      check_consistent(rec.act);
    end
  endfunction

  function void commit(lhn_ref_act a, lhn_ref_world w);
    lhn_ref_line  rec;
    lhn_line_view prior;
    rec      = get_line(a.line);
    lhn_log::info(2, $sformatf("commit %0s row %0s", a.str(), (w != null) ? w.dec.row : "none"));
    if (lhn_trace::on(a.line)) begin
      lhn_trace::note(a.line, $sformatf("model commit %0s row %0s", a.str(), (w != null) ? w.dec.row : "none"));
    end
    a.closed = 1'b1;
    if (rec.act == a) rec.act = null;
    note_array_read(a.line);
    if (w == null) return;

    // Evictions served first, and those of older stamps served after
    prior = rec.view.copy();
    foreach (w.applied[i]) begin
      lhn_ref_txn e;
      e               = w.applied[i];
      e.committed     = 1'b1;
      e.dec           = w.applied_dec[i];
      e.served_unseen = !e.answered;
      e.hv_saved      = !e.dec.stale;
      e.hv_before     = prior.hv[e.port];
      e.sf_before     = prior.sf;
      if (!e.dec.stale) prior.remove(e.port);
      row_hits[e.dec.row]++;
      remove_pending(rec, e);
      if (strict_order && a.txn != null && !a.txn.was_retried && !e.was_retried && a.txn.older_than(e)) begin
        fail($sformatf("line %0s: %0s was served before the older %0s", lhn_addr_str(rec.line), e.str(),
                       a.txn.str()));
      end
    end
    if (strict_order && a.txn != null && !a.txn.was_retried) begin
      foreach (rec.pending[i]) begin
        lhn_ref_txn e;
        e = rec.pending[i];
        if (e.is_eviction() && !e.committed && !e.waiting_grant && !e.was_retried && e.act == null &&
            w.view.pres[e.port] && e.older_than(a.txn)) e.overtaken_by.push_back(a.txn);
      end
    end
    rec.view = w.view.copy();

    if (a.txn != null) begin
      a.txn.committed = 1'b1;
      a.txn.dec       = w.dec;
      remove_pending(rec, a.txn);
    end
    row_hits[w.dec.row]++;
    if (a.htid >= 0) begin
      io_base_line.delete(a.htid);
      io_base_be.delete(a.htid);
    end
    effects(a, w, rec);
    note_sf(rec);
    check_inclusion(rec);
    if (a.htid >= 0) mem_read_consume(a.htid, a.line);

    // Lagging answers of transactions served after this one
    while (rec.act == null) begin
      lhn_ref_txn next;
      next = null;
      foreach (rec.pending[i]) begin
        if (rec.pending[i].parked && !rec.pending[i].committed) begin
          next = rec.pending[i];
          break;
        end
      end
      if (next == null) break;
      next.parked = 1'b0;
      activate(next);
    end

    if (rec.act == null) begin
      while (rec.io_end_deferred.size() > 0) finish_wop(rec, rec.io_end_deferred.pop_front());
    end
  endfunction

  function lhn_hview_e after_state(lhn_ref_act a, lhn_ref_world w, int p);
    lhn_hview_e after;
    after = HV_I;
    if (a.snoops[p] != null && a.snoops[p].resp_seen) begin
      void'(lhn_snoop_answer_ok(w.view.hv[p], a.snoops[p].msg.opcode, a.snoops[p].rsp, after, a.snoops[p].replaced));
      if (a.snoops[p].rsp.new_state == CS_I) after = HV_I;
    end
    return after;
  endfunction

  function lhn_ref_snoop owner_snoop(lhn_ref_act a, lhn_ref_world w);
    if (w.view.sf != SF_O && w.view.sf != SF_U) return null;
    return a.snoops[w.view.owner];
  endfunction

  // State and value changes of a served transaction
  function void effects(lhn_ref_act a, lhn_ref_world w, lhn_ref_line rec);
    lhn_decision  d;
    lhn_ref_txn   t;
    lhn_ref_snoop own;
    bit           mem_seen;
    bit           mem_err;
    bit           sf_i;
    string        row;
    d    = w.dec;
    t    = a.txn;
    row  = d.row;
    own  = owner_snoop(a, w);
    sf_i = w.view.sf == SF_I;
    mem_seen = (t != null) ? mem_read_of(t, rec.line, mem_err) : 1'b0;
    if (t == null && a.htid >= 0 && mem_rd_line.exists(a.htid) && mem_rd_line[a.htid] == rec.line &&
        mem_rd_cycle[a.htid] >= a.start - 400) begin
      mem_seen = 1'b1;
      mem_err  = mem_rd_err[a.htid];
    end

    // Failed answers
    if (t != null && t.ans == ANS_ERROR) begin
      if (!d.err) begin
        foreach (a.snoops[p]) begin
          if (a.snoops[p] != null && after_state(a, w, p) == HV_I) rec.view.remove(p);
        end
      end
      return;
    end

    case (a.kind)
      AK_CORE: begin
        case (t.op)
          OP_RD_SHARED, OP_RD_UNIQUE: effects_read(a, w, rec, mem_seen, mem_err);
          OP_UPGRADE: begin
            if (row != "U5") rec.view.make_unique(t.port, row == "U1" ? HV_EM : HV_M);
          end
          OP_WB_DIRTY, OP_WB_CLEAN, OP_EVICT: begin
            if (t.ans == ANS_WR_GO) begin
              if (row == "E2" || row == "E2/E3") begin
                void'(match_copy(rec, t.wdata, t.wpoison, 1'b1, $sformatf("WB_CLEAN data of %0s", t.str())));
                rec.view.remove(t.port);
                slc_fill(rec, SLC_CLEAN);
              end else begin
                home_from_owner(rec, t.wdata, t.wpoison);
                rec.view.remove(t.port);
                slc_fill(rec, SLC_DIRTY);
              end
            end else if (!d.stale) begin
              rec.view.remove(t.port);
            end
          end
          default: effects_write(a, w, rec, own, mem_err, sf_i);
        endcase
      end

      AK_IO_WRITE: effects_write(a, w, rec, own, mem_err, sf_i);

      // The owner's data is a value of the line for every I/O read in flight.
      // A ONCE answered without data fails the read, and the holder's SF
      // state follows its reported state.
      AK_IO_READ: begin
        if (own != null && own.rsp.data_to_home) begin
          foreach (rec.io_reads[i]) rec.io_reads[i].once_values.push_back(value_of(own.data, own.poison));
          rec.view.hv[own.port] = after_state(a, w, own.port);
        end else if (own != null && own.resp_seen) begin
          if (a.rop != null) a.rop.once_failed = 1'b1;
          if (after_state(a, w, own.port) == HV_I) rec.view.remove(own.port);
          else rec.view.hv[own.port] = after_state(a, w, own.port);
        end
      end

      AK_BINV: begin
        if (own != null && own.resp_seen && own.rsp.data_to_home) begin
          home_from_owner(rec, own.data, own.poison);
          slc_fill(rec, SLC_DIRTY);
        end
        rec.view.clear();
      end

      AK_MAINT: begin
        if (own != null && own.resp_seen && own.rsp.data_to_home) begin
          home_from_owner(rec, own.data, own.poison);
          slc_drop(rec);
        end
        if (a.op == OP_CLEAN_INV) begin
          rec.view.clear();
          slc_drop(rec);
        end else if (own != null) begin
          if (rec.view.sf == SF_O) begin
            rec.view.sf = SF_S;
            rec.view.hv[own.port] = HV_S;
          end else begin
            rec.view.hv[own.port] = after_state(a, w, own.port);
          end
        end
      end

      default: ;
    endcase
  endfunction

  function void effects_read(lhn_ref_act a, lhn_ref_world w, lhn_ref_line rec, bit mem_seen, bit mem_err);
    lhn_ref_txn   t;
    lhn_decision  d;
    lhn_ref_snoop own;
    string        row;
    t   = a.txn;
    d   = w.dec;
    row = d.row;
    own = owner_snoop(a, w);

    // Memory read failed: nothing installed, the requester leaves the SF
    if (t.rerr != 0 || mem_err) begin
      if (!mem_err) fail($sformatf("%0s: resp_err with no failed memory read", t.str()));
      if (t.rerr != 2'b11 || t.rpoison != 2'b11 || t.rstate != CS_I) begin
        fail($sformatf("%0s: memory read failed, expected both beats with resp_err, poison and state I; seen resp_err %02b poison %02b state %0s",
                       t.str(), t.rerr, t.rpoison, t.rstate.name()));
      end
      if (row == "R6") rec.view.clear();
      if (rec.view.pres[t.port] && row != "R2") rec.view.remove(t.port);
      return;
    end

    case (row)
      "R1", "R2", "R5", "R6": begin
        if (rec.view.slc_absent_sure() && !mem_seen) begin
          fail($sformatf("%0s: data returned with the line in no SLC way and no memory read", t.str()));
        end
        void'(match_home(rec, t.rdata, t.rpoison, rec.view.sf == SF_I,
                         $sformatf("row %0s data of %0s", row, t.str()),
                         (!mem_seen && !rec.view.slc_absent_sure()) ? t.first_beat_cycle : -1));
        if (row == "R1") begin
          rec.view.make_unique(t.port, HV_EM);
        end else if (row == "R2") begin
          rec.view.pres[t.port] = 1'b1;
          rec.view.hv[t.port]   = HV_S;
        end else begin
          rec.view.make_unique(t.port, t.rstate == CS_M ? HV_M : HV_EM);
          slc_drop(rec);
        end
      end
      "R3": begin
        rec.view.pres[t.port] = 1'b1;
        rec.view.hv[t.port]   = HV_S;
      end
      "R4": begin
        int         u;
        lhn_hview_e after;
        u     = w.view.owner;
        after = after_state(a, w, u);
        if (after == HV_O) begin
          rec.view.sf    = SF_O;
          rec.view.owner = u;
          rec.view.hv[u] = HV_O;
        end else begin
          // The holder was clean, so its copy is the home value
          rec.view.sf    = SF_S;
          rec.view.hv[u] = HV_S;
          void'(match_copy(rec, t.rdata, t.rpoison, 1'b0, $sformatf("row R4 clean forward to %0s", t.str())));
        end
        rec.view.pres[t.port] = 1'b1;
        rec.view.hv[t.port]   = HV_S;
      end
      "R7", "R9": rec.view.make_unique(t.port, t.rstate == CS_M ? HV_M : HV_EM);
      "R8": begin
        if (own == null || !own.rsp.data_to_home) begin
          fail($sformatf("%0s: row R8 without the owner's data", t.str()));
        end else if (own.data != t.rdata || own.poison != t.rpoison) begin
          fail($sformatf("%0s: row R8 data %0s is not the owner's data %0s", t.str(),
                         lhn_line_str(t.rdata), lhn_line_str(own.data)));
        end
        rec.view.make_unique(t.port, HV_M);
      end
      default: ;
    endcase
  endfunction

  // Writes, atomics and I/O writes: merge over the base data and store dirty
  function void effects_write(lhn_ref_act a, lhn_ref_world w, lhn_ref_line rec, lhn_ref_snoop own,
                              bit mem_err, bit sf_i);
    lhn_ref_txn   t;
    lhn_io_wop    wop;
    lhn_io_wop    wops[$];
    lhn_ref_value bases[$];
    lhn_ref_value results[$];
    bit           full;
    bit [63:0]    be;
    lhn_line_t    data;
    bit [7:0]     wpoison_words;
    t   = a.txn;
    wop = (w.wop_index >= 0) ? a.wop_choices[w.wop_index] : null;
    if (wop != null) io_write_choices(a, w, wops);

    // Base data
    if (own != null && own.resp_seen && own.rsp.data_to_home) begin
      foreach (rec.home[i]) begin
        lhn_ref_value value;
        value         = value_of(own.data, own.poison);
        value.applied = rec.home[i].applied;
        add_unique(bases, value);
      end
    end else begin
      expanded(rec, sf_i, bases);
    end
    if (mem_err) begin
      foreach (bases[i]) begin
        bases[i]         = bases[i].copy();
        bases[i].poison  = '1;
        bases[i].unknown = '1;
      end
    end

    if (wop != null) begin
      full          = wop.full();
      be            = wop.be;
      data          = wop.data;
      wpoison_words = '0;
    end else begin
      full          = t.op == OP_WR_UNIQUE_FULL;
      be            = full ? '1 : t.wbe;
      data          = t.wdata;
      wpoison_words = lhn_words_touched(be & {{32{t.wpoison[1]}}, {32{t.wpoison[0]}}});
    end

    // Base data still to come from memory
    if (!full && !(own != null && own.resp_seen && own.rsp.data_to_home)) begin
      if (t != null && !mem_seen_of(t, rec.line)) t.base_pending = 1'b1;
      if (t == null && wop != null && a.htid >= 0 &&
          !(mem_rd_line.exists(a.htid) && mem_rd_line[a.htid] == rec.line)) begin
        io_base_line[a.htid] = rec.line;
        io_base_be[a.htid]   = be;
      end
    end

    if (t != null && t.op == OP_ATOMIC) begin
      bit [PA_WIDTH-1:0] addr;
      bit [63:0]         word_mask;
      addr      = t.req.addr;
      word_mask = lhn_atomic_bytes_mask(addr, t.req.atomic_size);
      t.expect_old     = 1'b1;
      t.exp_old_err    = mem_err;
      t.exp_old_poison = 1'b0;
      t.exp_olds.delete();
      foreach (bases[i]) begin
        lhn_ref_value result;
        bit [63:0]    old;
        bit [7:0]     words;
        words  = lhn_words_touched(word_mask);
        old    = lhn_atomic_read(bases[i].data, addr, t.req.atomic_size);
        result = bases[i].copy();
        result.vanish = '0;
        result.data = lhn_atomic_write(bases[i].data, addr, t.req.atomic_size,
                                       lhn_atomic_result(t.req.atomic_op, t.req.atomic_size, old, t.operand));
        if ((bases[i].poison & words) != 0 || mem_err) t.exp_old_poison = 1'b1;
        if (((bases[i].poison | bases[i].unknown) & words) == 0) t.exp_olds.push_back(old);
        else t.exp_old_any = 1'b1;

        // A poisoned operand returns the old value poisoned and poisons the word it writes
        if (t.wpoison[0]) begin
          t.exp_old_poison = 1'b1;
          result.poison |= words;
        end
        add_unique(results, result);
      end
      if (t.final_seen) check_atomic_final(t);
    end else if (wop != null) begin
      // Every open write that fits what was seen may be the act's write
      foreach (wops[k]) begin
        foreach (bases[i]) begin
          if (bases[i].has(wops[k].serial) || !preds_in(wops[k], bases[i])) continue;
          add_unique(results, io_write_over(bases[i], wops[k]));
        end
      end
      if (results.size() == 0) foreach (bases[i]) add_unique(results, io_write_over(bases[i], wop));
    end else begin
      foreach (bases[i]) begin
        lhn_ref_value result;
        bit [7:0]     whole;
        whole  = full ? '1 : lhn_words_whole(be);
        result = bases[i].copy();
        result.data    = full ? data : lhn_merge(bases[i].data, data, be);
        result.poison  = (bases[i].poison & ~whole) | wpoison_words;
        result.unknown = bases[i].unknown & ~whole;
        result.vanish  = '0;
        add_unique(results, result);
      end
      if (t != null) begin
        t.expect_write_err = mem_err && !full;
        if (t.final_seen) check_write_final(t);
      end
    end
    set_home(rec, results);
    rec.view.clear();
    slc_fill(rec, SLC_DIRTY);
  endfunction

  // An I/O write act names no write, so its open writes that fit what was
  // seen, with the same evictions served before it, are all candidates
  function void io_write_choices(lhn_ref_act a, lhn_ref_world w, ref lhn_io_wop wops[$]);
    wops.delete();
    wops.push_back(a.wop_choices[w.wop_index]);
    foreach (a.worlds[i]) begin
      lhn_ref_world other;
      lhn_io_wop    wop;
      bit           same;
      other = a.worlds[i];
      if (other == w || other.wop_index < 0 || other.applied.size() != w.applied.size()) continue;
      same = 1'b1;
      foreach (w.applied[k]) if (other.applied[k] != w.applied[k]) same = 1'b0;
      if (!same || !complete(a, other)) continue;
      wop = a.wop_choices[other.wop_index];
      foreach (wops[k]) if (wops[k] == wop) wop = null;
      if (wop != null) wops.push_back(wop);
    end
  endfunction

  // One I/O write over a base value
  function lhn_ref_value io_write_over(lhn_ref_value base, lhn_io_wop wop);
    lhn_ref_value result;
    bit [7:0]     whole;
    whole  = wop.full() ? '1 : lhn_words_whole(wop.be);
    result = base.copy();
    result.data    = wop.full() ? wop.data : lhn_merge(base.data, wop.data, wop.be);
    result.poison  = base.poison & ~whole;
    result.unknown = base.unknown & ~whole;
    result.vanish  = '0;
    if (!result.has(wop.serial)) result.applied.push_back(wop.serial);
    return result;
  endfunction

  function void check_write_final(lhn_ref_txn t);
    if (t.final_err != t.expect_write_err) begin
      fail($sformatf("%0s completed with %0s, expected %0s", t.str(), t.final_err ? "RSPO_ERROR" : "COMP",
                     t.expect_write_err ? "RSPO_ERROR (base data from a failed memory read)" : "COMP"));
    end
  endfunction

  function void check_atomic_final(lhn_ref_txn t);
    bit [63:0] seen;
    bit [63:0] mask;
    bit        found;
    int        bytes;
    if (!t.expect_old) return;
    bytes = lhn_atomic_bytes(t.req.atomic_size);
    mask  = (bytes == 4) ? 64'h0000_0000_FFFF_FFFF : '1;
    seen  = t.old_data[63:0];
    if (t.old_err != t.exp_old_err || t.old_poison != t.exp_old_poison) begin
      fail($sformatf("%0s: old-value beat resp_err %0d poison %0d, expected %0d %0d", t.str(),
                     t.old_err, t.old_poison, t.exp_old_err, t.exp_old_poison));
    end
    if (t.old_be != ((bytes == 4) ? 32'h0000_000F : 32'h0000_00FF) || (t.old_data & ~{192'h0, mask}) != 0) begin
      fail($sformatf("%0s: old-value beat has be %08h and bits beyond the value", t.str(), t.old_be));
    end
    // The old value is still checked when only the operand was poisoned
    if (t.exp_old_err || t.exp_old_any) return;
    found = 1'b0;
    foreach (t.exp_olds[i]) if (t.exp_olds[i] == seen) found = 1'b1;
    if (!found) begin
      fail($sformatf("%0s: old value %016h, expected %016h", t.str(), seen,
                     t.exp_olds.size() > 0 ? t.exp_olds[0] : 64'h0));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Invariants after each transaction
  // ---------------------------------------------------------------------------

  function int sf_key(lhn_laddr_t line);
    return lhn_slice_of_line(line) * SF_SETS + int'(sf_set_of(line));
  endfunction

  // An SF set never tracks more than 16 lines
  function void note_sf(lhn_ref_line rec);
    int key;
    int count;
    key = sf_key(rec.line);
    if (rec.view.sf == SF_I) begin
      if (sf_lines.exists(key)) sf_lines[key].delete(rec.line);
      return;
    end
    sf_lines[key][rec.line] = 1'b1;
    if (sf_lines[key].num() <= SF_WAYS) return;
    count = 0;
    begin
      bit tracked[lhn_laddr_t];
      tracked = sf_lines[key];
      foreach (tracked[line]) if (!all_leaving(lines[line]) && !way_freed(lines[line])) count++;
    end
    if (count > SF_WAYS) begin
      string text;
      bit    tracked[lhn_laddr_t];
      text    = "";
      tracked = sf_lines[key];
      foreach (tracked[line]) text = {text, " ", lhn_addr_str(line), ":", lines[line].view.str()};
      fail($sformatf("slice %0d SF set %0d tracks %0d lines, more than its %0d ways:%0s",
                     lhn_slice_of_line(rec.line), sf_set_of(rec.line), count, SF_WAYS, text));
    end
  endfunction

  // A back-invalidation or CLEAN_INV that is complete in one of its outcomes
  // has freed its way, though the reference may keep it open (try_close)
  function bit way_freed(lhn_ref_line rec);
    lhn_ref_act a;
    a = rec.act;
    if (a == null || !(a.kind == AK_BINV || (a.kind == AK_MAINT && a.op == OP_CLEAN_INV))) return 1'b0;
    return any_complete(a);
  endfunction

  function bit all_leaving(lhn_ref_line rec);
    bit [NUM_REQ_PORTS-1:0] leaving;
    leaving = '0;
    foreach (rec.pending[i]) if (rec.pending[i].is_eviction()) leaving[rec.pending[i].port] = 1'b1;
    return (rec.view.pres & ~leaving) == 0;
  endfunction

  // A copy that the SF lost stays exempt until its holder has dropped it
  function void check_inclusion(lhn_ref_line rec);
    bit [NUM_REQ_PORTS-1:0] held;
    if (chk == null) return;
    held = chk.holders(rec.line);
    rec.untracked &= chk.copies(rec.line);
    if ((held & ~rec.view.pres & ~rec.untracked) != 0) begin
      fail($sformatf("line %0s is held by ports %04h that the SF (%0s) does not record",
                     lhn_addr_str(rec.line), held & ~rec.view.pres & ~rec.untracked, rec.view.str()));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Fatal array errors
  // ---------------------------------------------------------------------------

  // An uncorrectable SF entry invalidates its way, so the line's holders keep
  // copies that no snoop reaches and that later requests do not see. Their
  // evictions are answered as from a non-holder (row E5), and dirty data in
  // them never reaches home.
  function void sf_lost(lhn_laddr_t line);
    lhn_ref_line            rec;
    bit [NUM_REQ_PORTS-1:0] lost;
    rec  = get_line(line);
    lost = rec.view.pres;
    rec.untracked |= lost;
    rec.view.clear();
    note_sf(rec);
    if (chk != null) begin
      bit dirty;
      dirty = 1'b0;
      foreach (lost[p]) begin
        if (lost[p] && chk.dirty_copy(p, line)) dirty = 1'b1;
        if (lost[p]) chk.orphan(p, line);
      end
      if (dirty) chk.revert(line, rec.home.size() == 1 ? rec.home[0] : null);
    end
  endfunction

  // A holder that dropped its copy silently, against obligation 7, stays
  // recorded by the SF and answers the line's snoops from I
  function void dropped(int port, lhn_laddr_t line);
    lhn_ref_line rec;
    rec = get_line(line);
    rec.view.hv[port] = HV_I;
  endfunction

  // An uncorrectable SLC tag invalidates its way. A dirty copy is lost, so the
  // line's value at home falls back to memory.
  function void slc_lost(lhn_laddr_t line);
    lhn_ref_line  rec;
    lhn_ref_value memory_value;
    lhn_ref_value values[$];
    rec = get_line(line);
    if (rec.view.slc == SLC_DIRTY) begin
      memory_value = new(store.read(line));
      values.push_back(memory_value);
      set_home(rec, values);
      if (chk != null) chk.revert(line, memory_value);
    end
    slc_drop(rec);
  endfunction

  // ---------------------------------------------------------------------------
  // End of test
  // ---------------------------------------------------------------------------

  function void settle();
    foreach (lines[a]) begin
      if (lines[a].act != null) try_close(lines[a].act);
      if (lines[a].act != null && lines[a].act.kind == AK_UNKNOWN) force_close(lines[a]);

      // No snoop follows once the home has drained
      if (lines[a].act != null && lines[a].act.kind inside {AK_BINV, AK_MAINT} && any_complete(lines[a].act)) begin
        force_close(lines[a]);
      end
    end
  endfunction

  function void final_check();
    int shown;
    settle();
    shown = 0;
    foreach (live[i]) begin
      if (shown < 8) fail($sformatf("%0s never received its final answer", live[i].str()));
      shown++;
    end
    foreach (lines[a]) begin
      if (lines[a].act != null && shown < 16) begin
        fail($sformatf("%0s is still open at the end", lines[a].act.str()));
        shown++;
      end
      foreach (lines[a].pending[i]) begin
        if (!lines[a].pending[i].committed && shown < 16) begin
          fail($sformatf("%0s was never served at home", lines[a].pending[i].str()));
          shown++;
        end
      end
    end
    foreach (snoop_out[p]) begin
      lhn_ref_snoop open_snoops[int];
      open_snoops = snoop_out[p];
      foreach (open_snoops[h]) begin
        if (shown < 16) fail($sformatf("port %0d: snoop htid %02h of line %0s has no complete answer",
                                       p, h, lhn_addr_str(open_snoops[h].line)));
        shown++;
      end
    end
    foreach (port_err_q[p]) begin
      if (port_err_q[p].size() > 0) fail($sformatf("port %0d: %0d illegal requests were never answered",
                                                   p, port_err_q[p].size()));
    end
  endfunction

  function void report();
    string text;
    text = "";
    foreach (row_hits[r]) text = {text, $sformatf(" %0s:%0d", r, row_hits[r])};
    $display("reference home: %0d requests, %0d retries, %0d grants, %0d resends, most retries of one request %0d, port errors %0d",
             serial, retries, grants, resends, max_retries, port_errors);
    $display("outcome rows:%0s", text);
    $display("I/O read beats checked against a dirty owner throughout the read: %0d, with a stale value at home left out: %0d",
             io_owner_checks, io_dirty_checks);
    $display("I/O read beats explained only by an open I/O write landed over a past value: %0d", io_landed_checks);
  endfunction

endclass
