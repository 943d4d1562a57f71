// -----------------------------------------------------------------------------
// lhn_slice.sv
// One home slice: tracker, pipeline, snoop and data paths
// -----------------------------------------------------------------------------

module lhn_slice
  import lhn_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,
  input  logic [SLICE_ID_WIDTH-1:0]           strap_slice_id,

  // Requests from the fabric
  input  logic                                fab_slc_req_valid,
  input  lhn_req_msg_t                        fab_slc_req,
  output logic                                slc_fab_req_ready,

  // Snoop responses and acknowledgments from the fabric
  input  logic                                fab_slc_rsp_valid,
  input  lhn_rspi_msg_t                       fab_slc_rsp,
  output logic                                slc_fab_rsp_ready,

  // Data beats from the fabric
  input  logic                                fab_slc_dat_valid,
  input  lhn_dati_msg_t                       fab_slc_dat,
  output logic                                slc_fab_dat_ready,

  // Snoops to the fabric
  output logic                                slc_fab_snp_valid,
  output lhn_snp_msg_t                        slc_fab_snp,
  input  logic                                fab_slc_snp_ready,

  // Responses to the fabric
  output logic                                slc_fab_rsp_valid,
  output lhn_rspo_msg_t                       slc_fab_rsp,
  input  logic                                fab_slc_rsp_ready,

  // Data beats to the fabric
  output logic                                slc_fab_dat_valid,
  output lhn_dat_t                            slc_fab_dat,
  input  logic                                fab_slc_dat_ready,

  // Memory AXI4 master
  output logic                                slc_mem_aw_valid,
  output lhn_axi_ax_t                         slc_mem_aw,
  input  logic                                mem_slc_aw_ready,
  output logic                                slc_mem_w_valid,
  output lhn_axi_w_t                          slc_mem_w,
  input  logic                                mem_slc_w_ready,
  input  logic                                mem_slc_b_valid,
  input  lhn_axi_b_t                          mem_slc_b,
  output logic                                slc_mem_b_ready,
  output logic                                slc_mem_ar_valid,
  output lhn_axi_ax_t                         slc_mem_ar,
  input  logic                                mem_slc_ar_ready,
  input  logic                                mem_slc_r_valid,
  input  lhn_axi_r_t                          mem_slc_r,
  output logic                                slc_mem_r_ready,

  // Configuration, status and error events
  input  lhn_slice_cfg_t                      cfg_slc_cfg,
  input  logic                                cfg_slc_init_done,
  output lhn_slice_status_t                   slc_cfg_status,
  output lhn_ras_event_t [SLICE_EVT_SOURCES-1:0] slc_cfg_event
);

  // ---------------------------------------------------------------------------
  // Internal wires
  // ---------------------------------------------------------------------------

  logic                       trk_pipe_pass_valid;
  lhn_pass_t                  trk_pipe_pass;
  lhn_pipe_busy_t             pipe_trk_busy;
  logic                       pipe_trk_result_valid;
  lhn_pass_result_t           pipe_trk_result;

  logic                       pipe_trk_lock_valid;
  logic [SF_SET_WIDTH-1:0]    pipe_trk_lock_set;
  lhn_lock_mask_t             trk_pipe_lock;
  logic                       pipe_trk_cam_valid;
  logic [LINE_ADDR_WIDTH-1:0] pipe_trk_cam_line;
  logic                       trk_pipe_cam_hit;
  logic                       trk_pipe_binv_avail;
  logic                       pipe_trk_binv_valid;
  lhn_binv_req_t              pipe_trk_binv;

  logic                       pipe_snp_req_valid;
  lhn_snp_req_t               pipe_snp_req;
  logic                       snp_trk_done_valid;
  logic [ENTRY_WIDTH-1:0]     snp_trk_done_entry;
  lhn_snp_result_t            snp_trk_done_result;
  logic [PORT_ID_WIDTH-1:0]   snp_trk_done_port;

  lhn_ras_event_t [3:0]       pipe_ecc_event;
  logic [ENTRY_WIDTH-1:0]     da_trk_evt_entry;
  lhn_ras_event_t             trk_da_evt_fill;
  logic [ENTRY_WIDTH-1:0]     mem_trk_evt_entry;
  lhn_ras_event_t             trk_mem_evt_fill;

  logic                       pipe_mem_rd_valid;
  lhn_mem_rd_req_t            pipe_mem_rd;
  logic                       mem_pipe_wbb_avail;
  logic [WBB_SLOT_WIDTH-1:0]  mem_pipe_wbb_slot;
  logic                       pipe_mem_wbb_alloc_valid;
  logic [LINE_ADDR_WIDTH-1:0] pipe_mem_wbb_alloc_line;
  logic                       mem_trk_wbb_freed;

  logic                       pipe_da_req_valid;
  lhn_da_req_t                pipe_da_req;
  logic       [NUM_BANKS-1:0] da_pipe_space;
  logic       [NUM_BANKS-1:0] da_trk_space_freed;

  logic                       trk_da_wr_valid;
  lhn_da_wr_t                 trk_da_wr;
  logic                       da_trk_wr_ready;
  logic                       da_trk_wr_done_valid;
  logic [ENTRY_WIDTH-1:0]     da_trk_wr_done_entry;
  logic                       da_trk_buf_wr_valid;
  lhn_buf_wr_t                da_trk_buf_wr;
  logic                       da_trk_rd_done_valid;
  logic [ENTRY_WIDTH-1:0]     da_trk_rd_done_entry;
  logic                       da_mem_wbb_valid;
  lhn_wbb_fill_t              da_mem_wbb;

  logic                       trk_mem_wr_valid;
  lhn_wbb_wr_t                trk_mem_wr;
  logic                       mem_trk_wr_ready;
  logic                       mem_trk_wr_done_valid;
  logic [ENTRY_WIDTH-1:0]     mem_trk_wr_done_entry;
  logic                       mem_trk_buf_wr_valid;
  lhn_buf_wr_t                mem_trk_buf_wr;
  logic                       trk_mem_buf_wr_ready;
  logic                       mem_trk_rd_done_valid;
  logic [ENTRY_WIDTH-1:0]     mem_trk_rd_done_entry;
  logic                       mem_trk_rd_done_err;
  logic                       mem_maint_idle;
  logic                       unused_mem_idle;
  logic                       mem_maint_drained;
  logic                       maint_mem_drain_mark;

  logic                       maint_pipe_pass_valid;
  lhn_pass_t                  maint_pipe_pass;
  logic                       pipe_pass_valid;
  lhn_pass_t                  pipe_pass;
  logic                       pipe_result_valid;
  logic                       pipe_maint_walk_valid;
  lhn_walk_set_t              pipe_maint_walk;
  logic                       maint_trk_req_valid;
  logic [LINE_ADDR_WIDTH-1:0] maint_trk_req_line;
  logic                       maint_trk_req_inv;
  logic                       trk_maint_req_ready;
  logic                       trk_maint_idle;
  logic                       maint_trk_hold_valid;
  logic [SLC_SET_WIDTH-BANK_WIDTH-1:0] maint_trk_hold_group;
  logic                       maint_trk_stall;
  logic [NUM_BANKS-1:0]       maint_trk_bank_block;
  logic                       maint_trk_pass_armed;
  logic                       dout_trk_da_done_valid;
  logic [ENTRY_WIDTH-1:0]     dout_trk_da_done_entry;
  logic                       trk_maint_window;

  logic                       trk_dout_valid;
  lhn_dat_t                   trk_dout;
  logic                       dout_trk_ready;
  logic                       da_dout_valid;
  lhn_dat_t                   da_dout;
  logic                       dout_da_ready;
  logic                       mem_dout_valid;
  lhn_dat_t                   mem_dout;
  logic                       dout_mem_ready;
  logic                       fwd_dout_valid;
  lhn_dat_t                   fwd_dout;
  logic                       dout_fwd_ready;

  logic                       trk_atomic_req_valid;
  logic                       atomic_trk_req_ready;
  logic [ENTRY_WIDTH-1:0]     trk_atomic_req_entry;
  lhn_atomic_op_e             trk_atomic_req_op;
  lhn_atomic_size_e           trk_atomic_req_size;
  logic [$clog2(BE_WIDTH)-1:0] trk_atomic_req_offset;
  lhn_buf_beat_t              trk_atomic_req_beat;
  logic [2*WORD_WIDTH-1:0]    trk_atomic_req_operand;
  logic                       atomic_trk_rsp_valid;
  logic                       trk_atomic_rsp_ready;
  logic [ENTRY_WIDTH-1:0]     atomic_trk_rsp_entry;
  logic [DATA_WIDTH-1:0]      atomic_trk_rsp_old_data;
  logic                       atomic_trk_rsp_old_poison;
  logic [DATA_WIDTH-1:0]      atomic_trk_rsp_new_data;
  logic [BE_WIDTH-1:0]        atomic_trk_rsp_new_be;
  logic [WORDS_PER_BEAT-1:0]  atomic_trk_rsp_new_poison;

  logic                       pipe_init_done;
  logic                       pipe_inj_done;
  logic                       da_inj_done;

  logic                       ack_valid;
  logic                       snp_rsp_valid;
  logic                       trk_fab_dat_ready;
  logic                       dat_is_fwd;
  logic                       fab_dat_valid;
  logic                       trk_dat_valid;
  lhn_dati_msg_t              trk_dat;
  logic                       snp_trk_dat_valid;
  lhn_dati_msg_t              snp_trk_dat;

  // ---------------------------------------------------------------------------
  // Inbound steering
  // ---------------------------------------------------------------------------

  // COMP_ACK goes to the tracker and SNP_RESP to the snoop engine; both always accept
  assign ack_valid         = fab_slc_rsp_valid && (fab_slc_rsp.rsp.opcode == RSPI_COMP_ACK);
  assign snp_rsp_valid     = fab_slc_rsp_valid && (fab_slc_rsp.rsp.opcode == RSPI_SNP_RESP);
  assign slc_fab_rsp_ready = 1'b1;

  // Forwarded beats bypass the tracker on their way to the requester
  assign dat_is_fwd        = (fab_slc_dat.dat.opcode == DAT_FWD);
  assign fwd_dout_valid    = fab_slc_dat_valid && dat_is_fwd;
  assign fwd_dout          = fab_slc_dat.dat;
  assign fab_dat_valid     = fab_slc_dat_valid && !dat_is_fwd;
  assign slc_fab_dat_ready = dat_is_fwd ? dout_fwd_ready : (trk_fab_dat_ready && !snp_trk_dat_valid);

  // Stand-in beats of the snoop engine go ahead of the fabric's, because the
  // transaction they complete holds its line
  assign trk_dat_valid     = snp_trk_dat_valid || fab_dat_valid;
  assign trk_dat           = snp_trk_dat_valid ? snp_trk_dat : fab_slc_dat;

  // ---------------------------------------------------------------------------
  // Transaction tracker
  // ---------------------------------------------------------------------------

  lhn_tracker u_tracker (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .strap_slice_id        (strap_slice_id),
    .init_done             (pipe_init_done),
    .fab_trk_req_valid     (fab_slc_req_valid),
    .fab_trk_req           (fab_slc_req),
    .trk_fab_req_ready     (slc_fab_req_ready),
    .fab_trk_ack_valid     (ack_valid),
    .fab_trk_ack           (fab_slc_rsp),
    .fab_trk_dat_valid     (trk_dat_valid),
    .fab_trk_dat           (trk_dat),
    .trk_fab_dat_ready     (trk_fab_dat_ready),
    .trk_fab_rsp_valid     (slc_fab_rsp_valid),
    .trk_fab_rsp           (slc_fab_rsp),
    .fab_trk_rsp_ready     (fab_slc_rsp_ready),
    .trk_dout_valid        (trk_dout_valid),
    .trk_dout              (trk_dout),
    .dout_trk_ready        (dout_trk_ready),
    .trk_pipe_pass_valid   (trk_pipe_pass_valid),
    .trk_pipe_pass         (trk_pipe_pass),
    .pipe_trk_busy         (pipe_trk_busy),
    .pipe_trk_result_valid (pipe_trk_result_valid),
    .pipe_trk_result       (pipe_trk_result),
    .maint_trk_req_valid   (maint_trk_req_valid),
    .maint_trk_req_line    (maint_trk_req_line),
    .maint_trk_req_inv     (maint_trk_req_inv),
    .trk_maint_req_ready   (trk_maint_req_ready),
    .trk_maint_idle        (trk_maint_idle),
    .maint_trk_hold_valid  (maint_trk_hold_valid),
    .maint_trk_hold_group  (maint_trk_hold_group),
    .maint_trk_stall       (maint_trk_stall),
    .maint_trk_bank_block  (maint_trk_bank_block),
    .trk_maint_window      (trk_maint_window),
    .maint_trk_pass_armed  (maint_trk_pass_armed),
    .maint_trk_pass_valid  (maint_pipe_pass_valid),
    .maint_trk_pass_set    (slc_set_of(maint_pipe_pass.line_addr)),
    .pipe_trk_lock_valid   (pipe_trk_lock_valid),
    .pipe_trk_lock_set     (pipe_trk_lock_set),
    .trk_pipe_lock         (trk_pipe_lock),
    .pipe_trk_cam_valid    (pipe_trk_cam_valid),
    .pipe_trk_cam_line     (pipe_trk_cam_line),
    .trk_pipe_cam_hit      (trk_pipe_cam_hit),
    .trk_pipe_binv_avail   (trk_pipe_binv_avail),
    .pipe_trk_binv_valid   (pipe_trk_binv_valid),
    .pipe_trk_binv         (pipe_trk_binv),
    .snp_trk_done_valid    (snp_trk_done_valid),
    .snp_trk_done_entry    (snp_trk_done_entry),
    .snp_trk_done_result   (snp_trk_done_result),
    .snp_trk_done_port     (snp_trk_done_port),
    .trk_da_wr_valid       (trk_da_wr_valid),
    .trk_da_wr             (trk_da_wr),
    .da_trk_wr_ready       (da_trk_wr_ready),
    .da_trk_wr_done_valid  (da_trk_wr_done_valid),
    .da_trk_wr_done_entry  (da_trk_wr_done_entry),
    .da_trk_buf_wr_valid   (da_trk_buf_wr_valid),
    .da_trk_buf_wr         (da_trk_buf_wr),
    .da_trk_rd_done_valid  (da_trk_rd_done_valid),
    .da_trk_rd_done_entry  (da_trk_rd_done_entry),
    .da_trk_space_freed    (da_trk_space_freed),
    .dout_trk_da_done_valid(dout_trk_da_done_valid),
    .dout_trk_da_done_entry(dout_trk_da_done_entry),
    .trk_mem_wr_valid      (trk_mem_wr_valid),
    .trk_mem_wr            (trk_mem_wr),
    .mem_trk_wr_ready      (mem_trk_wr_ready),
    .mem_trk_wr_done_valid (mem_trk_wr_done_valid),
    .mem_trk_wr_done_entry (mem_trk_wr_done_entry),
    .mem_trk_buf_wr_valid  (mem_trk_buf_wr_valid),
    .mem_trk_buf_wr        (mem_trk_buf_wr),
    .trk_mem_buf_wr_ready  (trk_mem_buf_wr_ready),
    .mem_trk_rd_done_valid (mem_trk_rd_done_valid),
    .mem_trk_rd_done_entry (mem_trk_rd_done_entry),
    .mem_trk_rd_done_err   (mem_trk_rd_done_err),
    .mem_trk_wbb_freed     (mem_trk_wbb_freed),
    .trk_atomic_req_valid     (trk_atomic_req_valid),
    .atomic_trk_req_ready     (atomic_trk_req_ready),
    .trk_atomic_req_entry     (trk_atomic_req_entry),
    .trk_atomic_req_op        (trk_atomic_req_op),
    .trk_atomic_req_size      (trk_atomic_req_size),
    .trk_atomic_req_offset    (trk_atomic_req_offset),
    .trk_atomic_req_beat      (trk_atomic_req_beat),
    .trk_atomic_req_operand   (trk_atomic_req_operand),
    .atomic_trk_rsp_valid     (atomic_trk_rsp_valid),
    .trk_atomic_rsp_ready     (trk_atomic_rsp_ready),
    .atomic_trk_rsp_entry     (atomic_trk_rsp_entry),
    .atomic_trk_rsp_old_data  (atomic_trk_rsp_old_data),
    .atomic_trk_rsp_old_poison(atomic_trk_rsp_old_poison),
    .atomic_trk_rsp_new_data  (atomic_trk_rsp_new_data),
    .atomic_trk_rsp_new_be    (atomic_trk_rsp_new_be),
    .atomic_trk_rsp_new_poison(atomic_trk_rsp_new_poison),
    .da_trk_evt_entry      (da_trk_evt_entry),
    .trk_da_evt_fill       (trk_da_evt_fill),
    .mem_trk_evt_entry     (mem_trk_evt_entry),
    .trk_mem_evt_fill      (trk_mem_evt_fill),
    .trk_cfg_event         (slc_cfg_event[SLICE_EVT_PROTO+:TRK_EVT_SOURCES])
  );

  // ---------------------------------------------------------------------------
  // Maintenance walk
  // ---------------------------------------------------------------------------

  lhn_maint_walk u_maint_walk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .strap_slice_id        (strap_slice_id),
    .cfg_maint_cfg         (cfg_slc_cfg),
    .trk_pipe_pass_valid   (trk_pipe_pass_valid),
    .pipe_maint_busy       (pipe_trk_busy),
    .maint_pipe_pass_valid (maint_pipe_pass_valid),
    .maint_pipe_pass       (maint_pipe_pass),
    .pipe_maint_walk_valid (pipe_maint_walk_valid),
    .pipe_maint_walk       (pipe_maint_walk),
    .maint_trk_hold_valid  (maint_trk_hold_valid),
    .maint_trk_hold_group  (maint_trk_hold_group),
    .maint_trk_stall       (maint_trk_stall),
    .maint_trk_bank_block  (maint_trk_bank_block),
    .trk_maint_window      (trk_maint_window),
    .maint_trk_pass_armed  (maint_trk_pass_armed),
    .maint_trk_req_valid   (maint_trk_req_valid),
    .maint_trk_req_line    (maint_trk_req_line),
    .maint_trk_req_inv     (maint_trk_req_inv),
    .trk_maint_req_ready   (trk_maint_req_ready),
    .trk_maint_idle        (trk_maint_idle),
    .maint_mem_drain_mark  (maint_mem_drain_mark),
    .mem_maint_drained     (mem_maint_drained),
    .maint_cfg_busy        (slc_cfg_status.maint_busy),
    .maint_cfg_done        (slc_cfg_status.maint_done),
    .maint_cfg_walked      (slc_cfg_status.maint_walked)
  );

  // The walker issues only in cycles without a tracker pass, and a walk
  // pass's result concerns no entry
  assign pipe_pass_valid       = trk_pipe_pass_valid || maint_pipe_pass_valid;
  assign pipe_pass             = maint_pipe_pass_valid ? maint_pipe_pass : trk_pipe_pass;
  assign pipe_trk_result_valid = pipe_result_valid && (pipe_trk_result.kind != PASS_WALK);

  // ---------------------------------------------------------------------------
  // Atomics unit
  // ---------------------------------------------------------------------------

  lhn_atomic u_atomic (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .trk_atomic_req_valid     (trk_atomic_req_valid),
    .atomic_trk_req_ready     (atomic_trk_req_ready),
    .trk_atomic_req_entry     (trk_atomic_req_entry),
    .trk_atomic_req_op        (trk_atomic_req_op),
    .trk_atomic_req_size      (trk_atomic_req_size),
    .trk_atomic_req_offset    (trk_atomic_req_offset),
    .trk_atomic_req_beat      (trk_atomic_req_beat),
    .trk_atomic_req_operand   (trk_atomic_req_operand),
    .atomic_trk_rsp_valid     (atomic_trk_rsp_valid),
    .trk_atomic_rsp_ready     (trk_atomic_rsp_ready),
    .atomic_trk_rsp_entry     (atomic_trk_rsp_entry),
    .atomic_trk_rsp_old_data  (atomic_trk_rsp_old_data),
    .atomic_trk_rsp_old_poison(atomic_trk_rsp_old_poison),
    .atomic_trk_rsp_new_data  (atomic_trk_rsp_new_data),
    .atomic_trk_rsp_new_be    (atomic_trk_rsp_new_be),
    .atomic_trk_rsp_new_poison(atomic_trk_rsp_new_poison)
  );

  // ---------------------------------------------------------------------------
  // Slice pipeline, snoop filter and SLC tags
  // ---------------------------------------------------------------------------

  lhn_pipe u_pipe (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .strap_slice_id           (strap_slice_id),
    .pipe_init_done           (pipe_init_done),
    .cfg_pipe_cfg             (cfg_slc_cfg),
    .trk_pipe_pass_valid      (pipe_pass_valid),
    .trk_pipe_pass            (pipe_pass),
    .pipe_trk_busy            (pipe_trk_busy),
    .pipe_trk_result_valid    (pipe_result_valid),
    .pipe_trk_result          (pipe_trk_result),
    .pipe_trk_lock_valid      (pipe_trk_lock_valid),
    .pipe_trk_lock_set        (pipe_trk_lock_set),
    .trk_pipe_lock            (trk_pipe_lock),
    .pipe_trk_cam_valid       (pipe_trk_cam_valid),
    .pipe_trk_cam_line        (pipe_trk_cam_line),
    .trk_pipe_cam_hit         (trk_pipe_cam_hit),
    .trk_pipe_binv_avail      (trk_pipe_binv_avail),
    .pipe_trk_binv_valid      (pipe_trk_binv_valid),
    .pipe_trk_binv            (pipe_trk_binv),
    .pipe_snp_req_valid       (pipe_snp_req_valid),
    .pipe_snp_req             (pipe_snp_req),
    .pipe_mem_rd_valid        (pipe_mem_rd_valid),
    .pipe_mem_rd              (pipe_mem_rd),
    .mem_pipe_wbb_avail       (mem_pipe_wbb_avail),
    .mem_pipe_wbb_slot        (mem_pipe_wbb_slot),
    .pipe_mem_wbb_alloc_valid (pipe_mem_wbb_alloc_valid),
    .pipe_mem_wbb_alloc_line  (pipe_mem_wbb_alloc_line),
    .pipe_da_req_valid        (pipe_da_req_valid),
    .pipe_da_req              (pipe_da_req),
    .da_pipe_space            (da_pipe_space),
    .pipe_maint_walk_valid    (pipe_maint_walk_valid),
    .pipe_maint_walk          (pipe_maint_walk),
    .pipe_cfg_inj_done        (pipe_inj_done),
    .pipe_cfg_sf_corr_event   (pipe_ecc_event[0]),
    .pipe_cfg_sf_uncorr_event (pipe_ecc_event[1]),
    .pipe_cfg_tag_corr_event  (pipe_ecc_event[2]),
    .pipe_cfg_tag_uncorr_event(pipe_ecc_event[3])
  );

  // The pipeline's records are formed from its P4 pass, which fans out widely,
  // so they are registered before they leave the slice
  lhn_slice_event_reg #(
    .RECORDS(4)
  ) u_pipe_event_reg (
    .clk          (clk),
    .rst_n        (rst_n),
    .source_event (pipe_ecc_event),
    .slc_cfg_event(slc_cfg_event[SLICE_EVT_SF_CORR+:4])
  );

  // ---------------------------------------------------------------------------
  // Snoop engine
  // ---------------------------------------------------------------------------

  lhn_snoop u_snoop (
    .clk                 (clk),
    .rst_n               (rst_n),
    .strap_slice_id      (strap_slice_id),
    .pipe_snp_req_valid  (pipe_snp_req_valid),
    .pipe_snp_req        (pipe_snp_req),
    .snp_fab_snp_valid   (slc_fab_snp_valid),
    .snp_fab_snp         (slc_fab_snp),
    .fab_snp_snp_ready   (fab_slc_snp_ready),
    .fab_snp_rsp_valid   (snp_rsp_valid),
    .fab_snp_rsp         (fab_slc_rsp),
    .fab_snp_dat_valid   (trk_dat_valid && trk_fab_dat_ready),
    .fab_snp_dat         (trk_dat),
    .snp_trk_dat_valid   (snp_trk_dat_valid),
    .snp_trk_dat         (snp_trk_dat),
    .trk_snp_dat_ready   (trk_fab_dat_ready),
    .snp_trk_done_valid  (snp_trk_done_valid),
    .snp_trk_done_entry  (snp_trk_done_entry),
    .snp_trk_done_result (snp_trk_done_result),
    .snp_trk_done_port   (snp_trk_done_port),
    .snp_cfg_event       (slc_cfg_event[SLICE_EVT_SNOOP])
  );

  // ---------------------------------------------------------------------------
  // SLC data array
  // ---------------------------------------------------------------------------

  lhn_slc_data u_slc_data (
    .clk                  (clk),
    .rst_n                (rst_n),
    .strap_slice_id       (strap_slice_id),
    .cfg_da_cfg           (cfg_slc_cfg),
    .pipe_da_req_valid    (pipe_da_req_valid),
    .pipe_da_req          (pipe_da_req),
    .da_pipe_space        (da_pipe_space),
    .da_trk_space_freed   (da_trk_space_freed),
    .trk_da_wr_valid      (trk_da_wr_valid),
    .trk_da_wr            (trk_da_wr),
    .da_trk_wr_ready      (da_trk_wr_ready),
    .da_trk_wr_done_valid (da_trk_wr_done_valid),
    .da_trk_wr_done_entry (da_trk_wr_done_entry),
    .da_trk_buf_wr_valid  (da_trk_buf_wr_valid),
    .da_trk_buf_wr        (da_trk_buf_wr),
    .da_trk_rd_done_valid (da_trk_rd_done_valid),
    .da_trk_rd_done_entry (da_trk_rd_done_entry),
    .da_mem_wbb_valid     (da_mem_wbb_valid),
    .da_mem_wbb           (da_mem_wbb),
    .da_dout_valid        (da_dout_valid),
    .da_dout              (da_dout),
    .dout_da_ready        (dout_da_ready),
    .da_cfg_inj_done      (da_inj_done),
    .da_trk_evt_entry     (da_trk_evt_entry),
    .trk_da_evt_fill      (trk_da_evt_fill),
    .da_cfg_corr_event    (slc_cfg_event[SLICE_EVT_DATA_CORR]),
    .da_cfg_uncorr_event  (slc_cfg_event[SLICE_EVT_DATA_UNCORR])
  );

  // ---------------------------------------------------------------------------
  // Memory interface
  // ---------------------------------------------------------------------------

  lhn_mem_if u_mem_if (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .strap_slice_id           (strap_slice_id),
    .init_done                (cfg_slc_init_done),
    .pipe_mem_rd_valid        (pipe_mem_rd_valid),
    .pipe_mem_rd              (pipe_mem_rd),
    .mem_pipe_wbb_avail       (mem_pipe_wbb_avail),
    .mem_pipe_wbb_slot        (mem_pipe_wbb_slot),
    .pipe_mem_wbb_alloc_valid (pipe_mem_wbb_alloc_valid),
    .pipe_mem_wbb_alloc_line  (pipe_mem_wbb_alloc_line),
    .da_mem_wbb_valid         (da_mem_wbb_valid),
    .da_mem_wbb               (da_mem_wbb),
    .trk_mem_wr_valid         (trk_mem_wr_valid),
    .trk_mem_wr               (trk_mem_wr),
    .mem_trk_wr_ready         (mem_trk_wr_ready),
    .mem_trk_wr_done_valid    (mem_trk_wr_done_valid),
    .mem_trk_wr_done_entry    (mem_trk_wr_done_entry),
    .mem_trk_buf_wr_valid     (mem_trk_buf_wr_valid),
    .mem_trk_buf_wr           (mem_trk_buf_wr),
    .trk_mem_buf_wr_ready     (trk_mem_buf_wr_ready),
    .mem_trk_rd_done_valid    (mem_trk_rd_done_valid),
    .mem_trk_rd_done_entry    (mem_trk_rd_done_entry),
    .mem_trk_rd_done_err      (mem_trk_rd_done_err),
    .mem_trk_wbb_freed        (mem_trk_wbb_freed),
    .mem_maint_idle           (mem_maint_idle),
    .maint_mem_drain_mark     (maint_mem_drain_mark),
    .mem_maint_drained        (mem_maint_drained),
    .mem_dout_valid           (mem_dout_valid),
    .mem_dout                 (mem_dout),
    .dout_mem_ready           (dout_mem_ready),
    .slc_mem_aw_valid         (slc_mem_aw_valid),
    .slc_mem_aw               (slc_mem_aw),
    .mem_slc_aw_ready         (mem_slc_aw_ready),
    .slc_mem_w_valid          (slc_mem_w_valid),
    .slc_mem_w                (slc_mem_w),
    .mem_slc_w_ready          (mem_slc_w_ready),
    .mem_slc_b_valid          (mem_slc_b_valid),
    .mem_slc_b                (mem_slc_b),
    .slc_mem_b_ready          (slc_mem_b_ready),
    .slc_mem_ar_valid         (slc_mem_ar_valid),
    .slc_mem_ar               (slc_mem_ar),
    .mem_slc_ar_ready         (mem_slc_ar_ready),
    .mem_slc_r_valid          (mem_slc_r_valid),
    .mem_slc_r                (mem_slc_r),
    .slc_mem_r_ready          (slc_mem_r_ready),
    .mem_trk_evt_entry        (mem_trk_evt_entry),
    .trk_mem_evt_fill         (trk_mem_evt_fill),
    .mem_cfg_event            (slc_cfg_event[SLICE_EVT_MEM])
  );

  // ---------------------------------------------------------------------------
  // Data out merge
  // ---------------------------------------------------------------------------

  lhn_slice_dout u_dout (
    .clk            (clk),
    .rst_n          (rst_n),
    .fwd_dout_valid (fwd_dout_valid),
    .fwd_dout       (fwd_dout),
    .dout_fwd_ready (dout_fwd_ready),
    .da_dout_valid  (da_dout_valid),
    .da_dout        (da_dout),
    .dout_da_ready  (dout_da_ready),
    .dout_trk_da_done_valid(dout_trk_da_done_valid),
    .dout_trk_da_done_entry(dout_trk_da_done_entry),
    .mem_dout_valid (mem_dout_valid),
    .mem_dout       (mem_dout),
    .dout_mem_ready (dout_mem_ready),
    .trk_dout_valid (trk_dout_valid),
    .trk_dout       (trk_dout),
    .dout_trk_ready (dout_trk_ready),
    .dout_fab_valid (slc_fab_dat_valid),
    .dout_fab       (slc_fab_dat),
    .fab_dout_ready (fab_slc_dat_ready)
  );

  // ---------------------------------------------------------------------------
  // Status
  // ---------------------------------------------------------------------------

  // Maintenance status comes from the walker, which waits for its own drain set
  assign slc_cfg_status.init_done  = pipe_init_done;
  assign slc_cfg_status.inj_done   = pipe_inj_done || da_inj_done;
  assign unused_mem_idle           = mem_maint_idle;

endmodule
