// -----------------------------------------------------------------------------
// lhn_io_master.svh
// AXI4 manager driving the I/O coherence port
// -----------------------------------------------------------------------------

// One AXI4 transaction with its beats planned
class lhn_io_burst;
  rand bit               is_write;
  rand lhn_axi_burst_e   burst;
  rand bit [2:0]         size;
  rand bit [7:0]         len;
  rand bit [7:0]         id;
  rand int unsigned      base_index;
  rand bit [5:0]         offset;
  rand bit               sparse;
  bit                    lock;

  // Set before randomize()
  int unsigned           max_len;
  int unsigned           ids;
  int unsigned           lines;
  lhn_laddr_t            footprint[$];

  // Planned in post_randomize() or by plan()
  bit [PA_WIDTH-1:0]     addr;
  bit                    illegal;
  bit [PA_WIDTH-1:0]     beat_addr[];
  int                    lower[];
  int                    upper[];
  bit [255:0]            wdata[];
  bit [31:0]             wstrb[];
  longint unsigned       data_seed;

  // Progress
  int                    serial;
  int                    pred;
  int                    beats_done;
  bit                    done;
  bit                    slverr;
  longint                start_cycle;
  longint                done_cycle;
  lhn_io_rop             rops[lhn_laddr_t];

  // Bytes returned by a read, by line
  lhn_line_t             rdata[lhn_laddr_t];
  bit [63:0]             rmask[lhn_laddr_t];

  constraint legal_c {
    burst inside {AXI_BURST_FIXED, AXI_BURST_INCR, AXI_BURST_WRAP};
    size <= 5;
    32'(id) < ids;
    base_index < lines;
    (burst == AXI_BURST_WRAP) -> len inside {1, 3, 7, 15};
    (burst == AXI_BURST_FIXED) -> len <= 15;
    (burst == AXI_BURST_INCR) -> 32'(len) < max_len;
  }

  function void post_randomize();
    lhn_rng rng;
    addr = lhn_addr_of(footprint[base_index]) | PA_WIDTH'(offset);
    if (burst == AXI_BURST_WRAP) addr = addr & ~((PA_WIDTH'(1) << size) - 1);
    rng = new(data_seed);
    plan(rng);
  endfunction

  function int bytes_per_beat();
    return 1 << size;
  endfunction

  // Beat addresses and lanes by the AXI4 rules; INCR is cut at 4 KiB
  function void plan(lhn_rng rng);
    bit [PA_WIDTH-1:0] aligned;
    bit [PA_WIDTH-1:0] total;
    bit [PA_WIDTH-1:0] boundary;
    int                nb;
    int                beats;
    nb      = bytes_per_beat();
    aligned = addr & ~PA_WIDTH'(nb - 1);
    if (!illegal && burst == AXI_BURST_INCR) begin
      bit [PA_WIDTH-1:0] last_byte;
      last_byte = aligned + PA_WIDTH'(int'(len) + 1) * PA_WIDTH'(nb) - PA_WIDTH'(1);
      while (len > 0 && (last_byte >> 12) != (addr >> 12)) begin
        len--;
        last_byte = aligned + PA_WIDTH'(int'(len) + 1) * PA_WIDTH'(nb) - PA_WIDTH'(1);
      end
    end
    beats     = int'(len) + 1;
    beat_addr = new[beats];
    lower     = new[beats];
    upper     = new[beats];
    wdata     = new[beats];
    wstrb     = new[beats];
    total     = PA_WIDTH'(nb * beats);
    boundary  = (addr / total) * total;
    for (int n = 0; n < beats; n++) begin
      bit [PA_WIDTH-1:0] a;
      case (burst)
        AXI_BURST_FIXED: a = addr;
        AXI_BURST_WRAP: begin
          a = addr + PA_WIDTH'(n * nb);
          if (a >= boundary + total) a = a - total;
        end
        default: a = (n == 0) ? addr : aligned + PA_WIDTH'(n * nb);
      endcase
      beat_addr[n] = a;
      lower[n]     = int'(a[4:0]);
      upper[n]     = int'((a & ~PA_WIDTH'(nb - 1)) % 32) + nb - 1;
      if (upper[n] > 31) upper[n] = 31;
      wdata[n]     = {rng.next(), rng.next(), rng.next(), rng.next()};
      wstrb[n]     = '0;
      for (int lane = lower[n]; lane <= upper[n]; lane++) begin
        wstrb[n][lane] = sparse ? rng.chance(60) : 1'b1;
      end
    end
  endfunction

  function bit [PA_WIDTH-1:0] byte_addr(int n, int lane);
    return (beat_addr[n] & ~PA_WIDTH'(31)) + PA_WIDTH'(lane);
  endfunction

  function lhn_laddr_t beat_line(int n);
    return beat_addr[n][PA_WIDTH-1:LINE_OFFSET_WIDTH];
  endfunction

  function lhn_axi_ax_t ax();
    lhn_axi_ax_t value;
    value       = '0;
    value.id    = id;
    value.addr  = addr;
    value.len   = len;
    value.size  = size;
    value.burst = burst;
    value.lock  = lock;
    value.cache = 4'b0011;
    return value;
  endfunction

  function string str();
    return $sformatf("I/O %0s #%0d id %0d %0s addr %012h size %0d len %0d", is_write ? "write" : "read",
                     serial, id, burst.name(), addr, size, len);
  endfunction
endclass

class lhn_io_master;

  virtual lhn_axi_if  vif;
  lhn_env_cfg         cfg;
  lhn_rng             rng;
  lhn_ref_home        ref_home;
  lhn_laddr_t         footprint[$];
  bit                 random_on;

  // Queues and outstanding transactions
  lhn_io_burst        aw_q[$];
  lhn_io_burst        ar_q[$];
  lhn_io_burst        w_q[$];
  lhn_io_burst        aw_cur;
  lhn_io_burst        ar_cur;
  int                 w_beat;
  bit                 w_shown;
  lhn_io_burst        writes_out[int][$];
  lhn_io_burst        reads_out[int][$];
  lhn_io_burst        r_cur;
  int                 last_write[int];
  int                 line_writes[lhn_laddr_t];
  bit                 b_ready;
  bit                 r_ready;
  bit                 hold_b;
  bit                 hold_r;
  int                 serial;
  int                 n_writes;
  int                 n_reads;

  // Counts
  longint             done_writes;
  longint             done_reads;
  longint             slverrs;
  int                 max_reads_open;
  int                 max_writes_open;

  function new(virtual lhn_axi_if link, lhn_env_cfg env_cfg, lhn_ref_home home, longint unsigned seed);
    vif      = link;
    cfg      = env_cfg;
    ref_home = home;
    rng      = new(seed * 31 + 16);
    reset();
  endfunction

  function void reset();
    aw_q.delete();
    ar_q.delete();
    w_q.delete();
    writes_out.delete();
    reads_out.delete();
    last_write.delete();
    line_writes.delete();
    aw_cur    = null;
    ar_cur    = null;
    r_cur     = null;
    w_beat    = 0;
    w_shown   = 1'b0;
    n_writes  = 0;
    n_reads   = 0;
    random_on = 1'b0;
    hold_b    = 1'b0;
    hold_r    = 1'b0;
  endfunction

  function void fail(string msg);
    lhn_log::error($sformatf("I/O master: %0s", msg));
  endfunction

  function bit idle();
    return aw_q.size() == 0 && ar_q.size() == 0 && w_q.size() == 0 && aw_cur == null &&
           ar_cur == null && n_writes == 0 && n_reads == 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Issue
  // ---------------------------------------------------------------------------

  function lhn_io_burst random_burst();
    lhn_io_burst b;
    b           = new();
    b.max_len   = cfg.io_max_len;
    b.ids       = cfg.io_ids;
    b.lines     = footprint.size();
    b.footprint = footprint;
    b.data_seed = rng.next();
    b.srandom(int'(rng.below(32'h7FFF_FFFF)));
    if (b.randomize() == 0) begin
      fail("burst randomization failed");
      return null;
    end
    return b;
  endfunction

  // A burst from its fields, for directed tests
  function lhn_io_burst make(bit is_write, bit [PA_WIDTH-1:0] addr, lhn_axi_burst_e burst, int size,
                             int len, int id, bit sparse = 1'b0);
    lhn_io_burst b;
    b          = new();
    b.is_write = is_write;
    b.addr     = addr;
    b.burst    = burst;
    b.size     = 3'(size);
    b.len      = 8'(len);
    b.id       = 8'(id);
    b.sparse   = sparse;
    b.plan(rng);
    return b;
  endfunction

  // Lines a write burst touches, with its merged bytes
  function void write_lines(lhn_io_burst b, ref bit [63:0] be[lhn_laddr_t], ref lhn_line_t data[lhn_laddr_t]);
    for (int n = 0; n < b.beat_addr.size(); n++) begin
      for (int lane = 0; lane < 32; lane++) begin
        bit [PA_WIDTH-1:0] a;
        lhn_laddr_t        line;
        int                offset;
        if (!b.wstrb[n][lane]) continue;
        a      = b.byte_addr(n, lane);
        line   = a[PA_WIDTH-1:LINE_OFFSET_WIDTH];
        offset = int'(a[5:0]);
        if (!be.exists(line)) begin
          be[line]   = '0;
          data[line] = '0;
        end
        be[line][offset]       = 1'b1;
        data[line][offset*8+:8] = b.wdata[n][lane*8+:8];
      end
    end
  endfunction

  function void submit(lhn_io_burst b);
    serial++;
    b.serial      = serial;
    b.start_cycle = lhn_clock::now;
    if (b.is_write) begin
      bit [63:0] be[lhn_laddr_t];
      lhn_line_t data[lhn_laddr_t];
      aw_q.push_back(b);
      w_q.push_back(b);
      n_writes++;
      write_lines(b, be, data);
      foreach (be[line]) line_writes[line] = line_writes.exists(line) ? line_writes[line] + 1 : 1;
    end else begin
      ar_q.push_back(b);
      n_reads++;
    end
  endfunction

  // Keeps at most two writes of one line in flight, which bounds the
  // reference home's candidate values
  function bit write_fits(lhn_io_burst b);
    bit [63:0] be[lhn_laddr_t];
    lhn_line_t data[lhn_laddr_t];
    write_lines(b, be, data);
    foreach (be[line]) if (line_writes.exists(line) && line_writes[line] >= 2) return 1'b0;
    return 1'b1;
  endfunction

  function void random_step();
    lhn_io_burst b;
    if (footprint.size() == 0 || !rng.chance(int'(cfg.io_issue_pct))) return;
    if (n_writes + n_reads >= int'(cfg.io_max_outstanding)) return;
    b = random_burst();
    if (b == null) return;
    if (b.is_write && !write_fits(b)) return;
    submit(b);
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  function void drive();
    if (vif.rst_n !== 1'b1 || !lhn_clock::active) begin
      vif.aw_valid = 1'b0;
      vif.w_valid  = 1'b0;
      vif.ar_valid = 1'b0;
      vif.b_ready  = 1'b0;
      vif.r_ready  = 1'b0;
      vif.aw       = '0;
      vif.w        = '0;
      vif.ar       = '0;
      return;
    end
    if (random_on) random_step();

    if (aw_cur == null && aw_q.size() > 0) aw_cur = aw_q.pop_front();
    vif.aw_valid = aw_cur != null;
    if (aw_cur != null) vif.aw = aw_cur.ax();

    if (ar_cur == null && ar_q.size() > 0) ar_cur = ar_q.pop_front();
    vif.ar_valid = ar_cur != null;
    if (ar_cur != null) vif.ar = ar_cur.ax();

    // W beats in AW order, with random gaps between transfers
    if (!w_shown && w_q.size() > 0 && rng.chance(80)) w_shown = 1'b1;
    vif.w_valid = w_shown;
    if (w_shown) begin
      vif.w.data = w_q[0].wdata[w_beat];
      vif.w.strb = w_q[0].wstrb[w_beat];
      vif.w.last = w_beat == int'(w_q[0].len);
    end

    b_ready     = rng.chance(int'(cfg.io_ready_pct)) && !hold_b;
    r_ready     = rng.chance(int'(cfg.io_ready_pct)) && !hold_r;
    vif.b_ready = b_ready;
    vif.r_ready = r_ready;
  endfunction

  function void sample();
    if (vif.rst_n !== 1'b1) return;

    if (aw_cur != null && vif.aw_ready === 1'b1) begin
      lhn_io_burst b;
      bit [63:0]   be[lhn_laddr_t];
      lhn_line_t   data[lhn_laddr_t];
      b = aw_cur;
      aw_cur = null;
      b.pred = last_write.exists(int'(b.id)) ? last_write[int'(b.id)] : -1;
      last_write[int'(b.id)] = b.serial;
      writes_out[int'(b.id)].push_back(b);
      if (!b.illegal) begin
        write_lines(b, be, data);
        foreach (be[line]) if (lhn_trace::on(line)) lhn_trace::note(line, b.str());
        foreach (be[line]) void'(ref_home.io_write_line(b.serial, int'(b.id), line, be[line], data[line], b.pred));
        ref_home.io_write_begin(b.serial);
      end
    end

    if (w_shown && vif.w_ready === 1'b1) begin
      w_shown = 1'b0;
      w_beat++;
      if (w_beat > int'(w_q[0].len)) begin
        void'(w_q.pop_front());
        w_beat = 0;
      end
    end

    if (ar_cur != null && vif.ar_ready === 1'b1) begin
      lhn_io_burst b;
      b = ar_cur;
      ar_cur = null;
      reads_out[int'(b.id)].push_back(b);
      if (!b.illegal) begin
        for (int n = 0; n < b.beat_addr.size(); n++) begin
          lhn_laddr_t line;
          line = b.beat_line(n);
          if (!b.rops.exists(line)) begin
            b.rops[line] = ref_home.io_read_line(b.serial, line);
            if (lhn_trace::on(line)) lhn_trace::note(line, $sformatf("I/O read burst %0d AR taken", b.serial));
          end
        end
      end
    end

    if (vif.b_valid === 1'b1 && b_ready) on_b(vif.b);
    if (vif.r_valid === 1'b1 && r_ready) on_r(vif.r);
    check_open();
  endfunction

  // Transactions taken by the port and not yet answered, by kind
  function int reads_open();
    int count;
    count = 0;
    foreach (reads_out[id]) count += reads_out[id].size();
    return count;
  endfunction

  function int writes_open();
    int count;
    count = 0;
    foreach (writes_out[id]) count += writes_out[id].size();
    return count;
  endfunction

  // The port takes no read or write beyond its limit of each kind. The count
  // is taken after this cycle's RLAST and B, so a transfer that frees a place
  // in the same cycle is not counted against it.
  function void check_open();
    int reads;
    int writes;
    reads  = reads_open();
    writes = writes_open();
    if (reads > IO_READS_MAX && reads > max_reads_open) begin
      fail($sformatf("%0d read transactions outstanding, above %0d", reads, IO_READS_MAX));
    end
    if (writes > IO_WRITES_MAX && writes > max_writes_open) begin
      fail($sformatf("%0d write transactions outstanding, above %0d", writes, IO_WRITES_MAX));
    end
    if (reads > max_reads_open) max_reads_open = reads;
    if (writes > max_writes_open) max_writes_open = writes;
  endfunction

  function void on_b(lhn_axi_b_t b);
    lhn_io_burst w;
    bit [63:0]   be[lhn_laddr_t];
    lhn_line_t   data[lhn_laddr_t];
    if (!writes_out.exists(int'(b.id)) || writes_out[int'(b.id)].size() == 0) begin
      fail($sformatf("B for ID %0d with no write outstanding", b.id));
      return;
    end
    w = writes_out[int'(b.id)].pop_front();
    foreach (w_q[k]) if (w_q[k] == w) fail($sformatf("B for %0s before all its W beats", w.str()));
    if (b.resp == AXI_RESP_EXOKAY || b.resp == AXI_RESP_DECERR) fail($sformatf("B response %0s", b.resp.name()));
    w.slverr     = b.resp == AXI_RESP_SLVERR;
    w.done       = 1'b1;
    w.done_cycle = lhn_clock::now;
    if (w.slverr) slverrs++;
    ref_home.io_write_end(w.serial, w.slverr, w.illegal);
    write_lines(w, be, data);
    foreach (be[line]) if (line_writes.exists(line)) line_writes[line]--;
    n_writes--;
    done_writes++;
  endfunction

  function void on_r(lhn_axi_r_t r);
    lhn_io_burst b;
    int          n;
    bit [63:0]   mask;
    lhn_line_t   data;
    lhn_laddr_t  line;
    bit          lanes_clean;
    if (r_cur != null && int'(r.id) != int'(r_cur.id)) begin
      fail($sformatf("R beat of ID %0d inside the beats of %0s", r.id, r_cur.str()));
    end
    if (!reads_out.exists(int'(r.id)) || reads_out[int'(r.id)].size() == 0) begin
      fail($sformatf("R for ID %0d with no read outstanding", r.id));
      return;
    end
    b     = reads_out[int'(r.id)][0];
    r_cur = b;
    n     = b.beats_done;
    if (r.resp == AXI_RESP_EXOKAY || r.resp == AXI_RESP_DECERR) fail($sformatf("R response %0s", r.resp.name()));
    if (r.last != (n == int'(b.len))) fail($sformatf("RLAST %0d on beat %0d of %0s", r.last, n, b.str()));

    // Lanes a beat does not address are zero
    lanes_clean = 1'b1;
    for (int lane = 0; lane < 32; lane++) begin
      if ((lane < b.lower[n] || lane > b.upper[n] || b.illegal) && r.data[lane*8+:8] != 0) lanes_clean = 1'b0;
    end
    if (!lanes_clean) fail($sformatf("beat %0d of %0s has data on lanes it does not address", n, b.str()));

    if (b.illegal) begin
      if (r.resp != AXI_RESP_SLVERR) fail($sformatf("illegal %0s answered %0s", b.str(), r.resp.name()));
    end else begin
      line = b.beat_line(n);
      mask = '0;
      data = '0;
      for (int lane = b.lower[n]; lane <= b.upper[n]; lane++) begin
        int offset;
        offset = int'(b.byte_addr(n, lane) % 64);
        mask[offset]          = 1'b1;
        data[offset*8+:8]     = r.data[lane*8+:8];
      end
      ref_home.io_read_bytes(b.rops[line], mask, data, r.resp == AXI_RESP_SLVERR);
      if (!b.rdata.exists(line)) begin
        b.rdata[line] = '0;
        b.rmask[line] = '0;
      end
      b.rdata[line] = lhn_merge(b.rdata[line], data, mask);
      b.rmask[line] |= mask;
    end
    if (r.resp == AXI_RESP_SLVERR) b.slverr = 1'b1;
    b.beats_done++;
    if (b.beats_done > int'(b.len)) begin
      void'(reads_out[int'(r.id)].pop_front());
      r_cur        = null;
      b.done       = 1'b1;
      b.done_cycle = lhn_clock::now;
      if (b.slverr) slverrs++;
      ref_home.io_read_end(b.serial);
      n_reads--;
      done_reads++;
    end
  endfunction

endclass
