// -----------------------------------------------------------------------------
// tb_tracker.sv
// Tracker unit test against behavioural slice models
// -----------------------------------------------------------------------------

module tb_tracker;

  import lhn_pkg::*;

  localparam int WatchdogCycles = 20000;
  localparam int ResultLatency = 4;
  localparam int HistoryCycles = 8;
  // Hold bound and idle window of the request stage, from the specification
  localparam int HoldCycles = 64;
  localparam int IdleCycles = 16;
  // Grants of a class waiting for their resends, and bits of a retried-line bucket
  localparam int ReserveDepth = 16;
  localparam int BucketBits = 8;
  // Line indices of the models; random traffic and queries use the first 64
  localparam int LineCount = 80;
  localparam int PipeWriteDelay = 3;
  localparam int MaxTxns = 8192;
  localparam logic [1:0] SliceId = 2'd1;
  // Port that the failed forwards of the error plan snoop
  localparam int SnoopedPort = 11;

  // Plans the pipeline model hands out
  typedef enum int {
    PLAN_HOLD,
    PLAN_READ_SLC,
    PLAN_READ_SNOOP,
    PLAN_READ_MEM_BUF,
    PLAN_UPGRADE,
    PLAN_UPGRADE_FAIL,
    PLAN_WB_SLC,
    PLAN_WB_MEM,
    PLAN_EVICT_COMP,
    PLAN_WRITE_MERGE,
    PLAN_WRITE_FULL,
    PLAN_READ_ONCE,
    PLAN_ATOMIC_ERROR,
    PLAN_ATOMIC_GO,
    PLAN_BINV,
    PLAN_PROTOCOL_ERROR,
    PLAN_FORWARD_FAIL
  } plan_e;

  // Fill source of the line buffer
  typedef enum int {
    FILL_NONE,
    FILL_MEM,
    FILL_DA,
    FILL_SNOOP
  } fill_e;

  // ---------------------------------------------------------------------------
  // Transaction record
  // ---------------------------------------------------------------------------

  typedef struct {
    int          port;
    int          txn_id;
    lhn_opcode_e opcode;
    logic [41:0] line;
    int          line_index;
    int          valid_cycle;
    int          cls;
    bit          is_binv;
    bit          claim;
    int          seq;
    int          first_cycle;
    bit          retried;
    int          retry_cycle;
    int          grant_cycle;
    bit          resent;
    int          entry;
    bit          presented;
    int          lookup_cycle;
    bit          final_done;
    bit          released;

    plan_e            plan;
    fill_e            fill;
    bit               fill_after_write;
    bit               snoop;
    bit               snoop_data;
    bit               need_complete;
    bit               mem_err;
    bit               wait_ack;
    int               slc_way;
    lhn_cstate_e      grant;
    int               events_left;
    bit               completion_expected;
    bit               completion_done;
    bit               snp_done_sent;
    bit               expect_go;
    bit               expect_final;
    lhn_rspo_opcode_e final_op;
    bit               expect_dout;
    int               dout_beats;
    bit               expect_da_wr;
    int               da_wr_beats;
    bit               expect_mem_wr;
    int               mem_wr_beats;
    int               write_beats_left;
    int               fill_beats_left;
    bit               fill_started;
    int               snoop_beats_left;

    bit bad_resend;
    bit slc_recorded;
    int slc_record_cycle;
    int sf_way;
    bit wrote;
    int final_cycle;
    int replay_wake;
    int replay_cycle;
    bit replay_pending;

    logic [255:0] buf_data[2];
    logic [31:0]  buf_valid[2];
    logic [31:0]  buf_written[2];
    logic [3:0]   buf_poison[2];

    lhn_atomic_op_e   atomic_op;
    lhn_atomic_size_e atomic_size;
    int               offset;
    logic [127:0]     operand;
    bit               atomic_deferred;
    bit               write_deferred;
    bit               atomic_applied;
    logic [63:0]      old_value;
    bit               old_poison;
  } txn_t;

  typedef struct {
    int txn;
    bit resend;
    int due;
  } req_item_t;

  typedef struct {
    int txn;
    bit resend;
    bit known;
    bit retry;
  } arrival_t;

  typedef struct {
    int              txn;
    int              due;
    lhn_dat_opcode_e opcode;
    int              beat;
    logic [31:0]     be;
    logic            poison;
    logic [255:0]    data;
  } dat_item_t;

  typedef struct {
    int           txn;
    int           due;
    int           beat;
    logic [3:0]   poison;
    logic [255:0] data;
    bit           last;
    bit           err;
  } fill_item_t;

  typedef struct {
    int txn;
    int due;
  } event_item_t;

  // ---------------------------------------------------------------------------
  // Ports of the unit
  // ---------------------------------------------------------------------------

  logic                     clk;
  logic                     rst_n;
  logic                     init_done;
  logic                     req_valid;
  lhn_req_msg_t             req_msg;
  logic                     req_ready;
  logic                     ack_valid;
  lhn_rspi_msg_t            ack_msg;
  logic                     dat_valid;
  lhn_dati_msg_t            dat_msg;
  logic                     dat_ready;
  logic                     rsp_valid;
  lhn_rspo_msg_t            rsp_msg;
  logic                     rsp_ready;
  logic                     dout_valid;
  lhn_dat_t                 dout_beat;
  logic                     dout_ready;
  logic                     pass_valid;
  lhn_pass_t                pass;
  lhn_pipe_busy_t           busy;
  logic                     maint_stall;
  logic                     result_valid;
  lhn_pass_result_t         result;
  logic                     lock_valid;
  logic             [ 10:0] lock_set;
  lhn_lock_mask_t           lock_mask;
  logic                     cam_valid;
  logic             [ 41:0] cam_line;
  logic                     cam_hit;
  logic                     binv_avail;
  logic                     binv_valid;
  lhn_binv_req_t            binv_req;
  logic                     snp_valid;
  logic             [  5:0] snp_entry;
  lhn_snp_result_t          snp_result;
  logic                     da_wr_valid;
  lhn_da_wr_t               da_wr;
  logic                     da_wr_ready;
  logic                     da_wr_done_valid;
  logic             [  5:0] da_wr_done_entry;
  logic                     da_fill_valid;
  lhn_buf_wr_t              da_fill;
  logic                     da_rd_done_valid;
  logic             [  5:0] da_rd_done_entry;
  logic                     da_port_done_valid;
  logic             [  5:0] da_port_done_entry;
  logic             [  3:0] da_space;
  logic                     mem_wr_valid;
  lhn_wbb_wr_t              mem_wr;
  logic                     mem_wr_ready;
  logic                     mem_wr_done_valid;
  logic             [  5:0] mem_wr_done_entry;
  logic                     mem_fill_valid;
  lhn_buf_wr_t              mem_fill;
  logic                     mem_fill_ready;
  logic                     mem_rd_done_valid;
  logic             [  5:0] mem_rd_done_entry;
  logic                     mem_rd_done_err;
  logic                     wbb_freed;
  lhn_ras_event_t   [TRK_EVT_SOURCES-1:0] cfg_events;
  // Fill records of data and memory errors are checked at the top level
  /* verilator lint_off UNUSEDSIGNAL */
  lhn_ras_event_t                         da_evt_fill;
  lhn_ras_event_t                         mem_evt_fill;
  /* verilator lint_on UNUSEDSIGNAL */
  logic             [  PORT_ID_WIDTH-1:0] snp_port;

  logic                     atomic_req_valid;
  logic                     atomic_req_ready;
  logic             [  5:0] atomic_req_entry;
  lhn_atomic_op_e           atomic_req_op;
  lhn_atomic_size_e         atomic_req_size;
  logic             [  4:0] atomic_req_offset;
  lhn_buf_beat_t            atomic_req_beat;
  logic             [127:0] atomic_req_operand;
  logic                     atomic_rsp_valid;
  logic                     atomic_rsp_ready;
  logic             [  5:0] atomic_rsp_entry;
  logic             [255:0] atomic_rsp_old_data;
  logic                     atomic_rsp_old_poison;
  logic             [255:0] atomic_rsp_new_data;
  logic             [ 31:0] atomic_rsp_new_be;
  logic             [  3:0] atomic_rsp_new_poison;

  lhn_atomic u_atomic (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .trk_atomic_req_valid     (atomic_req_valid),
      .atomic_trk_req_ready     (atomic_req_ready),
      .trk_atomic_req_entry     (atomic_req_entry),
      .trk_atomic_req_op        (atomic_req_op),
      .trk_atomic_req_size      (atomic_req_size),
      .trk_atomic_req_offset    (atomic_req_offset),
      .trk_atomic_req_beat      (atomic_req_beat),
      .trk_atomic_req_operand   (atomic_req_operand),
      .atomic_trk_rsp_valid     (atomic_rsp_valid),
      .trk_atomic_rsp_ready     (atomic_rsp_ready),
      .atomic_trk_rsp_entry     (atomic_rsp_entry),
      .atomic_trk_rsp_old_data  (atomic_rsp_old_data),
      .atomic_trk_rsp_old_poison(atomic_rsp_old_poison),
      .atomic_trk_rsp_new_data  (atomic_rsp_new_data),
      .atomic_trk_rsp_new_be    (atomic_rsp_new_be),
      .atomic_trk_rsp_new_poison(atomic_rsp_new_poison)
  );

  logic maint_ready;
  logic maint_idle;
  logic unused_maint_window;

  lhn_tracker u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .strap_slice_id           (SliceId),
      .init_done                (init_done),
      .fab_trk_req_valid        (req_valid),
      .fab_trk_req              (req_msg),
      .trk_fab_req_ready        (req_ready),
      .fab_trk_ack_valid        (ack_valid),
      .fab_trk_ack              (ack_msg),
      .fab_trk_dat_valid        (dat_valid),
      .fab_trk_dat              (dat_msg),
      .trk_fab_dat_ready        (dat_ready),
      .trk_fab_rsp_valid        (rsp_valid),
      .trk_fab_rsp              (rsp_msg),
      .fab_trk_rsp_ready        (rsp_ready),
      .trk_dout_valid           (dout_valid),
      .trk_dout                 (dout_beat),
      .dout_trk_ready           (dout_ready),
      .trk_pipe_pass_valid      (pass_valid),
      .trk_pipe_pass            (pass),
      .pipe_trk_busy            (busy),
      .pipe_trk_result_valid    (result_valid),
      .pipe_trk_result          (result),
      .pipe_trk_lock_valid      (lock_valid),
      .pipe_trk_lock_set        (lock_set),
      .trk_pipe_lock            (lock_mask),
      .pipe_trk_cam_valid       (cam_valid),
      .pipe_trk_cam_line        (cam_line),
      .trk_pipe_cam_hit         (cam_hit),
      .trk_pipe_binv_avail      (binv_avail),
      .pipe_trk_binv_valid      (binv_valid),
      .pipe_trk_binv            (binv_req),
      .maint_trk_req_valid      (1'b0),
      .maint_trk_req_line       ('0),
      .maint_trk_req_inv        (1'b0),
      .trk_maint_req_ready      (maint_ready),
      .trk_maint_idle           (maint_idle),
      .maint_trk_hold_valid     (1'b0),
      .maint_trk_hold_group     ('0),
      .maint_trk_stall          (maint_stall),
      .maint_trk_bank_block     ('0),
      .trk_maint_window         (unused_maint_window),
      .maint_trk_pass_armed     (1'b0),
      .maint_trk_pass_valid     (1'b0),
      .maint_trk_pass_set       ('0),
      .snp_trk_done_valid       (snp_valid),
      .snp_trk_done_entry       (snp_entry),
      .snp_trk_done_result      (snp_result),
      .snp_trk_done_port        (snp_port),
      .trk_da_wr_valid          (da_wr_valid),
      .trk_da_wr                (da_wr),
      .da_trk_wr_ready          (da_wr_ready),
      .da_trk_wr_done_valid     (da_wr_done_valid),
      .da_trk_wr_done_entry     (da_wr_done_entry),
      .da_trk_buf_wr_valid      (da_fill_valid),
      .da_trk_buf_wr            (da_fill),
      .da_trk_rd_done_valid     (da_rd_done_valid),
      .da_trk_rd_done_entry     (da_rd_done_entry),
      .da_trk_space_freed       (da_space),
      .dout_trk_da_done_valid   (da_port_done_valid),
      .dout_trk_da_done_entry   (da_port_done_entry),
      .trk_mem_wr_valid         (mem_wr_valid),
      .trk_mem_wr               (mem_wr),
      .mem_trk_wr_ready         (mem_wr_ready),
      .mem_trk_wr_done_valid    (mem_wr_done_valid),
      .mem_trk_wr_done_entry    (mem_wr_done_entry),
      .mem_trk_buf_wr_valid     (mem_fill_valid),
      .mem_trk_buf_wr           (mem_fill),
      .trk_mem_buf_wr_ready     (mem_fill_ready),
      .mem_trk_rd_done_valid    (mem_rd_done_valid),
      .mem_trk_rd_done_entry    (mem_rd_done_entry),
      .mem_trk_rd_done_err      (mem_rd_done_err),
      .mem_trk_wbb_freed        (wbb_freed),
      .trk_atomic_req_valid     (atomic_req_valid),
      .atomic_trk_req_ready     (atomic_req_ready),
      .trk_atomic_req_entry     (atomic_req_entry),
      .trk_atomic_req_op        (atomic_req_op),
      .trk_atomic_req_size      (atomic_req_size),
      .trk_atomic_req_offset    (atomic_req_offset),
      .trk_atomic_req_beat      (atomic_req_beat),
      .trk_atomic_req_operand   (atomic_req_operand),
      .atomic_trk_rsp_valid     (atomic_rsp_valid),
      .trk_atomic_rsp_ready     (atomic_rsp_ready),
      .atomic_trk_rsp_entry     (atomic_rsp_entry),
      .atomic_trk_rsp_old_data  (atomic_rsp_old_data),
      .atomic_trk_rsp_old_poison(atomic_rsp_old_poison),
      .atomic_trk_rsp_new_data  (atomic_rsp_new_data),
      .atomic_trk_rsp_new_be    (atomic_rsp_new_be),
      .atomic_trk_rsp_new_poison(atomic_rsp_new_poison),
      .da_trk_evt_entry         (6'd0),
      .trk_da_evt_fill          (da_evt_fill),
      .mem_trk_evt_entry        (6'd0),
      .trk_mem_evt_fill         (mem_evt_fill),
      .trk_cfg_event            (cfg_events)
  );

  // No maintenance entry is requested here, so the pool stays free
  always @(posedge clk) begin
    if (rst_n && (maint_ready || !maint_idle)) begin
      fail("maintenance entry used without a request");
    end
  end

  // ---------------------------------------------------------------------------
  // Test state
  // ---------------------------------------------------------------------------

  string             test_name;
  int                seed;
  int unsigned       rng;
  int                now;
  int                errors;
  int                last_progress;
  bit                running;

  txn_t              txns             [      MaxTxns];
  txn_t              txn_blank;
  int                txn_count;
  int                entry_txn        [           64];
  int                live_txn         [int];
  int                seq_counter;
  int                finals;
  int                accepted_count;
  int                retry_count;
  int                grant_count;
  int                lookups;

  req_item_t         req_q            [            $];
  dat_item_t         dat_q            [            $];
  event_item_t       ack_q            [            $];
  event_item_t       snp_q            [            $];
  fill_item_t        mem_q            [            $];
  fill_item_t        da_q             [            $];
  event_item_t       da_done_q        [            $];
  event_item_t       port_done_q      [            $];
  event_item_t       mem_done_q       [            $];
  event_item_t       completion_q     [            $];
  arrival_t          arrivals         [            $];
  int                model_waiting    [            2];
  int                model_unfilled   [            2] [ $];
  int                model_fifo       [            2] [ $];
  int                grants_seen      [            2] [ $];
  int                retried_q        [           34] [ $];
  bit                port_line_busy   [           17] [LineCount];
  int                port_outstanding [           17];
  bit                port_txn_busy    [           17] [64];
  int                event_count;
  int                line_inflight    [    LineCount];
  int                line_presented   [    LineCount];
  int                line_last_final  [    LineCount];
  bit                cam_asked;
  int                cam_asked_index;
  bit                lock_asked;
  int                lock_asked_index;
  int                query_checks;

  // Pass history for the set and bank checks, indexed by cycle modulo the history
  bit                hist_valid       [HistoryCycles];
  logic        [9:0] hist_set         [HistoryCycles];
  int                wake_wbb_cycle;
  int                wake_da_cycle     [4];

  typedef struct {
    int               due;
    int               entry;
    lhn_pass_result_t value;
  } result_item_t;

  result_item_t       result_q              [$];

  // Knobs set by each test
  int                 knob_requests;
  int                 knob_lines;
  int                 knob_ports;
  int                 knob_outstanding;
  int                 knob_issue_percent;
  int                 knob_rsp_ready;
  int                 knob_dout_ready;
  int                 knob_da_ready;
  int                 knob_mem_ready;
  int                 knob_mem_fill_percent;
  int                 knob_replay_percent;
  int                 knob_complete_percent;
  int                 knob_mem_err_percent;
  int                 knob_wake_percent;
  int                 knob_resend_delay;
  int                 knob_mix;
  bit                 knob_hold;
  int                 issued;
  int                 knob_replay_wake;
  int                 knob_error_plan;
  bit                 raw_ack;
  logic         [5:0] raw_ack_entry;
  logic         [4:0] raw_ack_port;

  typedef struct {
    int          port;
    lhn_opcode_e opcode;
    logic [7:0]  cause;
  } expected_event_t;

  expected_event_t expected_events    [$];
  int              plan_base;

  // Atomic cases seen: base at lookup, after the owner's data, after the owner's empty
  // answer, CAS matched and failed, failed memory reads, poisoned old values
  int              atomic_direct;
  int              atomic_owner_data;
  int              atomic_owner_empty;
  int              write_owner_data;
  int              write_owner_empty;
  int              atomic_cas_match;
  int              atomic_cas_miss;
  int              atomic_mem_err;
  int              atomic_poisoned;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic int unsigned rand32();
    rng = rng ^ (rng << 13);
    rng = rng ^ (rng >> 17);
    rng = rng ^ (rng << 5);
    return rng;
  endfunction

  function automatic int rand_range(input int low, input int high);
    return low + int'(rand32() % unsigned'(high - low + 1));
  endfunction

  function automatic bit chance(input int percent);
    return int'(rand32() % 100) < percent;
  endfunction

  function automatic logic [255:0] rand_data();
    logic [255:0] value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] = rand32();
    end
    return value;
  endfunction

  function automatic void fail(input string what);
    errors++;
    $error("t=%0d %s", now, what);
  endfunction

  // A test may give a line index an address of its own
  logic [41:0] line_chosen[int];

  function automatic logic [41:0] line_of(input int index);
    // Lines spread over sets and banks; lines 16 apart share an SLC set
    if (line_chosen.exists(index)) begin
      return line_chosen[index];
    end
    return {22'h2A5, 10'(index), 10'((index % 16) * 37 + 5)};
  endfunction

  function automatic int class_of_op(input lhn_opcode_e opcode);
    return ((opcode == OP_WB_DIRTY) || (opcode == OP_WB_CLEAN) || (opcode == OP_EVICT)) ? 1 : 0;
  endfunction

  // Buffer model: writes land, owner data takes every byte not written, SLC and memory
  // data take bytes neither written nor valid. Poison follows the bytes taken, and only a
  // whole word taken from one beat replaces the word's poison.
  function automatic void model_beat(input int t, input int beat, input bit write, input bit owner,
                                     input logic [31:0] be, input logic [3:0] poison,
                                     input logic [255:0] data);
    logic [31:0] taken;
    if ((t < 0) || (t >= txn_count) || (beat < 0) || (beat > 1)) begin
      fail($sformatf("buffer model beat %0d for txn %0d", beat, t));
      return;
    end
    taken = '0;
    for (int byte_index = 0; byte_index < 32; byte_index++) begin
      if (be[byte_index] &&
          (write || (owner && !txns[t].buf_written[beat][byte_index]) ||
           !(txns[t].buf_valid[beat][byte_index] || txns[t].buf_written[beat][byte_index]))) begin
        taken[byte_index]                       = 1'b1;
        txns[t].buf_data[beat][byte_index*8+:8] = data[byte_index*8+:8];
        txns[t].buf_valid[beat][byte_index]     = 1'b1;
        if (write) begin
          txns[t].buf_written[beat][byte_index] = 1'b1;
        end
      end
    end
    for (int word = 0; word < 4; word++) begin
      if ((write || owner) && (&taken[word*8+:8])) begin
        txns[t].buf_poison[beat][word] = poison[word];
      end else if (|taken[word*8+:8]) begin
        txns[t].buf_poison[beat][word] = txns[t].buf_poison[beat][word] | poison[word];
      end
    end
  endfunction

  function automatic bit bytes_equal(input logic [255:0] left, input logic [255:0] right,
                                     input logic [31:0] mask);
    for (int byte_index = 0; byte_index < 32; byte_index++) begin
      if (mask[byte_index] && (left[byte_index*8+:8] !== right[byte_index*8+:8])) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void progress();
    last_progress = now;
  endfunction

  // ---------------------------------------------------------------------------
  // Atomic model
  // ---------------------------------------------------------------------------

  // Values at the sign and carry boundaries, else random
  function automatic logic [63:0] edge_value(input lhn_atomic_size_e size);
    logic [63:0] value;
    case (rand_range(
        0, 9
    ))
      0: value = 64'h0;
      1: value = 64'h1;
      2: value = '1;
      3: value = (size == ATOMIC_SIZE_64) ? 64'h7FFF_FFFF_FFFF_FFFF : 64'h7FFF_FFFF;
      4: value = (size == ATOMIC_SIZE_64) ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
      5: value = (size == ATOMIC_SIZE_64) ? 64'hFFFF_FFFF_FFFF_FFFE : 64'hFFFF_FFFE;
      default: value = {rand32(), rand32()};
    endcase
    return (size == ATOMIC_SIZE_64) ? value : {32'h0, value[31:0]};
  endfunction

  function automatic bit known_txn(input int t, input string what);
    if ((t < 0) || (t >= txn_count)) begin
      fail($sformatf("%s for unknown txn %0d", what, t));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void pick_atomic(input int t);
    int bytes;
    if (!known_txn(t, "atomic request")) begin
      return;
    end
    txns[t].atomic_op   = lhn_atomic_op_e'(rand_range(0, 9));
    txns[t].atomic_size = chance(50) ? ATOMIC_SIZE_64 : ATOMIC_SIZE_32;
    bytes               = (txns[t].atomic_size == ATOMIC_SIZE_64) ? 8 : 4;
    txns[t].offset      = rand_range(0, 64 / bytes - 1) * bytes;
    txns[t].operand     = {rand32(), rand32(), rand32(), rand32()};
    if (chance(50)) begin
      if (txns[t].atomic_size == ATOMIC_SIZE_64) begin
        txns[t].operand[63:0] = edge_value(ATOMIC_SIZE_64);
      end else begin
        txns[t].operand[31:0] = 32'(edge_value(ATOMIC_SIZE_32));
      end
    end
  endfunction

  // Base data for an atomic often holds the operand or a boundary value, so that CAS
  // succeeds and equal or signed-boundary comparisons occur
  function automatic logic [255:0] plant(input int t, input int beat, input logic [255:0] data);
    logic [255:0] value;
    logic [ 63:0] word;
    int           bytes;
    int           start;
    value = data;
    if (!known_txn(
            t, "base data"
        ) || (txns[t].opcode != OP_ATOMIC) || (beat != txns[t].offset / 32) || chance(
            40
        )) begin
      return value;
    end
    bytes = (txns[t].atomic_size == ATOMIC_SIZE_64) ? 8 : 4;
    start = txns[t].offset % 32;
    word  = chance(50) ? txns[t].operand[63:0] : edge_value(txns[t].atomic_size);
    for (int byte_index = 0; byte_index < bytes; byte_index++) begin
      value[(start+byte_index)*8+:8] = word[byte_index*8+:8];
    end
    return value;
  endfunction

  function automatic logic [63:0] atomic_value(input lhn_atomic_op_e op,
                                               input lhn_atomic_size_e size, input logic [63:0] old,
                                               input logic [127:0] operand, output bit store);
    logic [63:0] mask;
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] swap;
    bit          signed_less;
    bit          unsigned_less;
    mask  = (size == ATOMIC_SIZE_64) ? '1 : 64'hFFFF_FFFF;
    a     = old & mask;
    b     = operand[63:0] & mask;
    swap  = (size == ATOMIC_SIZE_64) ? operand[127:64] : {32'h0, operand[63:32]};
    store = 1'b1;
    if (size == ATOMIC_SIZE_64) begin
      signed_less = $signed(a) < $signed(b);
    end else begin
      signed_less = $signed(a[31:0]) < $signed(b[31:0]);
    end
    unsigned_less = a < b;
    case (op)
      ATOMIC_ADD:  return (a + b) & mask;
      ATOMIC_AND:  return a & b;
      ATOMIC_OR:   return a | b;
      ATOMIC_XOR:  return a ^ b;
      ATOMIC_SMAX: return signed_less ? b : a;
      ATOMIC_SMIN: return signed_less ? a : b;
      ATOMIC_UMAX: return unsigned_less ? b : a;
      ATOMIC_UMIN: return unsigned_less ? a : b;
      ATOMIC_SWAP: return b;
      default: begin
        store = (a == b);
        return store ? swap : a;
      end
    endcase
  endfunction

  // Runs the atomic on the buffer model once every base beat has arrived
  function automatic void atomic_apply(input int t);
    bit          beat;
    int          start;
    int          bytes;
    bit          store;
    logic [63:0] old;
    logic [63:0] value;
    if (txns[t].atomic_applied) begin
      return;
    end
    txns[t].atomic_applied = 1'b1;
    beat = txns[t].offset >= 32;
    start = txns[t].offset % 32;
    bytes = (txns[t].atomic_size == ATOMIC_SIZE_64) ? 8 : 4;
    old = '0;
    for (int byte_index = 0; byte_index < bytes; byte_index++) begin
      old[byte_index*8+:8] = txns[t].buf_data[beat][(start+byte_index)*8+:8];
      if (!txns[t].buf_valid[beat][start+byte_index]) begin
        fail($sformatf("atomic txn %0d ran before its base byte %0d arrived", t, start + byte_index
             ));
      end
    end
    txns[t].old_value = old;
    txns[t].old_poison = txns[t].buf_poison[beat][start/8] || txns[t].mem_err;
    value = atomic_value(txns[t].atomic_op, txns[t].atomic_size, old, txns[t].operand, store);
    if (txns[t].atomic_op == ATOMIC_CAS) begin
      if (store) atomic_cas_match++;
      else atomic_cas_miss++;
    end
    if (!txns[t].atomic_deferred) atomic_direct++;
    else if (txns[t].snoop_data) atomic_owner_data++;
    else atomic_owner_empty++;
    if (txns[t].mem_err) atomic_mem_err++;
    if (txns[t].old_poison) atomic_poisoned++;
    // A poisoned old value is written back even by a CAS that fails, so that the word
    // stays poisoned
    if (store || txns[t].old_poison) begin
      for (int byte_index = 0; byte_index < bytes; byte_index++) begin
        txns[t].buf_data[beat][(start+byte_index)*8+:8] = store ? value[byte_index*8+:8] :
                                                                  old[byte_index*8+:8];
        txns[t].buf_written[beat][start+byte_index] = 1'b1;
      end
      txns[t].buf_poison[beat][start/8] = txns[t].old_poison;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Transaction completion
  // ---------------------------------------------------------------------------

  function automatic void finalize(input int t);
    if (txns[t].final_done) begin
      fail($sformatf("txn %0d finished twice", t));
    end
    txns[t].final_done  = 1'b1;
    txns[t].final_cycle = now;
    line_inflight[txns[t].line_index]--;
    if (txns[t].presented) begin
      line_presented[txns[t].line_index]--;
    end
    line_last_final[txns[t].line_index] = now;
    finals++;
    progress();
    if (!txns[t].is_binv) begin
      port_line_busy[txns[t].port][txns[t].line_index] = 1'b0;
      port_txn_busy[txns[t].port][txns[t].txn_id]      = 1'b0;
      port_outstanding[txns[t].port]--;
      live_txn.delete(txns[t].port * 64 + txns[t].txn_id);
    end
  endfunction

  // A failed memory read needs a completion pass to fix the SF, which writes and atomics
  // never change
  function automatic bit completion_needed(input int t);
    if (!known_txn(t, "completion check")) begin
      return 1'b0;
    end
    return txns[t].need_complete ||
           (txns[t].mem_err &&
            !(txns[t].opcode inside {OP_ATOMIC, OP_WR_UNIQUE_PTL, OP_WR_UNIQUE_FULL}));
  endfunction

  function automatic void event_done(input int t);
    if (txns[t].events_left <= 0) begin
      fail($sformatf("txn %0d plan %0d: unexpected extra event", t, txns[t].plan));
      return;
    end
    txns[t].events_left--;
    progress();
    if (txns[t].events_left == 0) begin
      if (completion_needed(t) && !txns[t].completion_done) begin
        txns[t].completion_expected = 1'b1;
      end else begin
        finalize(t);
      end
    end
  endfunction

  // The tracker is done with a transaction once its last response has entered RSP out,
  // which can be before that response reaches the test's end of the link
  function automatic bit only_response_left(input int t);
    return (t >= 0) && !txns[t].final_done && (txns[t].events_left == 1) && txns[t].expect_final &&
           (!completion_needed(t) || txns[t].completion_done);
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline model: lookup outcomes
  // ---------------------------------------------------------------------------

  function automatic void schedule_fill(input int t, input int base);
    int due;
    due = base;
    for (int beat = 0; beat < 2; beat++) begin
      fill_item_t item;
      item.txn    = t;
      item.due    = due + beat;
      item.beat   = beat;
      item.err    = txns[t].mem_err;
      item.poison = txns[t].mem_err ? 4'hF : (chance(10) ? 4'(rand32()) : 4'h0);
      // An atomic's failed read may poison one beat only
      if (txns[t].mem_err && (txns[t].opcode == OP_ATOMIC) && chance(50)) begin
        item.poison = 4'h0;
      end
      item.data = plant(t, beat, rand_data());
      item.last = (beat == 1);
      if (txns[t].fill == FILL_MEM) begin
        mem_q.push_back(item);
      end else begin
        da_q.push_back(item);
      end
    end
    txns[t].fill_started = 1'b1;
  endfunction

  function automatic void schedule_snoop(input int t);
    if (txns[t].snoop_data) begin
      for (int beat = 0; beat < 2; beat++) begin
        dat_item_t item;
        item.txn    = t;
        item.due    = plan_base + rand_range(1, 8) + beat;
        item.opcode = DAT_SNOOP;
        item.beat   = beat;
        item.be     = '1;
        item.poison = chance(10);
        item.data   = plant(t, beat, rand_data());
        dat_q.push_back(item);
      end
      txns[t].snoop_beats_left = 2;
    end else begin
      event_item_t item;
      item.txn = t;
      item.due = plan_base + rand_range(1, 10);
      snp_q.push_back(item);
    end
  endfunction

  // Work that a result starts is scheduled after the result reaches the tracker
  function automatic lhn_pass_result_t lookup_result(input int t, input logic [5:0] entry);
    lhn_pass_result_t value;
    plan_base             = now + ResultLatency + 1;
    value                 = '0;
    value.kind            = PASS_LOOKUP;
    value.entry           = entry;
    value.data_src        = SRC_NONE;
    value.resp            = RESP_NONE;
    value.grant           = CS_I;
    txns[t].slc_way       = rand_range(0, 15);
    txns[t].need_complete = chance(knob_complete_percent);
    txns[t].snoop         = 1'b0;
    txns[t].snoop_data    = 1'b0;
    txns[t].fill          = FILL_NONE;
    txns[t].mem_err       = 1'b0;
    txns[t].events_left   = 0;
    txns[t].write_deferred = 1'b0;

    if (txns[t].is_binv) begin
      txns[t].plan = PLAN_BINV;
    end else if (knob_error_plan == 1) begin
      txns[t].plan = PLAN_PROTOCOL_ERROR;
    end else if (knob_error_plan == 2) begin
      txns[t].plan = PLAN_FORWARD_FAIL;
    end else if (knob_hold && ((txns[t].opcode == OP_RD_SHARED) || (txns[t].opcode == OP_EVICT))) begin
      txns[t].plan = PLAN_HOLD;
    end else begin
      case (txns[t].opcode)
        OP_RD_SHARED:      txns[t].plan = PLAN_READ_SLC;
        OP_RD_UNIQUE:      txns[t].plan = chance(25) ? PLAN_READ_MEM_BUF : PLAN_READ_SNOOP;
        OP_UPGRADE:        txns[t].plan = chance(20) ? PLAN_UPGRADE_FAIL : PLAN_UPGRADE;
        OP_WB_DIRTY:       txns[t].plan = PLAN_WB_SLC;
        OP_WB_CLEAN:       txns[t].plan = chance(50) ? PLAN_WB_MEM : PLAN_EVICT_COMP;
        OP_EVICT:          txns[t].plan = PLAN_EVICT_COMP;
        OP_WR_UNIQUE_PTL:  txns[t].plan = PLAN_WRITE_MERGE;
        OP_WR_UNIQUE_FULL: txns[t].plan = PLAN_WRITE_FULL;
        OP_READ_ONCE:      txns[t].plan = PLAN_READ_ONCE;
        OP_ATOMIC:         txns[t].plan = chance(85) ? PLAN_ATOMIC_GO : PLAN_ATOMIC_ERROR;
        default:           txns[t].plan = PLAN_READ_SLC;
      endcase
    end

    case (txns[t].plan)
      PLAN_HOLD: begin
        value.wait_ack      = 1'b1;
        txns[t].wait_ack    = 1'b1;
        txns[t].events_left = 1;
      end
      PLAN_READ_SLC: begin
        value.resp          = RESP_DATA;
        value.data_src      = SRC_SLC;
        value.grant         = CS_S;
        value.wait_ack      = 1'b1;
        txns[t].wait_ack    = 1'b1;
        txns[t].events_left = 1;
        ack_q.push_back('{txn: t, due: plan_base + rand_range(1, 10)});
      end
      PLAN_READ_SNOOP: begin
        value.resp          = RESP_DATA;
        value.data_src      = SRC_SNOOP;
        value.snoop_sent    = 1'b1;
        value.grant         = CS_M;
        value.wait_ack      = 1'b1;
        txns[t].snoop       = 1'b1;
        txns[t].snoop_data  = 1'b1;
        txns[t].fill        = FILL_SNOOP;
        txns[t].grant       = CS_M;
        txns[t].wait_ack    = 1'b1;
        txns[t].expect_dout = 1'b1;
        txns[t].events_left = 3;
        schedule_snoop(t);
      end
      PLAN_READ_MEM_BUF: begin
        value.resp          = RESP_DATA;
        value.data_src      = SRC_MEM;
        value.snoop_sent    = 1'b1;
        value.grant         = CS_E;
        value.wait_ack      = 1'b1;
        txns[t].snoop       = 1'b1;
        txns[t].fill        = FILL_MEM;
        txns[t].grant       = CS_E;
        txns[t].wait_ack    = 1'b1;
        txns[t].expect_dout = 1'b1;
        txns[t].events_left = 4;
        schedule_snoop(t);
        schedule_fill(t, plan_base + rand_range(0, 12));
      end
      PLAN_UPGRADE, PLAN_UPGRADE_FAIL: begin
        value.resp           = (txns[t].plan == PLAN_UPGRADE) ? RESP_COMP : RESP_COMP_FAIL;
        value.grant          = (txns[t].plan == PLAN_UPGRADE) ? CS_E : CS_I;
        value.wait_ack       = 1'b1;
        value.snoop_sent     = (txns[t].plan == PLAN_UPGRADE) && chance(60);
        txns[t].snoop        = value.snoop_sent;
        txns[t].grant        = value.grant;
        txns[t].wait_ack     = 1'b1;
        txns[t].expect_final = 1'b1;
        txns[t].final_op     = (txns[t].plan == PLAN_UPGRADE) ? RSPO_COMP : RSPO_COMP_FAIL;
        txns[t].events_left  = txns[t].snoop ? 3 : 2;
        if (txns[t].snoop) begin
          schedule_snoop(t);
        end
      end
      PLAN_WB_SLC: begin
        value.resp               = RESP_WR_GO;
        value.slc_fill           = 1'b1;
        value.slc_way_valid      = 1'b1;
        value.slc_way            = 4'(txns[t].slc_way);
        txns[t].expect_go        = 1'b1;
        txns[t].expect_da_wr     = 1'b1;
        txns[t].write_beats_left = 2;
        txns[t].events_left      = 3;
      end
      PLAN_WB_MEM: begin
        value.resp               = RESP_WR_GO;
        value.mem_write          = 1'b1;
        txns[t].expect_go        = 1'b1;
        txns[t].expect_mem_wr    = 1'b1;
        txns[t].write_beats_left = 2;
        txns[t].events_left      = 3;
      end
      PLAN_EVICT_COMP: begin
        value.resp           = RESP_COMP;
        txns[t].expect_final = 1'b1;
        txns[t].final_op     = RSPO_COMP;
        txns[t].grant        = CS_I;
        txns[t].events_left  = 1;
      end
      PLAN_WRITE_MERGE, PLAN_WRITE_FULL: begin
        txns[t].write_deferred = (txns[t].plan == PLAN_WRITE_MERGE) && chance(35);
        if (txns[t].write_deferred) begin
          // W4 snoops the unique holder and leaves the write and any base read to the
          // completion pass
          value.resp               = RESP_WR_GO;
          value.snoop_sent         = 1'b1;
          value.data_src           = SRC_SNOOP;
          value.slc_way_valid      = chance(50);
          value.slc_way            = 4'(txns[t].slc_way);
          txns[t].need_complete    = 1'b1;
          txns[t].snoop            = 1'b1;
          txns[t].snoop_data       = chance(50);
          txns[t].fill             = txns[t].snoop_data ? FILL_SNOOP : FILL_NONE;
          txns[t].expect_go        = 1'b1;
          txns[t].expect_final     = 1'b1;
          txns[t].final_op         = RSPO_COMP;
          txns[t].grant            = CS_I;
          txns[t].write_beats_left = 2;
          txns[t].fill_after_write = 1'b0;
          txns[t].events_left      = 3;
          schedule_snoop(t);
        end else begin
          value.resp = RESP_WR_GO;
          value.slc_fill = 1'b1;
          value.slc_way_valid = 1'b1;
          value.slc_way = 4'(txns[t].slc_way);
          value.snoop_sent = chance(40);
          txns[t].snoop = value.snoop_sent;
          txns[t].snoop_data = value.snoop_sent && (txns[t].plan == PLAN_WRITE_MERGE) && chance(50);
          txns[t].expect_go = 1'b1;
          txns[t].expect_da_wr = 1'b1;
          txns[t].expect_final = 1'b1;
          txns[t].final_op = RSPO_COMP;
          txns[t].grant = CS_I;
          txns[t].write_beats_left = 2;
          txns[t].events_left = 4 + (txns[t].snoop ? 1 : 0);
          if (txns[t].plan == PLAN_WRITE_MERGE) begin
            txns[t].fill             = chance(knob_mem_fill_percent) ? FILL_MEM : FILL_DA;
            value.data_src           = (txns[t].fill == FILL_MEM) ? SRC_MEM : SRC_SLC;
            txns[t].mem_err          = (txns[t].fill == FILL_MEM) && chance(knob_mem_err_percent);
            txns[t].final_op         = txns[t].mem_err ? RSPO_ERROR : RSPO_COMP;
            txns[t].fill_after_write = chance(50);
            txns[t].events_left++;
            if (!txns[t].fill_after_write) begin
              schedule_fill(t, plan_base + rand_range(0, 3));
            end
          end
          if (txns[t].snoop) begin
            schedule_snoop(t);
          end
        end
      end
      PLAN_READ_ONCE: begin
        value.resp          = RESP_DATA;
        txns[t].events_left = 1;
        if (chance(50)) begin
          value.data_src  = SRC_MEM;
          txns[t].fill    = FILL_MEM;
          txns[t].mem_err = chance(knob_mem_err_percent);
          mem_done_q.push_back('{txn: t, due: plan_base + rand_range(0, 8)});
        end else begin
          // A direct SLC read, whose last beat may wait long on DAT out
          value.data_src = SRC_SLC;
          value.slc_hit  = 1'b1;
          port_done_q.push_back('{txn: t, due: plan_base + rand_range(0, 40)});
        end
      end
      PLAN_PROTOCOL_ERROR: begin
        value.resp           = RESP_ERROR;
        value.protocol_err   = 1'b1;
        txns[t].expect_final = 1'b1;
        txns[t].final_op     = RSPO_ERROR;
        txns[t].events_left  = 1;
        expected_events.push_back('{port: txns[t].port, opcode: txns[t].opcode,
                                    cause: CAUSE_READ_FROM_OWNER});
      end
      PLAN_FORWARD_FAIL: begin
        // The owner answers the forward without data, so the read ends with ERROR
        value.resp           = RESP_DATA;
        value.data_src       = SRC_FWD;
        value.snoop_sent     = 1'b1;
        value.wait_ack       = 1'b1;
        value.grant          = CS_S;
        txns[t].snoop        = 1'b1;
        txns[t].expect_final = 1'b1;
        txns[t].final_op     = RSPO_ERROR;
        txns[t].events_left  = 2;
        expected_events.push_back('{port: SnoopedPort, opcode: txns[t].opcode,
                                    cause: CAUSE_FWD_NO_DATA});
        schedule_snoop(t);
      end
      PLAN_ATOMIC_ERROR: begin
        value.resp           = RESP_ERROR;
        txns[t].expect_final = 1'b1;
        txns[t].final_op     = RSPO_ERROR;
        txns[t].grant        = CS_I;
        txns[t].events_left  = 1;
      end
      PLAN_ATOMIC_GO: begin
        // A1 and A2 read the base at lookup. A3 and A4 snoop the owner and leave the
        // write and any base read to the completion pass.
        value.resp               = RESP_WR_GO;
        txns[t].expect_go        = 1'b1;
        txns[t].write_beats_left = 1;
        txns[t].atomic_deferred  = chance(35);
        if (txns[t].atomic_deferred) begin
          value.snoop_sent      = 1'b1;
          value.data_src        = SRC_SNOOP;
          value.slc_way_valid   = chance(50);
          value.slc_way         = 4'(txns[t].slc_way);
          txns[t].need_complete = 1'b1;
          txns[t].snoop         = 1'b1;
          txns[t].snoop_data    = chance(50);
          txns[t].fill          = txns[t].snoop_data ? FILL_SNOOP : FILL_NONE;
          txns[t].events_left   = 3;
          schedule_snoop(t);
        end else begin
          value.snoop_sent      = chance(30);
          txns[t].need_complete = 1'b0;
          txns[t].snoop         = value.snoop_sent;
          txns[t].expect_dout   = 1'b1;
          atomic_write_plan(t, value);
          txns[t].events_left = 5 + (txns[t].snoop ? 1 : 0);
          txns[t].fill_after_write = chance(50);
          if (!txns[t].fill_after_write) begin
            schedule_fill(t, plan_base + rand_range(0, 3));
          end
          if (txns[t].snoop) begin
            schedule_snoop(t);
          end
        end
      end
      default: begin
        // Back-invalidation: snoop the holders, write back dirty data, then a completion pass
        value.snoop_sent      = 1'b1;
        value.slc_fill        = chance(50);
        value.slc_way_valid   = value.slc_fill;
        value.slc_way         = 4'(txns[t].slc_way);
        value.need_complete   = 1'b1;
        txns[t].need_complete = 1'b1;
        txns[t].snoop         = 1'b1;
        txns[t].snoop_data    = chance(50);
        txns[t].fill          = txns[t].snoop_data ? FILL_SNOOP : FILL_NONE;
        txns[t].expect_da_wr  = value.slc_fill && txns[t].snoop_data;
        txns[t].events_left   = 1 + (txns[t].expect_da_wr ? 1 : 0);
        schedule_snoop(t);
      end
    endcase
    value.need_complete = txns[t].need_complete;
    if (value.slc_way_valid) begin
      txns[t].slc_recorded     = 1'b1;
      txns[t].slc_record_cycle = plan_base - 1;
    end
    return value;
  endfunction

  // The base source and the destination of an atomic's line
  function automatic void atomic_write_plan(input int t, inout lhn_pass_result_t value);
    if (!known_txn(t, "atomic plan")) begin
      return;
    end
    txns[t].fill    = chance(knob_mem_fill_percent) ? FILL_MEM : FILL_DA;
    value.data_src  = (txns[t].fill == FILL_MEM) ? SRC_MEM : SRC_SLC;
    txns[t].mem_err = (txns[t].fill == FILL_MEM) && chance(knob_mem_err_percent);
    if (chance(20)) begin
      value.mem_write       = 1'b1;
      txns[t].expect_mem_wr = 1'b1;
    end else begin
      value.slc_fill       = 1'b1;
      value.slc_way_valid  = 1'b1;
      value.slc_way        = 4'(txns[t].slc_way);
      txns[t].expect_da_wr = 1'b1;
    end
  endfunction

  // Completion pass of A3 and A4: the line's way, and the base read when the owner sent none
  function automatic lhn_pass_result_t atomic_completion(input int t, input logic [5:0] entry);
    lhn_pass_result_t value;
    plan_base   = now + ResultLatency + 1;
    value       = '0;
    value.kind  = PASS_COMPLETE;
    value.entry = entry;
    value.grant = CS_I;
    if (!txns[t].slc_recorded) begin
      txns[t].slc_way = rand_range(0, 15);
    end
    txns[t].expect_dout     = 1'b1;
    txns[t].completion_done = 1'b1;
    if (txns[t].snoop_data) begin
      if (chance(20)) begin
        value.mem_write       = 1'b1;
        txns[t].expect_mem_wr = 1'b1;
      end else begin
        value.slc_fill       = 1'b1;
        value.slc_way_valid  = 1'b1;
        value.slc_way        = 4'(txns[t].slc_way);
        txns[t].expect_da_wr = 1'b1;
      end
      txns[t].events_left = 2;
    end else begin
      atomic_write_plan(t, value);
      txns[t].events_left = 3;
      schedule_fill(t, plan_base + rand_range(0, 3));
    end
    if (value.slc_way_valid) begin
      txns[t].slc_recorded     = 1'b1;
      txns[t].slc_record_cycle = plan_base - 1;
    end
    return value;
  endfunction

  // Completion pass of W4: the line's way, and the base read when the holder sent none
  function automatic lhn_pass_result_t write_completion(input int t, input logic [5:0] entry);
    lhn_pass_result_t value;
    plan_base   = now + ResultLatency + 1;
    value       = '0;
    value.kind  = PASS_COMPLETE;
    value.entry = entry;
    value.grant = CS_I;
    if (!txns[t].slc_recorded) begin
      txns[t].slc_way = rand_range(0, 15);
    end
    txns[t].completion_done = 1'b1;
    if (txns[t].snoop_data) begin
      if (chance(20)) begin
        value.mem_write       = 1'b1;
        txns[t].expect_mem_wr = 1'b1;
      end else begin
        value.slc_fill       = 1'b1;
        value.slc_way_valid  = 1'b1;
        value.slc_way        = 4'(txns[t].slc_way);
        txns[t].expect_da_wr = 1'b1;
      end
      txns[t].events_left = 2;
      write_owner_data++;
    end else begin
      atomic_write_plan(t, value);
      txns[t].final_op    = txns[t].mem_err ? RSPO_ERROR : RSPO_COMP;
      txns[t].events_left = 3;
      schedule_fill(t, plan_base + rand_range(0, 3));
      write_owner_empty++;
    end
    if (value.slc_way_valid) begin
      txns[t].slc_recorded     = 1'b1;
      txns[t].slc_record_cycle = plan_base - 1;
    end
    return value;
  endfunction

  // ---------------------------------------------------------------------------
  // Pass observation
  // ---------------------------------------------------------------------------

  function automatic int find_binv(input logic [41:0] line);
    for (int index = 0; index < txn_count; index++) begin
      if (txns[index].is_binv && !txns[index].presented && (txns[index].line == line)) begin
        return index;
      end
    end
    return -1;
  endfunction

  function automatic void check_chain(input int t);
    for (int index = 0; index < txn_count; index++) begin
      int other;
      other = index;
      if ((other == t) || (txns[other].line != txns[t].line) || (txns[other].seq < 0 && !txns[other].is_binv)) begin
        continue;
      end
      if (txns[other].presented && !txns[other].final_done && !only_response_left(
              other
          ) && !(txns[t].claim && txns[other].replay_pending)) begin
        fail(
            $sformatf(
            "txn %0d on line %h presented while txn %0d on it is still live", t, txns[t].line, other
            ));
      end
      if (!txns[t].is_binv && !txns[other].is_binv && (txns[other].cls == txns[t].cls) && (txns[other].seq >= 0) &&
          (txns[other].seq < txns[t].seq) && !txns[other].presented) begin
        fail($sformatf(
             "txn %0d (arrival %0d) presented ahead of txn %0d (arrival %0d) on line %h",
             t,
             txns[t].seq,
             other,
             txns[other].seq,
             txns[t].line
             ));
      end
    end
  endfunction

  function automatic void observe_pass();
    logic [2:0] slot;
    int t;
    int index;
    result_item_t item;

    if (!pass_valid) begin
      slot             = 3'(now % HistoryCycles);
      hist_valid[slot] = 1'b0;
      return;
    end

    // No pass on a set that an older pass writes after this one reads, and no
    // P1 read in the cycle of an older pass's P4 write on the same bank
    for (int back = 1; back <= PipeWriteDelay; back++) begin
      logic [2:0] old;
      old = 3'((now - back + HistoryCycles) % HistoryCycles);
      if ((now - back >= 0) && hist_valid[old] && (hist_set[old] == pass.line_addr[9:0])) begin
        fail($sformatf("pass on set %0d while a pass on it is in flight", pass.line_addr[9:0]));
      end
      if ((back == PipeWriteDelay) && (now - back >= 0) && hist_valid[old] &&
          (hist_set[old][1:0] == pass.line_addr[1:0])) begin
        fail($sformatf(
             "pass on bank %0d meets the write of the pass %0d cycles before",
             pass.line_addr[1:0],
             back
             ));
      end
    end
    slot             = 3'(now % HistoryCycles);
    hist_valid[slot] = 1'b1;
    hist_set[slot]   = pass.line_addr[9:0];

    item.due         = now + ResultLatency;
    item.entry       = int'(pass.entry);
    item.value       = '0;

    if (pass.kind == PASS_LOOKUP && entry_txn[pass.entry] >= 0 &&
        !txns[entry_txn[pass.entry]].final_done && txns[entry_txn[pass.entry]].presented &&
        !only_response_left(
            entry_txn[pass.entry]
        )) begin
      // Replayed lookup
      t = entry_txn[pass.entry];
      if (!txns[t].replay_pending) begin
        fail($sformatf("entry %0d looked up again without a replay", pass.entry));
      end
      if (txns[t].replay_wake == int'(WAKE_WBB_FREE) && wake_wbb_cycle < txns[t].replay_cycle) begin
        fail($sformatf("entry %0d replayed before a write-back buffer slot freed", pass.entry));
      end
      if (txns[t].replay_wake == int'(WAKE_DA_SPACE) &&
          wake_da_cycle[bank_of(pass.line_addr)] < txns[t].replay_cycle) begin
        fail($sformatf("entry %0d replayed before its bank's data array space freed", pass.entry));
      end
      txns[t].replay_pending = 1'b0;
      item.value             = lookup_result(t, pass.entry);
    end else if (pass.kind == PASS_LOOKUP) begin
      if (pass.opcode == OP_BINV) begin
        index = find_binv(pass.line_addr);
      end else if (live_txn.exists(int'(pass.src_port) * 64 + int'(pass.txn_id))) begin
        index = live_txn[int'(pass.src_port)*64+int'(pass.txn_id)];
      end else begin
        index = -1;
      end
      if (index < 0) begin
        fail($sformatf("lookup for unknown request port %0d txn %0d", pass.src_port, pass.txn_id));
        return;
      end
      t = index;
      if (txns[t].presented) begin
        fail($sformatf("txn %0d presented twice", t));
      end
      if ((pass.opcode != txns[t].opcode) || (pass.line_addr != txns[t].line)) begin
        fail($sformatf(
             "lookup for txn %0d carries opcode %0d line %h", t, pass.opcode, pass.line_addr));
      end
      check_chain(t);
      txns[t].presented = 1'b1;
      line_presented[txns[t].line_index]++;
      txns[t].entry         = int'(pass.entry);
      txns[t].lookup_cycle  = now;
      entry_txn[pass.entry] = index;
      lookups++;
      progress();
      if (chance(knob_replay_percent)) begin
        int wake;
        wake = (knob_replay_wake >= 0) ? knob_replay_wake : rand_range(0, 2);
        item.value.kind = PASS_LOOKUP;
        item.value.entry = pass.entry;
        item.value.replay = 1'b1;
        item.value.wake = (wake == 0) ? WAKE_NONE : ((wake == 1) ? WAKE_WBB_FREE : WAKE_DA_SPACE);
        txns[t].replay_wake = int'(item.value.wake);
        txns[t].replay_cycle = now;
        txns[t].replay_pending = 1'b1;
      end else begin
        item.value = lookup_result(t, pass.entry);
      end
    end else begin
      // Completion pass
      if (entry_txn[pass.entry] < 0) begin
        fail($sformatf("completion pass for idle entry %0d", pass.entry));
        return;
      end
      t = entry_txn[pass.entry];
      if (!completion_needed(
              t
          ) || txns[t].final_done || !((txns[t].events_left == 0) ||
                                       ((txns[t].events_left == 1) && txns[t].expect_final))) begin
        fail($sformatf(
             "completion pass for txn %0d (plan %0d, events left %0d, final %0d, snoop %0d/%0d fill %0d err %0d go %0d final %0d da %0d writes %0d) before its work is done",
             t,
             txns[t].plan,
             txns[t].events_left,
             txns[t].final_done,
             txns[t].snoop,
             txns[t].snp_done_sent,
             txns[t].fill,
             txns[t].mem_err,
             txns[t].expect_go,
             txns[t].expect_final,
             txns[t].da_wr_beats,
             txns[t].write_beats_left
             ));
      end
      if (pass.mem_err != txns[t].mem_err) begin
        fail($sformatf("completion pass for txn %0d with mem_err %0d", t, pass.mem_err));
      end
      if (txns[t].snoop && (pass.snoop.any_data != txns[t].snoop_data)) begin
        fail($sformatf("completion pass for txn %0d lost the snoop outcome", t));
      end
      if (pass.buf_dirty != (txns[t].wrote || txns[t].snoop_data)) begin
        fail($sformatf("completion pass for txn %0d with buf_dirty %0d", t, pass.buf_dirty));
      end
      if ((pass.slc_way_valid != txns[t].slc_recorded) ||
          (txns[t].slc_recorded && (pass.slc_way != 4'(txns[t].slc_way)))) begin
        fail($sformatf("completion pass for txn %0d with the wrong SLC way", t));
      end
      if ((pass.sf_way_valid != txns[t].is_binv) ||
          (txns[t].is_binv && (pass.sf_way != 4'(txns[t].sf_way)))) begin
        fail($sformatf("completion pass for txn %0d with the wrong SF way", t));
      end
      if ((pass.opcode != txns[t].opcode) || (pass.line_addr != txns[t].line) ||
          (!txns[t].is_binv && ((pass.src_port != 5'(txns[t].port)) ||
                                (pass.txn_id != 6'(txns[t].txn_id))))) begin
        fail($sformatf("completion pass for txn %0d carries another request", t));
      end
      if (txns[t].plan == PLAN_ATOMIC_GO) begin
        item.value = atomic_completion(t, pass.entry);
      end else if (txns[t].write_deferred) begin
        item.value = write_completion(t, pass.entry);
      end else begin
        item.value.kind  = PASS_COMPLETE;
        item.value.entry = pass.entry;
        completion_q.push_back('{txn: t, due: now + ResultLatency});
      end
    end
    result_q.push_back(item);
  endfunction

  // ---------------------------------------------------------------------------
  // RSP out, DAT out and writes observed
  // ---------------------------------------------------------------------------

  function automatic int entry_owner(input int entry, input string what);
    if ((entry_txn[entry] < 0) || txns[entry_txn[entry]].final_done) begin
      fail($sformatf("%s for idle entry %0d", what, entry));
      return -1;
    end
    return entry_txn[entry];
  endfunction

  function automatic void schedule_writes(input int t);
    int beats;
    beats = (txns[t].plan == PLAN_ATOMIC_GO) ? 1 : 2;
    for (int beat = 0; beat < beats; beat++) begin
      dat_item_t item;
      item.txn    = t;
      item.due    = now + rand_range(1, 6) + beat;
      item.opcode = DAT_WRITE;
      item.beat   = beat;
      item.data   = rand_data();
      item.poison = chance(5);
      if (txns[t].plan == PLAN_ATOMIC_GO) begin
        item.data[127:0] = txns[t].operand;
        item.poison      = 1'b0;
      end
      if (txns[t].plan == PLAN_WRITE_MERGE) begin
        item.be = chance(10) ? 32'h0 : rand32();
      end else begin
        item.be = '1;
      end
      dat_q.push_back(item);
    end
  endfunction

  function automatic void observe_rsp();
    int t;
    int key;
    if (!(rsp_valid && rsp_ready)) begin
      return;
    end
    progress();
    if (rsp_msg.rsp.slice != SliceId) begin
      fail("RSP out with the wrong slice");
    end
    case (rsp_msg.rsp.opcode)
      RSPO_RETRY: begin
        retry_count++;
        key = int'(rsp_msg.tgt_port) * 64 + int'(rsp_msg.rsp.txn_id);
        if (!live_txn.exists(key)) begin
          fail("RETRY for an unknown request");
          return;
        end
        t = live_txn[key];
        if (txns[t].retried) begin
          fail($sformatf("txn %0d retried twice", t));
        end
        if (txns[t].presented) begin
          fail($sformatf("txn %0d retried after its lookup", t));
        end
        if (int'(rsp_msg.rsp.retry_class) != txns[t].cls) begin
          fail($sformatf("txn %0d retried in the wrong class", t));
        end
        txns[t].retried     = 1'b1;
        txns[t].retry_cycle = now;
        retried_q[txns[t].port*2+txns[t].cls].push_back(t);
        foreach (arrivals[index]) begin
          if ((arrivals[index].txn == t) && !arrivals[index].resend) begin
            arrivals[index].known = 1'b1;
            arrivals[index].retry = 1'b1;
          end
        end
      end
      RSPO_CRD_GRANT: begin
        int cls;
        int port;
        grant_count++;
        cls  = int'(rsp_msg.rsp.retry_class);
        port = int'(rsp_msg.tgt_port);
        grants_seen[cls].push_back(port);
        if (retried_q[port*2+cls].size() == 0) begin
          fail($sformatf("CRD_GRANT to port %0d class %0d with nothing retried", port, cls));
          return;
        end
        t = retried_q[port*2+cls].pop_front();
        txns[t].grant_cycle = now;
        req_q.push_back('{txn: t, resend: 1'b1, due: now + rand_range(1, knob_resend_delay)});
      end
      default: begin
        // The entry may already serve a new transaction while this response waited in RSP out
        key = int'(rsp_msg.tgt_port) * 64 + int'(rsp_msg.rsp.txn_id);
        if (!live_txn.exists(key)) begin
          fail("response for an unknown request");
          return;
        end
        t = live_txn[key];
        if (txns[t].bad_resend) begin
          if (rsp_msg.rsp.opcode != RSPO_ERROR) begin
            fail("resend without a grant not answered with ERROR");
          end
          finalize(t);
          return;
        end
        if (txns[t].entry != int'(rsp_msg.rsp.htid[5:0])) begin
          fail($sformatf("response for txn %0d carries entry %0d", t, rsp_msg.rsp.htid[5:0]));
        end
        if ((rsp_msg.tgt_port != 5'(txns[t].port)) || (rsp_msg.rsp.txn_id != 6'(txns[t].txn_id)) ||
            (rsp_msg.rsp.htid[7:6] != SliceId)) begin
          fail($sformatf("response for txn %0d misaddressed", t));
        end
        if (rsp_msg.rsp.opcode == RSPO_WR_GO) begin
          if (!txns[t].expect_go) begin
            fail($sformatf("unexpected WR_GO for txn %0d", t));
          end
          if (txns[t].snoop && !txns[t].snp_done_sent) begin
            fail($sformatf("WR_GO for txn %0d before its snoops completed", t));
          end
          txns[t].expect_go = 1'b0;
          schedule_writes(t);
          event_done(t);
        end else begin
          if (!txns[t].expect_final || (rsp_msg.rsp.opcode != txns[t].final_op)) begin
            fail($sformatf("txn %0d plan %0d got response %0d", t, txns[t].plan, rsp_msg.rsp.opcode
                 ));
          end
          if (txns[t].snoop && !txns[t].snp_done_sent) begin
            fail($sformatf("txn %0d answered before its snoops completed", t));
          end
          if (txns[t].expect_da_wr && (txns[t].da_wr_beats != 2)) begin
            fail($sformatf("txn %0d answered before its SLC write", t));
          end
          if ((rsp_msg.rsp.opcode == RSPO_COMP) && (rsp_msg.rsp.state != txns[t].grant)) begin
            fail($sformatf("txn %0d COMP with state %0d", t, rsp_msg.rsp.state));
          end
          txns[t].expect_final = 1'b0;
          if (txns[t].wait_ack) begin
            ack_q.push_back('{txn: t, due: now + rand_range(1, 6)});
          end
          event_done(t);
        end
      end
    endcase
  endfunction

  // The old value is right-aligned with be over its bytes, and carries the word's poison
  function automatic void check_old_value(input int t);
    logic [ 31:0] be;
    logic [255:0] data;
    if (!txns[t].expect_dout || (dout_beat.tgt_port != 5'(txns[t].port)) ||
        (dout_beat.txn_id != 6'(txns[t].txn_id)) || (dout_beat.opcode != DAT_READ) ||
        (dout_beat.beat != 1'b0)) begin
      fail($sformatf("unexpected old-value beat for atomic txn %0d", t));
    end
    if (txns[t].snoop && !txns[t].snp_done_sent) begin
      fail($sformatf("atomic txn %0d returned its old value before its snoops completed", t));
    end
    atomic_apply(t);
    be   = (txns[t].atomic_size == ATOMIC_SIZE_64) ? 32'hFF : 32'hF;
    data = {192'h0, txns[t].old_value};
    if ((dout_beat.be != be) || (dout_beat.resp_err != txns[t].mem_err) ||
        (dout_beat.poison != txns[t].old_poison) ||
        (!txns[t].mem_err && !txns[t].old_poison && (dout_beat.data != data)) ||
        ((dout_beat.data & ~{192'h0, {32{be[7]}}, 32'hFFFF_FFFF}) != '0)) begin
      fail($sformatf(
           "atomic txn %0d op %0d size %0d offset %0d: old value %h be %h err %0d poison %0d, expected %h be %h err %0d poison %0d",
           t,
           txns[t].atomic_op,
           txns[t].atomic_size,
           txns[t].offset,
           dout_beat.data[63:0],
           dout_beat.be,
           dout_beat.resp_err,
           dout_beat.poison,
           txns[t].old_value,
           be,
           txns[t].mem_err,
           txns[t].old_poison
           ));
    end
    txns[t].expect_dout = 1'b0;
    event_done(t);
  endfunction

  function automatic void observe_dout();
    int t;
    int beat;
    if (!(dout_valid && dout_ready)) begin
      return;
    end
    t = entry_owner(int'(dout_beat.htid[5:0]), "DAT out");
    if (t < 0) begin
      return;
    end
    beat = int'(dout_beat.beat);
    if (txns[t].plan == PLAN_ATOMIC_GO) begin
      check_old_value(t);
      return;
    end
    if (!txns[t].expect_dout || (dout_beat.tgt_port != 5'(txns[t].port)) || (dout_beat.be != '1) ||
        (dout_beat.txn_id != 6'(txns[t].txn_id)) || (dout_beat.opcode != DAT_READ)) begin
      fail($sformatf("unexpected DAT out beat for txn %0d", t));
    end
    if (beat != txns[t].dout_beats) begin
      fail($sformatf("txn %0d DAT out beats out of order", t));
    end
    if ((dout_beat.state != txns[t].grant) || dout_beat.resp_err ||
        (dout_beat.poison != (|txns[t].buf_poison[beat])) ||
        !bytes_equal(
            dout_beat.data, txns[t].buf_data[beat], '1
        ) || (txns[t].buf_valid[beat] != '1)) begin
      fail($sformatf("txn %0d DAT out beat %0d data or flags differ from the model", t, beat));
    end
    txns[t].dout_beats++;
    if (txns[t].dout_beats == 2) begin
      txns[t].expect_dout = 1'b0;
      ack_q.push_back('{txn: t, due: now + rand_range(1, 6)});
      event_done(t);
    end
  endfunction

  function automatic void observe_da_wr();
    int t;
    int beat;
    if (!(da_wr_valid && da_wr_ready)) begin
      return;
    end
    t = entry_owner(int'(da_wr.entry), "data array write");
    if (t < 0) begin
      return;
    end
    beat = int'(da_wr.beat);
    if (txns[t].plan == PLAN_ATOMIC_GO) begin
      atomic_apply(t);
    end
    if (!txns[t].expect_da_wr || (beat != txns[t].da_wr_beats)) begin
      fail($sformatf("unexpected data array write beat %0d for txn %0d", beat, t));
    end
    if (txns[t].snoop && !txns[t].snp_done_sent) begin
      fail($sformatf("txn %0d wrote the SLC before its snoops completed", t));
    end
    if ((da_wr.set != txns[t].line[9:0]) || (da_wr.way != 4'(txns[t].slc_way))) begin
      fail($sformatf("txn %0d data array write to the wrong set or way", t));
    end
    if ((da_wr.data.valid != txns[t].buf_valid[beat]) || (da_wr.data.written != txns[t].buf_written[beat]) ||
        (da_wr.data.poison != txns[t].buf_poison[beat]) ||
        !bytes_equal(
            da_wr.data.data, txns[t].buf_data[beat], txns[t].buf_valid[beat]
        )) begin
      fail($sformatf(
           "txn %0d plan %0d beat %0d merge: valid %h/%h written %h/%h poison %h/%h",
           t,
           txns[t].plan,
           beat,
           da_wr.data.valid,
           txns[t].buf_valid[beat],
           da_wr.data.written,
           txns[t].buf_written[beat],
           da_wr.data.poison,
           txns[t].buf_poison[beat]
           ));
    end
    txns[t].da_wr_beats++;
    if (txns[t].da_wr_beats == 2) begin
      da_done_q.push_back('{txn: t, due: now + rand_range(1, 5)});
    end
  endfunction

  function automatic void observe_mem_wr();
    int t;
    int beat;
    if (!(mem_wr_valid && mem_wr_ready)) begin
      return;
    end
    t = entry_owner(int'(mem_wr.entry), "memory write");
    if (t < 0) begin
      return;
    end
    beat = int'(mem_wr.beat);
    if (txns[t].plan == PLAN_ATOMIC_GO) begin
      atomic_apply(t);
    end
    if (!txns[t].expect_mem_wr || (beat != txns[t].mem_wr_beats) || (mem_wr.line_addr != txns[t].line)) begin
      fail($sformatf("unexpected memory write beat %0d for txn %0d", beat, t));
    end
    if ((mem_wr.poison != txns[t].buf_poison[beat]) || !bytes_equal(
            mem_wr.data, txns[t].buf_data[beat], txns[t].buf_valid[beat]
        )) begin
      fail($sformatf("txn %0d memory write beat %0d differs from the model", t, beat));
    end
    txns[t].mem_wr_beats++;
    if (txns[t].mem_wr_beats == 2) begin
      mem_done_q.push_back('{txn: t, due: now + rand_range(1, 5)});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Inbound handshakes observed
  // ---------------------------------------------------------------------------

  function automatic void observe_req();
    req_item_t item;
    int t;
    if (!(req_valid && req_ready)) begin
      return;
    end
    item = req_q.pop_front();
    t    = item.txn;
    progress();
    if (!item.resend) begin
      txns[t].seq         = seq_counter++;
      txns[t].first_cycle = now;
    end else if (txns[t].bad_resend) begin
      return;
    end else begin
      txns[t].resent = 1'b1;
      if (!txns[t].retried) begin
        fail($sformatf("txn %0d resent without a RETRY", t));
      end
    end
    arrivals.push_back('{txn: item.txn, resend: item.resend, known: item.resend, retry: 1'b0});
  endfunction

  function automatic void observe_dat();
    dat_item_t item;
    int t;
    if (!(dat_valid && dat_ready)) begin
      return;
    end
    item = dat_q.pop_front();
    t    = item.txn;
    if (item.opcode == DAT_WRITE) begin
      if (txns[t].plan != PLAN_ATOMIC_GO) begin
        logic [3:0] poison;
        for (int word = 0; word < 4; word++) begin
          poison[word] = item.poison && (|item.be[word*8+:8]);
        end
        model_beat(t, item.beat, 1'b1, 1'b0, item.be, poison, item.data);
      end
      txns[t].write_beats_left--;
      if (txns[t].plan != PLAN_ATOMIC_GO) begin
        txns[t].wrote = 1'b1;
      end
      if (txns[t].write_beats_left == 0) begin
        event_done(t);
        if (((txns[t].plan == PLAN_WRITE_MERGE) || (txns[t].plan == PLAN_ATOMIC_GO)) &&
            txns[t].fill_after_write) begin
          schedule_fill(t, now + rand_range(1, 5));
        end
      end
    end else begin
      model_beat(t, item.beat, 1'b0, 1'b1, '1, {4{item.poison}}, item.data);
      txns[t].snoop_beats_left--;
      if (txns[t].snoop_beats_left == 0) begin
        snp_q.push_back('{txn: t, due: now + rand_range(1, 4)});
      end
    end
  endfunction

  function automatic void observe_fill(input bit from_mem);
    fill_item_t item;
    int t;
    if (from_mem) begin
      if (!(mem_fill_valid && mem_fill_ready)) begin
        return;
      end
      item = mem_q.pop_front();
    end else begin
      if (!da_fill_valid) begin
        return;
      end
      item = da_q.pop_front();
    end
    t = item.txn;
    model_beat(t, item.beat, 1'b0, 1'b0, '1, item.poison, item.data);
    if (item.last) begin
      if (from_mem) begin
        mem_done_q.push_back('{txn: t, due: now + 1});
      end else begin
        da_done_q.push_back('{txn: t, due: now + 1});
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Retry model, resolved in arrival order
  // ---------------------------------------------------------------------------

  // Grants pair with the retried requests in FIFO order
  function automatic void match_grants();
    for (int cls = 0; cls < 2; cls++) begin
      while ((model_fifo[cls].size() != 0) && (grants_seen[cls].size() != 0)) begin
        int expected;
        int got;
        expected = model_fifo[cls].pop_front();
        got      = grants_seen[cls].pop_front();
        if (expected != got) begin
          fail(
              $sformatf(
              "class %0d credit granted to port %0d, oldest retried is port %0d", cls, got, expected
              ));
        end
      end
    end
  endfunction

  // A newcomer waits behind a retried request of its own line until that one
  // is resent. It may pass retried requests of other lines, granted or not.
  function automatic void resolve_arrivals();
    while (arrivals.size() != 0) begin
      arrival_t head;
      int t;
      head = arrivals[0];
      t    = head.txn;
      if (!head.known && txns[t].presented) begin
        head.known = 1'b1;
      end
      if (!head.known) begin
        break;
      end
      void'(arrivals.pop_front());
      match_grants();
      if (head.resend) begin
        model_waiting[txns[t].cls]--;
        foreach (model_unfilled[txns[t].cls][index]) begin
          if (model_unfilled[txns[t].cls][index] == t) begin
            model_unfilled[txns[t].cls].delete(index);
            break;
          end
        end
      end else if (head.retry) begin
        model_waiting[txns[t].cls]++;
        model_fifo[txns[t].cls].push_back(txns[t].port);
        model_unfilled[txns[t].cls].push_back(t);
      end else begin
        accepted_count++;
        foreach (model_unfilled[txns[t].cls][index]) begin
          if (txns[model_unfilled[txns[t].cls][index]].line == txns[t].line) begin
            fail($sformatf(
                 "txn %0d accepted ahead of retried txn %0d of its line",
                 t,
                 model_unfilled[txns[t].cls][index]
                 ));
          end
        end
      end
    end
    match_grants();
  endfunction

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------

  function automatic lhn_opcode_e pick_opcode();
    int roll;
    roll = rand_range(0, 99);
    case (knob_mix)
      1: begin
        // Line buffer traffic
        if (roll < 25) return OP_WR_UNIQUE_PTL;
        if (roll < 35) return OP_WR_UNIQUE_FULL;
        if (roll < 50) return OP_WB_DIRTY;
        if (roll < 60) return OP_WB_CLEAN;
        if (roll < 80) return OP_RD_UNIQUE;
        if (roll < 90) return OP_ATOMIC;
        return OP_READ_ONCE;
      end
      3: begin
        // Atomics among the requests that share their line buffer paths
        if (roll < 55) return OP_ATOMIC;
        if (roll < 70) return OP_RD_UNIQUE;
        if (roll < 80) return OP_WR_UNIQUE_PTL;
        if (roll < 90) return OP_WB_DIRTY;
        return OP_RD_SHARED;
      end
      2: begin
        // Evictions mixed with reads, for both retry classes
        if (roll < 35) return OP_RD_UNIQUE;
        if (roll < 50) return OP_RD_SHARED;
        if (roll < 60) return OP_UPGRADE;
        if (roll < 75) return OP_WB_DIRTY;
        if (roll < 85) return OP_EVICT;
        if (roll < 95) return OP_WB_CLEAN;
        return OP_WR_UNIQUE_PTL;
      end
      default: begin
        if (roll < 20) return OP_RD_SHARED;
        if (roll < 35) return OP_RD_UNIQUE;
        if (roll < 45) return OP_UPGRADE;
        if (roll < 55) return OP_WB_DIRTY;
        if (roll < 60) return OP_WB_CLEAN;
        if (roll < 65) return OP_EVICT;
        if (roll < 75) return OP_WR_UNIQUE_PTL;
        if (roll < 80) return OP_WR_UNIQUE_FULL;
        if (roll < 85) return OP_ATOMIC;
        if (roll < 90) return OP_READ_ONCE;
        return OP_RD_SHARED;
      end
    endcase
  endfunction

  function automatic int new_request(input int port, input lhn_opcode_e opcode,
                                     input int line_index);
    int t;
    int txn_id;
    txn_id = -1;
    for (int candidate = 0; candidate < 64; candidate++) begin
      if (!port_txn_busy[port][candidate]) begin
        txn_id = candidate;
        break;
      end
    end
    if (txn_id < 0) begin
      return -1;
    end
    t = txn_count;
    txn_count++;
    txns[t]                          = txn_blank;
    txns[t].port                     = port;
    txns[t].txn_id                   = txn_id;
    txns[t].opcode                   = opcode;
    txns[t].line                     = line_of(line_index);
    txns[t].line_index               = line_index;
    txns[t].cls                      = class_of_op(opcode);
    port_txn_busy[port][txn_id]      = 1'b1;
    port_line_busy[port][line_index] = 1'b1;
    port_outstanding[port]++;
    line_inflight[line_index]++;
    live_txn[port*64+txn_id] = t;
    if (opcode == OP_ATOMIC) begin
      pick_atomic(t);
    end
    req_q.push_back('{txn: t, resend: 1'b0, due: now});
    issued++;
    return t;
  endfunction

  function automatic void generate_traffic();
    int port;
    int line_index;
    if ((issued >= knob_requests) || !chance(knob_issue_percent)) begin
      return;
    end
    port       = rand_range(0, knob_ports - 1);
    line_index = rand_range(0, knob_lines - 1);
    if ((port_outstanding[port] >= knob_outstanding) || port_line_busy[port][line_index]) begin
      return;
    end
    void'(new_request(port, (port == 16) ? OP_READ_ONCE : pick_opcode(), line_index));
  endfunction

  function automatic int new_binv(input int line_index, input bit claim);
    int t;
    t = txn_count;
    txn_count++;
    txns[t]   = txn_blank;
    txns[t].is_binv = 1'b1;
    txns[t].claim   = claim;
    txns[t].opcode  = OP_BINV;
    txns[t].line    = line_of(line_index);
    txns[t].line_index = line_index;
    txns[t].port    = -1;
    line_inflight[line_index]++;
    return t;
  endfunction

  // ---------------------------------------------------------------------------
  // Pipeline queries
  // ---------------------------------------------------------------------------

  // Answers are checked where the model is sure: a presented live transaction must hit,
  // and a line with nothing in flight for a while must miss
  bit cam_answer;
  int cam_answer_index;
  int cam_answer_cycle;
  bit lock_answer;
  int lock_answer_index;
  int lock_answer_cycle;

  function automatic bit line_held(input int line_index, input int query_cycle);
    for (int index = 0; index < txn_count; index++) begin
      if ((txns[index].line_index == line_index) && txns[index].presented &&
          (txns[index].lookup_cycle <= query_cycle) &&
          !txns[index].final_done && !only_response_left(
              index
          )) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void observe_queries();
    if (cam_answer) begin
      int index;
      index = cam_answer_index;
      if (line_held(index, cam_answer_cycle) && !cam_hit) begin
        for (int other = 0; other < txn_count; other++) begin
          if ((txns[other].line_index == index) && txns[other].presented && !txns[other].final_done) begin
            $display(
                "  txn %0d plan %0d entry %0d events %0d go %0d final %0d dout %0d da %0d/%0d mem %0d/%0d snoop %0d/%0d completion %0d/%0d err %0d replay %0d wake %0d at %0d lookup %0d",
                other, txns[other].plan, txns[other].entry, txns[other].events_left,
                txns[other].expect_go, txns[other].expect_final, txns[other].expect_dout,
                txns[other].expect_da_wr, txns[other].da_wr_beats, txns[other].expect_mem_wr,
                txns[other].mem_wr_beats, txns[other].snoop, txns[other].snp_done_sent,
                txns[other].need_complete, txns[other].completion_done, txns[other].mem_err,
                txns[other].replay_pending, txns[other].replay_wake, txns[other].replay_cycle,
                txns[other].lookup_cycle);
          end
        end
        fail($sformatf("line query missed live line %0d", index));
      end
      if ((line_inflight[index] == 0) && (cam_answer_cycle - line_last_final[index] > 6) &&
          cam_hit) begin
        fail($sformatf("line query hit idle line %0d", index));
      end
      query_checks++;
    end
    if (lock_answer) begin
      logic [ 9:0] set;
      logic [10:0] sf_set;
      logic [15:0] must;
      logic [15:0] may;
      logic [15:0] sf_must;
      logic [15:0] sf_may;
      sf_set  = line_of(lock_answer_index) [10:0];
      set     = sf_set[9:0];
      must    = '0;
      may     = '0;
      sf_must = '0;
      sf_may  = '0;
      for (int index = 0; index < txn_count; index++) begin
        bool_check : begin
          bit recent;
          recent = !txns[index].final_done || (lock_answer_cycle - txns[index].final_cycle <= 6);
          if (txns[index].slc_recorded && (txns[index].line[9:0] == set) && recent) begin
            may[txns[index].slc_way] = 1'b1;
            if (!txns[index].final_done && !only_response_left(
                    index
                ) && (txns[index].slc_record_cycle < lock_answer_cycle)) begin
              must[txns[index].slc_way] = 1'b1;
            end
          end
          if (txns[index].is_binv && (txns[index].line[10:0] == sf_set) && recent) begin
            sf_may[txns[index].sf_way] = 1'b1;
            if (!txns[index].final_done && !only_response_left(
                    index
                ) && txns[index].presented) begin
              sf_must[txns[index].sf_way] = 1'b1;
            end
          end
        end
      end
      if (((must & ~lock_mask.slc_lock) != '0) || ((lock_mask.slc_lock & ~may) != '0) ||
          ((sf_must & ~lock_mask.sf_lock) != '0) || ((lock_mask.sf_lock & ~sf_may) != '0)) begin
        fail($sformatf(
             "lock query on set %h: slc %h (must %h may %h) sf %h (must %h may %h)",
             sf_set,
             lock_mask.slc_lock,
             must,
             may,
             lock_mask.sf_lock,
             sf_must,
             sf_may
             ));
      end
      query_checks++;
    end
    // A query driven in one cycle is answered in the next, which is the cycle sampled next
    cam_answer        = cam_asked;
    cam_answer_index  = cam_asked_index;
    cam_answer_cycle  = now;
    lock_answer       = lock_asked;
    lock_answer_index = lock_asked_index;
    lock_answer_cycle = now;
  endfunction

  // ---------------------------------------------------------------------------
  // Drivers
  // ---------------------------------------------------------------------------

  // Back-invalidation request from a scenario, driven by the cycle loop
  bit          binv_request;
  logic [41:0] binv_request_line;
  logic [ 3:0] binv_request_way;
  bit          binv_request_claim;

  function automatic void drive_next();
    int next;
    next = now + 1;

    // Requests
    if ((req_q.size() != 0) && (req_q[0].due <= next)) begin
      int t;
      t = req_q[0].txn;
      if ((t < 0) || (t >= txn_count)) begin
        fail($sformatf("request queue holds unknown txn %0d", t));
      end
      req_valid <= 1'b1;
      req_msg.req.addr <= {
        txns[t].line,
        (txns[t].opcode == OP_ATOMIC) ? 6'(txns[t].offset) : 6'((txns[t].txn_id % 8) * 8)
      };
      if (!req_q[0].resend && (txns[t].valid_cycle == 0)) begin
        txns[t].valid_cycle = next;
      end
      req_msg.req.opcode      <= txns[t].opcode;
      req_msg.req.atomic_op   <= txns[t].atomic_op;
      req_msg.req.atomic_size <= txns[t].atomic_size;
      req_msg.req.txn_id      <= 6'(txns[t].txn_id);
      req_msg.req.resend      <= req_q[0].resend;
      req_msg.src_port        <= 5'(txns[t].port);
      req_msg.stamp           <= 16'(next);
    end else begin
      req_valid <= 1'b0;
    end

    // DAT in
    if ((dat_q.size() != 0) && (dat_q[0].due <= next)) begin
      dat_valid            <= 1'b1;
      dat_msg.dat.opcode   <= dat_q[0].opcode;
      dat_msg.dat.htid     <= {SliceId, 6'(txns[dat_q[0].txn].entry)};
      dat_msg.dat.tgt_port <= '0;
      dat_msg.dat.txn_id   <= '0;
      dat_msg.dat.state    <= CS_I;
      dat_msg.dat.beat     <= dat_q[0].beat[0];
      dat_msg.dat.poison   <= dat_q[0].poison;
      dat_msg.dat.resp_err <= 1'b0;
      dat_msg.dat.be       <= dat_q[0].be;
      dat_msg.dat.data     <= dat_q[0].data;
      dat_msg.src_port     <= 5'(txns[dat_q[0].txn].port < 0 ? 0 : txns[dat_q[0].txn].port);
    end else begin
      dat_valid <= 1'b0;
    end

    // COMP_ACK, one per cycle
    ack_valid <= 1'b0;
    if ((ack_q.size() != 0) && (ack_q[0].due <= next)) begin
      int t;
      event_item_t item;
      item = ack_q.pop_front();
      t    = item.txn;
      ack_valid                <= 1'b1;
      ack_msg.rsp.opcode       <= RSPI_COMP_ACK;
      ack_msg.rsp.htid         <= {SliceId, 6'(txns[t].entry)};
      ack_msg.rsp.new_state    <= CS_I;
      ack_msg.rsp.data_to_home <= 1'b0;
      ack_msg.rsp.forwarded    <= 1'b0;
      ack_msg.src_port         <= 5'(txns[t].port);
      event_done(t);
    end

    if (raw_ack) begin
      ack_valid          <= 1'b1;
      ack_msg.rsp.opcode <= RSPI_COMP_ACK;
      ack_msg.rsp.htid   <= {SliceId, 6'(raw_ack_entry)};
      ack_msg.src_port   <= 5'(raw_ack_port);
      raw_ack = 1'b0;
    end

    // Snoop completion
    snp_valid <= 1'b0;
    if ((snp_q.size() != 0) && (snp_q[0].due <= next)) begin
      int t;
      event_item_t item;
      item = snp_q.pop_front();
      t    = item.txn;
      snp_valid               <= 1'b1;
      snp_entry               <= 6'(txns[t].entry);
      snp_result              <= '0;
      snp_result.any_data     <= txns[t].snoop_data;
      snp_result.protocol_err <= (txns[t].plan == PLAN_FORWARD_FAIL);
      snp_result.dirty        <= txns[t].snoop_data;
      snp_result.owner_state  <= CS_I;
      snp_port                <= PORT_ID_WIDTH'(SnoopedPort);
      txns[t].snp_done_sent = 1'b1;
      event_done(t);
    end

    // Memory fills and read completions
    if ((mem_q.size() != 0) && (mem_q[0].due <= next)) begin
      mem_fill_valid  <= 1'b1;
      mem_fill.entry  <= 6'(txns[mem_q[0].txn].entry);
      mem_fill.beat   <= mem_q[0].beat[0];
      mem_fill.mode   <= BUF_FILL;
      mem_fill.be     <= '1;
      mem_fill.poison <= mem_q[0].poison;
      mem_fill.data   <= mem_q[0].data;
    end else begin
      mem_fill_valid <= 1'b0;
    end

    // Data array fills never wait
    if ((da_q.size() != 0) && (da_q[0].due <= next)) begin
      da_fill_valid  <= 1'b1;
      da_fill.entry  <= 6'(txns[da_q[0].txn].entry);
      da_fill.beat   <= da_q[0].beat[0];
      da_fill.mode   <= BUF_FILL;
      da_fill.be     <= '1;
      da_fill.poison <= da_q[0].poison;
      da_fill.data   <= da_q[0].data;
    end else begin
      da_fill_valid <= 1'b0;
    end

    mem_rd_done_valid <= 1'b0;
    mem_wr_done_valid <= 1'b0;
    if ((mem_done_q.size() != 0) && (mem_done_q[0].due <= next)) begin
      int t;
      event_item_t item;
      item = mem_done_q.pop_front();
      t    = item.txn;
      if (txns[t].expect_mem_wr && (txns[t].mem_wr_beats == 2)) begin
        mem_wr_done_valid <= 1'b1;
        mem_wr_done_entry <= 6'(txns[t].entry);
      end else begin
        mem_rd_done_valid <= 1'b1;
        mem_rd_done_entry <= 6'(txns[t].entry);
        mem_rd_done_err   <= txns[t].mem_err;
      end
      event_done(t);
    end

    // The entry must still be held when its direct read's last beat leaves
    da_port_done_valid <= 1'b0;
    if ((port_done_q.size() != 0) && (port_done_q[0].due <= next)) begin
      int t;
      event_item_t item;
      item = port_done_q.pop_front();
      t    = item.txn;
      if (entry_owner(txns[t].entry, "direct read done") == t) begin
        da_port_done_valid <= 1'b1;
        da_port_done_entry <= 6'(txns[t].entry);
        event_done(t);
      end
    end

    da_rd_done_valid <= 1'b0;
    da_wr_done_valid <= 1'b0;
    if ((da_done_q.size() != 0) && (da_done_q[0].due <= next)) begin
      int t;
      event_item_t item;
      item = da_done_q.pop_front();
      t    = item.txn;
      if (txns[t].expect_da_wr && (txns[t].da_wr_beats == 2)) begin
        da_wr_done_valid <= 1'b1;
        da_wr_done_entry <= 6'(txns[t].entry);
      end else begin
        da_rd_done_valid <= 1'b1;
        da_rd_done_entry <= 6'(txns[t].entry);
      end
      event_done(t);
    end

    // Pass results, exactly ResultLatency cycles after the pass
    result_valid <= 1'b0;
    if ((result_q.size() != 0) && (result_q[0].due <= next)) begin
      result_item_t item;
      item = result_q.pop_front();
      if (item.due != next) begin
        fail("result model fell behind");
      end
      result_valid <= 1'b1;
      result       <= item.value;
    end
    if ((completion_q.size() != 0) && (completion_q[0].due <= next)) begin
      int t;
      event_item_t item;
      item = completion_q.pop_front();
      t    = item.txn;
      txns[t].completion_done = 1'b1;
      if (txns[t].events_left == 0) begin
        finalize(t);
      end
    end

    // Busy report of the next cycle, as the pipeline gives it: the sets of the
    // passes in P1 to P3 and the bank of the one in P3
    begin
      lhn_pipe_busy_t       value;
      logic           [2:0] oldest;
      value = '0;
      for (int back = 0; back < PipeWriteDelay; back++) begin
        logic [2:0] slot;
        slot                  = 3'((now - back + HistoryCycles) % HistoryCycles);
        value.set_valid[back] = hist_valid[slot] && (now - back >= 0);
        value.set[back]       = hist_set[slot];
      end
      oldest = 3'((now - PipeWriteDelay + 1 + HistoryCycles) % HistoryCycles);
      if (value.set_valid[PipeWriteDelay-1]) begin
        value.bank_block = 4'(1 << hist_set[oldest][1:0]);
      end
      busy <= value;
    end

    // Replay wake events, at random
    wbb_freed <= 1'b0;
    da_space  <= '0;
    if (chance(knob_wake_percent)) begin
      wbb_freed <= 1'b1;
      wake_wbb_cycle = next;
    end
    for (int bank = 0; bank < 4; bank++) begin
      if (chance(knob_wake_percent)) begin
        da_space[bank] <= 1'b1;
        wake_da_cycle[bank] = next;
      end
    end

    // Readies
    rsp_ready    <= chance(knob_rsp_ready);
    dout_ready   <= chance(knob_dout_ready);
    da_wr_ready  <= chance(knob_da_ready);
    mem_wr_ready <= chance(knob_mem_ready);

    // Queries, whose answers are not checked here beyond being known
    cam_asked       = chance(20);
    cam_asked_index = rand_range(0, 63);
    cam_valid <= cam_asked;
    cam_line  <= line_of(cam_asked_index);
    lock_asked       = chance(20);
    lock_asked_index = rand_range(0, 63);
    lock_valid <= lock_asked;
    lock_set   <= line_of(lock_asked_index) [10:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Clock, reset and the cycle loop
  // ---------------------------------------------------------------------------

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (!running) begin
        continue;
      end
      now++;
      observe_req();
      observe_dat();
      observe_fill(1'b1);
      observe_fill(1'b0);
      observe_rsp();
      observe_dout();
      observe_da_wr();
      observe_mem_wr();
      observe_pass();
      observe_queries();
      binv_valid <= binv_request;
      if (binv_request) begin
        binv_req.line_addr <= binv_request_line;
        binv_req.sf_way    <= binv_request_way;
        binv_req.claim     <= binv_request_claim;
        binv_request = 1'b0;
        raw_ack      = 1'b0;
      end
      foreach (cfg_events[lane]) begin
        // The extra count belongs to ECC records, which the tracker never makes
        /* verilator lint_off UNUSEDSIGNAL */
        lhn_ras_event_t cfg_event;
        /* verilator lint_on UNUSEDSIGNAL */
        cfg_event = cfg_events[lane];
        if (cfg_event.valid && (expected_events.size() != 0)) begin
          expected_event_t expected;
          expected = expected_events.pop_front();
          progress();
          if ((cfg_event.err_class != ERR_PROTOCOL) || (cfg_event.slice != SliceId) ||
              (cfg_event.port != 5'(expected.port)) || (cfg_event.opcode != expected.opcode) ||
              (cfg_event.syndrome != expected.cause)) begin
            fail($sformatf(
                 "protocol error event class %0d port %0d opcode %0d cause %h, expected port %0d opcode %0d cause %h",
                 cfg_event.err_class,
                 cfg_event.port,
                 cfg_event.opcode,
                 cfg_event.syndrome,
                 expected.port,
                 expected.opcode,
                 expected.cause
                 ));
          end
        end else if (cfg_event.valid) begin
          event_count++;
          fail($sformatf(
               "protocol error event: class %0d slice %0d set %h way %0d port %0d opcode %0d syndrome %h address %h",
               cfg_event.err_class,
               cfg_event.slice,
               cfg_event.set,
               cfg_event.way,
               cfg_event.port,
               cfg_event.opcode,
               cfg_event.syndrome,
               cfg_event.addr
               ));
        end
      end
      resolve_arrivals();
      generate_traffic();
      drive_next();
      if (now - last_progress > WatchdogCycles) begin
        for (int index = 0; index < txn_count; index++) begin
          if (txns[index].presented && !txns[index].final_done) begin
            $display(
                "stuck txn %0d plan %0d entry %0d events left %0d go %0d dout %0d da %0d/%0d mem %0d/%0d writes %0d snoop %0d/%0d fill %0d completion %0d/%0d",
                index, txns[index].plan, txns[index].entry, txns[index].events_left,
                txns[index].expect_go, txns[index].expect_dout, txns[index].expect_da_wr,
                txns[index].da_wr_beats, txns[index].expect_mem_wr, txns[index].mem_wr_beats,
                txns[index].write_beats_left, txns[index].snoop, txns[index].snp_done_sent,
                txns[index].fill, txns[index].completion_expected, txns[index].completion_done);
          end
        end
        $fatal(1, "watchdog: no progress for %0d cycles, %0d of %0d finished", WatchdogCycles,
               finals, txn_count);
      end
    end
  end

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic reset_state();
    txn_blank.opcode   = OP_RD_SHARED;
    txn_blank.plan     = PLAN_HOLD;
    txn_blank.fill     = FILL_NONE;
    txn_blank.grant    = CS_I;
    txn_blank.final_op = RSPO_COMP;
    txn_blank.line     = '0;
    for (int beat = 0; beat < 2; beat++) begin
      txn_blank.buf_data[beat]    = '0;
      txn_blank.buf_valid[beat]   = '0;
      txn_blank.buf_written[beat] = '0;
      txn_blank.buf_poison[beat]  = '0;
    end
    txn_blank.entry       = -1;
    txn_blank.seq         = -1;
    txn_blank.replay_wake = -1;
    txn_count             = 0;
    foreach (entry_txn[index]) begin
      entry_txn[index] = -1;
    end
    for (int port = 0; port < 17; port++) begin
      port_outstanding[port] = 0;
      for (int index = 0; index < 64; index++) begin
        port_txn_busy[port][index] = 1'b0;
      end
      for (int index = 0; index < LineCount; index++) begin
        port_line_busy[port][index] = 1'b0;
      end
    end
    for (int slot = 0; slot < HistoryCycles; slot++) begin
      hist_valid[slot] = 1'b0;
      hist_set[slot]   = '0;
    end
    for (int index = 0; index < LineCount; index++) begin
      line_inflight[index]   = 0;
      line_presented[index]  = 0;
      line_last_final[index] = -100;
    end
    cam_asked    = 1'b0;
    lock_asked   = 1'b0;
    cam_answer   = 1'b0;
    lock_answer  = 1'b0;
    query_checks = 0;
    model_waiting[0] = 0;
    model_waiting[1] = 0;
    wake_wbb_cycle   = -1;
    wake_da_cycle    = '{default: -1};
  endtask

  task automatic set_defaults();
    knob_requests         = 0;
    knob_lines            = 4;
    knob_ports            = 16;
    knob_outstanding      = 2;
    knob_issue_percent    = 30;
    knob_rsp_ready        = 80;
    knob_dout_ready       = 80;
    knob_da_ready         = 80;
    knob_mem_ready        = 80;
    knob_mem_fill_percent = 50;
    knob_replay_percent   = 10;
    knob_complete_percent = 15;
    knob_mem_err_percent  = 10;
    knob_wake_percent     = 4;
    knob_resend_delay     = 20;
    knob_mix              = 0;
    knob_hold             = 1'b0;
    knob_replay_wake      = -1;
    knob_error_plan       = 0;
  endtask

  // Waits until every transaction issued so far has finished
  task automatic drain(input string what);
    int guard;
    guard = 0;
    while ((issued < knob_requests) || (finals != txn_count) || (req_q.size() != 0)) begin
      @(posedge clk);
      guard++;
      if (guard > 400000) begin
        $fatal(1, "%s did not drain", what);
      end
    end
    wait_cycles(20);
  endtask

  // Reset with the inputs idle; a request index given here is valid in the first cycle
  // after initialization finishes
  task automatic apply_reset(input int first_request);
    running           = 1'b0;
    rst_n             = 1'b0;
    init_done         = 1'b0;
    req_valid         = 1'b0;
    req_msg           = '0;
    ack_valid         = 1'b0;
    ack_msg           = '0;
    dat_valid         = 1'b0;
    dat_msg           = '0;
    rsp_ready         = 1'b1;
    dout_ready        = 1'b1;
    busy              = '0;
    maint_stall       = 1'b0;
    result_valid      = 1'b0;
    result            = '0;
    lock_valid        = 1'b0;
    lock_set          = '0;
    cam_valid         = 1'b0;
    cam_line          = '0;
    binv_valid        = 1'b0;
    binv_req          = '0;
    snp_valid         = 1'b0;
    snp_entry         = '0;
    snp_result        = '0;
    snp_port          = '0;
    da_wr_ready       = 1'b1;
    da_wr_done_valid  = 1'b0;
    da_wr_done_entry  = '0;
    da_fill_valid     = 1'b0;
    da_fill           = '0;
    da_rd_done_valid  = 1'b0;
    da_rd_done_entry  = '0;
    da_port_done_valid = 1'b0;
    da_port_done_entry = '0;
    da_space          = '0;
    mem_wr_ready      = 1'b1;
    mem_wr_done_valid = 1'b0;
    mem_wr_done_entry = '0;
    mem_fill_valid    = 1'b0;
    mem_fill          = '0;
    mem_rd_done_valid = 1'b0;
    mem_rd_done_entry = '0;
    mem_rd_done_err   = 1'b0;
    wbb_freed         = 1'b0;

    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // No request is taken before initialization
    repeat (20) begin
      @(negedge clk);
      if (req_ready !== 1'b0) begin
        fail("request ready before initialization");
      end
    end
    init_done = 1'b1;
    if (first_request >= 0) begin
      drive_next();
    end
    running = 1'b1;
    if (first_request < 0) begin
      @(negedge clk);
    end
  endtask

  // Clears the model after a reset of the unit
  task automatic clear_model();
    req_q.delete();
    dat_q.delete();
    ack_q.delete();
    snp_q.delete();
    mem_q.delete();
    da_q.delete();
    da_done_q.delete();
    port_done_q.delete();
    mem_done_q.delete();
    completion_q.delete();
    arrivals.delete();
    result_q.delete();
    expected_events.delete();
    live_txn.delete();
    for (int cls = 0; cls < 2; cls++) begin
      model_fifo[cls].delete();
      model_unfilled[cls].delete();
      grants_seen[cls].delete();
    end
    for (int index = 0; index < 34; index++) begin
      retried_q[index].delete();
    end
    reset_state();
    seq_counter  = 0;
    finals       = 0;
    issued       = 0;
    lookups      = 0;
    retry_count  = 0;
    grant_count  = 0;
    binv_request = 1'b0;
    raw_ack      = 1'b0;
  endtask

  // Reset in mid-traffic, a request in the first cycle after it, and traffic again
  task automatic run_reset();
    int first;
    knob_requests      = 100000;
    knob_lines         = 8;
    knob_ports         = 17;
    knob_outstanding   = 4;
    knob_issue_percent = 70;
    knob_rsp_ready     = 50;
    while (issued < 600) begin
      @(posedge clk);
    end
    @(negedge clk);
    clear_model();
    knob_requests = 0;
    first = new_request(0, OP_RD_SHARED, 1);
    if (first < 0) begin
      fail("no transaction ID free");
      return;
    end
    apply_reset(first);
    while (!txns[first].presented) begin
      @(posedge clk);
    end
    // REQ ready leaves a flop, so it rises one cycle after the init flag
    if (txns[first].first_cycle != txns[first].valid_cycle + 1) begin
      fail($sformatf(
           "request valid in the first cycle after reset taken in cycle %0d, valid in %0d",
           txns[first].first_cycle,
           txns[first].valid_cycle
           ));
    end
    knob_requests = issued + 1000;
    drain("reset");
  endtask

  // ---------------------------------------------------------------------------
  // Directed scenarios
  // ---------------------------------------------------------------------------

  // Unloaded, a request is offered to the pipeline two cycles after it is valid
  task automatic run_latency();
    knob_replay_percent = 0;
    knob_wake_percent   = 0;
    knob_rsp_ready      = 100;
    for (int round = 0; round < 40; round++) begin
      int index;
      int valid_cycle;
      index = new_request(round % 16, (round % 3 == 0) ? OP_RD_UNIQUE : OP_RD_SHARED, round % 8);
      if (index < 0) begin
        fail("no transaction ID free");
        break;
      end
      while (!txns[index].presented) begin
        @(posedge clk);
      end
      valid_cycle = txns[index].valid_cycle;
      if (txns[index].first_cycle != valid_cycle) begin
        fail($sformatf(
             "request %0d valid in cycle %0d was taken in cycle %0d",
             round,
             valid_cycle,
             txns[index].first_cycle
             ));
      end
      if (txns[index].lookup_cycle != valid_cycle + 2) begin
        fail($sformatf(
             "request %0d valid in cycle %0d offered in cycle %0d, budget is 2 cycles",
             round,
             valid_cycle,
             txns[index].lookup_cycle
             ));
      end
      drain("latency");
    end
  endtask

  // Entries per pool, retry when a pool is exhausted, and a general entry granted to evictions
  task automatic run_pools();
    int held[$];
    int extra_general;
    int extra_evict;
    int binv_entries[$];
    int index;

    knob_hold             = 1'b1;
    knob_replay_percent   = 0;
    knob_complete_percent = 0;
    knob_rsp_ready        = 100;

    for (int count = 0; count < 50; count++) begin
      held.push_back(new_request(count % 16, OP_RD_SHARED, count));
    end
    while (lookups < 50) begin
      @(posedge clk);
    end
    foreach (held[position]) begin
      if (txns[held[position]].entry >= 50) begin
        fail($sformatf("read took entry %0d outside the general pool", txns[held[position]].entry));
      end
    end

    extra_general = new_request(0, OP_RD_SHARED, 63);
    while (!txns[extra_general].retried) begin
      @(posedge clk);
    end

    for (int count = 0; count < 8; count++) begin
      held.push_back(new_request(1 + count, OP_EVICT, 54 + count));
    end
    while (lookups < 58) begin
      @(posedge clk);
    end
    for (int position = 50; position < 58; position++) begin
      if ((txns[held[position]].entry < 50) || (txns[held[position]].entry > 57)) begin
        fail($sformatf(
             "eviction took entry %0d outside the eviction pool", txns[held[position]].entry));
      end
    end

    extra_evict = new_request(9, OP_EVICT, 62);
    while (!txns[extra_evict].retried) begin
      @(posedge clk);
    end

    // Back-invalidations take their own four entries and no more
    for (int count = 0; count < 4; count++) begin
      while (!binv_avail) begin
        @(posedge clk);
      end
      index = new_binv(50 + count, 1'b0);
      binv_entries.push_back(index);
      binv_request_line  = txns[index].line;
      binv_request_way   = 4'(count);
      txns[index].sf_way = count;
      binv_request_claim = 1'b0;
      binv_request       = 1'b1;
      @(posedge clk);
      @(posedge clk);
    end
    foreach (binv_entries[position]) begin
      while (!txns[binv_entries[position]].presented) begin
        @(posedge clk);
      end
      if ((txns[binv_entries[position]].entry < 58) || (txns[binv_entries[position]].entry > 61)) begin
        fail($sformatf("back-invalidation took entry %0d", txns[binv_entries[position]].entry));
      end
    end

    // A freed general entry goes to the general FIFO first
    ack_q.push_back('{txn: held[0], due: now + 2});
    while (!txns[extra_general].presented) begin
      @(posedge clk);
    end
    if (txns[extra_general].entry != txns[held[0]].entry) begin
      fail($sformatf(
           "retried read got entry %0d, freed entry was %0d",
           txns[extra_general].entry,
           txns[held[0]].entry
           ));
    end

    // With the general FIFO empty, the next freed general entry serves the eviction FIFO
    ack_q.push_back('{txn: held[1], due: now + 2});
    while (!txns[extra_evict].presented) begin
      @(posedge clk);
    end
    if (txns[extra_evict].entry != txns[held[1]].entry) begin
      fail($sformatf(
           "retried eviction got entry %0d, freed general entry was %0d",
           txns[extra_evict].entry,
           txns[held[1]].entry
           ));
    end

    // Release everything
    for (int position = 2; position < held.size(); position++) begin
      ack_q.push_back('{txn: held[position], due: now + 2 + position});
    end
    ack_q.push_back('{txn: extra_general, due: now + 80});
    ack_q.push_back('{txn: extra_evict, due: now + 81});
    drain("pools");
  endtask

  // Hold of a newcomer for a full class, its idle window and bound, and the
  // sharing of freed entries between the retry FIFO and a held newcomer
  task automatic wait_resolved(input int t, input int limit, input string what);
    int start;
    start = now;
    while (!txns[t].retried && !txns[t].presented) begin
      @(posedge clk);
      if (now - start > limit) begin
        fail($sformatf("%s: txn %0d neither retried nor presented in %0d cycles", what, t, limit));
        return;
      end
    end
  endtask

  task automatic wait_taken(input int t);
    if ((t < 0) || (t >= txn_count)) begin
      fail($sformatf("waiting on unknown txn %0d", t));
      return;
    end
    while (txns[t].seq < 0) begin
      @(posedge clk);
    end
  endtask

  task automatic run_hold();
    int held[$];
    int stream[$];
    int at_once;
    int windowed;
    int waiting;
    int first;
    int queued;
    int passing;
    int direct;
    int spacing;

    knob_hold             = 1'b1;
    knob_replay_percent   = 0;
    knob_complete_percent = 0;
    knob_rsp_ready        = 100;
    knob_resend_delay     = 1;

    for (int count = 0; count < 50; count++) begin
      held.push_back(new_request(count % 16, OP_RD_SHARED, count));
    end
    while (lookups < 50) begin
      @(posedge clk);
    end
    wait_cycles(IdleCycles + 4);

    // No general entry free for the idle window: retried without a hold
    at_once = new_request(0, OP_RD_SHARED, 50);
    wait_resolved(at_once, 4 * IdleCycles, "idle class");
    direct = txns[at_once].retry_cycle - txns[at_once].first_cycle;
    if (!txns[at_once].retried || (direct >= IdleCycles)) begin
      fail($sformatf("newcomer for an idle full class held, RETRY %0d cycles after it was taken",
                     direct));
    end

    // After a free, held until the idle window closes
    ack_q.push_back('{txn: held[0], due: now + 2});
    while (!txns[at_once].presented) begin
      @(posedge clk);
    end
    windowed = new_request(1, OP_RD_SHARED, 51);
    wait_resolved(windowed, 4 * IdleCycles, "windowed hold");
    if (!txns[at_once].retried || !txns[windowed].retried) begin
      fail("a newcomer for a full general pool was not retried");
    end else if ((txns[windowed].retry_cycle - txns[windowed].first_cycle <= direct) ||
                 (txns[windowed].retry_cycle - txns[windowed].first_cycle > direct + IdleCycles)) begin
      fail($sformatf("newcomer retried %0d cycles after it was taken, %0d without a hold, window %0d",
                     txns[windowed].retry_cycle - txns[windowed].first_cycle, direct, IdleCycles));
    end

    // A held newcomer takes the next freed entry without a RETRY
    ack_q.push_back('{txn: held[1], due: now + 2});
    while (!txns[windowed].presented) begin
      @(posedge clk);
    end
    waiting = new_request(2, OP_RD_SHARED, 52);
    wait_taken(waiting);
    wait_cycles(2);
    if (txns[waiting].retried || txns[waiting].presented) begin
      fail("newcomer for a full pool neither held nor kept waiting");
    end
    ack_q.push_back('{txn: held[2], due: now + 1});
    wait_resolved(waiting, 4 * IdleCycles, "held newcomer");
    if (txns[waiting].retried) begin
      fail("held newcomer retried although an entry freed within the idle window");
    end

    // The retry FIFO and a held newcomer take freed entries in turn
    first  = new_request(3, OP_RD_SHARED, 53);
    queued = new_request(4, OP_RD_SHARED, 54);
    wait_resolved(first, 4 * IdleCycles, "first of the FIFO");
    wait_resolved(queued, 4 * IdleCycles, "second of the FIFO");
    if (!txns[first].retried || !txns[queued].retried) begin
      fail("newcomers for a full pool with no free entry were not retried");
    end
    for (int count = 0; count < 4; count++) begin
      ack_q.push_back('{txn: held[3+count], due: now + 2 + 10 * count});
    end
    while (txns[first].grant_cycle == 0) begin
      @(posedge clk);
    end
    passing = new_request(5, OP_RD_SHARED, 55);
    wait_resolved(passing, 4 * IdleCycles, "newcomer with its turn");
    while (txns[queued].grant_cycle == 0) begin
      @(posedge clk);
    end
    if (txns[passing].retried) begin
      fail("held newcomer with its turn retried");
    end else if (txns[passing].lookup_cycle >= txns[queued].grant_cycle) begin
      fail("retried request granted ahead of the held newcomer with its turn");
    end
    if (txns[queued].grant_cycle <= txns[first].grant_cycle) begin
      fail("retried newcomers granted out of retry order");
    end

    // Let most of the pool go
    for (int position = 7; position < 40; position++) begin
      ack_q.push_back('{txn: held[position], due: now + 2 + position});
    end
    while (!txns[held[39]].final_done) begin
      @(posedge clk);
    end
    wait_cycles(10);

    // With lookups stopped, every newcomer after 16 waiting heads is held to
    // the bound. Each spends its held cycles and one deciding cycle in the
    // stage, so the requests behind it are taken that many cycles apart.
    maint_stall = 1'b1;
    for (int count = 0; count < 20; count++) begin
      stream.push_back(new_request(count % 16, OP_RD_SHARED, 7 + count));
    end
    wait_taken(stream[19]);
    spacing = txns[stream[19]].first_cycle - txns[stream[18]].first_cycle;
    if (spacing != HoldCycles + 1) begin
      fail($sformatf("requests behind a backlog hold taken %0d cycles apart, bound is %0d held",
                     spacing, HoldCycles));
    end
    $display("hold: %0d cycles to RETRY without a hold, backlog hold %0d cycles", direct, spacing);
    maint_stall = 1'b0;

    // Release everything
    foreach (stream[position]) begin
      while (!txns[stream[position]].presented) begin
        @(posedge clk);
      end
    end
    for (int position = 40; position < held.size(); position++) begin
      ack_q.push_back('{txn: held[position], due: now + 2 + position});
    end
    for (int index = 50; index < txn_count; index++) begin
      if (!txns[index].final_done) begin
        ack_q.push_back('{txn: index, due: now + 60 + index});
      end
    end
    drain("hold");
  endtask

  // Buckets of a retried line in both tables. In the first, bit j is the parity
  // of line bits 2 + j, 10 + j, 18 + j and so on. In the second, it is the
  // parity of line bits 2 + 5j to 6 + 5j.
  function automatic int bucket_ref(input logic [41:0] line);
    int bucket;
    bucket = 0;
    for (int j = 0; j < BucketBits; j++) begin
      bit first;
      bit second;
      first  = 1'b0;
      second = 1'b0;
      for (int position = 2 + j; position < 42; position += BucketBits) begin
        first ^= line[position];
      end
      for (int position = 2 + 5 * j; position < 7 + 5 * j; position++) begin
        second ^= line[position];
      end
      bucket |= (int'(first) << j) | (int'(second) << (BucketBits + j));
    end
    return bucket;
  endfunction

  // Sends a newcomer ahead of the resends queued at the ports
  function automatic int new_request_first(input int port, input int line_index,
                                           input logic [41:0] line);
    int t;
    line_chosen[line_index] = line;
    t = new_request(port, OP_RD_SHARED, line_index);
    req_q.push_front(req_q.pop_back());
    return t;
  endfunction

  task automatic run_reserve();
    int          held[$];
    int          retried[$];
    bit          pending_first[int];
    bit          pending_second[int];
    int          granted;
    int          clear;
    int          collide;
    logic [41:0] line;

    knob_hold             = 1'b1;
    knob_replay_percent   = 0;
    knob_complete_percent = 0;
    knob_rsp_ready        = 100;
    knob_resend_delay     = 100000;

    // A full general pool with no free entry for the idle window retries at once
    for (int count = 0; count < 50; count++) begin
      held.push_back(new_request(count % 16, OP_RD_SHARED, count));
    end
    while (lookups < 50) begin
      @(posedge clk);
    end
    wait_cycles(IdleCycles + 4);
    for (int count = 0; count < ReserveDepth + 4; count++) begin
      retried.push_back(new_request(count % 16, OP_RD_SHARED, 50 + count));
    end
    foreach (retried[position]) begin
      wait_resolved(retried[position], 8 * IdleCycles, "newcomer for an idle class");
      if (!txns[retried[position]].retried) begin
        fail($sformatf("newcomer %0d for an idle full class not retried", position));
      end
      pending_first[bucket_ref(txns[retried[position]].line) % (1 << BucketBits)] = 1'b1;
      pending_second[bucket_ref(txns[retried[position]].line) >> BucketBits]      = 1'b1;
    end

    // Entries free while no resend comes: only the first ReserveDepth are granted
    for (int count = 0; count < ReserveDepth + 4; count++) begin
      ack_q.push_back('{txn: held[count], due: now + 2 + 10 * count});
    end
    while (!txns[held[ReserveDepth+3]].final_done) begin
      @(posedge clk);
    end
    wait_cycles(20);
    granted = 0;
    foreach (retried[position]) begin
      granted += (txns[retried[position]].grant_cycle != 0);
    end
    if (granted != ReserveDepth) begin
      fail($sformatf("%0d grants wait for their resends with four entries free, limit %0d",
                     granted, ReserveDepth));
    end

    // A held newcomer then takes a free entry without its turn
    line = line_of(78);
    for (int step = 1; pending_first.exists(bucket_ref(line) % (1 << BucketBits)) &&
                       pending_second.exists(bucket_ref(line) >> BucketBits); step++) begin
      line = line_of(78) ^ (42'(step) << 20);
    end
    clear = new_request_first(12, 78, line);
    wait_resolved(clear, 4 * IdleCycles, "newcomer of a full reservation queue");
    if (txns[clear].retried) begin
      fail("newcomer retried while its class's reservation queue was full and entries were free");
    end

    // A newcomer of another line in a retried line's buckets is retried at once
    line = txns[retried[ReserveDepth+1]].line ^ 42'hC0C;
    if (bucket_ref(line) != bucket_ref(txns[retried[ReserveDepth+1]].line)) begin
      fail("bucket reference: the line chosen for a bucket hit is in another bucket");
    end
    collide = new_request_first(13, 79, line);
    wait_resolved(collide, 4 * IdleCycles, "newcomer in a retried line's bucket");
    if (!txns[collide].retried || (txns[collide].retry_cycle - txns[collide].first_cycle >= IdleCycles)) begin
      fail($sformatf("newcomer in a retried line's bucket not retried at once (retried %0d after %0d cycles)",
                     txns[collide].retried, txns[collide].retry_cycle - txns[collide].first_cycle));
    end
    granted = 0;
    foreach (retried[position]) begin
      granted += (txns[retried[position]].grant_cycle != 0);
    end
    if (granted != ReserveDepth) begin
      fail($sformatf("%0d grants before any resend, limit %0d", granted, ReserveDepth));
    end
    $display("reserve: %0d grants waiting, held newcomer taken, bucket hit retried after %0d cycles",
             granted, txns[collide].retry_cycle - txns[collide].first_cycle);

    // Resends and the rest of the pool
    foreach (req_q[position]) begin
      req_q[position].due = now;
    end
    knob_resend_delay = 1;
    for (int position = ReserveDepth + 4; position < held.size(); position++) begin
      ack_q.push_back('{txn: held[position], due: now + 2 + position});
    end
    for (int index = 50; index < txn_count; index++) begin
      if (!txns[index].final_done) begin
        ack_q.push_back('{txn: index, due: now + 100 + index});
      end
    end
    drain("reserve");
    line_chosen.delete();
  endtask

  // A claimed back-invalidation goes behind the line's looked-up entry and ahead of the rest
  task automatic run_claim();
    int first;
    int second;
    int binv;
    int waiting;
    knob_hold             = 1'b1;
    knob_replay_percent   = 0;
    knob_complete_percent = 0;
    knob_wake_percent     = 0;

    // Head has looked up
    first                 = new_request(0, OP_RD_SHARED, 5);
    second                = new_request(1, OP_RD_SHARED, 5);
    while (!txns[first].presented) begin
      @(posedge clk);
    end
    wait_cycles(10);
    binv = new_binv(5, 1'b1);
    if (binv < 0) begin
      fail("no back-invalidation record");
    end
    while (!binv_avail) begin
      @(posedge clk);
    end
    binv_request_line  = txns[binv].line;
    binv_request_way   = 4'd3;
    txns[binv].sf_way  = 3;
    binv_request_claim = 1'b1;
    binv_request       = 1'b1;
    wait_cycles(20);
    if (txns[binv].presented || txns[second].presented) begin
      fail("claim or queued request went ahead of the active head");
    end
    ack_q.push_back('{txn: first, due: now + 2});
    while (!txns[second].presented) begin
      @(posedge clk);
    end
    if (!txns[binv].final_done) begin
      fail("queued request presented before the claimed back-invalidation finished");
    end
    ack_q.push_back('{txn: second, due: now + ResultLatency + 2});
    drain("claim, active head");

    // Head has not looked up: it waits on a replay when the claim arrives
    knob_replay_percent = 100;
    knob_replay_wake    = 2;
    waiting = new_request(2, OP_RD_SHARED, 7);
    while (!txns[waiting].presented) begin
      @(posedge clk);
    end
    knob_replay_percent = 0;
    wait_cycles(10);
    binv = new_binv(7, 1'b1);
    while (!binv_avail) begin
      @(posedge clk);
    end
    binv_request_line  = txns[binv].line;
    binv_request_way   = 4'd4;
    txns[binv].sf_way  = 4;
    binv_request_claim = 1'b1;
    binv_request       = 1'b1;
    while (!txns[binv].final_done) begin
      @(posedge clk);
    end
    if (!txns[waiting].replay_pending) begin
      fail("replayed head looked up again before the claim ahead of it finished");
    end
    knob_wake_percent = 100;
    wait_cycles(2);
    knob_wake_percent = 0;
    while (txns[waiting].replay_pending) begin
      @(posedge clk);
    end
    ack_q.push_back('{txn: waiting, due: now + 20});
    drain("claim, idle head");
  endtask

  // Protocol errors seen in the slice are answered and reported once each
  task automatic run_errors();
    int index;
    knob_replay_percent   = 0;
    knob_complete_percent = 0;

    // COMP_ACK for an entry that waits for none
    expected_events.push_back('{port: 3, opcode: OP_RD_SHARED, cause: CAUSE_ACK_UNEXPECTED});
    raw_ack_entry = 9;
    raw_ack_port  = 3;
    raw_ack       = 1'b1;
    wait_cycles(10);

    // A lookup the pipeline finds illegal
    knob_error_plan = 1;
    index = new_request(4, OP_RD_UNIQUE, 2);
    if (index < 0) begin
      fail("no transaction ID free");
      return;
    end
    while (!txns[index].final_done) begin
      @(posedge clk);
    end

    // A forward the owner answers without data
    knob_error_plan = 2;
    index = new_request(5, OP_RD_SHARED, 3);
    while (!txns[index].final_done) begin
      @(posedge clk);
    end
    knob_error_plan = 0;

    // A resend with no grant behind it
    index = new_request(6, OP_RD_SHARED, 4);
    txns[index].bad_resend = 1'b1;
    req_q[req_q.size()-1].resend = 1'b1;
    expected_events.push_back('{port: 6, opcode: OP_RD_SHARED, cause: CAUSE_RESEND_NO_RETRY});
    while (!txns[index].final_done) begin
      @(posedge clk);
    end

    // Ordinary traffic afterwards still runs
    knob_requests = issued + 200;
    drain("errors");
    if (expected_events.size() != 0) begin
      fail($sformatf("%0d protocol error events never reported", expected_events.size()));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "chain";
    end
    rng           = 32'h9E37_79B9 ^ unsigned'(seed * 7919 + 17);
    errors        = 0;
    now           = 0;
    last_progress = 0;
    running       = 1'b0;
    seq_counter   = 0;
    finals        = 0;
    issued        = 0;
    lookups       = 0;
    event_count   = 0;
    binv_request  = 1'b0;
    reset_state();
    set_defaults();

    apply_reset(-1);

    case (test_name)
      "latency": begin
        run_latency();
      end
      "pools": begin
        run_pools();
      end
      "hold": begin
        run_hold();
      end
      "claim": begin
        run_claim();
      end
      "reserve": begin
        run_reserve();
      end
      "errors": begin
        run_errors();
      end
      "reset": begin
        run_reset();
      end
      "chain": begin
        // Same-line traffic light enough that nothing is retried
        knob_requests    = 1500;
        knob_lines       = 3;
        knob_outstanding = 2;
        drain("chain");
        if (retry_count != 0) begin
          fail($sformatf("%0d retries under light load", retry_count));
        end
      end
      "retry": begin
        // Heavy same-line traffic: both FIFOs fill and resends arrive out of grant order
        knob_requests      = 2500;
        knob_lines         = 6;
        knob_ports         = 17;
        knob_outstanding   = 6;
        knob_issue_percent = 90;
        knob_mix           = 2;
        knob_rsp_ready     = 60;
        knob_resend_delay  = 60;
        drain("retry");
        if ((retry_count == 0) || (grant_count != retry_count)) begin
          fail($sformatf("%0d retries and %0d grants", retry_count, grant_count));
        end
      end
      "buffer": begin
        knob_requests        = 2000;
        knob_lines           = 24;
        knob_outstanding     = 3;
        knob_issue_percent   = 60;
        knob_mix             = 1;
        knob_mem_err_percent = 15;
        knob_da_ready        = 50;
        knob_mem_ready       = 50;
        drain("buffer");
        if ((write_owner_data == 0) || (write_owner_empty == 0)) begin
          fail("a deferred partial write case was never reached");
        end
      end
      "atomic": begin
        // Atomics in chains on few lines, every base source and both fill orders
        knob_requests        = 2000;
        knob_lines           = 6;
        knob_ports           = 17;
        knob_outstanding     = 3;
        knob_issue_percent   = 70;
        knob_mix             = 3;
        knob_mem_err_percent = 10;
        knob_dout_ready      = 60;
        knob_da_ready        = 50;
        knob_mem_ready       = 50;
        drain("atomic");
        if ((atomic_direct == 0) || (atomic_owner_data == 0) || (atomic_owner_empty == 0) ||
            (atomic_cas_match == 0) || (atomic_cas_miss == 0) || (atomic_mem_err == 0) ||
            (atomic_poisoned == 0)) begin
          fail("an atomic case was never reached");
        end
      end
      "backpressure": begin
        knob_requests      = 1500;
        knob_lines         = 8;
        knob_ports         = 17;
        knob_outstanding   = 4;
        knob_issue_percent = 70;
        knob_rsp_ready     = 15;
        knob_dout_ready    = 20;
        knob_da_ready      = 25;
        knob_mem_ready     = 25;
        drain("backpressure");
      end
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    resolve_arrivals();
    if (arrivals.size() != 0) begin
      fail($sformatf("%0d arrivals never resolved", arrivals.size()));
    end
    if (event_count != 0) begin
      fail($sformatf("%0d protocol error events from well-behaved traffic", event_count));
    end
    $display(
        "test %s: %0d transactions, %0d lookups, %0d retries, %0d grants, %0d query checks, %0d cycles",
        test_name, txn_count, lookups, retry_count, grant_count, query_checks, now);
    $display("deferred partial writes: %0d owner data, %0d owner without data", write_owner_data,
             write_owner_empty);
    $display(
        "atomics: %0d base at lookup, %0d owner data, %0d owner without data, CAS %0d matched %0d failed, %0d memory errors, %0d poisoned",
        atomic_direct, atomic_owner_data, atomic_owner_empty, atomic_cas_match, atomic_cas_miss,
        atomic_mem_err, atomic_poisoned);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
