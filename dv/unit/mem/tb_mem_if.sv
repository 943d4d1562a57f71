// -----------------------------------------------------------------------------
// tb_mem_if.sv
// Memory interface testbench with a reordering AXI4 memory model
// -----------------------------------------------------------------------------

// Loop integers and records index arrays and fields narrower than themselves
/* verilator lint_off UNUSEDSIGNAL */

module tb_mem_if;
  import lhn_pkg::*;

  localparam logic [SLICE_ID_WIDTH-1:0] Slice = 2'd3;
  localparam int unsigned Lines = 160;
  localparam int unsigned WorkLines = 24;
  localparam int unsigned ReadLimitBase = 32;
  localparam int unsigned WriteLimitBase = 96;
  localparam int unsigned HotLine = 150;
  localparam int unsigned Entries = NUM_ENTRIES;
  localparam int unsigned WatchdogCycles = 3000;

  typedef logic [2*DATA_WIDTH-1:0] line_data_t;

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
  int unsigned ops_total;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops_total)) ops_total = 6000;
  end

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

  function automatic line_data_t rand_line();
    line_data_t value;
    for (int index = 0; index < 2 * DATA_WIDTH / 32; index++) begin
      value[index*32+:32] = rand32();
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                                  init_done;
  logic                                  pipe_mem_rd_valid;
  lhn_mem_rd_req_t                       pipe_mem_rd;
  logic                                  mem_pipe_wbb_avail;
  logic            [ WBB_SLOT_WIDTH-1:0] mem_pipe_wbb_slot;
  logic                                  pipe_mem_wbb_alloc_valid;
  logic                                  pipe_wbb_want;
  logic            [LINE_ADDR_WIDTH-1:0] pipe_mem_wbb_alloc_line;
  logic                                  da_mem_wbb_valid;
  lhn_wbb_fill_t                         da_mem_wbb;
  logic                                  trk_mem_wr_valid;
  lhn_wbb_wr_t                           trk_mem_wr;
  logic                                  mem_trk_wr_ready;
  logic                                  mem_trk_wr_done_valid;
  logic            [    ENTRY_WIDTH-1:0] mem_trk_wr_done_entry;
  logic                                  mem_trk_buf_wr_valid;
  lhn_buf_wr_t                           mem_trk_buf_wr;
  logic                                  trk_mem_buf_wr_ready;
  logic                                  mem_trk_rd_done_valid;
  logic            [    ENTRY_WIDTH-1:0] mem_trk_rd_done_entry;
  logic                                  mem_trk_rd_done_err;
  logic                                  mem_trk_wbb_freed;
  logic                                  mem_maint_idle;
  logic                                  mem_maint_drained;
  logic                                  mem_dout_valid;
  lhn_dat_t                              mem_dout;
  logic                                  dout_mem_ready;
  logic                                  aw_valid;
  lhn_axi_ax_t                           aw;
  logic                                  aw_ready;
  logic                                  w_valid;
  lhn_axi_w_t                            w;
  logic                                  w_ready;
  logic                                  b_valid;
  lhn_axi_b_t                            b;
  logic                                  b_ready;
  logic                                  ar_valid;
  lhn_axi_ax_t                           ar;
  logic                                  ar_ready;
  logic                                  r_valid;
  lhn_axi_r_t                            r;
  logic                                  r_ready;
  lhn_ras_event_t                        mem_cfg_event;
  logic                  [ENTRY_WIDTH-1:0] mem_trk_evt_entry;
  lhn_ras_event_t                        trk_mem_evt_fill;

  lhn_mem_if u_dut (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .strap_slice_id          (Slice),
      .init_done               (init_done),
      .pipe_mem_rd_valid       (pipe_mem_rd_valid),
      .pipe_mem_rd             (pipe_mem_rd),
      .mem_pipe_wbb_avail      (mem_pipe_wbb_avail),
      .mem_pipe_wbb_slot       (mem_pipe_wbb_slot),
      .pipe_mem_wbb_alloc_valid(pipe_mem_wbb_alloc_valid),
      .pipe_mem_wbb_alloc_line (pipe_mem_wbb_alloc_line),
      .da_mem_wbb_valid        (da_mem_wbb_valid),
      .da_mem_wbb              (da_mem_wbb),
      .trk_mem_wr_valid        (trk_mem_wr_valid),
      .trk_mem_wr              (trk_mem_wr),
      .mem_trk_wr_ready        (mem_trk_wr_ready),
      .mem_trk_wr_done_valid   (mem_trk_wr_done_valid),
      .mem_trk_wr_done_entry   (mem_trk_wr_done_entry),
      .mem_trk_buf_wr_valid    (mem_trk_buf_wr_valid),
      .mem_trk_buf_wr          (mem_trk_buf_wr),
      .trk_mem_buf_wr_ready    (trk_mem_buf_wr_ready),
      .mem_trk_rd_done_valid   (mem_trk_rd_done_valid),
      .mem_trk_rd_done_entry   (mem_trk_rd_done_entry),
      .mem_trk_rd_done_err     (mem_trk_rd_done_err),
      .mem_trk_wbb_freed       (mem_trk_wbb_freed),
      .mem_maint_idle          (mem_maint_idle),
      .maint_mem_drain_mark    (1'b0),
      .mem_maint_drained       (mem_maint_drained),
      .mem_dout_valid          (mem_dout_valid),
      .mem_dout                (mem_dout),
      .dout_mem_ready          (dout_mem_ready),
      .slc_mem_aw_valid        (aw_valid),
      .slc_mem_aw              (aw),
      .mem_slc_aw_ready        (aw_ready),
      .slc_mem_w_valid         (w_valid),
      .slc_mem_w               (w),
      .mem_slc_w_ready         (w_ready),
      .mem_slc_b_valid         (b_valid),
      .mem_slc_b               (b),
      .slc_mem_b_ready         (b_ready),
      .slc_mem_ar_valid        (ar_valid),
      .slc_mem_ar              (ar),
      .mem_slc_ar_ready        (ar_ready),
      .mem_slc_r_valid         (r_valid),
      .mem_slc_r               (r),
      .slc_mem_r_ready         (r_ready),
      .mem_trk_evt_entry       (mem_trk_evt_entry),
      .trk_mem_evt_fill        (trk_mem_evt_fill),
      .mem_cfg_event           (mem_cfg_event)
  );

  // Tracker stand-in: each entry's request has a port and opcode derived from its number
  function automatic lhn_ras_event_t entry_fields(input int entry);
    lhn_ras_event_t record;
    record        = '0;
    record.port   = PORT_ID_WIDTH'(entry % NUM_PORTS);
    record.opcode = lhn_opcode_e'(entry % 10);
    return record;
  endfunction

  assign trk_mem_evt_fill = entry_fields(int'(mem_trk_evt_entry));

  // Victim allocation is checked against room in its own cycle, as at pipeline stage P4
  assign pipe_mem_wbb_alloc_valid = pipe_wbb_want && mem_pipe_wbb_avail;

  // ---------------------------------------------------------------------------
  // Lines, memory contents and the slice's view of each line
  // ---------------------------------------------------------------------------

  logic       [LINE_ADDR_WIDTH-1:0] line_addr   [Lines];
  int                               index_of    [logic   [LINE_ADDR_WIDTH-1:0]];
  line_data_t                       mem_store   [Lines];
  line_data_t                       latest      [Lines];
  line_data_t                       write_order [Lines]                         [$];
  logic       [                3:0] poison_order[Lines]                         [$];
  bit                               read_bad    [Lines];
  bit                               write_bad   [Lines];

  typedef struct packed {
    lhn_err_class_e             err_class;
    logic [LINE_ADDR_WIDTH-1:0] line;
  } event_t;

  event_t          event_expect   [$];
  int              read_err_entry [logic [LINE_ADDR_WIDTH-1:0]][$];
  logic [1:0]      read_err_resp  [logic [LINE_ADDR_WIDTH-1:0]][$];

  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned     errors;
  int unsigned     reads_issued;
  int unsigned     reads_done;
  int unsigned     read_errors;
  int unsigned     writes_issued;
  int unsigned     writes_done;
  int unsigned     reads_out;
  int unsigned     writes_out;
  int unsigned     reads_out_max;
  int unsigned     writes_out_max;
  int unsigned     bad_pct;
  int unsigned     stacked_writes;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  function automatic int lookup(input logic [PA_WIDTH-1:0] addr);
    logic [LINE_ADDR_WIDTH-1:0] line;
    line = addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    if (!index_of.exists(line)) return -1;
    return index_of[line];
  endfunction

  // ---------------------------------------------------------------------------
  // AXI4 memory model: random ready, random latency, responses in any order
  // ---------------------------------------------------------------------------

  int unsigned lat_min;
  int unsigned lat_max;
  int unsigned axi_ready_pct;
  int unsigned resp_pct;

  typedef struct packed {
    int              id;
    int              line;
    line_data_t      data;
    int              beat;
    logic [1:0][1:0] resp;
    longint unsigned due;
  } mem_read_t;

  typedef struct packed {
    int              id;
    int              line;
    logic [1:0]      resp;
    longint unsigned due;
  } mem_write_t;

  mem_read_t   mem_reads      [    $];
  mem_write_t  mem_writes     [    $];
  lhn_axi_ax_t aw_queue       [    $];
  lhn_axi_w_t  w_queue        [    $];
  bit          line_write_open[Lines];
  bit          ar_open        [  256];
  bit          r_busy;
  int          r_index;
  bit          b_busy;
  int          b_index;

  task automatic memory_accept();
    // Reads see the memory as it is when the address arrives
    if (ar_valid && ar_ready) begin
      mem_read_t entry;
      int        line;
      line = lookup(ar.addr);
      if (line < 0) begin
        fail($sformatf("read of unknown address %h", ar.addr));
      end else begin
        entry.id      = int'(ar.id);
        entry.line    = line;
        entry.data    = mem_store[line];
        entry.beat    = 0;
        entry.resp[0] = AXI_RESP_OKAY;
        entry.resp[1] = AXI_RESP_OKAY;
        if (read_bad[line] && chance(bad_pct)) begin
          int which;
          which = below(3);
          if (which != 1) entry.resp[0] = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          if (which != 0) entry.resp[1] = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          event_expect.push_back({ERR_MEM_READ, line_addr[line]});
          read_err_entry[line_addr[line]].push_back(int'(ar.id));
          read_err_resp[line_addr[line]].push_back(resp_bad(entry.resp[0]) ? entry.resp[0] : entry.resp[1]);
        end
        if (int'(ar.id) < Entries) entry_resp[int'(ar.id)] = entry.resp;
        entry.due = cycle + 64'(lat_min) + 64'(below(lat_max - lat_min + 1));
        if (ar_open[int'(ar.id)]) fail($sformatf("AR ID %0d reused while open", ar.id));
        ar_open[int'(ar.id)] = 1'b1;
        mem_reads.push_back(entry);
        reads_out++;
        if (reads_out > reads_out_max) reads_out_max = reads_out;
      end
    end

    // A second write of a line may only start after the first one's B
    if (aw_valid && aw_ready) begin
      int line;
      line = lookup(aw.addr);
      if ((line >= 0) && line_write_open[line]) begin
        fail($sformatf("write of line %0d issued before the B of the previous one", line));
      end
      foreach (aw_queue[index]) begin
        if (aw_queue[index].addr == aw.addr) begin
          fail($sformatf("two writes of line %0d in flight", line));
        end
      end
      aw_queue.push_back(aw);
    end
    if (w_valid && w_ready) w_queue.push_back(w);

    // A write is done at memory with its address and both beats, and is answered later
    while ((aw_queue.size() != 0) && (w_queue.size() >= 2)) begin
      lhn_axi_ax_t address;
      lhn_axi_w_t  beat0;
      lhn_axi_w_t  beat1;
      mem_write_t  entry;
      int          line;
      address = aw_queue.pop_front();
      beat0   = w_queue.pop_front();
      beat1   = w_queue.pop_front();
      line    = lookup(address.addr);
      if (beat0.last || !beat1.last || (beat0.strb != '1) || (beat1.strb != '1)) begin
        fail("write burst is not two full beats");
      end
      if (line < 0) begin
        fail($sformatf("write of unknown address %h", address.addr));
      end else begin
        line_data_t expected;
        logic [3:0] poison;
        if (line_write_open[line]) begin
          fail($sformatf("second write of line %0d while the first has no B", line));
        end
        line_write_open[line] = 1'b1;
        if (write_order[line].size() == 0) begin
          fail($sformatf("write of line %0d nobody asked for", line));
        end else begin
          expected = write_order[line].pop_front();
          poison   = poison_order[line].pop_front();
          if ({beat1.data, beat0.data} != expected) begin
            fail($sformatf("write of line %0d carries the wrong data or order", line));
          end
          if (poison != '0) event_expect.push_back({ERR_POISON_WR, line_addr[line]});
        end
        mem_store[line] = {beat1.data, beat0.data};
        entry.id = int'(address.id);
        entry.line = line;
        entry.resp = AXI_RESP_OKAY;
        if (write_bad[line] && chance(bad_pct)) begin
          entry.resp = chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
          event_expect.push_back({ERR_MEM_WRITE, line_addr[line]});
        end
        entry.due = cycle + 64'(lat_min) + 64'(below(lat_max - lat_min + 1));
        mem_writes.push_back(entry);
        writes_out++;
        if (writes_out > writes_out_max) writes_out_max = writes_out;
      end
    end

    if (r_valid && r_ready) begin
      mem_reads[r_index].beat++;
      if (mem_reads[r_index].beat == 2) begin
        ar_open[mem_reads[r_index].id] = 1'b0;
        mem_reads.delete(r_index);
        reads_out--;
      end
      r_busy = 1'b0;
    end
    if (b_valid && b_ready) begin
      line_write_open[mem_writes[b_index].line] = 1'b0;
      mem_writes.delete(b_index);
      writes_out--;
      b_busy = 1'b0;
    end
  endtask

  task automatic memory_drive();
    aw_ready <= chance(axi_ready_pct);
    w_ready  <= chance(axi_ready_pct);
    ar_ready <= chance(axi_ready_pct);

    // Any due read may send its next beat, so bursts of different IDs interleave
    if (!r_busy && chance(resp_pct)) begin
      int due[$];
      for (int index = 0; index < mem_reads.size(); index++) begin
        if (mem_reads[index].due <= cycle) due.push_back(index);
      end
      if (due.size() != 0) begin
        lhn_axi_r_t beat;
        r_index   = due[below(due.size())];
        beat.id   = AXI_ID_WIDTH'(mem_reads[r_index].id);
        beat.data = mem_reads[r_index].data[mem_reads[r_index].beat*DATA_WIDTH+:DATA_WIDTH];
        beat.resp = lhn_axi_resp_e'(mem_reads[r_index].resp[mem_reads[r_index].beat]);
        beat.last = mem_reads[r_index].beat == 1;
        r <= beat;
        r_busy = 1'b1;
      end
    end
    r_valid <= r_busy;

    if (!b_busy && chance(resp_pct)) begin
      int due[$];
      for (int index = 0; index < mem_writes.size(); index++) begin
        if (mem_writes[index].due <= cycle) due.push_back(index);
      end
      if (due.size() != 0) begin
        lhn_axi_b_t response;
        b_index       = due[below(due.size())];
        response.id   = AXI_ID_WIDTH'(mem_writes[b_index].id);
        response.resp = lhn_axi_resp_e'(mem_writes[b_index].resp);
        b <= response;
        b_busy = 1'b1;
      end
    end
    b_valid <= b_busy;
  endtask

  // ---------------------------------------------------------------------------
  // Slice side: reads, victim writes and tracker writes
  // ---------------------------------------------------------------------------

  int unsigned               buf_ready_pct;
  int unsigned               dout_ready_pct;

  bit                        entry_busy     [Entries];
  bit                        entry_read     [Entries];
  bit                        entry_done     [Entries];
  logic           [1:0][1:0] entry_resp     [Entries];
  int                        entry_line     [Entries];
  line_data_t                entry_data     [Entries];
  lhn_data_dest_e            entry_dest     [Entries];
  lhn_port_dest_t            entry_port     [Entries];
  int unsigned               entry_beats    [Entries];

  // Victim fills follow their allocation as the data array would send them
  typedef struct packed {
    logic [WBB_SLOT_WIDTH-1:0] slot;
    logic                      beat;
    logic [3:0]                poison;
    logic [DATA_WIDTH-1:0]     data;
    logic [31:0]               due;
  } fill_t;

  fill_t             fills                         [$];
  int                alloc_line;
  bit                pipe_mem_wbb_alloc_valid_next;
  line_data_t        alloc_data;
  logic        [3:0] alloc_poison;

  int                trk_entry;
  int                trk_line;
  int                trk_beat;
  line_data_t        trk_data;
  logic        [3:0] trk_poison;

  int                read_choice;
  int                write_choice;

  // Spread mode walks the lines in turn, so no two requests in flight share one
  int unsigned       spread_next;

  function automatic int pick_line(input int line_lo, input int line_span, input bit spread);
    if (spread) begin
      spread_next++;
      return line_lo + int'(spread_next % line_span);
    end
    return line_lo + below(line_span);
  endfunction

  // The tracker never writes a line while a memory read of it is pending
  function automatic bit read_pending(input int line);
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_busy[entry] && entry_read[entry] && !entry_done[entry] && (entry_line[entry] == line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int free_entry();
    int free[$];
    for (int entry = 0; entry < Entries; entry++) begin
      if (!entry_busy[entry]) free.push_back(entry);
    end
    return (free.size() == 0) ? -1 : free[below(free.size())];
  endfunction

  function automatic bit resp_bad(input logic [1:0] resp);
    return resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR};
  endfunction

  // Data is judged only on beats the memory answered without error
  task automatic slice_observe();
    if (mem_dout_valid && dout_mem_ready) begin
      int entry;
      bit line_err;
      entry    = int'(mem_dout.htid[ENTRY_WIDTH-1:0]);
      line_err = resp_bad(entry_resp[entry][0]) || resp_bad(entry_resp[entry][1]);
      if (!entry_busy[entry] || !entry_read[entry] || (entry_dest[entry] != DEST_PORT)) begin
        fail($sformatf("requester beat for idle entry %0d", entry));
      end else begin
        if (mem_dout.beat != 1'(entry_beats[entry])) fail($sformatf("entry %0d beat order", entry));
        if ((mem_dout.opcode != DAT_READ) || (mem_dout.tgt_port != entry_port[entry].tgt_port) ||
            (mem_dout.txn_id != entry_port[entry].txn_id) || (mem_dout.htid != entry_port[entry].htid) ||
            (mem_dout.be != '1)) begin
          fail($sformatf("entry %0d requester beat header wrong", entry));
        end
        if (line_err) begin
          if (!mem_dout.resp_err || !mem_dout.poison || (mem_dout.state != CS_I)) begin
            fail($sformatf("entry %0d beat %0d of a failed read not marked", entry, mem_dout.beat));
          end
        end else begin
          if (mem_dout.resp_err || mem_dout.poison || (mem_dout.state != entry_port[entry].state)) begin
            fail($sformatf("entry %0d good read beat marked failed", entry));
          end
          if (mem_dout.data != entry_data[entry][mem_dout.beat*DATA_WIDTH+:DATA_WIDTH]) begin
            fail($sformatf(
                 "entry %0d line %0d beat %0d data wrong", entry, entry_line[entry], mem_dout.beat
                 ));
          end
        end
        entry_beats[entry]++;
      end
    end

    if (mem_trk_buf_wr_valid && trk_mem_buf_wr_ready) begin
      int entry;
      bit beat_err;
      bit line_err;
      entry    = int'(mem_trk_buf_wr.entry);
      beat_err = resp_bad(entry_resp[entry][mem_trk_buf_wr.beat]);
      line_err = resp_bad(entry_resp[entry][0]) || resp_bad(entry_resp[entry][1]);
      if (!entry_busy[entry] || !entry_read[entry] || (entry_dest[entry] != DEST_BUF) ||
          entry_done[entry]) begin
        fail($sformatf("buffer beat for idle entry %0d", entry));
      end else begin
        if ((mem_trk_buf_wr.beat != 1'(entry_beats[entry])) || (mem_trk_buf_wr.mode != BUF_FILL) ||
            (mem_trk_buf_wr.be != '1)) begin
          fail($sformatf("entry %0d buffer beat header wrong", entry));
        end
        // A failed beat poisons the whole line
        if (mem_trk_buf_wr.poison != {WORDS_PER_BEAT{line_err}}) begin
          fail($sformatf(
               "entry %0d buffer beat %0d poison %b",
               entry,
               mem_trk_buf_wr.beat,
               mem_trk_buf_wr.poison
               ));
        end
        if (!beat_err &&
            (mem_trk_buf_wr.data != entry_data[entry][mem_trk_buf_wr.beat*DATA_WIDTH+:DATA_WIDTH])) begin
          fail($sformatf(
               "entry %0d line %0d buffer beat %0d data wrong",
               entry,
               entry_line[entry],
               mem_trk_buf_wr.beat
               ));
        end
        entry_beats[entry]++;
      end
    end

    if (mem_trk_rd_done_valid) begin
      int entry;
      bit line_err;
      entry    = int'(mem_trk_rd_done_entry);
      line_err = resp_bad(entry_resp[entry][0]) || resp_bad(entry_resp[entry][1]);
      if (!entry_busy[entry] || !entry_read[entry] || entry_done[entry]) begin
        fail($sformatf("read done for idle entry %0d", entry));
      end else begin
        if ((entry_dest[entry] == DEST_BUF) && (entry_beats[entry] != 2)) begin
          fail($sformatf("read done for entry %0d before its beats", entry));
        end
        if (mem_trk_rd_done_err != line_err) begin
          fail($sformatf(
               "read done for entry %0d with error %0b, expected %0b",
               entry,
               mem_trk_rd_done_err,
               line_err
               ));
        end
        if (line_err) read_errors++;
        entry_done[entry] = 1'b1;
        reads_done++;
        last_progress = cycle;
      end
    end

    // A requester read ends with its done and both beats, in either order
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_busy[entry] && entry_read[entry] && entry_done[entry] &&
          ((entry_dest[entry] == DEST_BUF) || (entry_beats[entry] == 2))) begin
        entry_busy[entry] = 1'b0;
      end
    end

    if (mem_trk_wr_done_valid) begin
      int entry;
      entry = int'(mem_trk_wr_done_entry);
      if (!entry_busy[entry] || entry_read[entry] || (entry_beats[entry] != 2)) begin
        fail($sformatf("write done for entry %0d without its line", entry));
      end
      entry_busy[entry] = 1'b0;
      writes_done++;
      last_progress = cycle;
    end

    if (mem_cfg_event.valid) begin
      int found;
      found = -1;
      for (int index = 0; index < event_expect.size(); index++) begin
        if ((found < 0) && (event_expect[index].err_class == mem_cfg_event.err_class) &&
            ({event_expect[index].line, 6'b0} == mem_cfg_event.addr)) begin
          found = index;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "unexpected event class %0d address %h", mem_cfg_event.err_class, mem_cfg_event.addr));
      end else begin
        // Several failed reads of one line may be open, so any of their entries matches
        if (mem_cfg_event.err_class == ERR_MEM_READ) begin
          int match;
          match = -1;
          foreach (read_err_entry[event_expect[found].line][index]) begin
            lhn_ras_event_t fields;
            fields = entry_fields(read_err_entry[event_expect[found].line][index]);
            if ((match < 0) && (mem_cfg_event.port == fields.port)
                && (mem_cfg_event.opcode == fields.opcode)
                && (mem_cfg_event.syndrome == 8'(read_err_resp[event_expect[found].line][index]))) begin
              match = index;
            end
          end
          if (match < 0) begin
            fail($sformatf("read error of line %h names port %0d opcode %0d syndrome %0d, no failed read's entry",
                           event_expect[found].line, mem_cfg_event.port, mem_cfg_event.opcode,
                           mem_cfg_event.syndrome));
          end else begin
            read_err_entry[event_expect[found].line].delete(match);
            read_err_resp[event_expect[found].line].delete(match);
          end
        end
        event_expect.delete(found);
      end
    end
  endtask

  // Writes allocated this cycle are older than a read of this cycle
  task automatic slice_accept();
    if (pipe_mem_wbb_alloc_valid) begin
      fill_t fill;
      if ((write_order[alloc_line].size() != 0) || line_write_open[alloc_line]) stacked_writes++;
      latest[alloc_line] = alloc_data;
      write_order[alloc_line].push_back(alloc_data);
      poison_order[alloc_line].push_back(alloc_poison);
      fill.slot   = mem_pipe_wbb_slot;
      fill.poison = alloc_poison;
      fill.beat   = 1'b0;
      fill.data   = alloc_data[DATA_WIDTH-1:0];
      fill.due    = 32'(cycle + 3 + below(4));
      fills.push_back(fill);
      fill.beat   = 1'b1;
      fill.poison = '0;
      fill.data   = alloc_data[2*DATA_WIDTH-1:DATA_WIDTH];
      fill.due    = fill.due + 32'(1 + below(2));
      fills.push_back(fill);
      writes_issued++;
    end

    if (trk_mem_wr_valid && mem_trk_wr_ready) begin
      if (!trk_mem_wr.beat) begin
        if ((write_order[trk_line].size() != 0) || line_write_open[trk_line]) stacked_writes++;
        latest[trk_line] = trk_data;
        write_order[trk_line].push_back(trk_data);
        poison_order[trk_line].push_back(trk_poison);
        trk_beat = 1;
      end else begin
        trk_beat  = 2;
        trk_entry = -1;
      end
      entry_beats[int'(trk_mem_wr.entry)]++;
    end

    if (pipe_mem_rd_valid) begin
      int entry;
      entry = int'(pipe_mem_rd.entry);
      entry_data[entry] = latest[entry_line[entry]];
      reads_issued++;
    end
  endtask

  task automatic slice_drive(input bit allow_reads, input bit allow_writes, input int line_lo,
                             input int line_span, input bit spread);
    pipe_mem_rd_valid        <= 1'b0;
    pipe_wbb_want <= 1'b0;
    pipe_mem_wbb_alloc_valid_next = 1'b0;
    da_mem_wbb_valid     <= 1'b0;
    trk_mem_buf_wr_ready <= chance(buf_ready_pct);
    dout_mem_ready       <= chance(dout_ready_pct);

    // Read for a free entry
    if (allow_reads && chance(read_choice)) begin
      int entry;
      int line;
      entry = free_entry();
      line  = pick_line(line_lo, line_span, spread);
      if ((trk_entry >= 0) && (trk_beat == 0) && (trk_line == line)) entry = -1;
      if (entry >= 0) begin
        lhn_mem_rd_req_t req;
        req.entry          = ENTRY_WIDTH'(entry);
        req.line_addr      = line_addr[line];
        req.dest           = chance(50) ? DEST_PORT : DEST_BUF;
        req.port.tgt_port  = PORT_ID_WIDTH'(below(NUM_PORTS));
        req.port.txn_id    = TXN_ID_WIDTH'(below(64));
        req.port.htid      = {Slice, ENTRY_WIDTH'(entry)};
        req.port.state     = chance(50) ? CS_E : CS_S;
        entry_busy[entry]  = 1'b1;
        entry_read[entry]  = 1'b1;
        entry_line[entry]  = line;
        entry_dest[entry]  = req.dest;
        entry_port[entry]  = req.port;
        entry_beats[entry] = 0;
        entry_done[entry]  = 1'b0;
        entry_resp[entry]  = '0;
        pipe_mem_rd_valid <= 1'b1;
        pipe_mem_rd       <= req;
      end
    end

    // Victim allocation, dropped as a replay when no room is advertised in its cycle
    if (allow_writes && chance(write_choice)) begin
      alloc_line = pick_line(line_lo, line_span, spread);
    end else begin
      alloc_line = -1;
    end
    if ((alloc_line >= 0) && !read_pending(alloc_line)) begin
      alloc_data   = rand_line();
      alloc_poison = chance(5) ? 4'(1 << below(4)) : 4'b0000;
      pipe_wbb_want           <= 1'b1;
      pipe_mem_wbb_alloc_line <= line_addr[alloc_line];
      pipe_mem_wbb_alloc_valid_next = 1'b1;
    end

    // Victim data, one beat per cycle
    begin
      int pick;
      pick = -1;
      for (int index = 0; index < fills.size(); index++) begin
        if ((pick < 0) && (64'(fills[index].due) <= cycle)) pick = index;
      end
      if (pick >= 0) begin
        lhn_wbb_fill_t beat;
        beat.slot   = fills[pick].slot;
        beat.beat   = fills[pick].beat;
        beat.poison = fills[pick].poison;
        beat.data   = fills[pick].data;
        fills.delete(pick);
        da_mem_wbb_valid <= 1'b1;
        da_mem_wbb       <= beat;
      end
    end

    // Tracker write, two beats back to back once accepted
    if (trk_mem_wr_valid && !trk_taken) begin
      trk_mem_wr_valid <= 1'b1;
    end else if (trk_entry >= 0) begin
      lhn_wbb_wr_t beat;
      beat.line_addr = line_addr[trk_line];
      beat.entry     = ENTRY_WIDTH'(trk_entry);
      beat.beat      = 1'(trk_beat);
      beat.poison    = (trk_beat == 0) ? trk_poison : 4'b0000;
      beat.data      = trk_data[trk_beat*DATA_WIDTH+:DATA_WIDTH];
      trk_mem_wr_valid <= 1'b1;
      trk_mem_wr       <= beat;
    end else if (allow_writes && chance(write_choice)) begin
      int entry;
      entry = free_entry();
      trk_mem_wr_valid <= 1'b0;
      trk_line = pick_line(line_lo, line_span, spread);
      if ((entry >= 0) && !read_pending(
              trk_line
          ) && !(pipe_mem_wbb_alloc_valid_next && (alloc_line == trk_line))) begin
        lhn_wbb_wr_t beat;
        trk_entry = entry;
        trk_data = rand_line();
        trk_poison = chance(5) ? 4'(1 << below(4)) : 4'b0000;
        trk_beat = 0;
        entry_busy[entry] = 1'b1;
        entry_read[entry] = 1'b0;
        entry_done[entry] = 1'b0;
        entry_beats[entry] = 0;
        writes_issued++;
        beat.line_addr = line_addr[trk_line];
        beat.entry     = ENTRY_WIDTH'(entry);
        beat.beat      = 1'b0;
        beat.poison    = trk_poison;
        beat.data      = trk_data[DATA_WIDTH-1:0];
        trk_mem_wr_valid <= 1'b1;
        trk_mem_wr       <= beat;
      end
    end else begin
      trk_mem_wr_valid <= 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stepping
  // ---------------------------------------------------------------------------

  bit trk_taken;

  task automatic step(input bit allow_reads, input bit allow_writes, input int line_lo,
                      input int line_span, input bit spread);
    @(posedge clk);
    cycle++;
    trk_taken = trk_mem_wr_valid && mem_trk_wr_ready;
    memory_accept();
    slice_observe();
    slice_accept();
    memory_drive();
    slice_drive(allow_reads, allow_writes, line_lo, line_span, spread);
    if (cycle > last_progress + 64'(WatchdogCycles)) begin
      fail($sformatf("watchdog: nothing completed for %0d cycles", WatchdogCycles));
      $fatal(1, "TEST FAILED");
    end
  endtask

  function automatic bit slice_idle();
    for (int entry = 0; entry < Entries; entry++) begin
      if (entry_busy[entry]) return 1'b0;
    end
    return (fills.size() == 0) && (trk_entry < 0) && !trk_mem_wr_valid;
  endfunction

  task automatic drain();
    int guard;
    guard = 0;
    while ((!slice_idle() || !mem_maint_idle || (mem_reads.size() != 0) || (mem_writes.size() != 0))
           && (guard < 20000)) begin
      step(1'b0, 1'b0, 0, 1, 1'b0);
      last_progress = cycle;
      guard++;
    end
    repeat (10) step(1'b0, 1'b0, 0, 1, 1'b0);
    if (!slice_idle() || !mem_maint_idle) fail("interface did not drain");
    if (!mem_maint_drained) fail("drain set not empty without a mark");
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    rng_q = 64'hA076_1D64_78BD_642F ^ 64'(seed);
    rst_n = 1'b0;
    init_done = 1'b0;
    pipe_mem_rd_valid = 1'b0;
    pipe_mem_rd = '0;
    pipe_wbb_want = 1'b0;
    pipe_mem_wbb_alloc_line = '0;
    da_mem_wbb_valid = 1'b0;
    da_mem_wbb = '0;
    trk_mem_wr_valid = 1'b0;
    trk_mem_wr = '0;
    trk_mem_buf_wr_ready = 1'b0;
    dout_mem_ready = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    b_valid = 1'b0;
    b = '0;
    cycle = 0;
    last_progress = 0;
    errors = 0;
    reads_issued = 0;
    reads_done = 0;
    read_errors = 0;
    writes_issued = 0;
    writes_done = 0;
    reads_out = 0;
    writes_out = 0;
    reads_out_max = 0;
    writes_out_max = 0;
    r_busy = 1'b0;
    b_busy = 1'b0;
    trk_entry = -1;
    trk_beat = 0;
    bad_pct = 0;
    spread_next = 0;
    stacked_writes = 0;

    for (int line = 0; line < Lines; line++) begin
      logic [LINE_ADDR_WIDTH-1:0] addr;
      do begin
        addr = {10'(rand32()), rand32()};
      end while (index_of.exists(
          addr
      ));
      line_addr[line]       = addr;
      index_of[addr]        = line;
      mem_store[line]       = rand_line();
      latest[line]          = mem_store[line];
      read_bad[line]        = (line < WorkLines) && (line % 7 == 3);
      write_bad[line]       = (line < WorkLines) && (line % 7 == 5);
      line_write_open[line] = 1'b0;
    end
    for (int id = 0; id < 256; id++) begin
      ar_open[id] = 1'b0;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      entry_busy[entry] = 1'b0;
      entry_read[entry] = 1'b0;
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Nothing may leave before initialization ends, even with work queued
    lat_min        = 1;
    lat_max        = 20;
    axi_ready_pct  = 100;
    resp_pct       = 100;
    buf_ready_pct  = 100;
    dout_ready_pct = 100;
    read_choice    = 100;
    write_choice   = 0;
    repeat (3) step(1'b1, 1'b0, 0, WorkLines, 1'b0);
    repeat (20) step(1'b0, 1'b0, 0, WorkLines, 1'b0);
    init_done <= 1'b1;
    drain();

    // Outstanding limits: long memory latency, 64 reads and 32 writes in flight
    lat_min      = 400;
    lat_max      = 420;
    read_choice  = 100;
    write_choice = 0;
    for (int op = 0; op < 200; op++) step(1'b1, 1'b0, ReadLimitBase, 64, 1'b1);
    drain();
    read_choice  = 0;
    write_choice = 100;
    for (int op = 0; op < 300; op++) step(1'b0, 1'b1, WriteLimitBase, 48, 1'b1);
    drain();
    if (reads_out_max != MEM_READS_MAX) begin
      fail($sformatf(
           "at most %0d reads were outstanding, expected %0d", reads_out_max, MEM_READS_MAX));
    end
    if (writes_out_max != MEM_WRITES_MAX) begin
      fail($sformatf(
           "at most %0d writes were outstanding, expected %0d", writes_out_max, MEM_WRITES_MAX));
    end
    $display("tb_mem_if: %0d reads and %0d writes outstanding at most", reads_out_max,
             writes_out_max);

    // Repeated writes of one line answered out of order, with reads of it in between
    lat_min       = 1;
    lat_max       = 120;
    axi_ready_pct = 60;
    resp_pct      = 80;
    read_choice   = 10;
    write_choice  = 60;
    for (int op = 0; op < 1500; op++) step(1'b1, 1'b1, HotLine, 2, 1'b0);
    drain();

    // Random traffic on a small working set with read and write errors
    bad_pct        = 60;
    lat_min        = 1;
    lat_max        = 80;
    axi_ready_pct  = 70;
    resp_pct       = 70;
    buf_ready_pct  = 70;
    dout_ready_pct = 70;
    read_choice    = 50;
    write_choice   = 30;
    for (int op = 0; op < ops_total; op++) step(1'b1, 1'b1, 0, WorkLines, 1'b0);
    drain();

    for (int line = 0; line < Lines; line++) begin
      if (mem_store[line] != latest[line]) fail($sformatf("line %0d ends with stale memory", line));
      if (write_order[line].size() != 0)
        fail($sformatf("line %0d has writes that never arrived", line));
    end
    if (event_expect.size() != 0)
      fail($sformatf("%0d expected events never seen", event_expect.size()));

    $display(
        "tb_mem_if: %0d reads (%0d failed), %0d line writes, %0d behind a pending write of their line",
        reads_done, read_errors, writes_issued, stacked_writes);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
