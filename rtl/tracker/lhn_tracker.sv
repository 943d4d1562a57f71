// -----------------------------------------------------------------------------
// lhn_tracker.sv
// Transaction tracker with line chains and retry
// -----------------------------------------------------------------------------

module lhn_tracker
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,
    input logic                      init_done,

    // Requests from the fabric
    input  logic         fab_trk_req_valid,
    input  lhn_req_msg_t fab_trk_req,
    output logic         trk_fab_req_ready,

    // Completion acknowledgments, always taken
    input logic          fab_trk_ack_valid,
    input lhn_rspi_msg_t fab_trk_ack,

    // Write and snoop data beats
    input  logic          fab_trk_dat_valid,
    input  lhn_dati_msg_t fab_trk_dat,
    output logic          trk_fab_dat_ready,

    // Responses to requesters
    output logic          trk_fab_rsp_valid,
    output lhn_rspo_msg_t trk_fab_rsp,
    input  logic          fab_trk_rsp_ready,

    // Data beats from line buffers to requesters
    output logic     trk_dout_valid,
    output lhn_dat_t trk_dout,
    input  logic     dout_trk_ready,

    // Passes and results
    output logic             trk_pipe_pass_valid,
    output lhn_pass_t        trk_pipe_pass,
    // The busy report is read by the bound checker only
    /* verilator lint_off UNUSEDSIGNAL */
    input  lhn_pipe_busy_t   pipe_trk_busy,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic             pipe_trk_result_valid,
    input  lhn_pass_result_t pipe_trk_result,

    // Way locks, line query and back-invalidation entries
    input  logic                                 pipe_trk_lock_valid,
    input  logic           [   SF_SET_WIDTH-1:0] pipe_trk_lock_set,
    output lhn_lock_mask_t                       trk_pipe_lock,
    input  logic                                 pipe_trk_cam_valid,
    input  logic           [LINE_ADDR_WIDTH-1:0] pipe_trk_cam_line,
    output logic                                 trk_pipe_cam_hit,
    output logic                                 trk_pipe_binv_avail,
    input  logic                                 pipe_trk_binv_valid,
    input  lhn_binv_req_t                        pipe_trk_binv,

    // Maintenance entries and issue hold
    input  logic                                maint_trk_req_valid,
    input  logic [         LINE_ADDR_WIDTH-1:0] maint_trk_req_line,
    input  logic                                maint_trk_req_inv,
    output logic                                trk_maint_req_ready,
    output logic                                trk_maint_idle,
    input  logic                                maint_trk_hold_valid,
    input  logic [SLC_SET_WIDTH-BANK_WIDTH-1:0] maint_trk_hold_group,
    input  logic                                maint_trk_stall,
    input  logic [               NUM_BANKS-1:0] maint_trk_bank_block,
    output logic                                trk_maint_window,
    input  logic                                maint_trk_pass_armed,
    input  logic                                maint_trk_pass_valid,
    input  logic [           SLC_SET_WIDTH-1:0] maint_trk_pass_set,

    // Snoop completion
    input logic                                snp_trk_done_valid,
    input logic            [  ENTRY_WIDTH-1:0] snp_trk_done_entry,
    input lhn_snp_result_t                     snp_trk_done_result,
    input logic            [PORT_ID_WIDTH-1:0] snp_trk_done_port,

    // Data array writes and fills
    output logic                          trk_da_wr_valid,
    output lhn_da_wr_t                    trk_da_wr,
    input  logic                          da_trk_wr_ready,
    input  logic                          da_trk_wr_done_valid,
    input  logic        [ENTRY_WIDTH-1:0] da_trk_wr_done_entry,
    input  logic                          da_trk_buf_wr_valid,
    input  lhn_buf_wr_t                   da_trk_buf_wr,
    input  logic                          da_trk_rd_done_valid,
    input  logic        [ENTRY_WIDTH-1:0] da_trk_rd_done_entry,
    input  logic        [  NUM_BANKS-1:0] da_trk_space_freed,

    // Last beats of direct data array reads, as they leave the array
    input logic                   dout_trk_da_done_valid,
    input logic [ENTRY_WIDTH-1:0] dout_trk_da_done_entry,

    // Memory writes and fills
    output logic                          trk_mem_wr_valid,
    output lhn_wbb_wr_t                   trk_mem_wr,
    input  logic                          mem_trk_wr_ready,
    input  logic                          mem_trk_wr_done_valid,
    input  logic        [ENTRY_WIDTH-1:0] mem_trk_wr_done_entry,
    input  logic                          mem_trk_buf_wr_valid,
    input  lhn_buf_wr_t                   mem_trk_buf_wr,
    output logic                          trk_mem_buf_wr_ready,
    input  logic                          mem_trk_rd_done_valid,
    input  logic        [ENTRY_WIDTH-1:0] mem_trk_rd_done_entry,
    input  logic                          mem_trk_rd_done_err,
    input  logic                          mem_trk_wbb_freed,

    // Atomics unit
    output logic                                    trk_atomic_req_valid,
    input  logic                                    atomic_trk_req_ready,
    output logic             [     ENTRY_WIDTH-1:0] trk_atomic_req_entry,
    output lhn_atomic_op_e                          trk_atomic_req_op,
    output lhn_atomic_size_e                        trk_atomic_req_size,
    output logic             [$clog2(BE_WIDTH)-1:0] trk_atomic_req_offset,
    output lhn_buf_beat_t                           trk_atomic_req_beat,
    output logic             [    2*WORD_WIDTH-1:0] trk_atomic_req_operand,
    input  logic                                    atomic_trk_rsp_valid,
    output logic                                    trk_atomic_rsp_ready,
    input  logic             [     ENTRY_WIDTH-1:0] atomic_trk_rsp_entry,
    input  logic             [      DATA_WIDTH-1:0] atomic_trk_rsp_old_data,
    input  logic                                    atomic_trk_rsp_old_poison,
    input  logic             [      DATA_WIDTH-1:0] atomic_trk_rsp_new_data,
    input  logic             [        BE_WIDTH-1:0] atomic_trk_rsp_new_be,
    input  logic             [  WORDS_PER_BEAT-1:0] atomic_trk_rsp_new_poison,

    // Request fields of the entries named by data and memory error records
    input  logic           [ENTRY_WIDTH-1:0] da_trk_evt_entry,
    output lhn_ras_event_t                   trk_da_evt_fill,
    input  logic           [ENTRY_WIDTH-1:0] mem_trk_evt_entry,
    output lhn_ras_event_t                   trk_mem_evt_fill,

    // Protocol errors
    output lhn_ras_event_t [TRK_EVT_SOURCES-1:0] trk_cfg_event
);

  localparam int unsigned EventSources = TRK_EVT_SOURCES;
  localparam int unsigned EventResult = 0;
  localparam int unsigned EventSnoop = 1;
  localparam int unsigned EventAck = 2;
  localparam int unsigned EventResend = 3;

  lhn_trk_view_t     [    NUM_ENTRIES-1:0]                  entry_view;
  logic              [    NUM_ENTRIES-1:0]                  free_now;
  logic              [    NUM_ENTRIES-1:0]                  wake_en;
  logic              [    NUM_ENTRIES-1:0]                  atomic_entry;
  logic              [    NUM_ENTRIES-1:0]                  atomic_beat;
  logic              [    NUM_ENTRIES-1:0]                  atomic_take;
  logic                                                     atomic_done;
  logic                                                     unused_atomic_fields;
  logic              [    NUM_ENTRIES-1:0]                  expect_write;
  logic              [    NUM_ENTRIES-1:0]                  expect_snoop;
  logic              [    NUM_ENTRIES-1:0]                  snoop_error;
  logic                                                     event_entry_freed;
  logic                                                     event_binv_freed;

  logic              [    NUM_CLASSES-1:0]                  retry_waiting;
  logic              [    NUM_CLASSES-1:0]                  retry_queued;
  logic                                                     retry_line_pending;
  logic              [    NUM_CLASSES-1:0]                  retry_granted;
  logic              [    NUM_CLASSES-1:0]                  hold_claim;
  logic                                                     hold_general;
  logic              [    NUM_CLASSES-1:0]                  link_head_valid;
  logic              [    NUM_CLASSES-1:0][ENTRY_WIDTH-1:0] link_head_entry;
  logic              [    NUM_CLASSES-1:0]                  link_pop;
  logic              [    NUM_ENTRIES-1:0]                  reserve_en;
  logic              [    NUM_CLASSES-1:0]                  reserve_full;
  lhn_trk_retry_id_t                                        reserve_id;
  lhn_retry_class_e                                         reserve_class;
  logic                                                     retry_push_valid;
  lhn_retry_class_e                                         retry_push_class;
  lhn_trk_retry_id_t                                        retry_push_id;
  logic              [    NUM_CLASSES-1:0]                  retry_sent;
  logic                                                     notice_valid;
  lhn_trk_notice_t                                          notice;
  logic                                                     notice_ready;
  logic                                                     grant_valid;
  lhn_trk_notice_t                                          grant_notice;
  logic                                                     grant_ready;

  logic              [    NUM_ENTRIES-1:0]                  take_en;
  lhn_trk_req_t                                             take_req;
  logic                                                     take_way_valid;
  logic              [   SF_WAY_WIDTH-1:0]                  take_way;
  logic              [    NUM_ENTRIES-1:0]                  link_en;
  logic                                                     link_head;
  logic                                                     link_succ_valid;
  logic              [    ENTRY_WIDTH-1:0]                  link_succ;
  logic              [    NUM_ENTRIES-1:0]                  succ_en;
  logic              [    ENTRY_WIDTH-1:0]                  succ_entry;
  logic              [    NUM_ENTRIES-1:0]                  unhead_en;
  logic                                                     new_valid;
  logic              [    ENTRY_WIDTH-1:0]                  new_entry;
  lhn_trk_req_t                                             new_req;
  logic              [    NUM_ENTRIES-1:0]                  claim_block;
  logic                                                     binv_pending;
  logic              [LINE_ADDR_WIDTH-1:0]                  binv_pending_line;
  logic                                                     resend_error;
  lhn_req_msg_t                                             resend_error_req;
  logic              [LINE_ADDR_WIDTH-1:0]                  request_line;

  logic              [    NUM_ENTRIES-1:0]                  pass_en;
  logic              [    NUM_ENTRIES-1:0]                  rsp_sent;
  logic              [    NUM_ENTRIES-1:0]                  da_wr_take;
  logic              [    NUM_ENTRIES-1:0]                  mem_wr_take;
  logic              [    NUM_ENTRIES-1:0]                  dout_take;
  logic              [    NUM_ENTRIES-1:0]                  dout_done;

  logic                                                     beat_valid;
  logic              [    ENTRY_WIDTH-1:0]                  beat_entry;
  lhn_buf_mode_e                                            beat_mode;
  logic                                                     beat_operand;
  logic                                                     beat_atomic;
  logic                                                     beat_old_poison;
  logic                                                     read_valid;
  logic              [    ENTRY_WIDTH-1:0]                  read_entry;
  logic                                                     read_beat;
  logic                                                     read_line;
  logic                                                     read_operand;
  lhn_buf_beat_t                                            read_data;
  logic              [  OPERAND_WIDTH-1:0]                  read_operand_data;
  logic                                                     read_operand_poison;
  logic                                                     write_busy;
  logic              [    ENTRY_WIDTH-1:0]                  write_busy_entry;

  logic              [    ENTRY_WIDTH-1:0]                  ack_entry;
  logic                                                     ack_unexpected;
  logic              [   EventSources-1:0]                  event_valid;
  lhn_ras_event_t    [   EventSources-1:0]                  event_record;
  lhn_trk_req_t                                             result_req;
  lhn_trk_req_t                                             snoop_req;
  lhn_trk_req_t                                             ack_req;
  logic                                                     unused_event_fields;
  logic              [                7:0]                  result_cause;

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------

  assign ack_entry = fab_trk_ack.rsp.htid[ENTRY_WIDTH-1:0];

  for (genvar index = 0; index < NUM_ENTRIES; index++) begin : g_entry
    lhn_trk_entry u_entry (
        .clk              (clk),
        .rst_n            (rst_n),
        .trk_entry_index  (ENTRY_WIDTH'(index)),
        .take_en          (take_en[index]),
        .take_req         (take_req),
        .take_way_valid   (take_way_valid),
        .take_way         (take_way),
        .reserve_en       (reserve_en[index]),
        .reserve_id       (reserve_id),
        .reserve_class    (reserve_class),
        .link_en          (link_en[index]),
        .link_head        (link_head),
        .link_succ_valid  (link_succ_valid),
        .link_succ        (link_succ),
        .succ_en          (succ_en[index]),
        .succ_entry       (succ_entry),
        .unhead_en        (unhead_en[index]),
        .wake_en          (wake_en[index]),
        .pass_en          (pass_en[index]),
        .result_valid     (pipe_trk_result_valid),
        .result           (pipe_trk_result),
        .snp_done_valid   (snp_trk_done_valid),
        .snp_done_entry   (snp_trk_done_entry),
        .snp_done_result  (snp_trk_done_result),
        .ack_valid        (fab_trk_ack_valid),
        .ack_entry        (ack_entry),
        .da_rd_done_valid (da_trk_rd_done_valid),
        .da_rd_done_entry (da_trk_rd_done_entry),
        .da_out_done_valid(dout_trk_da_done_valid),
        .da_out_done_entry(dout_trk_da_done_entry),
        .mem_rd_done_valid(mem_trk_rd_done_valid),
        .mem_rd_done_entry(mem_trk_rd_done_entry),
        .mem_rd_done_err  (mem_trk_rd_done_err),
        .da_wr_done_valid (da_trk_wr_done_valid),
        .da_wr_done_entry (da_trk_wr_done_entry),
        .mem_wr_done_valid(mem_trk_wr_done_valid),
        .mem_wr_done_entry(mem_trk_wr_done_entry),
        .beat_valid       (beat_valid),
        .beat_entry       (beat_entry),
        .beat_mode        (beat_mode),
        .beat_operand     (beat_operand),
        .beat_atomic      (beat_atomic),
        .beat_old_poison  (beat_old_poison),
        .rsp_sent         (rsp_sent[index]),
        .dout_take        (dout_take[index]),
        .dout_done        (dout_done[index]),
        .da_wr_take       (da_wr_take[index]),
        .mem_wr_take      (mem_wr_take[index]),
        .atomic_take      (atomic_take[index]),
        .event_entry_freed(event_entry_freed),
        .event_binv_freed (event_binv_freed),
        .event_wbb_freed  (mem_trk_wbb_freed),
        .event_da_space   (da_trk_space_freed[bank_of(entry_view[index].req.line_addr)]),
        .view             (entry_view[index]),
        .snoop_error      (snoop_error[index])
    );

    assign free_now[index]     = (entry_view[index].phase == PHASE_RELEASE);
    assign atomic_entry[index] = (entry_view[index].req.opcode == OP_ATOMIC);
    assign atomic_beat[index]  = entry_view[index].req.offset[LINE_OFFSET_WIDTH-1];
    assign expect_write[index] = entry_view[index].expect_write;
    assign expect_snoop[index] = entry_view[index].expect_snoop;
  end

  // ---------------------------------------------------------------------------
  // Frees and wake-ups
  // ---------------------------------------------------------------------------

  // A leaving entry hands the head of its chain to its successor
  always_comb begin
    wake_en = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (free_now[index] && entry_view[index].succ_valid) begin
        wake_en = wake_en | decode(entry_view[index].succ);
      end
    end
  end

  assign event_entry_freed = |free_now;
  assign event_binv_freed  = |(free_now & BINV_POOL);

  // ---------------------------------------------------------------------------
  // Allocation, retry and grants
  // ---------------------------------------------------------------------------

  lhn_trk_alloc u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .fab_trk_req_valid   (fab_trk_req_valid),
      .fab_trk_req         (fab_trk_req),
      .trk_fab_req_ready   (trk_fab_req_ready),
      .pipe_trk_binv_valid (pipe_trk_binv_valid),
      .pipe_trk_binv       (pipe_trk_binv),
      .trk_pipe_binv_avail (trk_pipe_binv_avail),
      .maint_trk_req_valid (maint_trk_req_valid),
      .maint_trk_req_line  (maint_trk_req_line),
      .maint_trk_req_inv   (maint_trk_req_inv),
      .trk_maint_req_ready (trk_maint_req_ready),
      .trk_maint_idle      (trk_maint_idle),
      .maint_trk_hold_valid(maint_trk_hold_valid),
      .maint_trk_hold_group(maint_trk_hold_group),
      .maint_trk_stall     (maint_trk_stall),
      .maint_trk_bank_block(maint_trk_bank_block),
      .trk_maint_window    (trk_maint_window),
      .entry_view          (entry_view),
      .retry_waiting       (retry_waiting),
      .link_head_valid     (link_head_valid),
      .link_head_entry     (link_head_entry),
      .grant_reserve       (reserve_en),
      .retry_queued        (retry_queued),
      .retry_line_pending  (retry_line_pending),
      .retry_granted       (retry_granted),
      .reserve_full        (reserve_full),
      .hold_claim          (hold_claim),
      .hold_general        (hold_general),
      .retry_push_valid    (retry_push_valid),
      .retry_push_class    (retry_push_class),
      .retry_push_id       (retry_push_id),
      .link_pop            (link_pop),
      .notice_valid        (notice_valid),
      .notice              (notice),
      .notice_ready        (notice_ready),
      .take_en             (take_en),
      .take_req            (take_req),
      .take_way_valid      (take_way_valid),
      .take_way            (take_way),
      .link_en             (link_en),
      .link_head           (link_head),
      .link_succ_valid     (link_succ_valid),
      .link_succ           (link_succ),
      .succ_en             (succ_en),
      .succ_entry          (succ_entry),
      .unhead_en           (unhead_en),
      .new_valid           (new_valid),
      .new_entry           (new_entry),
      .new_req             (new_req),
      .claim_block         (claim_block),
      .binv_pending        (binv_pending),
      .binv_pending_line   (binv_pending_line),
      .resend_error        (resend_error),
      .resend_error_req    (resend_error_req)
  );

  // The resend error record carries the request stage's message in every cycle
  assign request_line = resend_error_req.req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];

  lhn_trk_grant u_grant (
      .clk               (clk),
      .rst_n             (rst_n),
      .entry_view        (entry_view),
      .request_line      (request_line),
      .retry_push_valid  (retry_push_valid),
      .retry_push_class  (retry_push_class),
      .retry_push_id     (retry_push_id),
      .retry_sent        (retry_sent),
      .link_pop          (link_pop),
      .link_head_valid   (link_head_valid),
      .link_head_entry   (link_head_entry),
      .retry_waiting     (retry_waiting),
      .retry_queued      (retry_queued),
      .retry_line_pending(retry_line_pending),
      .retry_granted     (retry_granted),
      .reserve_full      (reserve_full),
      .hold_claim        (hold_claim),
      .hold_general      (hold_general),
      .reserve_en        (reserve_en),
      .reserve_id        (reserve_id),
      .reserve_class     (reserve_class),
      .grant_valid       (grant_valid),
      .grant_notice      (grant_notice),
      .grant_ready       (grant_ready)
  );

  // ---------------------------------------------------------------------------
  // Pass issue and pipeline queries
  // ---------------------------------------------------------------------------

  lhn_trk_issue u_issue (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_view         (entry_view),
      .link_en            (link_en),
      .claim_block        (claim_block),
      .new_valid          (new_valid),
      .new_entry          (new_entry),
      .new_req            (new_req),
      .walk_pass_armed    (maint_trk_pass_armed),
      .walk_pass_valid    (maint_trk_pass_valid),
      .walk_pass_set      (maint_trk_pass_set),
      .pass_en            (pass_en),
      .trk_pipe_pass_valid(trk_pipe_pass_valid),
      .trk_pipe_pass      (trk_pipe_pass)
  );

  lhn_trk_query u_query (
      .clk                (clk),
      .rst_n              (rst_n),
      .entry_view         (entry_view),
      .binv_pending       (binv_pending),
      .binv_pending_line  (binv_pending_line),
      .pipe_trk_cam_valid (pipe_trk_cam_valid),
      .pipe_trk_cam_line  (pipe_trk_cam_line),
      .trk_pipe_cam_hit   (trk_pipe_cam_hit),
      .pipe_trk_lock_valid(pipe_trk_lock_valid),
      .pipe_trk_lock_set  (pipe_trk_lock_set),
      .trk_pipe_lock      (trk_pipe_lock)
  );

  // ---------------------------------------------------------------------------
  // Line buffers
  // ---------------------------------------------------------------------------

  lhn_trk_buf u_buf (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .fab_trk_dat_valid        (fab_trk_dat_valid),
      .fab_trk_dat              (fab_trk_dat),
      .trk_fab_dat_ready        (trk_fab_dat_ready),
      .mem_trk_buf_wr_valid     (mem_trk_buf_wr_valid),
      .mem_trk_buf_wr           (mem_trk_buf_wr),
      .trk_mem_buf_wr_ready     (trk_mem_buf_wr_ready),
      .da_trk_buf_wr_valid      (da_trk_buf_wr_valid),
      .da_trk_buf_wr            (da_trk_buf_wr),
      .atomic_trk_rsp_valid     (atomic_trk_rsp_valid),
      .trk_atomic_rsp_ready     (trk_atomic_rsp_ready),
      .atomic_trk_rsp_entry     (atomic_trk_rsp_entry),
      .atomic_trk_rsp_old_value (atomic_trk_rsp_old_data[WORD_WIDTH-1:0]),
      .atomic_trk_rsp_old_poison(atomic_trk_rsp_old_poison),
      .atomic_trk_rsp_new_data  (atomic_trk_rsp_new_data),
      .atomic_trk_rsp_new_be    (atomic_trk_rsp_new_be),
      .atomic_trk_rsp_new_poison(atomic_trk_rsp_new_poison),
      .expect_write             (expect_write),
      .expect_snoop             (expect_snoop),
      .atomic_entry             (atomic_entry),
      .atomic_beat              (atomic_beat),
      .clear_en                 (take_en),
      .beat_valid               (beat_valid),
      .beat_entry               (beat_entry),
      .beat_mode                (beat_mode),
      .beat_operand             (beat_operand),
      .beat_atomic              (beat_atomic),
      .beat_old_poison          (beat_old_poison),
      .read_valid               (read_valid),
      .read_entry               (read_entry),
      .read_beat                (read_beat),
      .read_line                (read_line),
      .read_operand             (read_operand),
      .read_data                (read_data),
      .read_operand_data        (read_operand_data),
      .read_operand_poison      (read_operand_poison),
      .write_busy               (write_busy),
      .write_busy_entry         (write_busy_entry)
  );

  lhn_trk_drain u_drain (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .strap_slice_id        (strap_slice_id),
      .entry_view            (entry_view),
      .da_wr_take            (da_wr_take),
      .mem_wr_take           (mem_wr_take),
      .dout_take             (dout_take),
      .dout_done             (dout_done),
      .atomic_take           (atomic_take),
      .read_valid            (read_valid),
      .read_entry            (read_entry),
      .read_beat             (read_beat),
      .read_line             (read_line),
      .read_operand          (read_operand),
      .read_data             (read_data),
      .read_operand_data     (read_operand_data),
      .read_operand_poison   (read_operand_poison),
      .write_busy            (write_busy),
      .write_busy_entry      (write_busy_entry),
      .trk_da_wr_valid       (trk_da_wr_valid),
      .trk_da_wr             (trk_da_wr),
      .da_trk_wr_ready       (da_trk_wr_ready),
      .trk_mem_wr_valid      (trk_mem_wr_valid),
      .trk_mem_wr            (trk_mem_wr),
      .mem_trk_wr_ready      (mem_trk_wr_ready),
      .trk_dout_valid        (trk_dout_valid),
      .trk_dout              (trk_dout),
      .dout_trk_ready        (dout_trk_ready),
      .trk_atomic_req_valid  (trk_atomic_req_valid),
      .trk_atomic_req_entry  (trk_atomic_req_entry),
      .trk_atomic_req_op     (trk_atomic_req_op),
      .trk_atomic_req_size   (trk_atomic_req_size),
      .trk_atomic_req_offset (trk_atomic_req_offset),
      .trk_atomic_req_beat   (trk_atomic_req_beat),
      .trk_atomic_req_operand(trk_atomic_req_operand),
      .atomic_done           (atomic_done)
  );

  // The drain sends a request only with room in the atomics unit, which the checker confirms
  assign atomic_done = atomic_trk_rsp_valid && trk_atomic_rsp_ready;
  assign unused_atomic_fields = ^{atomic_trk_req_ready,
                                  atomic_trk_rsp_old_data[DATA_WIDTH-1:WORD_WIDTH]};

  // ---------------------------------------------------------------------------
  // RSP out
  // ---------------------------------------------------------------------------

  lhn_trk_rsp u_rsp (
      .clk              (clk),
      .rst_n            (rst_n),
      .strap_slice_id   (strap_slice_id),
      .entry_view       (entry_view),
      .rsp_sent         (rsp_sent),
      .notice_valid     (notice_valid),
      .notice           (notice),
      .notice_ready     (notice_ready),
      .retry_sent       (retry_sent),
      .grant_valid      (grant_valid),
      .grant_notice     (grant_notice),
      .grant_ready      (grant_ready),
      .trk_fab_rsp_valid(trk_fab_rsp_valid),
      .trk_fab_rsp      (trk_fab_rsp),
      .fab_trk_rsp_ready(fab_trk_rsp_ready)
  );

  // ---------------------------------------------------------------------------
  // Protocol errors
  // ---------------------------------------------------------------------------

  function automatic lhn_ras_event_t protocol_event(
      input logic [SLICE_ID_WIDTH-1:0] slice, input logic [LINE_ADDR_WIDTH-1:0] line,
      input logic [PORT_ID_WIDTH-1:0] port, input lhn_opcode_e opcode, input logic [7:0] cause);
    lhn_ras_event_t record;
    record           = '0;
    record.valid     = 1'b1;
    record.err_class = ERR_PROTOCOL;
    record.syndrome  = cause;
    record.addr      = {line, LINE_OFFSET_WIDTH'(0)};
    record.slice     = slice;
    record.set       = sf_set_of(line);
    record.port      = port;
    record.opcode    = opcode;
    return record;
  endfunction

  assign result_req = entry_view[pipe_trk_result.entry].req;
  // An idle entry's request record is stale, so the record shows none
  assign ack_req = ((entry_view[ack_entry].phase == PHASE_FREE) ||
                    (entry_view[ack_entry].phase == PHASE_RESERVED)) ? '0 :
                   entry_view[ack_entry].req;

  always_comb begin
    snoop_req = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (snoop_error[index]) begin
        snoop_req = snoop_req | entry_view[index].req;
      end
    end
  end

  // Records carry the line, port and opcode only
  assign unused_event_fields = ^{result_req, snoop_req, ack_req, resend_error_req};

  // A COMP_ACK is expected only by an entry that still waits for one
  assign ack_unexpected = fab_trk_ack_valid && !entry_view[ack_entry].ack_wait;

  assign event_valid[EventResult] = pipe_trk_result_valid && pipe_trk_result.protocol_err;
  // Rows R10 read from the owner, rows U4 and E7 are in a state that forbids the request
  assign result_cause = ((result_req.opcode == OP_RD_SHARED) || (result_req.opcode == OP_RD_UNIQUE)) ?
                        CAUSE_READ_FROM_OWNER : CAUSE_BAD_STATE;
  assign event_record[EventResult] = protocol_event(
      strap_slice_id, result_req.line_addr, result_req.src_port, result_req.opcode, result_cause
  );
  assign event_valid[EventSnoop] = |snoop_error;
  // Counted on the snooped port, which answered without data
  assign event_record[EventSnoop] = protocol_event(
      strap_slice_id, snoop_req.line_addr, snp_trk_done_port, snoop_req.opcode, CAUSE_FWD_NO_DATA
  );
  assign event_valid[EventAck] = ack_unexpected;
  assign event_record[EventAck] = protocol_event(
      strap_slice_id, ack_req.line_addr, fab_trk_ack.src_port, ack_req.opcode, CAUSE_ACK_UNEXPECTED
  );
  assign event_valid[EventResend] = resend_error;
  assign event_record[EventResend] = protocol_event(
      strap_slice_id,
      resend_error_req.req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH],
      resend_error_req.src_port,
      resend_error_req.req.opcode,
      CAUSE_RESEND_NO_RETRY
  );

  // An error record of the data array or the memory read names the entry
  // that caused the read, which is live until the record has been filled
  function automatic lhn_ras_event_t request_fields(input logic [LINE_ADDR_WIDTH-1:0] line,
                                                    input logic [PORT_ID_WIDTH-1:0] port,
                                                    input lhn_opcode_e opcode);
    lhn_ras_event_t record;
    record        = '0;
    record.addr   = {line, LINE_OFFSET_WIDTH'(0)};
    record.port   = port;
    record.opcode = opcode;
    return record;
  endfunction

  assign trk_da_evt_fill = request_fields(
      entry_view[da_trk_evt_entry].req.line_addr,
      entry_view[da_trk_evt_entry].req.src_port,
      entry_view[da_trk_evt_entry].req.opcode
  );
  assign trk_mem_evt_fill = request_fields(
      entry_view[mem_trk_evt_entry].req.line_addr,
      entry_view[mem_trk_evt_entry].req.src_port,
      entry_view[mem_trk_evt_entry].req.opcode
  );

  lhn_trk_event #(
      .SOURCES(EventSources)
  ) u_event (
      .clk          (clk),
      .rst_n        (rst_n),
      .source_valid (event_valid),
      .source_event (event_record),
      .trk_cfg_event(trk_cfg_event)
  );

endmodule
