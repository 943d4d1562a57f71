// -----------------------------------------------------------------------------
// lhn_serial_checker.svh
// Per-line checks of values read and copies held
// -----------------------------------------------------------------------------

class lhn_sc_line;
  lhn_cstate_e            st[NUM_REQ_PORTS];
  bit [NUM_REQ_PORTS-1:0] evicting;
  lhn_line_t              value;
  bit [1:0]               poison;
  bit                     has_value;
  bit [NUM_REQ_PORTS-1:0] untracked;

  // Values held by tracked dirty copies, each from its cycle until its end
  // (-1 while current), the closed spans in which such a copy existed, the
  // start of the open span or -1, and the cycle from which this history is
  // complete
  lhn_line_t              dirty_value[$];
  bit [1:0]               dirty_poison[$];
  longint                 dirty_cycle[$];
  longint                 dirty_until[$];
  longint                 span_start[$];
  longint                 span_end[$];
  longint                 dirty_since;
  longint                 known_since;

  function new();
    foreach (st[p]) st[p] = CS_I;
    evicting    = '0;
    has_value   = 1'b0;
    untracked   = '0;
    dirty_since = -1;
    known_since = 0;
  endfunction
endclass

class lhn_serial_checker;

  lhn_sc_line lines[lhn_laddr_t];
  longint     fills;
  longint     loads;
  longint     stores;

  function void reset();
    lines.delete();
  endfunction

  function lhn_sc_line get(lhn_laddr_t line);
    if (!lines.exists(line)) lines[line] = new();
    return lines[line];
  endfunction

  // Ports holding a copy that they are not giving up
  function bit [NUM_REQ_PORTS-1:0] holders(lhn_laddr_t line);
    bit [NUM_REQ_PORTS-1:0] held;
    lhn_sc_line             rec;
    held = '0;
    if (!lines.exists(line)) return held;
    rec = lines[line];
    foreach (rec.st[p]) held[p] = rec.st[p] != CS_I && !rec.evicting[p];
    return held;
  endfunction

  // Ports holding a copy, leaving or not
  function bit [NUM_REQ_PORTS-1:0] copies(lhn_laddr_t line);
    bit [NUM_REQ_PORTS-1:0] held;
    held = '0;
    if (!lines.exists(line)) return held;
    foreach (lines[line].st[p]) held[p] = lines[line].st[p] != CS_I;
    return held;
  endfunction

  function bit dirty_copy(int port, lhn_laddr_t line);
    if (!lines.exists(line)) return 1'b0;
    return lines[line].st[port] == CS_M || lines[line].st[port] == CS_O;
  endfunction

  // A copy the home no longer tracks is left out of every check, as a
  // leaving copy is, until its holder evicts it
  function void orphan(int port, lhn_laddr_t line);
    lhn_sc_line rec;
    rec                 = get(line);
    rec.evicting[port]  = 1'b1;
    rec.untracked[port] = 1'b1;
    note_dirty(rec);
    forget_dirty(line);
  endfunction

  // The latest value becomes the home value after a lost copy, or unknown
  function void revert(lhn_laddr_t line, lhn_ref_value home);
    lhn_sc_line rec;
    rec = get(line);
    if (home == null) begin
      rec.has_value = 1'b0;
      return;
    end
    rec.value     = home.data;
    rec.poison[0] = |home.poison[3:0];
    rec.poison[1] = |home.poison[7:4];
    rec.has_value = 1'b1;
    note_dirty(rec);
  endfunction

  // ---------------------------------------------------------------------------
  // Dirty copies
  // ---------------------------------------------------------------------------

  // A copy in M or O that the home still tracks holds the line's only
  // current value
  function void note_dirty(lhn_sc_line rec);
    bit dirty;
    dirty = 1'b0;
    foreach (rec.st[p]) if ((rec.st[p] == CS_M || rec.st[p] == CS_O) && !rec.untracked[p]) dirty = 1'b1;
    if (!dirty || !rec.has_value) begin
      if (rec.dirty_since >= 0) begin
        rec.span_start.push_back(rec.dirty_since);
        rec.span_end.push_back(lhn_clock::now);
        if (rec.dirty_until.size() > 0 && rec.dirty_until[$] < 0) rec.dirty_until[$] = lhn_clock::now;
        rec.dirty_since = -1;
      end
    end else begin
      if (rec.dirty_since < 0) rec.dirty_since = lhn_clock::now;
      if (rec.dirty_value.size() == 0 || rec.dirty_until[$] >= 0 || rec.dirty_value[$] != rec.value ||
          rec.dirty_poison[$] != rec.poison) begin
        if (rec.dirty_until.size() > 0 && rec.dirty_until[$] < 0) rec.dirty_until[$] = lhn_clock::now;
        rec.dirty_value.push_back(rec.value);
        rec.dirty_poison.push_back(rec.poison);
        rec.dirty_cycle.push_back(lhn_clock::now);
        rec.dirty_until.push_back(-1);
      end
    end

    // Older history is dropped, and a read begun before the history kept
    // is then checked as one that met no dirty copy
    while (rec.dirty_value.size() > 256) begin
      if (rec.dirty_until[0] > rec.known_since) rec.known_since = rec.dirty_until[0];
      void'(rec.dirty_value.pop_front());
      void'(rec.dirty_poison.pop_front());
      void'(rec.dirty_cycle.pop_front());
      void'(rec.dirty_until.pop_front());
    end
    while (rec.span_start.size() > 64) begin
      if (rec.span_end[0] > rec.known_since) rec.known_since = rec.span_end[0];
      void'(rec.span_start.pop_front());
      void'(rec.span_end.pop_front());
    end
  endfunction

  // How a tracked dirty copy held the line from the given cycle until now:
  // -1 when the history does not reach back that far, 0 never, 1 in part
  // and 2 throughout. The values that such copies held in that time are
  // returned.
  function int dirty_window(lhn_laddr_t line, longint start, ref lhn_ref_value values[$]);
    lhn_sc_line rec;
    int         status;
    values.delete();
    if (!lines.exists(line)) return 0;
    rec = lines[line];
    if (start <= rec.known_since) return -1;
    foreach (rec.dirty_value[i]) begin
      lhn_ref_value value;
      if (rec.dirty_until[i] >= 0 && rec.dirty_until[i] < start) continue;
      value = new(rec.dirty_value[i]);
      for (int b = 0; b < BEATS_PER_LINE; b++) value.poison[b*4+:4] = {4{rec.dirty_poison[i][b]}};
      values.push_back(value);
    end
    if (rec.dirty_since >= 0 && rec.dirty_since < start) status = 2;
    else if (values.size() > 0) status = 1;
    else status = 0;
    return status;
  endfunction

  // Dirty data that never reaches home leaves the value at home current
  // again, so the spans before it no longer rule that value out
  function void forget_dirty(lhn_laddr_t line);
    lhn_sc_line rec;
    rec = get(line);
    rec.dirty_value.delete();
    rec.dirty_poison.delete();
    rec.dirty_cycle.delete();
    rec.dirty_until.delete();
    rec.span_start.delete();
    rec.span_end.delete();
    rec.known_since = lhn_clock::now;
    if (rec.dirty_since >= 0) begin
      rec.dirty_since = -1;
      note_dirty(rec);
    end
  endfunction

  // Whether a value that became current at home in cycle since can still
  // be the line's value in some cycle from first to last. It cannot inside
  // a span of a dirty copy, nor once such a span has begun after it, since
  // the copy's data then reaches home only as a new value.
  function bit home_current(lhn_laddr_t line, longint since, longint first, longint last);
    lhn_sc_line rec;
    longint     limit;
    if (!lines.exists(line)) return 1'b1;
    rec   = lines[line];
    limit = last;
    foreach (rec.span_start[i]) if (rec.span_start[i] > since && rec.span_start[i] < limit) limit = rec.span_start[i];
    if (rec.dirty_since > since && rec.dirty_since < limit) limit = rec.dirty_since;
    if (limit < first) return 1'b0;
    return clean_at(line, first, limit);
  endfunction

  // Whether some cycle from first to last is outside every span in which a
  // tracked dirty copy held the line. Spans are taken as open at both ends.
  function bit clean_at(lhn_laddr_t line, longint first, longint last);
    lhn_sc_line rec;
    if (!lines.exists(line)) return 1'b1;
    rec = lines[line];
    if (rec.dirty_since >= 0 && rec.dirty_since < first) return 1'b0;
    foreach (rec.span_start[i]) if (rec.span_start[i] < first && rec.span_end[i] > last) return 1'b0;
    return 1'b1;
  endfunction

  function bit dirty_now(lhn_laddr_t line);
    return lines.exists(line) && lines[line].dirty_since >= 0;
  endfunction

  // Ports holding the line dirty, for messages
  function string dirty_holders(lhn_laddr_t line);
    string text;
    text = "";
    if (!lines.exists(line)) return text;
    foreach (lines[line].st[p]) begin
      if (lines[line].st[p] inside {CS_M, CS_O}) text = {text, $sformatf(" %0d:%0s", p, lines[line].st[p].name())};
    end
    return text;
  endfunction

  // One writer or many readers. A copy with an eviction outstanding is left
  // out, because its eviction may already be served at home.
  function void swmr(lhn_laddr_t line, string why);
    lhn_sc_line rec;
    int         holders_count;
    int         writers;
    int         owners;
    string      text;
    rec           = get(line);
    holders_count = 0;
    writers       = 0;
    owners        = 0;
    text          = "";
    foreach (rec.st[p]) begin
      if (rec.st[p] == CS_I || rec.evicting[p]) continue;
      holders_count++;
      if (rec.st[p] == CS_M || rec.st[p] == CS_E) writers++;
      if (rec.st[p] == CS_O) owners++;
      text = {text, $sformatf(" %0d:%0s", p, rec.st[p].name())};
    end
    if ((writers > 0 && holders_count > 1) || owners > 1) begin
      lhn_log::error($sformatf("line %0s breaks one writer or many readers after %0s:%0s",
                               lhn_addr_str(line), why, text));
    end
  endfunction

  function void state_change(int port, lhn_laddr_t line, lhn_cstate_e state, bit evicting, string why);
    lhn_sc_line rec;
    rec                = get(line);
    rec.st[port]       = state;
    rec.evicting[port] = evicting;
    if (state == CS_I) rec.untracked[port] = 1'b0;
    swmr(line, why);
    note_dirty(rec);
  endfunction

  // A copy arriving while others hold the line must equal theirs
  function void fill(int port, lhn_laddr_t line, lhn_line_t data, bit [1:0] poison);
    lhn_sc_line rec;
    bit         others;
    rec    = get(line);
    others = 1'b0;
    foreach (rec.st[p]) if (p != port && rec.st[p] != CS_I && !rec.evicting[p]) others = 1'b1;
    fills++;
    if (others && rec.has_value) begin
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        if (!poison[b] && !rec.poison[b] && data[b*256+:256] != rec.value[b*256+:256]) begin
          lhn_log::error($sformatf("port %0d filled line %0s with %0s while other copies hold %0s",
                                   port, lhn_addr_str(line), lhn_line_str(data), lhn_line_str(rec.value)));
          break;
        end
      end
    end
    rec.value     = data;
    rec.poison    = poison;
    rec.has_value = 1'b1;
    note_dirty(rec);
  endfunction

  function void store(int port, lhn_laddr_t line, lhn_line_t data);
    lhn_sc_line rec;
    rec = get(line);
    stores++;
    foreach (rec.st[p]) begin
      if (p != port && rec.st[p] != CS_I && !rec.evicting[p]) begin
        lhn_log::error($sformatf("port %0d stored to line %0s while port %0d holds it in %0s",
                                 port, lhn_addr_str(line), p, rec.st[p].name()));
      end
    end
    if (rec.st[port] != CS_M) lhn_log::error($sformatf("port %0d stored to line %0s in state %0s",
                                                       port, lhn_addr_str(line), rec.st[port].name()));
    rec.value     = data;
    rec.has_value = 1'b1;
    note_dirty(rec);
  endfunction

  // Every value a core reads is the line's latest value
  function void load(int port, lhn_laddr_t line, lhn_line_t data, bit [1:0] poison);
    lhn_sc_line rec;
    rec = get(line);
    loads++;
    if (!rec.has_value) return;
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      if (!poison[b] && !rec.poison[b] && data[b*256+:256] != rec.value[b*256+:256]) begin
        lhn_log::error($sformatf("port %0d read %0s from line %0s, whose latest value is %0s",
                                 port, lhn_line_str(data), lhn_addr_str(line), lhn_line_str(rec.value)));
        break;
      end
    end
  endfunction

endclass
