// -----------------------------------------------------------------------------
// lhn_mem_if.sv
// Slice memory interface, AXI4 master with write-back buffer
// -----------------------------------------------------------------------------

module lhn_mem_if
  import lhn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,
    input logic                      init_done,

    // Line reads from the pipeline
    input logic            pipe_mem_rd_valid,
    input lhn_mem_rd_req_t pipe_mem_rd,

    // Write-back buffer slots for SLC victims
    output logic                                mem_pipe_wbb_avail,
    output logic          [ WBB_SLOT_WIDTH-1:0] mem_pipe_wbb_slot,
    input  logic                                pipe_mem_wbb_alloc_valid,
    input  logic          [LINE_ADDR_WIDTH-1:0] pipe_mem_wbb_alloc_line,
    input  logic                                da_mem_wbb_valid,
    input  lhn_wbb_fill_t                       da_mem_wbb,

    // Line writes from the tracker
    input  logic                          trk_mem_wr_valid,
    input  lhn_wbb_wr_t                   trk_mem_wr,
    output logic                          mem_trk_wr_ready,
    output logic                          mem_trk_wr_done_valid,
    output logic        [ENTRY_WIDTH-1:0] mem_trk_wr_done_entry,

    // Read data into line buffers
    output logic                          mem_trk_buf_wr_valid,
    output lhn_buf_wr_t                   mem_trk_buf_wr,
    input  logic                          trk_mem_buf_wr_ready,
    output logic                          mem_trk_rd_done_valid,
    output logic        [ENTRY_WIDTH-1:0] mem_trk_rd_done_entry,
    output logic                          mem_trk_rd_done_err,
    output logic                          mem_trk_wbb_freed,
    output logic                          mem_maint_idle,
    input  logic                          maint_mem_drain_mark,
    output logic                          mem_maint_drained,

    // Read data to requesters
    output logic     mem_dout_valid,
    output lhn_dat_t mem_dout,
    input  logic     dout_mem_ready,

    // AXI4 master
    output logic        slc_mem_aw_valid,
    output lhn_axi_ax_t slc_mem_aw,
    input  logic        mem_slc_aw_ready,
    output logic        slc_mem_w_valid,
    output lhn_axi_w_t  slc_mem_w,
    input  logic        mem_slc_w_ready,
    input  logic        mem_slc_b_valid,
    input  lhn_axi_b_t  mem_slc_b,
    output logic        slc_mem_b_ready,
    output logic        slc_mem_ar_valid,
    output lhn_axi_ax_t slc_mem_ar,
    input  logic        mem_slc_ar_ready,
    input  logic        mem_slc_r_valid,
    input  lhn_axi_r_t  mem_slc_r,
    output logic        slc_mem_r_ready,

    // Memory errors, with the request fields of the entry of a failed read
    output logic           [ENTRY_WIDTH-1:0] mem_trk_evt_entry,
    input  lhn_ras_event_t                   trk_mem_evt_fill,
    output lhn_ras_event_t                   mem_cfg_event
);

  localparam int unsigned TableIdWidth = $clog2(WRITE_TABLE_SIZE);
  localparam int unsigned EvtSources = 3;

  logic           [WRITE_TABLE_SIZE-1:0]                      wr_rd_tail;
  logic           [WRITE_TABLE_SIZE-1:0][LINE_ADDR_WIDTH-1:0] wr_rd_line;
  logic                                                       wr_rd_alloc_valid;
  logic           [    TableIdWidth-1:0]                      wr_rd_alloc_id;
  logic           [ LINE_ADDR_WIDTH-1:0]                      wr_rd_alloc_line;
  logic                                                       wr_rd_free_valid;
  logic           [    TableIdWidth-1:0]                      wr_rd_free_id;

  logic           [      EvtSources-1:0]                      evt_valid;
  logic           [      EvtSources-1:0]                      evt_ready;
  lhn_ras_event_t                                             evt_source        [EvtSources];

  // ---------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------

  lhn_mem_wr u_wr (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .strap_slice_id          (strap_slice_id),
      .init_done               (init_done),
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
      .mem_trk_wbb_freed       (mem_trk_wbb_freed),
      .mem_maint_idle          (mem_maint_idle),
      .maint_mem_drain_mark    (maint_mem_drain_mark),
      .mem_maint_drained       (mem_maint_drained),
      .wr_rd_tail              (wr_rd_tail),
      .wr_rd_line              (wr_rd_line),
      .wr_rd_alloc_valid       (wr_rd_alloc_valid),
      .wr_rd_alloc_id          (wr_rd_alloc_id),
      .wr_rd_alloc_line        (wr_rd_alloc_line),
      .wr_rd_free_valid        (wr_rd_free_valid),
      .wr_rd_free_id           (wr_rd_free_id),
      .slc_mem_aw_valid        (slc_mem_aw_valid),
      .slc_mem_aw              (slc_mem_aw),
      .mem_slc_aw_ready        (mem_slc_aw_ready),
      .slc_mem_w_valid         (slc_mem_w_valid),
      .slc_mem_w               (slc_mem_w),
      .mem_slc_w_ready         (mem_slc_w_ready),
      .mem_slc_b_valid         (mem_slc_b_valid),
      .mem_slc_b               (mem_slc_b),
      .slc_mem_b_ready         (slc_mem_b_ready),
      .wr_b_evt_valid          (evt_valid[0]),
      .wr_b_evt                (evt_source[0]),
      .wr_b_evt_ready          (evt_ready[0]),
      .wr_w_evt_valid          (evt_valid[1]),
      .wr_w_evt                (evt_source[1]),
      .wr_w_evt_ready          (evt_ready[1])
  );

  // ---------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------

  lhn_mem_rd u_rd (
      .clk                  (clk),
      .rst_n                (rst_n),
      .strap_slice_id       (strap_slice_id),
      .init_done            (init_done),
      .pipe_mem_rd_valid    (pipe_mem_rd_valid),
      .pipe_mem_rd          (pipe_mem_rd),
      .wr_rd_tail           (wr_rd_tail),
      .wr_rd_line           (wr_rd_line),
      .wr_rd_alloc_valid    (wr_rd_alloc_valid),
      .wr_rd_alloc_id       (wr_rd_alloc_id),
      .wr_rd_alloc_line     (wr_rd_alloc_line),
      .wr_rd_free_valid     (wr_rd_free_valid),
      .wr_rd_free_id        (wr_rd_free_id),
      .mem_trk_buf_wr_valid (mem_trk_buf_wr_valid),
      .mem_trk_buf_wr       (mem_trk_buf_wr),
      .trk_mem_buf_wr_ready (trk_mem_buf_wr_ready),
      .mem_trk_rd_done_valid(mem_trk_rd_done_valid),
      .mem_trk_rd_done_entry(mem_trk_rd_done_entry),
      .mem_trk_rd_done_err  (mem_trk_rd_done_err),
      .mem_dout_valid       (mem_dout_valid),
      .mem_dout             (mem_dout),
      .dout_mem_ready       (dout_mem_ready),
      .slc_mem_ar_valid     (slc_mem_ar_valid),
      .slc_mem_ar           (slc_mem_ar),
      .mem_slc_ar_ready     (mem_slc_ar_ready),
      .mem_slc_r_valid      (mem_slc_r_valid),
      .mem_slc_r            (mem_slc_r),
      .slc_mem_r_ready      (slc_mem_r_ready),
      .mem_trk_evt_entry    (mem_trk_evt_entry),
      .trk_mem_evt_fill     (trk_mem_evt_fill),
      .rd_evt_valid         (evt_valid[2]),
      .rd_evt               (evt_source[2]),
      .rd_evt_ready         (evt_ready[2])
  );

  // ---------------------------------------------------------------------------
  // Event merge
  // ---------------------------------------------------------------------------

  logic           [EvtSources-1:0] evt_grant;
  logic                            evt_grant_valid;
  logic           [           1:0] evt_grant_index;
  logic                            evt_valid_q;
  lhn_ras_event_t                  evt_q;

  lhn_rr_arb #(
      .N(EvtSources)
  ) u_evt_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (evt_valid),
      .accept     (1'b1),
      .grant      (evt_grant),
      .grant_valid(evt_grant_valid),
      .grant_index(evt_grant_index)
  );

  assign evt_ready = evt_grant;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evt_valid_q <= 1'b0;
    end else begin
      evt_valid_q <= evt_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (evt_grant_valid) begin
      evt_q <= evt_source[evt_grant_index];
    end
  end

  always_comb begin
    mem_cfg_event       = evt_q;
    mem_cfg_event.valid = evt_valid_q;
  end

endmodule
