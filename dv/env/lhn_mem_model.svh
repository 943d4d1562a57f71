// -----------------------------------------------------------------------------
// lhn_mem_model.svh
// AXI4 memory subordinate of one slice
// -----------------------------------------------------------------------------

// Memory image shared by the four slices
class lhn_mem_store;
  lhn_line_t mem[lhn_laddr_t];

  function void reset();
    mem.delete();
  endfunction

  function lhn_line_t read(lhn_laddr_t line);
    return mem.exists(line) ? mem[line] : lhn_mem_default(line);
  endfunction

  function void write(lhn_laddr_t line, lhn_line_t data, bit [63:0] strb);
    mem[line] = lhn_merge(read(line), data, strb);
  endfunction
endclass

class lhn_mem_rd;
  int            id;
  lhn_laddr_t    line;
  longint        due;
  lhn_line_t     data;
  lhn_axi_resp_e resp;
  bit [1:0]      bad_beats;
  int            beat;
  bit            failed;
endclass

class lhn_mem_wr;
  int            id;
  lhn_laddr_t    line;
  longint        due;
  lhn_axi_resp_e resp;
endclass

class lhn_mem_model;

  int                slice;
  virtual lhn_axi_if vif;
  lhn_env_cfg        cfg;
  lhn_rng            rng;
  lhn_mem_store      store;
  lhn_ref_home       ref_home;

  // Error responses by line (count of reads to fail, negative for all, and the beats that
  // fail) and by rate
  int                rd_err_left[lhn_laddr_t];
  lhn_axi_resp_e     rd_err_resp[lhn_laddr_t];
  bit [1:0]          rd_err_beats[lhn_laddr_t];
  lhn_axi_resp_e     wr_err_resp[lhn_laddr_t];
  bit                hold_b;
  bit                hold_aw;
  bit                interleave;

  // Outstanding traffic
  lhn_mem_rd         reads[$];
  lhn_mem_rd         cur_r;
  bit                r_shown;
  lhn_axi_ax_t       aw_q[$];
  lhn_axi_w_t        w_q[$];
  lhn_mem_wr         writes[$];
  lhn_mem_wr         cur_b;
  int                writes_out;
  int                wr_line[lhn_laddr_t];
  bit                aw_ready;
  bit                w_ready;
  bit                ar_ready;

  // Counts
  int                max_reads;
  int                max_writes;
  longint            reads_done;
  longint            writes_done;
  longint            read_errors;
  longint            b_reorders;
  longint            r_reorders;

  // Per line: writes accepted, B responses that overtook or were overtaken
  // by another write's, and the cycle of the last R beat of the last read
  int                line_writes[lhn_laddr_t];
  int                line_b_reorders[lhn_laddr_t];
  longint            line_read_done[lhn_laddr_t];

  function new(int slice_id, virtual lhn_axi_if link, lhn_env_cfg env_cfg, lhn_mem_store image,
               lhn_ref_home home, longint unsigned seed);
    slice    = slice_id;
    vif      = link;
    cfg      = env_cfg;
    store    = image;
    ref_home = home;
    rng      = new(seed * 977 + longint'(slice_id) + 3);
    interleave    = 1'b1;
    reset();
  endfunction

  function void reset();
    reads.delete();
    aw_q.delete();
    w_q.delete();
    writes.delete();
    wr_line.delete();
    cur_r      = null;
    r_shown    = 1'b0;
    cur_b      = null;
    writes_out = 0;
    aw_ready   = 1'b0;
    w_ready    = 1'b0;
    ar_ready   = 1'b0;
  endfunction

  function void fail(string msg);
    lhn_log::error($sformatf("memory %0d: %0s", slice, msg));
  endfunction

  function bit idle();
    return reads.size() == 0 && cur_r == null && aw_q.size() == 0 && w_q.size() == 0 &&
           writes.size() == 0 && cur_b == null;
  endfunction

  function void count_b_reorder(lhn_laddr_t line);
    line_b_reorders[line] = line_b_reorders.exists(line) ? line_b_reorders[line] + 1 : 1;
  endfunction

  function void fail_reads(lhn_laddr_t line, int count, lhn_axi_resp_e resp, bit [1:0] beats = 2'b11);
    rd_err_left[line]  = count;
    rd_err_resp[line]  = resp;
    rd_err_beats[line] = beats;
  endfunction

  // ---------------------------------------------------------------------------
  // Field checks
  // ---------------------------------------------------------------------------

  function void check_ax(lhn_axi_ax_t ax, bit is_read);
    string what;
    what = is_read ? "AR" : "AW";
    if (is_read && ax.id[7:6] != 0) fail($sformatf("ARID %02h is not a tracker entry", ax.id));
    if (!is_read && int'(ax.id) >= WRITE_TABLE_SIZE) fail($sformatf("AWID %02h is not a write table slot", ax.id));
    if (ax.addr[5:0] != 0) fail($sformatf("%0s address %012h is not line aligned", what, ax.addr));
    if (ax.len != 1 || ax.size != 5 || ax.burst != AXI_BURST_INCR) begin
      fail($sformatf("%0s len %0d size %0d burst %0d, expected two 32-byte INCR beats", what, ax.len,
                     ax.size, ax.burst));
    end
    if (ax.lock != 0 || ax.cache != 4'b0011 || ax.prot != 0 || ax.qos != 0) begin
      fail($sformatf("%0s lock %0d cache %04b prot %03b qos %0d", what, ax.lock, ax.cache, ax.prot, ax.qos));
    end
    if (int'(slice_of(ax.addr)) != slice) begin
      fail($sformatf("%0s address %012h belongs to slice %0d", what, ax.addr, slice_of(ax.addr)));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle
  // ---------------------------------------------------------------------------

  // Reads whose turn has come, the oldest of each ID
  function int pick_read();
    int choices[$];
    foreach (reads[i]) begin
      bit older_same_id;
      if (reads[i].due > lhn_clock::now) continue;
      older_same_id = 1'b0;
      for (int k = 0; k < i; k++) if (reads[k].id == reads[i].id) older_same_id = 1'b1;
      if (!older_same_id) choices.push_back(i);
    end
    if (choices.size() == 0) return -1;
    return choices[rng.below(choices.size())];
  endfunction

  function void drive();
    if (vif.rst_n !== 1'b1 || !lhn_clock::active) begin
      vif.aw_ready = 1'b0;
      vif.w_ready  = 1'b0;
      vif.ar_ready = 1'b0;
      vif.b_valid  = 1'b0;
      vif.r_valid  = 1'b0;
      vif.b        = '0;
      vif.r        = '0;
      return;
    end
    aw_ready     = rng.chance(int'(cfg.mem_ready_pct)) && !hold_aw;
    w_ready      = rng.chance(int'(cfg.mem_ready_pct));
    ar_ready     = rng.chance(int'(cfg.mem_ready_pct));
    vif.aw_ready = aw_ready;
    vif.w_ready  = w_ready;
    vif.ar_ready = ar_ready;

    // R: a beat stays on the bus until taken
    if (!r_shown) begin
      if (cur_r == null || interleave) begin
        int pick;
        pick  = pick_read();
        cur_r = (pick >= 0) ? reads[pick] : null;
        if (pick > 0) r_reorders++;
      end
      if (cur_r != null && rng.chance(int'(cfg.mem_ready_pct))) r_shown = 1'b1;
    end
    vif.r_valid = r_shown;
    if (r_shown) begin
      vif.r.id   = AXI_ID_WIDTH'(cur_r.id);
      vif.r.data = cur_r.data[cur_r.beat*256+:256];
      vif.r.resp = cur_r.bad_beats[cur_r.beat] ? cur_r.resp : AXI_RESP_OKAY;
      vif.r.last = cur_r.beat == 1;
    end

    // B, out of order across IDs
    if (cur_b == null && !hold_b) begin
      int choices[$];
      foreach (writes[i]) begin
        bit older_same_id;
        if (writes[i].due > lhn_clock::now) continue;
        older_same_id = 1'b0;
        for (int k = 0; k < i; k++) if (writes[k].id == writes[i].id) older_same_id = 1'b1;
        if (!older_same_id) choices.push_back(i);
      end
      if (choices.size() > 0) begin
        int pick;
        pick  = choices[rng.below(choices.size())];
        if (pick != 0) begin
          b_reorders++;
          count_b_reorder(writes[pick].line);
          for (int k = 0; k < pick; k++) count_b_reorder(writes[k].line);
        end
        cur_b = writes[pick];
      end
    end
    vif.b_valid = 1'b0;
    if (cur_b != null) begin
      vif.b_valid = 1'b1;
      vif.b.id    = AXI_ID_WIDTH'(cur_b.id);
      vif.b.resp  = cur_b.resp;
    end
  endfunction

  function void sample();
    if (vif.rst_n !== 1'b1) begin
      if (vif.aw_valid === 1'b1 || vif.w_valid === 1'b1 || vif.ar_valid === 1'b1 ||
          vif.b_ready === 1'b1 || vif.r_ready === 1'b1) begin
        fail("master drives valid or ready during reset");
      end
      return;
    end

    // AR
    if (vif.ar_valid === 1'b1 && ar_ready) begin
      lhn_mem_rd  rd;
      lhn_laddr_t line;
      check_ax(vif.ar, 1'b1);
      line    = vif.ar.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      rd      = new();
      rd.id   = int'(vif.ar.id);
      rd.line = line;
      rd.due  = lhn_clock::now + longint'(rng.range(int'(cfg.mem_read_lat_min), int'(cfg.mem_read_lat_max)));
      rd.data = store.read(line);
      rd.resp = AXI_RESP_OKAY;
      if (lhn_trace::on(line)) begin
        lhn_trace::note(line, $sformatf("memory %0d AR id %0d data %0128h", slice, rd.id, rd.data));
      end
      rd.bad_beats = 2'b11;
      if (wr_line.exists(line) && wr_line[line] > 0) begin
        fail($sformatf("read of line %0s issued before the B response of its write", lhn_addr_str(line)));
      end
      if (rd_err_left.exists(line) && rd_err_left[line] != 0) begin
        rd.resp      = rd_err_resp[line];
        rd.bad_beats = rd_err_beats[line];
        if (rd_err_left[line] > 0) rd_err_left[line]--;
      end else if (cfg.mem_err_pct > 0 && rng.chance(int'(cfg.mem_err_pct))) begin
        rd.resp = rng.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        rd.bad_beats = 2'(rng.range(1, 3));
      end
      reads.push_back(rd);
      if (reads.size() > MEM_READS_MAX) fail($sformatf("%0d reads outstanding, above %0d", reads.size(), MEM_READS_MAX));
      if (reads.size() > max_reads) max_reads = reads.size();
    end

    // R
    if (r_shown && vif.r_ready === 1'b1) begin
      r_shown = 1'b0;
      if (cur_r.resp != AXI_RESP_OKAY && cur_r.bad_beats[cur_r.beat]) cur_r.failed = 1'b1;
      cur_r.beat++;
      if (cur_r.beat == BEATS_PER_LINE) begin
        foreach (reads[i]) begin
          if (reads[i] == cur_r) begin
            reads.delete(i);
            break;
          end
        end
        reads_done++;
        line_read_done[cur_r.line] = lhn_clock::now;
        if (cur_r.failed) begin
          read_errors++;
          lhn_log::info(2, $sformatf("memory %0d: read of line %0s ID %0d failed", slice, lhn_addr_str(cur_r.line),
                                     cur_r.id));
        end
        if (lhn_trace::on(cur_r.line)) begin
          lhn_trace::note(cur_r.line, $sformatf("memory %0d R id %0d done%0s", slice, cur_r.id,
                                                cur_r.failed ? " failed" : ""));
        end
        ref_home.on_mem_read(slice, cur_r.id, cur_r.line, cur_r.failed);
        cur_r = null;
      end
    end

    // AW and W
    if (vif.aw_valid === 1'b1 && aw_ready) begin
      lhn_laddr_t line;
      check_ax(vif.aw, 1'b0);
      line = vif.aw.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      if (wr_line.exists(line) && wr_line[line] > 0) begin
        fail($sformatf("write of line %0s issued before the B response of its earlier write", lhn_addr_str(line)));
      end
      wr_line[line] = wr_line.exists(line) ? wr_line[line] + 1 : 1;
      line_writes[line] = line_writes.exists(line) ? line_writes[line] + 1 : 1;
      aw_q.push_back(vif.aw);
      writes_out++;
      if (writes_out > MEM_WRITES_MAX) fail($sformatf("%0d writes outstanding, above %0d", writes_out, MEM_WRITES_MAX));
      if (writes_out > max_writes) max_writes = writes_out;
    end
    if (vif.w_valid === 1'b1 && w_ready) begin
      w_q.push_back(vif.w);
    end
    while (aw_q.size() > 0 && w_q.size() >= BEATS_PER_LINE) begin
      lhn_axi_ax_t aw;
      lhn_axi_w_t  beat0;
      lhn_axi_w_t  beat1;
      lhn_mem_wr   wr;
      lhn_laddr_t  line;
      aw    = aw_q.pop_front();
      beat0 = w_q.pop_front();
      beat1 = w_q.pop_front();
      line  = aw.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      if (beat0.last || !beat1.last) fail($sformatf("WLAST on the wrong beat of the write of line %0s", lhn_addr_str(line)));
      if (beat0.strb != '1 || beat1.strb != '1) fail($sformatf("write of line %0s with partial strobes", lhn_addr_str(line)));
      wr      = new();
      wr.id   = int'(aw.id);
      wr.line = line;
      wr.due  = lhn_clock::now + longint'(rng.range(int'(cfg.mem_write_lat_min), int'(cfg.mem_write_lat_max)));
      wr.resp = wr_err_resp.exists(line) ? wr_err_resp[line] : AXI_RESP_OKAY;
      if (lhn_trace::on(line)) begin
        lhn_trace::note(line, $sformatf("memory %0d write id %0d data %0128h", slice, wr.id,
                                        {beat1.data, beat0.data}));
      end
      if (wr.resp == AXI_RESP_OKAY) store.write(line, {beat1.data, beat0.data}, {beat1.strb, beat0.strb});
      ref_home.on_mem_write(slice, line, {beat1.data, beat0.data});
      if (wr.resp != AXI_RESP_OKAY) ref_home.on_mem_write_failed(line, store.read(line));
      writes.push_back(wr);
    end

    // B
    if (vif.b_valid === 1'b1 && vif.b_ready === 1'b1 && cur_b != null) begin
      foreach (writes[i]) begin
        if (writes[i] == cur_b) begin
          writes.delete(i);
          break;
        end
      end
      if (lhn_trace::on(cur_b.line)) begin
        lhn_trace::note(cur_b.line, $sformatf("memory %0d B id %0d", slice, cur_b.id));
      end
      wr_line[cur_b.line]--;
      writes_out--;
      writes_done++;
      cur_b = null;
    end
  endfunction

endclass
