// -----------------------------------------------------------------------------
// tb_slc_data.sv
// SLC data array testbench with a byte-level array model
// -----------------------------------------------------------------------------

// Loop integers and records index arrays and fields narrower than themselves
/* verilator lint_off UNUSEDSIGNAL */

module tb_slc_data;
  import lhn_pkg::*;

  localparam logic [SLICE_ID_WIDTH-1:0] Slice = 2'd1;
  localparam int unsigned Rows = SLC_SETS * SLC_WAYS * BEATS_PER_LINE;
  localparam int unsigned Lines = 40;
  localparam int unsigned Ids = NUM_ENTRIES;
  localparam int unsigned Slots = WBB_LINES;
  localparam int unsigned ReadLatency = 4;
  localparam int unsigned WatchdogCycles = 2000;

  typedef enum int {
    INJ_NONE   = 0,
    INJ_SINGLE = 1,
    INJ_DOUBLE = 2
  } inject_e;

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
  int unsigned ready_pct;
  int unsigned read_pct;
  int unsigned write_pct;
  int          stall_bank;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("ops=%d", ops_total)) ops_total = 4000;
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("read_pct=%d", read_pct)) read_pct = 45;
    if (!$value$plusargs("write_pct=%d", write_pct)) write_pct = 45;
    if (!$value$plusargs("stall_bank=%d", stall_bank)) stall_bank = -1;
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

  function automatic logic [DATA_WIDTH-1:0] rand_beat();
    logic [DATA_WIDTH-1:0] value;
    for (int index = 0; index < DATA_WIDTH / 32; index++) begin
      value[index*32+:32] = rand32();
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  lhn_slice_cfg_t                   cfg;
  logic                             pipe_da_req_valid;
  lhn_da_req_t                      pipe_da_req;
  logic [NUM_BANKS-1:0]             da_pipe_space;
  logic [NUM_BANKS-1:0]             da_trk_space_freed;
  logic                             trk_da_wr_valid;
  lhn_da_wr_t                       trk_da_wr;
  logic                             da_trk_wr_ready;
  logic                             da_trk_wr_done_valid;
  logic           [ENTRY_WIDTH-1:0] da_trk_wr_done_entry;
  logic                             da_trk_buf_wr_valid;
  lhn_buf_wr_t                      da_trk_buf_wr;
  logic                             da_trk_rd_done_valid;
  logic           [ENTRY_WIDTH-1:0] da_trk_rd_done_entry;
  logic                             da_mem_wbb_valid;
  lhn_wbb_fill_t                    da_mem_wbb;
  logic                             da_dout_valid;
  lhn_dat_t                         da_dout;
  logic                             dout_da_ready;
  lhn_ras_event_t                   da_cfg_corr_event;
  lhn_ras_event_t                   da_cfg_uncorr_event;
  logic             [ENTRY_WIDTH-1:0] da_trk_evt_entry;
  lhn_ras_event_t                   trk_da_evt_fill;
  logic                             da_cfg_inj_done;

  lhn_slc_data u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .strap_slice_id      (Slice),
      .cfg_da_cfg          (cfg),
      .pipe_da_req_valid   (pipe_da_req_valid),
      .pipe_da_req         (pipe_da_req),
      .da_pipe_space       (da_pipe_space),
      .da_trk_space_freed  (da_trk_space_freed),
      .trk_da_wr_valid     (trk_da_wr_valid),
      .trk_da_wr           (trk_da_wr),
      .da_trk_wr_ready     (da_trk_wr_ready),
      .da_trk_wr_done_valid(da_trk_wr_done_valid),
      .da_trk_wr_done_entry(da_trk_wr_done_entry),
      .da_trk_buf_wr_valid (da_trk_buf_wr_valid),
      .da_trk_buf_wr       (da_trk_buf_wr),
      .da_trk_rd_done_valid(da_trk_rd_done_valid),
      .da_trk_rd_done_entry(da_trk_rd_done_entry),
      .da_mem_wbb_valid    (da_mem_wbb_valid),
      .da_mem_wbb          (da_mem_wbb),
      .da_dout_valid       (da_dout_valid),
      .da_dout             (da_dout),
      .dout_da_ready       (dout_da_ready),
      .da_trk_evt_entry    (da_trk_evt_entry),
      .trk_da_evt_fill     (trk_da_evt_fill),
      .da_cfg_corr_event   (da_cfg_corr_event),
      .da_cfg_uncorr_event (da_cfg_uncorr_event),
      .da_cfg_inj_done     (da_cfg_inj_done)
  );

  // Tracker stand-in for the request fields of the entry named by an event
  function automatic logic [PA_WIDTH-1:0] fill_addr(input int entry);
    return PA_WIDTH'(64'h0000_5A00_0000 + 64'(entry) * 64);
  endfunction

  function automatic logic [PORT_ID_WIDTH-1:0] fill_port(input int entry);
    return PORT_ID_WIDTH'(entry % NUM_PORTS);
  endfunction

  function automatic lhn_opcode_e fill_opcode(input int entry);
    return lhn_opcode_e'(entry % 10);
  endfunction

  always_comb begin
    trk_da_evt_fill        = '0;
    trk_da_evt_fill.addr   = fill_addr(int'(da_trk_evt_entry));
    trk_da_evt_fill.port   = fill_port(int'(da_trk_evt_entry));
    trk_da_evt_fill.opcode = fill_opcode(int'(da_trk_evt_entry));
  end

  // ---------------------------------------------------------------------------
  // Array model
  // ---------------------------------------------------------------------------

  // Per row: data, per-word poison, per-word injected error, per-word data known
  logic    [    DATA_WIDTH-1:0] model_data  [ Rows];
  logic    [WORDS_PER_BEAT-1:0] model_poison[ Rows];
  inject_e                      model_inject[ Rows] [WORDS_PER_BEAT];
  logic    [WORDS_PER_BEAT-1:0] model_known [ Rows];

  logic    [ SLC_SET_WIDTH-1:0] line_set    [Lines];
  logic    [ SLC_WAY_WIDTH-1:0] line_way    [Lines];

  // ---------------------------------------------------------------------------
  // Reference code
  // ---------------------------------------------------------------------------

  // A lane holds {check, poison, data}, with the columns of the shared
  // reference code and poison as code data bit 64
  localparam int unsigned CodeDataBits = WORD_WIDTH + 1;
  localparam int unsigned CodeCheckBits = 8;
  localparam int unsigned LaneBits = CodeDataBits + CodeCheckBits;

  logic [CodeCheckBits-1:0] code_column[LaneBits];

  initial begin
    lhn_tb_secded_pkg::lhn_tb_hsiao code;
    code = new(CodeDataBits, CodeCheckBits);
    foreach (code_column[index]) code_column[index] = CodeCheckBits'(code.column[index]);
  end

  function automatic logic [LaneBits-1:0] code_lane(input logic [WORD_WIDTH-1:0] data,
                                                    input logic poison);
    logic [ CodeDataBits-1:0] payload;
    logic [CodeCheckBits-1:0] check;
    payload = {poison, data};
    check   = '0;
    for (int index = 0; index < CodeDataBits; index++) begin
      if (payload[index]) check ^= code_column[index];
    end
    return {check, payload};
  endfunction

  function automatic logic [CodeCheckBits-1:0] code_syndrome(input logic [LaneBits-1:0] flip);
    logic [CodeCheckBits-1:0] syndrome;
    syndrome = '0;
    for (int index = 0; index < LaneBits; index++) begin
      if (flip[index]) syndrome ^= code_column[index];
    end
    return syndrome;
  endfunction

  function automatic int row_of(input logic [SLC_SET_WIDTH-1:0] set,
                                input logic [SLC_WAY_WIDTH-1:0] way, input logic beat);
    return int'({set, way, beat});
  endfunction

  typedef struct packed {
    lhn_err_class_e             err_class;
    logic [SLC_SET_WIDTH-1:0]   set;
    logic [SLC_WAY_WIDTH-1:0]   way;
    logic [RAS_EXTRA_WIDTH-1:0] extra;
    logic [CodeCheckBits-1:0]   syndrome;
    int                         entry;
  } event_t;

  event_t event_expect[$];

  // A beat read counts each word in error in its class and names the lowest
  // one. Injection inverts data bit 0, and bit 1 as well for a double error.
  // The record names the entry that caused the read, a merge's write entry included
  task automatic expect_read_event(input int row, input logic [SLC_SET_WIDTH-1:0] set,
                                   input logic [SLC_WAY_WIDTH-1:0] way, input int entry);
    int singles;
    int doubles;
    singles = 0;
    doubles = 0;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      if (model_inject[row][word] == INJ_SINGLE) singles++;
      if (model_inject[row][word] == INJ_DOUBLE) doubles++;
    end
    if (doubles != 0) begin
      event_expect.push_back('{ERR_DATA_UNCORR, set, way, RAS_EXTRA_WIDTH'(doubles - 1),
                               code_syndrome(LaneBits'(3)), entry});
    end
    if (singles != 0) begin
      event_expect.push_back('{ERR_DATA_CORR, set, way, RAS_EXTRA_WIDTH'(singles - 1),
                               code_syndrome(LaneBits'(1)), entry});
    end
  endtask

  task automatic check_event(input lhn_ras_event_t record);
    int found;
    found = -1;
    events_seen++;
    for (int index = 0; index < event_expect.size(); index++) begin
      if ((found < 0) && (event_expect[index].err_class == record.err_class) &&
          (SF_SET_WIDTH'(event_expect[index].set) == record.set) &&
          (SF_WAY_WIDTH'(event_expect[index].way) == record.way)) begin
        found = index;
      end
    end
    if (found < 0) begin
      fail($sformatf("unexpected event class %0d set %0d way %0d syndrome %h", record.err_class,
                     record.set, record.way, record.syndrome));
    end else begin
      if ((record.extra != event_expect[found].extra) ||
          (record.syndrome != 8'(event_expect[found].syndrome))) begin
        fail($sformatf("event class %0d extra %0d syndrome %h, expected extra %0d syndrome %h",
                       record.err_class, record.extra, record.syndrome, event_expect[found].extra,
                       event_expect[found].syndrome));
      end
      if ((record.addr != fill_addr(event_expect[found].entry)) ||
          (record.port != fill_port(event_expect[found].entry)) ||
          (record.opcode != fill_opcode(event_expect[found].entry))) begin
        fail($sformatf("event class %0d set %0d way %0d names addr %h port %0d opcode %0d, expected entry %0d",
                       record.err_class, record.set, record.way, record.addr, record.port,
                       record.opcode, event_expect[found].entry));
      end
      event_expect.delete(found);
    end
  endtask

  // Apply one accepted write beat to the model
  task automatic model_write(input lhn_da_wr_t beat);
    int                        row;
    logic [      BE_WIDTH-1:0] covered;
    logic [WORDS_PER_BEAT-1:0] full;
    logic [WORDS_PER_BEAT-1:0] any;
    bit                        merge;
    row = row_of(beat.set, beat.way, beat.beat);
    covered = beat.data.valid | beat.data.written;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      full[word] = &covered[word*8+:8];
      any[word]  = |covered[word*8+:8];
    end
    merge = (any & ~full) != '0;
    if (merge) expect_read_event(row, beat.set, beat.way, int'(beat.entry));
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      bit old_bad;
      old_bad = model_poison[row][word] || (model_inject[row][word] == INJ_DOUBLE);
      if (model_inject[row][word] == INJ_DOUBLE) model_known[row][word] = 1'b0;
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        if (covered[word*8+byte_index]) begin
          model_data[row][(word*8+byte_index)*8+:8] = beat.data.data[(word*8+byte_index)*8+:8];
        end
      end
      if (full[word]) begin
        model_poison[row][word] = beat.data.poison[word];
        model_inject[row][word] = INJ_NONE;
        model_known[row][word]  = 1'b1;
      end else if (merge) begin
        model_poison[row][word] = old_bad || (any[word] && beat.data.poison[word]);
        model_inject[row][word] = INJ_NONE;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Outstanding reads
  // ---------------------------------------------------------------------------

  typedef enum int {
    KIND_PORT = 0,
    KIND_BUF  = 1,
    KIND_WBB  = 2
  } kind_e;

  bit                                   id_busy          [  Ids];
  kind_e                                id_kind          [  Ids];
  lhn_port_dest_t                       id_port          [  Ids];
  logic            [    DATA_WIDTH-1:0] id_data          [  Ids] [BEATS_PER_LINE];
  logic            [WORDS_PER_BEAT-1:0] id_poison        [  Ids] [BEATS_PER_LINE];
  logic            [WORDS_PER_BEAT-1:0] id_known         [  Ids] [BEATS_PER_LINE];
  int unsigned                          id_beats         [  Ids];
  bit                                   slot_busy        [Slots];
  int                                   slot_id          [Slots];
  int                                   write_id_line    [  Ids];
  int                                   id_bank          [  Ids];

  longint unsigned                      cycle;
  longint unsigned                      last_progress;
  int unsigned                          errors;
  int unsigned                          reads_issued;
  int unsigned                          reads_done;
  int unsigned                          writes_issued;
  int unsigned                          writes_done;
  int unsigned                          merges;
  int unsigned                          poisoned_beats;
  int unsigned                          events_seen;
  int                                   latency_id;
  longint unsigned                      latency_start;
  int                                   latency_measured;

  // Bank stall: requester reads of one bank wait out long stretches of DAT
  // out back-pressure, while reads and writes of the other banks go on
  bit                                   stall_on;
  int unsigned                          stall_left;
  int unsigned                          stall_windows;
  int unsigned                          stall_other_done;
  int unsigned                          stall_bank_waits;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  function automatic bit stalled_bank_waiting();
    for (int id = 0; id < Ids; id++) begin
      if (id_busy[id] && (id_kind[id] == KIND_PORT) && (id_bank[id] == stall_bank)) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic count_other_bank(input int id);
    if ((stall_bank >= 0) && (stall_left != 0) && (id_bank[id] != stall_bank) &&
        stalled_bank_waiting()) begin
      stall_other_done++;
    end
  endtask

  // A line of the stalled bank or of another bank, for the stall test
  function automatic int pick_line(input bit in_stalled_bank);
    int line;
    for (int tries = 0; tries < 64; tries++) begin
      line = below(Lines);
      if ((int'(line_set[line][BANK_WIDTH-1:0]) == stall_bank) == in_stalled_bank) return line;
    end
    return line;
  endfunction

  function automatic int free_id();
    int free[$];
    for (int id = 0; id < Ids; id++) begin
      if (!id_busy[id]) free.push_back(id);
    end
    return (free.size() == 0) ? -1 : free[below(free.size())];
  endfunction

  function automatic int free_slot();
    int free[$];
    for (int slot = 0; slot < Slots; slot++) begin
      if (!slot_busy[slot]) free.push_back(slot);
    end
    return (free.size() == 0) ? -1 : free[below(free.size())];
  endfunction

  task automatic snapshot(input int id, input int line);
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      int row;
      row = row_of(line_set[line], line_way[line], 1'(beat));
      id_data[id][beat] = model_data[row];
      id_known[id][beat] = model_known[row];
      id_poison[id][beat] = model_poison[row];
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        if (model_inject[row][word] == INJ_DOUBLE) begin
          id_poison[id][beat][word] = 1'b1;
          id_known[id][beat][word]  = 1'b0;
        end
      end
      expect_read_event(row, line_set[line], line_way[line], id);
    end
    id_beats[id] = 0;
  endtask

  task automatic compare_beat(input int id, input logic beat, input logic [DATA_WIDTH-1:0] data,
                              input logic [WORDS_PER_BEAT-1:0] poison, input string what);
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      if (id_known[id][beat][word] && !id_poison[id][beat][word] &&
          (data[word*WORD_WIDTH+:WORD_WIDTH] !== id_data[id][beat][word*WORD_WIDTH+:WORD_WIDTH])) begin
        fail($sformatf(
             "%s id %0d beat %0d word %0d data %h, expected %h",
             what,
             id,
             beat,
             word,
             data[word*WORD_WIDTH+:WORD_WIDTH],
             id_data[id][beat][word*WORD_WIDTH+:WORD_WIDTH]
             ));
      end
    end
    if (poison !== id_poison[id][beat]) begin
      fail($sformatf(
           "%s id %0d beat %0d poison %b, expected %b", what, id, beat, poison, id_poison[id][beat]
           ));
    end
    if (poison != '0) poisoned_beats++;
  endtask

  // ---------------------------------------------------------------------------
  // Output checks
  // ---------------------------------------------------------------------------

  task automatic check_outputs();
    if (da_dout_valid && dout_da_ready) begin
      int id;
      id = int'(da_dout.htid[ENTRY_WIDTH-1:0]);
      if (!id_busy[id] || (id_kind[id] != KIND_PORT)) begin
        fail($sformatf("requester beat for idle id %0d", id));
      end else begin
        if ((da_dout.opcode != DAT_READ) || (da_dout.tgt_port != id_port[id].tgt_port) ||
            (da_dout.txn_id != id_port[id].txn_id) || (da_dout.state != id_port[id].state) ||
            (da_dout.htid != id_port[id].htid) || (da_dout.be != '1) || da_dout.resp_err) begin
          fail($sformatf("requester beat header wrong for id %0d", id));
        end
        if (da_dout.beat != 1'(id_beats[id])) fail($sformatf("id %0d beat out of order", id));
        if (da_dout.poison !== (id_poison[id][da_dout.beat] != '0)) begin
          fail($sformatf(
               "id %0d beat %0d poison %0b, expected words %b",
               id,
               da_dout.beat,
               da_dout.poison,
               id_poison[id][da_dout.beat]
               ));
        end
        compare_beat(id, da_dout.beat, da_dout.data, id_poison[id][da_dout.beat], "port");
        if (latency_id == id && id_beats[id] == 0) begin
          latency_measured = int'(cycle - latency_start);
        end
        id_beats[id]++;
        if (id_beats[id] == BEATS_PER_LINE) begin
          id_busy[id] = 1'b0;
          reads_done++;
          last_progress = cycle;
        end
      end
    end

    if (da_trk_buf_wr_valid) begin
      int id;
      id = int'(da_trk_buf_wr.entry);
      if (!id_busy[id] || (id_kind[id] != KIND_BUF)) begin
        fail($sformatf("buffer beat for idle id %0d", id));
      end else begin
        if ((da_trk_buf_wr.mode != BUF_FILL) || (da_trk_buf_wr.be != '1)) begin
          fail($sformatf("buffer beat header wrong for id %0d", id));
        end
        if (da_trk_buf_wr.beat != 1'(id_beats[id])) fail($sformatf("id %0d beat out of order", id));
        compare_beat(id, da_trk_buf_wr.beat, da_trk_buf_wr.data, da_trk_buf_wr.poison, "buffer");
        id_beats[id]++;
      end
    end

    if (da_trk_rd_done_valid) begin
      int id;
      id = int'(da_trk_rd_done_entry);
      if (!id_busy[id] || (id_kind[id] != KIND_BUF) || (id_beats[id] != BEATS_PER_LINE)) begin
        fail($sformatf("read done for id %0d before its beats", id));
      end
      count_other_bank(id);
      id_busy[id] = 1'b0;
      reads_done++;
      last_progress = cycle;
    end

    if (da_mem_wbb_valid) begin
      int slot;
      int id;
      slot = int'(da_mem_wbb.slot);
      id   = slot_id[slot];
      if (!slot_busy[slot]) begin
        fail($sformatf("write-back beat for idle slot %0d", slot));
      end else begin
        if (da_mem_wbb.beat != 1'(id_beats[id]))
          fail($sformatf("slot %0d beat out of order", slot));
        compare_beat(id, da_mem_wbb.beat, da_mem_wbb.data, da_mem_wbb.poison, "write-back");
        id_beats[id]++;
        if (id_beats[id] == BEATS_PER_LINE) begin
          count_other_bank(id);
          id_busy[id]     = 1'b0;
          slot_busy[slot] = 1'b0;
          reads_done++;
          last_progress = cycle;
        end
      end
    end

    if (da_trk_wr_done_valid) begin
      int id;
      id = int'(da_trk_wr_done_entry);
      if (!id_busy[id] || (write_id_line[id] < 0) || (id_beats[id] != BEATS_PER_LINE)) begin
        fail($sformatf("write done for id %0d without its line", id));
      end
      count_other_bank(id);
      id_busy[id]       = 1'b0;
      write_id_line[id] = -1;
      writes_done++;
      last_progress = cycle;
    end

    if (sweep_active && da_cfg_corr_event.valid) sweep_events.push_back(da_cfg_corr_event);
    if (sweep_active && da_cfg_uncorr_event.valid) sweep_events.push_back(da_cfg_uncorr_event);
    if (sweep_active && da_dout_valid && dout_da_ready && !da_dout.beat) begin
      sweep_word0  = da_dout.data[WORD_WIDTH-1:0];
      sweep_poison = da_dout.poison;
    end

    if (da_cfg_uncorr_event.valid && !ignore_events) check_event(da_cfg_uncorr_event);
    if (da_cfg_corr_event.valid && !ignore_events) check_event(da_cfg_corr_event);
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Masks of the last directed write, for locating the injected lane
  logic           [  BE_WIDTH-1:0] first_beat_cover;
  logic           [  BE_WIDTH-1:0] second_beat_cover;
  bit                              inject_seen;
  bit                              data_armed_before;
  bit                              load_pulse_next;
  bit                              clean_write;
  bit                              write_steady;
  bit                              poison_word0;
  bit                              ignore_events;
  int                              read_force_line;
  int unsigned                     poison_flip;
  bit                              sweep_active;
  lhn_ras_event_t                  sweep_events      [$];
  logic           [WORD_WIDTH-1:0] sweep_word0;
  logic                            sweep_poison;

  initial begin
    inject_seen       = 1'b0;
    data_armed_before = 1'b0;
    load_pulse_next   = 1'b0;
    clean_write       = 1'b0;
    write_steady      = 1'b0;
    poison_word0      = 1'b0;
    ignore_events     = 1'b0;
    read_force_line   = -1;
    sweep_active      = 1'b0;
    if (!$value$plusargs("poison_flip=%d", poison_flip)) poison_flip = 0;
  end

  always @(posedge clk) begin
    if (trk_da_wr_valid && da_trk_wr_ready) begin
      if (!trk_da_wr.beat) first_beat_cover <= trk_da_wr.data.valid | trk_da_wr.data.written;
      else second_beat_cover <= trk_da_wr.data.valid | trk_da_wr.data.written;
    end
    if (da_cfg_inj_done) inject_seen <= 1'b1;
  end

  // Arming model, kept from the dones. An arming takes the first code word written under it
  // and no other. A load pulse starts a new one although PENDING stays set, and an injection in
  // the pulse cycle counts for the new arming.
  logic armed_now;
  logic arming_used;
  logic arming_open;
  logic used_before;
  logic load_before;
  logic open_before;

  assign armed_now   = cfg.inj_arm && (cfg.inj_array == INJ_DATA);
  assign arming_used = data_armed_before && ((used_before && !load_before) || da_cfg_inj_done);
  assign arming_open = armed_now && (!arming_used || cfg.inj_load);

  initial begin
    used_before = 1'b0;
    load_before = 1'b0;
    open_before = 1'b0;
  end

  always @(posedge clk) begin
    if (rst_n && da_cfg_inj_done && !data_armed_before) begin
      fail("injection made while unarmed");
    end else if (rst_n && da_cfg_inj_done && !open_before) begin
      fail("second injection under one arming, without a load pulse");
    end
    data_armed_before <= armed_now;
    used_before       <= arming_used;
    load_before       <= cfg.inj_load;
    open_before       <= arming_open;
  end

  // DOUBLE of the last two cycles, kept at a done for the injection's cycle and the one before
  logic [1:0] double_history;
  logic       double_made;
  logic       double_before_made;

  always @(posedge clk) begin
    if (da_cfg_inj_done) begin
      double_made        <= double_history[0];
      double_before_made <= double_history[1];
    end
    double_history <= {double_history[0], cfg.inj_double};
  end

  // Beat writes to the banks, each with the arming and DOUBLE of its cycle, and the cycles of
  // the arming's rise and of every done. Counted here, as step() counts its cycles in a process
  // of its own at the same edge.
  typedef struct {
    longint unsigned when;
    int              bank;
    bit              armed;
    bit              double;
  } bank_write_t;

  bit              record_writes;
  bank_write_t     bank_writes    [$];
  longint unsigned done_cycles    [$];
  longint unsigned load_cycles    [$];
  longint unsigned arming_rose;
  longint unsigned monitor_cycle;

  initial begin
    record_writes = 1'b0;
    monitor_cycle = 0;
  end

  logic [NUM_BANKS-1:0] bank_pops;
  assign bank_pops = u_dut.write_pop;

  always @(posedge clk) begin
    monitor_cycle <= monitor_cycle + 1;
    if (record_writes) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (bank_pops[bank]) begin
          bank_writes.push_back('{monitor_cycle, bank, armed_now, cfg.inj_double});
        end
      end
      if (armed_now && !data_armed_before) arming_rose <= monitor_cycle;
      if (da_cfg_inj_done) done_cycles.push_back(monitor_cycle);
      if (cfg.inj_load) load_cycles.push_back(monitor_cycle);
    end
  end

  // Write sequencer state: the line being written and its next beat
  int         write_line;
  int         write_id;
  lhn_da_wr_t write_next;
  bit         write_taken;

  function automatic lhn_da_wr_t make_beat(input int line, input int id, input int beat,
                                           input int mode);
    lhn_da_wr_t                value;
    logic       [BE_WIDTH-1:0] covered;
    logic       [BE_WIDTH-1:0] split;
    value.set = line_set[line];
    value.way = line_way[line];
    value.entry = ENTRY_WIDTH'(id);
    value.beat = 1'(beat);
    value.data.data = rand_beat();
    unique case (mode)
      0: covered = '1;
      1: begin
        covered = '0;
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          if (chance(50)) covered[word*8+:8] = '1;
        end
        if (covered == '0) covered[below(WORDS_PER_BEAT)*8+:8] = '1;
      end
      2: covered = BE_WIDTH'(rand32() & rand32());
      3: covered = BE_WIDTH'(rand32() | rand32());
      default: covered = '0;
    endcase
    split = BE_WIDTH'(rand32());
    value.data.valid = covered & split;
    value.data.written = covered & (~split | BE_WIDTH'(rand32()));
    value.data.poison = '0;
    if (poison_word0) begin
      value.data.poison = 4'b0001;
    end else if (!clean_write && chance(8)) begin
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        value.data.poison[word] = (|covered[word*8+:8]) && chance(50);
      end
    end
    return value;
  endfunction

  task automatic start_write(input int line, input int id, input int mode);
    write_line        = line;
    write_id          = id;
    id_busy[id]       = 1'b1;
    id_beats[id]      = 0;
    write_id_line[id] = line;
    id_bank[id]       = int'(line_set[line][BANK_WIDTH-1:0]);
    write_next        = make_beat(line, id, 0, mode);
    writes_issued++;
  endtask

  int write_mode;

  task automatic drive_inputs(input bit allow_reads, input bit allow_writes, input int force_mode);
    pipe_da_req_valid <= 1'b0;
    dout_da_ready     <= chance(ready_pct);
    if (stall_on) begin
      if (stall_left != 0) begin
        stall_left--;
        dout_da_ready <= 1'b0;
        if (stalled_bank_waiting()) stall_bank_waits++;
      end else if (chance(4)) begin
        stall_left = 20 + below(60);
        stall_windows++;
        dout_da_ready <= 1'b0;
      end
    end

    // Reads only to a bank that advertised space. The space seen here is one cycle old, so a
    // bank that takes a read in this cycle gets no other in the next.
    if (allow_reads && chance(read_pct)) begin
      int id;
      int line;
      id   = free_id();
      line = (read_force_line >= 0) ? read_force_line : below(Lines);
      if ((stall_bank >= 0) && (read_force_line < 0)) line = pick_line(chance(25));
      if ((id >= 0) && da_pipe_space[line_set[line][BANK_WIDTH-1:0]] &&
          !(pipe_da_req_valid && (pipe_da_req.set[BANK_WIDTH-1:0] == line_set[line][BANK_WIDTH-1:0]))) begin
        lhn_da_req_t req;
        int          slot;
        req.op            = DA_READ;
        req.set           = line_set[line];
        req.way           = line_way[line];
        req.entry         = ENTRY_WIDTH'(id);
        req.wbb_slot      = '0;
        req.port.tgt_port = PORT_ID_WIDTH'(below(NUM_PORTS));
        req.port.txn_id   = TXN_ID_WIDTH'(below(64));
        req.port.htid     = {Slice, ENTRY_WIDTH'(id)};
        req.port.state    = chance(50) ? CS_S : CS_E;
        slot              = free_slot();
        unique case (below(
            3
        ))
          0: req.dest = DEST_PORT;
          1: req.dest = DEST_BUF;
          default: req.dest = (slot >= 0) ? DEST_WBB : DEST_BUF;
        endcase
        if ((latency_id == -2) || (read_force_line >= 0)) req.dest = DEST_PORT;
        if ((stall_bank >= 0) && (latency_id != -2) && (read_force_line < 0)) begin
          if (int'(line_set[line][BANK_WIDTH-1:0]) == stall_bank) begin
            req.dest = DEST_PORT;
          end else if (req.dest == DEST_PORT) begin
            req.dest = DEST_BUF;
          end
        end
        if (req.dest == DEST_WBB) begin
          req.wbb_slot    = WBB_SLOT_WIDTH'(slot);
          slot_busy[slot] = 1'b1;
          slot_id[slot]   = id;
        end
        id_busy[id] = 1'b1;
        id_kind[id] = (req.dest == DEST_PORT) ? KIND_PORT : ((req.dest == DEST_BUF) ? KIND_BUF : KIND_WBB);
        id_port[id] = req.port;
        id_bank[id] = int'(line_set[line][BANK_WIDTH-1:0]);
        snapshot(id, line);
        pipe_da_req_valid <= 1'b1;
        pipe_da_req       <= req;
        reads_issued++;
        if (latency_id == -2) begin
          latency_id    = id;
          latency_start = cycle + 1;
        end
      end
    end

    // One line at a time from the tracker, both beats in order with random gaps
    if (trk_da_wr_valid && !write_taken) begin
      trk_da_wr_valid <= 1'b1;
    end else if (write_id >= 0) begin
      trk_da_wr_valid <= chance(70) || write_steady;
      trk_da_wr       <= write_next;
    end else if (allow_writes && chance(write_pct) && (free_id() >= 0)) begin
      int line;
      write_mode = (force_mode >= 0) ? force_mode : below(5);
      line = below(Lines);
      if ((stall_bank >= 0) && (force_mode < 0)) begin
        line = pick_line(chance(50));
        if (int'(line_set[line][BANK_WIDTH-1:0]) == stall_bank) write_mode = 2 + below(2);
      end
      if ((write_mode == 2) || (write_mode == 3)) merges++;
      start_write(line, free_id(), write_mode);
      trk_da_wr_valid <= chance(70);
      trk_da_wr       <= write_next;
    end else begin
      trk_da_wr_valid <= 1'b0;
    end
  endtask

  // Model updates for what the design took at this edge: reads ahead of writes
  task automatic accept_inputs();
    write_taken = trk_da_wr_valid && da_trk_wr_ready;
    if (write_taken) begin
      model_write(trk_da_wr);
      id_beats[int'(trk_da_wr.entry)]++;
      if (trk_da_wr.beat) begin
        write_id = -1;
      end else begin
        write_next = make_beat(write_line, write_id, 1, write_mode);
      end
    end
  endtask

  task automatic step(input bit allow_reads, input bit allow_writes, input int force_mode);
    // The load pulse is driven here alone, once a cycle, because one simulator dropped the
    // second of two nonblocking writes to the field in one time step
    cfg.inj_load <= load_pulse_next;
    load_pulse_next = 1'b0;

    @(posedge clk);
    cycle++;
    check_outputs();
    accept_inputs();
    drive_inputs(allow_reads, allow_writes, force_mode);
    if (cycle > last_progress + 64'(WatchdogCycles)) begin
      fail($sformatf("watchdog: nothing completed for %0d cycles", WatchdogCycles));
      $fatal(1, "TEST FAILED");
    end
  endtask

  function automatic bit idle();
    for (int id = 0; id < Ids; id++) begin
      if (id_busy[id]) return 1'b0;
    end
    return !trk_da_wr_valid && (write_id < 0);
  endfunction

  task automatic drain();
    int guard;
    guard = 0;
    while (!idle() && (guard < 5000)) begin
      step(1'b0, 1'b0, -1);
      guard++;
    end
    repeat (8) step(1'b0, 1'b0, -1);
    if (!idle()) fail("array did not drain");
  endtask

  // Directed write of one whole line with fixed masks
  task automatic write_line_now(input int line, input int mode);
    int id;
    id = free_id();
    write_mode = mode;
    start_write(line, id, mode);
    step(1'b0, 1'b0, -1);
    while (write_id >= 0 || trk_da_wr_valid) step(1'b0, 1'b0, -1);
  endtask

  // ---------------------------------------------------------------------------
  // Codeword sweep
  // ---------------------------------------------------------------------------

  // Line 0 sits in bank 0. Its first word is read once with the given bits of
  // the stored lane flipped, and the array is then restored.
  task automatic read_flipped(input logic [LaneBits-1:0] flip, input bit uncorrectable);
    int                                row;
    int                                macro_row;
    logic        [BEAT_CODE_WIDTH-1:0] stored;
    logic                              saved_poison;
    logic                              saved_known;
    int unsigned                       reads_before;
    row = row_of(line_set[0], line_way[0], 1'b0);
    macro_row = int'({line_set[0][SLC_SET_WIDTH-1:BANK_WIDTH], line_way[0], 1'b0});
    stored = u_dut.g_bank[0].u_ram.g_flop.memory_q[macro_row];
    saved_poison = model_poison[row][0];
    saved_known = model_known[row][0];
    u_dut.g_bank[0].u_ram.g_flop.memory_q[macro_row] = stored ^ BEAT_CODE_WIDTH'(flip);
    if (uncorrectable) begin
      model_poison[row][0] = 1'b1;
      model_known[row][0]  = 1'b0;
    end
    sweep_events.delete();
    sweep_word0     = 'x;
    sweep_poison    = 1'bx;
    read_force_line = 0;
    reads_before    = reads_issued;
    while (reads_issued == reads_before) step(1'b1, 1'b0, -1);
    read_force_line = -1;
    drain();
    model_poison[row][0] = saved_poison;
    model_known[row][0] = saved_known;
    u_dut.g_bank[0].u_ram.g_flop.memory_q[macro_row] = stored;
  endtask

  task automatic expect_sweep_event(input lhn_err_class_e err_class,
                                    input logic [CodeCheckBits-1:0] syndrome, input string what);
    if (sweep_events.size() != 1) begin
      fail($sformatf("%s: %0d events, expected one", what, sweep_events.size()));
    end else if ((sweep_events[0].err_class != err_class) ||
                 (sweep_events[0].syndrome != syndrome)) begin
      fail($sformatf(
           "%s: event class %0d syndrome %h, expected class %0d syndrome %h",
           what,
           sweep_events[0].err_class,
           sweep_events[0].syndrome,
           err_class,
           syndrome
           ));
    end
  endtask

  // Every single-bit error of the first word, and every bit paired with another
  task automatic codeword_sweep(input bit poisoned);
    int                     row;
    logic  [WORD_WIDTH-1:0] word0;
    string                  kind;
    kind         = poisoned ? "poisoned word" : "clean word";
    clean_write  = 1'b1;
    poison_word0 = poisoned;
    write_line_now(0, 0);
    drain();
    clean_write  = 1'b0;
    poison_word0 = 1'b0;

    // Stored lanes against the reference code
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      logic [BEAT_CODE_WIDTH-1:0] stored;
      row = row_of(line_set[0], line_way[0], 1'(beat));
      stored = u_dut.g_bank[0].u_ram.g_flop.memory_q[int'({
        line_set[0][SLC_SET_WIDTH-1:BANK_WIDTH], line_way[0], 1'(beat)
      })];
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        logic [LaneBits-1:0] expected;
        expected = code_lane(model_data[row][word*WORD_WIDTH+:WORD_WIDTH], model_poison[row][word]);
        if (stored[word*WORD_CODE_WIDTH+:LaneBits] !== expected) begin
          fail($sformatf(
               "%s: beat %0d word %0d stored %h, reference %h",
               kind,
               beat,
               word,
               stored[word*WORD_CODE_WIDTH+:LaneBits],
               expected
               ));
        end
      end
    end
    row   = row_of(line_set[0], line_way[0], 1'b0);
    word0 = model_data[row][WORD_WIDTH-1:0];
    if (model_poison[row][0] != poisoned) fail($sformatf("%s: model poison wrong", kind));

    ignore_events = 1'b1;
    sweep_active  = 1'b1;
    ready_pct     = 100;
    read_pct      = 100;

    for (int position = 0; position < LaneBits; position++) begin
      string what;
      what = $sformatf("%s, bit %0d flipped", kind, position);
      read_flipped(LaneBits'(1) << position, 1'b0);
      expect_sweep_event(ERR_DATA_CORR, code_syndrome(LaneBits'(1) << position), what);
      if ((sweep_word0 !== word0) || (sweep_poison !== poisoned)) begin
        fail($sformatf(
             "%s: word %h poison %b, expected %h poison %b",
             what,
             sweep_word0,
             sweep_poison,
             word0,
             poisoned
             ));
      end
    end

    for (int position = 0; position < LaneBits; position++) begin
      int                   other;
      logic  [LaneBits-1:0] flip;
      string                what;
      other = (position + 1 + int'(below(LaneBits - 1))) % LaneBits;
      flip  = (LaneBits'(1) << position) | (LaneBits'(1) << other);
      what  = $sformatf("%s, bits %0d and %0d flipped", kind, position, other);
      read_flipped(flip, 1'b1);
      expect_sweep_event(ERR_DATA_UNCORR, code_syndrome(flip), what);
      if (sweep_poison !== 1'b1) fail($sformatf("%s: beat not poisoned", what));
    end

    sweep_active  = 1'b0;
    ignore_events = 1'b0;
    $display("tb_slc_data: %s, %0d single and %0d double errors read", kind, LaneBits, LaneBits);
  endtask

  // Several words of one beat in error: every word counts in its class, and
  // each class names its lowest word
  task automatic multi_word_errors();
    int                          row;
    int                          macro_row;
    logic  [BEAT_CODE_WIDTH-1:0] stored;
    logic  [BEAT_CODE_WIDTH-1:0] flip;
    logic  [       LaneBits-1:0] lane_flip     [WORDS_PER_BEAT];
    int unsigned                 reads_before;
    lhn_ras_event_t              corr;
    lhn_ras_event_t              uncorr;
    int                          corr_count;
    int                          uncorr_count;
    logic  [  CodeCheckBits-1:0] corr_syndrome;
    logic  [  CodeCheckBits-1:0] uncorr_syndrome;
    logic  [ WORDS_PER_BEAT-1:0] saved_poison;

    clean_write = 1'b1;
    write_line_now(0, 0);
    drain();
    clean_write = 1'b0;
    row         = row_of(line_set[0], line_way[0], 1'b0);
    macro_row   = int'({line_set[0][SLC_SET_WIDTH-1:BANK_WIDTH], line_way[0], 1'b0});
    stored      = u_dut.g_bank[0].u_ram.g_flop.memory_q[macro_row];

    for (int pattern = 0; pattern < 3; pattern++) begin
      // 0: four single errors, 1: doubles in words 1 and 3 and a single in word 2,
      // 2: a double in word 0 and a single in word 3
      for (int word = 0; word < WORDS_PER_BEAT; word++) lane_flip[word] = '0;
      corr_count   = 0;
      uncorr_count = 0;
      unique case (pattern)
        0: begin
          for (int word = 0; word < WORDS_PER_BEAT; word++) begin
            lane_flip[word] = LaneBits'(1) << (5 + 17 * word);
          end
          corr_count = 4;
        end
        1: begin
          lane_flip[1] = LaneBits'(3) << 30;
          lane_flip[2] = LaneBits'(1) << 70;
          lane_flip[3] = LaneBits'(5) << 2;
          corr_count   = 1;
          uncorr_count = 2;
        end
        default: begin
          lane_flip[0] = LaneBits'(9);
          lane_flip[3] = LaneBits'(1) << 64;
          corr_count   = 1;
          uncorr_count = 1;
        end
      endcase
      flip = '0;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        flip[word*WORD_CODE_WIDTH+:LaneBits] = lane_flip[word];
      end

      u_dut.g_bank[0].u_ram.g_flop.memory_q[macro_row] = stored ^ flip;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        saved_poison[word] = model_poison[row][word];
        if ($countones(lane_flip[word]) == 2) begin
          model_poison[row][word] = 1'b1;
          model_known[row][word]  = 1'b0;
        end
      end
      ignore_events = 1'b1;
      sweep_active  = 1'b1;
      sweep_events.delete();
      read_force_line = 0;
      ready_pct       = 100;
      read_pct        = 100;
      reads_before    = reads_issued;
      while (reads_issued == reads_before) step(1'b1, 1'b0, -1);
      read_force_line = -1;
      drain();
      sweep_active  = 1'b0;
      ignore_events = 1'b0;
      u_dut.g_bank[0].u_ram.g_flop.memory_q[macro_row] = stored;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        model_poison[row][word] = saved_poison[word];
        model_known[row][word]  = 1'b1;
      end

      corr   = '0;
      uncorr = '0;
      foreach (sweep_events[index]) begin
        if (sweep_events[index].err_class == ERR_DATA_CORR) corr = sweep_events[index];
        if (sweep_events[index].err_class == ERR_DATA_UNCORR) uncorr = sweep_events[index];
      end
      if (sweep_events.size() != int'(corr_count != 0) + int'(uncorr_count != 0)) begin
        fail($sformatf("pattern %0d: %0d records", pattern, sweep_events.size()));
      end
      corr_syndrome   = '0;
      uncorr_syndrome = '0;
      for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
        if ($countones(lane_flip[word]) == 1) corr_syndrome = code_syndrome(lane_flip[word]);
        if ($countones(lane_flip[word]) == 2) uncorr_syndrome = code_syndrome(lane_flip[word]);
      end
      if ((corr_count != 0) &&
          ((int'(corr.extra) + 1 != corr_count) || (corr.syndrome != 8'(corr_syndrome)))) begin
        fail($sformatf("pattern %0d: corrected record extra %0d syndrome %h, expected %0d words, %h",
                       pattern, corr.extra, corr.syndrome, corr_count, corr_syndrome));
      end
      if ((uncorr_count != 0) &&
          ((int'(uncorr.extra) + 1 != uncorr_count) || (uncorr.syndrome != 8'(uncorr_syndrome)))) begin
        fail($sformatf("pattern %0d: uncorrectable record extra %0d syndrome %h, expected %0d, %h",
                       pattern, uncorr.extra, uncorr.syndrome, uncorr_count, uncorr_syndrome));
      end
    end
    $display("tb_slc_data: several words in error in one beat, 3 patterns read");
  endtask

  // ---------------------------------------------------------------------------
  // Reset in flight
  // ---------------------------------------------------------------------------

  // Reset is asserted while reads and writes are in the array. Nothing may come
  // out after it, and whole lines written afterwards must read back.
  task automatic reset_in_flight();
    int unsigned reads_before;
    int unsigned saved_write_pct;
    saved_write_pct = write_pct;
    ready_pct       = 100;
    read_pct        = 100;
    write_pct       = 60;
    reads_before    = reads_issued;
    while (reads_issued < reads_before + 4) step(1'b1, 1'b1, -1);
    repeat (below(4)) step(1'b1, 1'b1, -1);

    rst_n             <= 1'b0;
    pipe_da_req_valid <= 1'b0;
    trk_da_wr_valid   <= 1'b0;
    for (int id = 0; id < Ids; id++) begin
      id_busy[id]       = 1'b0;
      write_id_line[id] = -1;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      slot_busy[slot] = 1'b0;
    end
    write_id    = -1;
    write_taken = 1'b0;
    event_expect.delete();
    repeat (3) step(1'b0, 1'b0, -1);
    rst_n <= 1'b1;
    repeat (16) step(1'b0, 1'b0, -1);

    for (int line = 0; line < Lines; line++) begin
      write_line_now(line, 0);
    end
    drain();
    for (int op = 0; op < 300; op++) begin
      step(1'b1, 1'b0, -1);
    end
    drain();
    if (event_expect.size() != 0)
      fail($sformatf("%0d expected events never seen after reset", event_expect.size()));
    write_pct = saved_write_pct;
    $display("tb_slc_data: reset with reads in flight, %0d lines read back", reads_issued - reads_before);
  endtask

  // Data array arming with the given DOUBLE, with the load pulse of its INJ_CTRL write
  task automatic arm_data(input bit double);
    load_pulse_next = 1'b1;
    cfg.inj_arm    <= 1'b1;
    cfg.inj_array  <= INJ_DATA;
    cfg.inj_double <= double;
  endtask

  // Count different lines of the array
  task automatic pick_lines(input int count, ref int lines[$]);
    while (lines.size() < count) begin
      int line;
      bit taken;
      line  = below(Lines);
      taken = 1'b0;
      foreach (lines[index]) if (lines[index] == line) taken = 1'b1;
      if (!taken) lines.push_back(line);
    end
  endtask

  // The first line written under the round's arming, then the others, then disarmed
  task automatic finish_armed_lines(ref int lines[$]);
    drain();
    for (int index = 1; index < lines.size(); index++) begin
      write_line_now(lines[index], 0);
      drain();
    end
    cfg.inj_arm <= 1'b0;
    repeat (2) step(1'b0, 1'b0, -1);
    record_writes = 1'b0;
    write_steady  = 1'b0;
    clean_write   = 1'b0;
    inject_seen   = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Cancelled injections
  // ---------------------------------------------------------------------------

  task automatic read_back(input int line);
    int unsigned reads_before;
    read_force_line = line;
    reads_before    = reads_issued;
    while (reads_issued == reads_before) step(1'b1, 1'b0, -1);
    read_force_line = -1;
    drain();
  endtask

  // An arming that falls before the line is written makes no injection, and
  // neither does one that first moves to the SF, as a later arming of the
  // slice does. The line then reads back clean.
  task automatic cancelled_injections();
    for (int round = 0; round < 8; round++) begin
      int line;
      line        = below(Lines);
      clean_write = 1'b1;
      arm_data(1'(round % 2));
      repeat (2 + below(4)) step(1'b0, 1'b0, -1);
      if (round >= 4) begin
        load_pulse_next = 1'b1;
        cfg.inj_array  <= INJ_SF;
        repeat (1 + below(4)) step(1'b0, 1'b0, -1);
      end
      cfg.inj_arm <= 1'b0;
      step(1'b0, 1'b0, -1);
      write_line_now(line, 0);
      clean_write = 1'b0;
      drain();
      if (inject_seen) begin
        fail($sformatf("cancelled %0s injection made", (round >= 4) ? "moved" : "disarmed"));
      end
      inject_seen = 1'b0;
      read_back(line);
    end
    $display("tb_slc_data: 8 cancelled injections, 4 of them moved to the SF first");
  endtask

  // The arming falls 0 to 11 cycles after a whole-line write starts. Lane 0
  // of beat 0 takes the error only if that beat took its stage register while
  // the arming was seen, which the done monitor checks.
  task automatic injection_cut_short();
    int made;
    made = 0;
    for (int round = 0; round < 48; round++) begin
      int line;
      int row;
      bit double;
      line        = below(Lines);
      double      = chance(50);
      clean_write = 1'b1;
      arm_data(double);
      step(1'b0, 1'b0, -1);
      step(1'b0, 1'b0, -1);
      write_mode = 0;
      start_write(line, free_id(), 0);
      repeat (round % 12) step(1'b0, 1'b0, -1);
      cfg.inj_arm <= 1'b0;
      while (write_id >= 0 || trk_da_wr_valid) step(1'b0, 1'b0, -1);
      clean_write = 1'b0;
      drain();
      if (inject_seen) begin
        row = row_of(line_set[line], line_way[line], 1'b0);
        model_inject[row][0] = double ? INJ_DOUBLE : INJ_SINGLE;
        made++;
      end
      inject_seen = 1'b0;
      read_back(line);
    end
    $display("tb_slc_data: arming dropped 0 to 11 cycles into 48 line writes, %0d corrupted", made);
    if ((made == 0) || (made == 48)) fail("the arming never fell both before and after a write");
  endtask

  // ---------------------------------------------------------------------------
  // DOUBLE changed while armed
  // ---------------------------------------------------------------------------

  function automatic logic [BEAT_CODE_WIDTH-1:0] stored_beat(input int line, input logic beat);
    int macro_row;
    macro_row = int'({line_set[line][SLC_SET_WIDTH-1:BANK_WIDTH], line_way[line], beat});
    case (int'(line_set[line][BANK_WIDTH-1:0]))
      0:       return u_dut.g_bank[0].u_ram.g_flop.memory_q[macro_row];
      1:       return u_dut.g_bank[1].u_ram.g_flop.memory_q[macro_row];
      2:       return u_dut.g_bank[2].u_ram.g_flop.memory_q[macro_row];
      default: return u_dut.g_bank[3].u_ram.g_flop.memory_q[macro_row];
    endcase
  endfunction

  // A line written whole against the reference code, with data bit 0 of word 0
  // of each injected beat inverted, and bit 1 as well for a double error
  task automatic check_line_injections(input int line, input inject_e injected[BEATS_PER_LINE],
                                       input string what);
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      int                         row;
      logic [BEAT_CODE_WIDTH-1:0] stored;
      row    = row_of(line_set[line], line_way[line], 1'(beat));
      stored = stored_beat(line, 1'(beat));
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        logic [LaneBits-1:0] expected;
        bit                  hit;
        hit      = (word == 0) && (injected[beat] != INJ_NONE);
        expected = code_lane(model_data[row][word*WORD_WIDTH+:WORD_WIDTH], model_poison[row][word]);
        if (hit) expected ^= (injected[beat] == INJ_DOUBLE) ? LaneBits'(3) : LaneBits'(1);
        if (stored[word*WORD_CODE_WIDTH+:LaneBits] !== expected) begin
          fail($sformatf("%s: beat %0d word %0d stored %h, expected %h (%0s)", what, beat, word,
                         stored[word*WORD_CODE_WIDTH+:LaneBits], expected,
                         !hit ? "clean" :
                         ((injected[beat] == INJ_DOUBLE) ? "double injection" : "single injection")));
        end
      end
    end
  endtask

  // The same with at most one injected beat, where beat -1 leaves the line clean
  task automatic check_injected_line(input int line, input int injected_beat, input bit double,
                                     input string what);
    inject_e injected[BEATS_PER_LINE];
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      injected[beat] = (beat != injected_beat) ? INJ_NONE : (double ? INJ_DOUBLE : INJ_SINGLE);
    end
    check_line_injections(line, injected, what);
  endtask

  // DOUBLE is changed once or three times while the arming stays up, without a
  // load pulse, so the request does not rise again, and the line is then written
  // whole. The word
  // takes the injection of the DOUBLE held when it is written, in both orders.
  task automatic double_changed_while_armed();
    for (int round = 0; round < 8; round++) begin
      int    line;
      int    row;
      bit    armed_double;
      bit    write_double;
      string what;
      line         = below(Lines);
      armed_double = 1'(round % 2);
      write_double = !armed_double;
      what         = $sformatf("armed with DOUBLE %0d, written with %0d", armed_double, write_double);
      clean_write  = 1'b1;
      arm_data(armed_double);
      repeat (2 + below(4)) step(1'b0, 1'b0, -1);
      for (int change = 0; change < ((round < 4) ? 1 : 3); change++) begin
        cfg.inj_double <= (change % 2 == 0) ? write_double : armed_double;
        repeat (1 + below(4)) step(1'b0, 1'b0, -1);
      end
      write_line_now(line, 0);
      clean_write = 1'b0;
      drain();
      cfg.inj_arm <= 1'b0;
      step(1'b0, 1'b0, -1);
      if (!inject_seen) fail($sformatf("%s: injection not reported done", what));
      inject_seen = 1'b0;
      check_injected_line(line, 0, write_double, what);
      row = row_of(line_set[line], line_way[line], 1'b0);
      model_inject[row][0] = write_double ? INJ_DOUBLE : INJ_SINGLE;
      read_back(line);
    end
    $display("tb_slc_data: DOUBLE changed while armed before 8 line writes, 4 in each order");
  endtask

  // DOUBLE is inverted in every cycle from the start of the line, or from a
  // cycle earlier, until the injection is made, so it changes in the very cycle
  // that the beat is written. Done follows the injection by a cycle, which
  // places that cycle. Rounds go on until the write has taken each DOUBLE
  // against the other one at the arming, and once one order is seen the arming
  // takes the DOUBLE of the other.
  task automatic double_changed_at_write();
    bit against_arming[2];
    int rounds;
    against_arming = '{1'b0, 1'b0};
    rounds         = 0;
    while ((rounds < 8) || !(against_arming[0] && against_arming[1])) begin
      int    line;
      int    row;
      int    guard;
      bit    armed_double;
      string what;
      if (rounds == 32) begin
        fail("the write never took both values of DOUBLE against the arming's");
        break;
      end
      rounds++;
      line         = below(Lines);
      armed_double = chance(50);
      if (against_arming[0] != against_arming[1]) armed_double = !against_arming[0];
      clean_write  = 1'b1;
      arm_data(armed_double);
      step(1'b0, 1'b0, -1);
      step(1'b0, 1'b0, -1);
      if (chance(50)) begin
        cfg.inj_double <= !armed_double;
        step(1'b0, 1'b0, -1);
      end
      write_mode = 0;
      start_write(line, free_id(), 0);
      guard = 0;
      while (!inject_seen && (guard < 200)) begin
        cfg.inj_double <= !cfg.inj_double;
        step(1'b0, 1'b0, -1);
        guard++;
      end
      while (write_id >= 0 || trk_da_wr_valid) step(1'b0, 1'b0, -1);
      clean_write = 1'b0;
      drain();
      cfg.inj_arm <= 1'b0;
      step(1'b0, 1'b0, -1);
      if (!inject_seen) begin
        fail("DOUBLE toggled: injection not reported done");
        continue;
      end
      inject_seen = 1'b0;
      what = $sformatf("armed with DOUBLE %0d, toggled to %0d in the cycle of the write",
                       armed_double, double_made);
      if (double_before_made == double_made) fail($sformatf("%s: DOUBLE did not change", what));
      if (double_made != armed_double) against_arming[double_made] = 1'b1;
      check_injected_line(line, 0, double_made, what);
      row = row_of(line_set[line], line_way[line], 1'b0);
      model_inject[row][0] = double_made ? INJ_DOUBLE : INJ_SINGLE;
      read_back(line);
    end
    $display("tb_slc_data: DOUBLE toggled in every cycle through %0d line writes", rounds);
  endtask

  // ---------------------------------------------------------------------------
  // Arming placed against the beat writes
  // ---------------------------------------------------------------------------

  // The arming rises 0 to 11 cycles into a round whose first line starts at
  // cycle 4 with its beats held valid, so that it meets a beat write in the
  // write's own cycle, a cycle or more ahead of it, or between or after the
  // beats. It stays up while one to three more lines are written. The first
  // code word written while armed takes the injection, every other word stays
  // clean, and exactly one done follows, a cycle after that write.
  task automatic arming_against_write();
    int rises;
    int start_at;
    int at_write;
    int ahead;
    bit placed_at_write[2];
    bit placed_ahead[2];
    rises           = 12;
    start_at        = 4;
    at_write        = 0;
    ahead           = 0;
    placed_at_write = '{1'b0, 1'b0};
    placed_ahead    = '{1'b0, 1'b0};
    for (int round = 0; round < 2 * rises; round++) begin
      int     lines[$];
      int     count;
      int     rise;
      int     injected;
      bit     double;
      longint gap;
      string  what;
      lines.delete();
      rise   = round / 2;
      double = 1'(round % 2);

      // The first line and one to three more, all different
      count = 2 + int'(below(3));
      pick_lines(count, lines);

      bank_writes.delete();
      done_cycles.delete();
      clean_write    = 1'b1;
      write_steady   = 1'b1;
      record_writes  = 1'b1;
      cfg.inj_array  <= INJ_DATA;
      cfg.inj_double <= double;
      for (int tick = 0; (tick <= rise) || (tick <= start_at) || (write_id >= 0) || trk_da_wr_valid;
           tick++) begin
        if (tick == rise) begin
          load_pulse_next = 1'b1;
          cfg.inj_arm    <= 1'b1;
        end
        if (tick == start_at) begin
          write_mode = 0;
          start_write(lines[0], free_id(), 0);
        end
        step(1'b0, 1'b0, -1);
      end
      finish_armed_lines(lines);

      // Beat writes in issue order, two per line, each to its line's bank
      if (bank_writes.size() != 2 * count) begin
        fail($sformatf("arming risen at cycle %0d: %0d beat writes for %0d lines", rise,
                       bank_writes.size(), count));
        continue;
      end
      foreach (bank_writes[index]) begin
        if (bank_writes[index].bank != int'(line_set[lines[index/2]][BANK_WIDTH-1:0])) begin
          fail($sformatf("arming risen at cycle %0d: beat write %0d in bank %0d, not line %0d's",
                         rise, index, bank_writes[index].bank, lines[index/2]));
        end
      end

      injected = -1;
      foreach (bank_writes[index]) begin
        if ((injected < 0) && bank_writes[index].armed) injected = index;
      end
      if (injected < 0) begin
        fail($sformatf("arming risen at cycle %0d: no beat written while armed", rise));
        continue;
      end
      gap  = longint'(bank_writes[injected].when) - longint'(arming_rose);
      what = $sformatf("arming risen %0s the write of line %0d of %0d, beat %0d, DOUBLE %0d",
                       (gap == 0) ? "in the cycle of" : $sformatf("%0d cycles ahead of", gap),
                       injected / 2 + 1, count, injected % 2, bank_writes[injected].double);
      if (gap == 0) begin
        placed_at_write[double] = 1'b1;
        at_write++;
      end
      if (gap == 1) begin
        placed_ahead[double] = 1'b1;
        ahead++;
      end

      if (done_cycles.size() != 1) begin
        fail($sformatf("%s: %0d dones, expected one", what, done_cycles.size()));
      end else if (done_cycles[0] != bank_writes[injected].when + 1) begin
        fail($sformatf("%s: done %0d cycles after the write, expected 1", what,
                       longint'(done_cycles[0]) - longint'(bank_writes[injected].when)));
      end

      for (int index = 0; index < count; index++) begin
        int hit_beat;
        hit_beat = (injected / 2 == index) ? injected % 2 : -1;
        check_injected_line(lines[index], hit_beat, bank_writes[injected].double,
                            $sformatf("%s, line %0d", what, index + 1));
        if (hit_beat >= 0) begin
          model_inject[row_of(line_set[lines[index]], line_way[lines[index]], 1'(hit_beat))][0] =
              bank_writes[injected].double ? INJ_DOUBLE : INJ_SINGLE;
        end
      end
      foreach (lines[index]) read_back(lines[index]);
    end
    $display("tb_slc_data: arming risen 0 to %0d cycles into %0d rounds, %0d in the cycle of a beat write, %0d a cycle ahead",
             rises - 1, 2 * rises, at_write, ahead);
    for (int double = 0; double < 2; double++) begin
      if (!placed_at_write[double]) begin
        fail($sformatf("the arming never rose in the cycle of a beat write with DOUBLE %0d", double));
      end
      if (!placed_ahead[double]) begin
        fail($sformatf("the arming never rose a cycle ahead of a beat write with DOUBLE %0d", double));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // New arming around an injection
  // ---------------------------------------------------------------------------

  task automatic model_line_injections(input int line, input inject_e injected[BEATS_PER_LINE]);
    for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
      if (injected[beat] != INJ_NONE) begin
        model_inject[row_of(line_set[line], line_way[line], 1'(beat))][0] = injected[beat];
      end
    end
  endtask

  // The arming stays up through three line writes, the first of which starts at
  // cycle 4 of the round with its beats held valid. A load pulse is raised 0 to
  // 15 cycles into the round, so from several cycles ahead of the first
  // injection to several after it, with DOUBLE kept or changed in the pulse
  // cycle. The first code word written takes the first arming's injection
  // unless the pulse came at or before it, and the first one written at or
  // after the pulse takes the new arming's. Every other word stays clean, and
  // each injection's done follows it by a cycle. Two rounds have no pulse, one
  // of them with DOUBLE changed after the injection.
  task automatic rearmed_around_injection();
    int pulses;
    int start_at;
    int count;
    int early;
    int on_time;
    int late;
    bit placed[2][7];
    pulses   = 16;
    start_at = 4;
    count    = 3;
    early    = 0;
    on_time  = 0;
    late     = 0;
    placed   = '{default: 1'b0};
    for (int round = 0; round < 2 * (pulses + 1); round++) begin
      int      lines    [$];
      int      made     [$];
      int      pulse;
      int      second;
      bit      changed;
      bit      double;
      longint  gap;
      inject_e injected [BEATS_PER_LINE];
      string   what;
      lines.delete();
      made.delete();
      pulse   = round / 2 - 1;
      changed = 1'(round % 2);
      double  = chance(50);

      // Three different lines
      pick_lines(count, lines);

      // Armed two cycles ahead, then the round with its pulse
      clean_write = 1'b1;
      arm_data(double);
      repeat (2) step(1'b0, 1'b0, -1);
      bank_writes.delete();
      done_cycles.delete();
      load_cycles.delete();
      write_steady  = 1'b1;
      record_writes = 1'b1;
      for (int tick = 0; (tick <= pulse) || (tick <= start_at + 8) || (write_id >= 0) || trk_da_wr_valid;
           tick++) begin
        if (tick == pulse) begin
          load_pulse_next = 1'b1;
          if (changed) cfg.inj_double <= !double;
        end
        if ((pulse < 0) && changed && (tick == start_at + 8)) cfg.inj_double <= !double;
        if (tick == start_at) begin
          write_mode = 0;
          start_write(lines[0], free_id(), 0);
        end
        step(1'b0, 1'b0, -1);
      end
      finish_armed_lines(lines);

      // Beat writes in issue order, two per line, all while armed
      if (bank_writes.size() != 2 * count) begin
        fail($sformatf("load pulse at cycle %0d: %0d beat writes for %0d lines", pulse,
                       bank_writes.size(), count));
        continue;
      end
      if (!bank_writes[0].armed) begin
        fail($sformatf("load pulse at cycle %0d: first beat written unarmed", pulse));
        continue;
      end
      if (load_cycles.size() != ((pulse < 0) ? 0 : 1)) begin
        fail($sformatf("load pulse at cycle %0d: %0d pulses seen", pulse, load_cycles.size()));
        continue;
      end

      // The first arming's word, and the new arming's at or after the pulse
      made.push_back(0);
      if (pulse < 0) begin
        what = $sformatf("no load pulse, DOUBLE %0s", changed ? "changed after the injection" : "kept");
      end else begin
        second = -1;
        foreach (bank_writes[index]) begin
          if ((second < 0) && (bank_writes[index].when >= load_cycles[0])) second = index;
        end
        if (second < 0) begin
          fail($sformatf("load pulse at cycle %0d: no beat written at or after it", pulse));
          continue;
        end
        if (second != 0) made.push_back(second);
        gap  = longint'(load_cycles[0]) - longint'(bank_writes[0].when);
        what = $sformatf("load pulse %0s the first injection, DOUBLE %0s",
                         (gap == 0) ? "in the cycle of" :
                         $sformatf("%0d cycle%0s %0s", (gap < 0) ? -gap : gap,
                                   ((gap == 1) || (gap == -1)) ? "" : "s",
                                   (gap < 0) ? "before" : "after"),
                         changed ? "changed" : "kept");
        if (gap < 0) early++;
        else if (gap == 0) on_time++;
        else late++;
        if ((gap >= -3) && (gap <= 3)) placed[changed][int'(gap)+3] = 1'b1;
      end

      // Exactly one done a cycle after each injection
      if (done_cycles.size() != made.size()) begin
        fail($sformatf("%s: %0d dones, expected %0d", what, done_cycles.size(), made.size()));
      end else begin
        foreach (made[index]) begin
          if (done_cycles[index] != bank_writes[made[index]].when + 1) begin
            fail($sformatf("%s: done %0d of %0d came %0d cycles after its write, expected 1", what,
                           index + 1, made.size(),
                           longint'(done_cycles[index]) - longint'(bank_writes[made[index]].when)));
          end
        end
      end

      for (int index = 0; index < count; index++) begin
        for (int beat = 0; beat < BEATS_PER_LINE; beat++) begin
          injected[beat] = INJ_NONE;
          foreach (made[hit]) begin
            if (made[hit] == 2 * index + beat) begin
              injected[beat] = bank_writes[made[hit]].double ? INJ_DOUBLE : INJ_SINGLE;
            end
          end
        end
        check_line_injections(lines[index], injected, $sformatf("%s, line %0d", what, index + 1));
        model_line_injections(lines[index], injected);
      end
      foreach (lines[index]) read_back(lines[index]);
    end
    $display("tb_slc_data: load pulse 0 to %0d cycles into %0d rounds, %0d before the first injection, %0d in its cycle, %0d after, 2 rounds without",
             pulses - 1, 2 * pulses, early, on_time, late);
    for (int changed = 0; changed < 2; changed++) begin
      for (int gap = -3; gap <= 3; gap++) begin
        if (!placed[changed][gap+3]) begin
          fail($sformatf("the load pulse never came %0d cycles from the first injection with DOUBLE %0s",
                         gap, (changed != 0) ? "changed" : "kept"));
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    rng_q             = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    rst_n             = 1'b0;
    cfg               = '0;
    pipe_da_req_valid = 1'b0;
    pipe_da_req       = '0;
    trk_da_wr_valid   = 1'b0;
    trk_da_wr         = '0;
    dout_da_ready     = 1'b0;
    cycle             = 0;
    last_progress     = 0;
    errors            = 0;
    reads_issued      = 0;
    reads_done        = 0;
    writes_issued     = 0;
    writes_done       = 0;
    merges            = 0;
    poisoned_beats    = 0;
    events_seen       = 0;
    write_id          = -1;
    write_taken       = 1'b0;
    write_mode        = 0;
    latency_id        = -1;
    latency_measured  = -1;
    stall_on          = 1'b0;
    stall_left        = 0;
    stall_windows     = 0;
    stall_other_done  = 0;
    stall_bank_waits  = 0;
    for (int id = 0; id < Ids; id++) begin
      id_busy[id]       = 1'b0;
      write_id_line[id] = -1;
      id_bank[id]       = -1;
    end
    for (int slot = 0; slot < Slots; slot++) begin
      slot_busy[slot] = 1'b0;
    end

    // Working set: lines in every bank, several sharing a set
    for (int line = 0; line < Lines; line++) begin
      bit          unique_line;
      logic [31:0] pick;
      do begin
        pick = rand32();
        line_set[line] = (line < 8) ? SLC_SET_WIDTH'({pick[9:2], 2'(line % 4)}) :
                         ((line < 16) ? line_set[line-8] : SLC_SET_WIDTH'(rand32()));
        line_way[line] = SLC_WAY_WIDTH'(below(SLC_WAYS));
        unique_line = 1'b1;
        for (int other = 0; other < line; other++) begin
          if ((line_set[other] == line_set[line]) && (line_way[other] == line_way[line])) begin
            unique_line = 1'b0;
          end
        end
      end while (!unique_line);
    end
    for (int row = 0; row < Rows; row++) begin
      model_poison[row] = '0;
      model_known[row]  = '0;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        model_inject[row][word] = INJ_NONE;
      end
    end

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Fill the working set with whole lines
    for (int line = 0; line < Lines; line++) begin
      write_line_now(line, 0);
    end
    drain();

    // Unloaded read latency to the first requester beat
    ready_pct  = 100;
    read_pct   = 100;
    latency_id = -2;
    while (latency_id == -2) step(1'b1, 1'b0, -1);
    drain();
    if (latency_measured != ReadLatency) begin
      fail($sformatf(
           "unloaded read took %0d cycles to its first beat, budget %0d",
           latency_measured,
           ReadLatency
           ));
    end
    $display("tb_slc_data: unloaded read latency %0d cycles", latency_measured);

    // Random reads and masked writes under output back-pressure
    if (!$value$plusargs("ready_pct=%d", ready_pct)) ready_pct = 70;
    if (!$value$plusargs("read_pct=%d", read_pct)) read_pct = 45;
    stall_on = stall_bank >= 0;
    for (int op = 0; op < ops_total; op++) begin
      step(1'b1, 1'b1, -1);
    end
    stall_on   = 1'b0;
    stall_left = 0;
    drain();
    if (stall_bank >= 0) begin
      $display("tb_slc_data: bank %0d stalled in %0d windows, %0d cycles with its reads waiting, %0d lines of other banks done meanwhile",
               stall_bank, stall_windows, stall_bank_waits, stall_other_done);
      if ((stall_windows == 0) || (stall_bank_waits == 0)) fail("the bank stall was never set up");
      if (stall_other_done == 0) fail("no other bank completed a line while the stalled bank waited");
    end

    // Injected single and double errors, then reads and merges over them
    for (int round = 0; round < 16; round++) begin
      int line;
      int mode;
      bit double;
      int row;
      int lane;
      line = below(Lines);
      mode = chance(50) ? 1 : 2;
      double = chance(50);
      // A clean whole line first, so the error does not land on a poisoned word
      clean_write = 1'b1;
      write_line_now(line, 0);
      drain();
      arm_data(double);
      step(1'b0, 1'b0, -1);
      step(1'b0, 1'b0, -1);
      write_line_now(line, mode);
      clean_write = 1'b0;
      drain();
      cfg.inj_arm <= 1'b0;

      // The lowest lane written by the first beat takes the error
      row  = row_of(line_set[line], line_way[line], 1'b0);
      lane = -1;
      begin
        logic [BE_WIDTH-1:0] covered;
        logic [WORDS_PER_BEAT-1:0] full;
        logic [WORDS_PER_BEAT-1:0] any;
        covered = first_beat_cover;
        for (int word = 0; word < WORDS_PER_BEAT; word++) begin
          full[word] = &covered[word*8+:8];
          any[word]  = |covered[word*8+:8];
        end
        if ((any & ~full) != '0) begin
          lane = 0;
        end else begin
          for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
            if (full[word]) lane = word;
          end
        end
        if (lane < 0) begin
          row = row_of(line_set[line], line_way[line], 1'b1);
          covered = second_beat_cover;
          for (int word = 0; word < WORDS_PER_BEAT; word++) begin
            full[word] = &covered[word*8+:8];
            any[word]  = |covered[word*8+:8];
          end
          if ((any & ~full) != '0) begin
            lane = 0;
          end else begin
            for (int word = WORDS_PER_BEAT - 1; word >= 0; word--) begin
              if (full[word]) lane = word;
            end
          end
        end
      end
      if (!inject_seen) fail("injection not reported done");
      inject_seen = 1'b0;
      if (lane >= 0) begin
        model_inject[row][lane] = double ? INJ_DOUBLE : INJ_SINGLE;
      end

      for (int op = 0; op < 60; op++) begin
        step(1'b1, (op % 20) == 10, -1);
      end
      drain();
    end

    drain();
    cancelled_injections();
    injection_cut_short();
    double_changed_while_armed();
    double_changed_at_write();
    arming_against_write();
    rearmed_around_injection();
    if (event_expect.size() != 0)
      fail($sformatf("%0d expected events never seen", event_expect.size()));

    // A stored poisoned word with one flipped data bit must still reach the requester poisoned
    if (poison_flip != 0) begin
      int                                flip_row;
      int                                flip_bit;
      int unsigned                       reads_before;
      logic        [BEAT_CODE_WIDTH-1:0] stored;
      poison_word0 = 1'b1;
      write_line_now(0, 0);
      drain();
      poison_word0 = 1'b0;
      flip_row = int'({line_set[0][SLC_SET_WIDTH-1:BANK_WIDTH], line_way[0], 1'b0});
      flip_bit = 48 + int'(below(16));
      stored = u_dut.g_bank[0].u_ram.g_flop.memory_q[flip_row];
      stored[flip_bit] = !stored[flip_bit];
      u_dut.g_bank[0].u_ram.g_flop.memory_q[flip_row] = stored;
      $display("tb_slc_data: flipped data bit %0d of a poisoned word", flip_bit);
      ignore_events   = 1'b1;
      read_force_line = 0;
      ready_pct       = 100;
      read_pct        = 100;
      reads_before    = reads_issued;
      while (reads_issued == reads_before) step(1'b1, 1'b0, -1);
      read_force_line = -1;
      drain();
      ignore_events = 1'b0;
    end

    codeword_sweep(1'b0);
    codeword_sweep(1'b1);
    multi_word_errors();
    reset_in_flight();

    $display("tb_slc_data: %0d reads, %0d line writes, %0d masked, %0d poisoned beats, %0d events",
             reads_done, writes_done, merges, poisoned_beats, events_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
