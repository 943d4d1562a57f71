// -----------------------------------------------------------------------------
// lhn_io_port.sv
// I/O coherence port, AXI4 slave to line requests
// -----------------------------------------------------------------------------

module lhn_io_port
  import lhn_pkg::*;
  import lhn_io_pkg::*;
#(
    parameter int EVENT_COUNT_WIDTH = 2
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cfg_port_init_done,
    input logic [STAMP_WIDTH-1:0] fab_port_stamp,

    // AXI4 slave
    input  logic        io_hn_aw_valid,
    input  lhn_axi_ax_t io_hn_aw,
    output logic        hn_io_aw_ready,
    input  logic        io_hn_w_valid,
    input  lhn_axi_w_t  io_hn_w,
    output logic        hn_io_w_ready,
    output logic        hn_io_b_valid,
    output lhn_axi_b_t  hn_io_b,
    input  logic        io_hn_b_ready,
    input  logic        io_hn_ar_valid,
    input  lhn_axi_ax_t io_hn_ar,
    output logic        hn_io_ar_ready,
    output logic        hn_io_r_valid,
    output lhn_axi_r_t  hn_io_r,
    input  logic        io_hn_r_ready,

    // Fabric
    output logic          [NUM_SLICES-1:0] port_fab_req_valid,
    output lhn_req_msg_t  [NUM_SLICES-1:0] port_fab_req,
    input  logic          [NUM_SLICES-1:0] fab_port_req_ready,
    output logic                           port_fab_dati_valid,
    output lhn_dati_msg_t                  port_fab_dati,
    input  logic                           fab_port_dati_ready,
    input  logic                           fab_port_rspo_valid,
    input  lhn_rspo_t                      fab_port_rspo,
    output logic                           port_fab_rspo_ready,
    input  logic                           fab_port_dato_valid,
    input  lhn_dat_t                       fab_port_dato,
    output logic                           port_fab_dato_ready,

    // Protocol errors
    output lhn_ras_event_t                         port_cfg_event,
    output logic           [EVENT_COUNT_WIDTH-1:0] port_cfg_event_count
);

  localparam logic [7:0] CauseIoBadBurst = 8'h0C;

  localparam int RetryDepth = NUM_TXN_IDS;
  localparam int ResendDepth = 2;

  // Read path
  logic                                                     rd_req_valid;
  logic           [    IO_SLOT_WIDTH-1:0]                   rd_req_slot;
  logic           [  LINE_ADDR_WIDTH-1:0]                   rd_req_line;
  logic                                                     rd_req_ready;
  logic           [  LINE_ADDR_WIDTH-1:0]                   rd_resend_line;
  logic                                                     rd_error_valid;
  logic                                                     rd_bad_valid;
  logic           [         PA_WIDTH-1:0]                   rd_bad_addr;

  // Write path
  logic                                                     wr_req_valid;
  logic           [    IO_SLOT_WIDTH-1:0]                   wr_req_slot;
  logic           [  LINE_ADDR_WIDTH-1:0]                   wr_req_line;
  lhn_opcode_e                                              wr_req_opcode;
  logic                                                     wr_req_ready;
  logic           [  LINE_ADDR_WIDTH-1:0]                   wr_resend_line;
  lhn_opcode_e                                              wr_resend_opcode;
  logic                                                     wr_wrgo_valid;
  logic                                                     wr_wrgo_ready;
  logic                                                     wr_done_valid;
  logic                                                     wr_dat_valid;
  lhn_dat_t                                                 wr_dat;
  logic                                                     wr_bad_valid;
  logic           [         PA_WIDTH-1:0]                   wr_bad_addr;

  // Requests
  logic                                                     resend_valid;
  logic           [     TXN_ID_WIDTH-1:0]                   resend_txn_id;
  logic           [     TXN_ID_WIDTH-1:0]                   resend_fifo_out;
  logic                                                     resend_fifo_ready;
  logic                                                     resend_take;
  logic           [                  1:0]                   new_request;
  logic           [                  1:0]                   new_grant;
  logic                                                     new_grant_valid;
  logic                                                     new_grant_index;
  logic                                                     pool_in_valid;
  logic                                                     pool_in_ready;
  lhn_req_msg_t                                             pool_in;

  // Responses
  logic                                                     rsp_take;
  logic                                                     rsp_is_write;
  logic           [    IO_SLOT_WIDTH-1:0]                   rsp_slot;
  logic           [       NUM_SLICES-1:0]                   retry_push;
  logic           [       NUM_SLICES-1:0]                   retry_pop;
  logic           [       NUM_SLICES-1:0]                   retry_valid;
  logic           [       NUM_SLICES-1:0][TXN_ID_WIDTH-1:0] retry_txn_id;
  logic                                                     grant_hit;
  logic           [     TXN_ID_WIDTH-1:0]                   grant_txn_id;

  // Events
  lhn_ras_event_t                                           event_d;
  lhn_ras_event_t                                           event_q;
  logic           [EVENT_COUNT_WIDTH-1:0]                   event_count_q;
  logic                                                     unused_rspo;

  // Library cell outputs that the port does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Read and write paths
  // ---------------------------------------------------------------------------

  lhn_io_read u_read (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (cfg_port_init_done),
      .io_hn_ar_valid (io_hn_ar_valid),
      .io_hn_ar       (io_hn_ar),
      .hn_io_ar_ready (hn_io_ar_ready),
      .hn_io_r_valid  (hn_io_r_valid),
      .hn_io_r        (hn_io_r),
      .io_hn_r_ready  (io_hn_r_ready),
      .rd_req_valid   (rd_req_valid),
      .rd_req_slot    (rd_req_slot),
      .rd_req_line    (rd_req_line),
      .rd_req_ready   (rd_req_ready),
      .resend_slot    (resend_txn_id[IO_SLOT_WIDTH-1:0]),
      .resend_line    (rd_resend_line),
      .dat_valid      (fab_port_dato_valid),
      .dat            (fab_port_dato),
      .error_valid    (rd_error_valid),
      .error_slot     (rsp_slot),
      .bad_burst_valid(rd_bad_valid),
      .bad_burst_addr (rd_bad_addr)
  );

  lhn_io_write u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (cfg_port_init_done),
      .io_hn_aw_valid (io_hn_aw_valid),
      .io_hn_aw       (io_hn_aw),
      .hn_io_aw_ready (hn_io_aw_ready),
      .io_hn_w_valid  (io_hn_w_valid),
      .io_hn_w        (io_hn_w),
      .hn_io_w_ready  (hn_io_w_ready),
      .hn_io_b_valid  (hn_io_b_valid),
      .hn_io_b        (hn_io_b),
      .io_hn_b_ready  (io_hn_b_ready),
      .wr_req_valid   (wr_req_valid),
      .wr_req_slot    (wr_req_slot),
      .wr_req_line    (wr_req_line),
      .wr_req_opcode  (wr_req_opcode),
      .wr_req_ready   (wr_req_ready),
      .resend_slot    (resend_txn_id[IO_SLOT_WIDTH-1:0]),
      .resend_line    (wr_resend_line),
      .resend_opcode  (wr_resend_opcode),
      .wrgo_valid     (wr_wrgo_valid),
      .wrgo_slot      (rsp_slot),
      .wrgo_htid      (fab_port_rspo.htid),
      .wrgo_ready     (wr_wrgo_ready),
      .done_valid     (wr_done_valid),
      .done_slot      (rsp_slot),
      .done_error     (fab_port_rspo.opcode == RSPO_ERROR),
      .dat_valid      (wr_dat_valid),
      .dat            (wr_dat),
      .dat_ready      (fab_port_dati_ready),
      .bad_burst_valid(wr_bad_valid),
      .bad_burst_addr (wr_bad_addr)
  );

  // Read data always finds its slot
  assign port_fab_dato_ready    = 1'b1;

  assign port_fab_dati_valid    = wr_dat_valid;
  assign port_fab_dati.dat      = wr_dat;
  assign port_fab_dati.src_port = PORT_ID_WIDTH'(IO_PORT_ID);

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  // A resend goes ahead of new lines, and new reads and writes take turns
  assign resend_take            = resend_valid && pool_in_ready;
  assign new_request            = {wr_req_valid, rd_req_valid};

  lhn_rr_arb #(
      .N(2)
  ) u_new_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (new_request),
      .accept     (pool_in_ready && !resend_valid),
      .grant      (new_grant),
      .grant_valid(new_grant_valid),
      .grant_index(new_grant_index)
  );

  assign rd_req_ready  = new_grant[0] && pool_in_ready && !resend_valid;
  assign wr_req_ready  = new_grant[1] && pool_in_ready && !resend_valid;
  assign pool_in_valid = resend_valid || new_grant_valid;

  // Stamped one cycle early, so that an I/O request is seen by the slices at
  // the same age as a requester port's request accepted in the same cycle
  always_comb begin
    logic                       is_write;
    logic [  IO_SLOT_WIDTH-1:0] slot;
    logic [LINE_ADDR_WIDTH-1:0] line;
    is_write = resend_valid ? resend_txn_id[IO_TXN_DIR_BIT] : new_grant_index;
    slot     = resend_valid ? resend_txn_id[IO_SLOT_WIDTH-1:0]
             : (new_grant_index ? wr_req_slot : rd_req_slot);
    if (resend_valid) begin
      line = is_write ? wr_resend_line : rd_resend_line;
    end else begin
      line = new_grant_index ? wr_req_line : rd_req_line;
    end
    pool_in                 = '0;
    pool_in.req.addr        = {line, LINE_OFFSET_WIDTH'(0)};
    pool_in.req.txn_id      = {is_write, slot};
    pool_in.req.resend      = resend_valid;
    pool_in.req.atomic_op   = ATOMIC_ADD;
    pool_in.req.atomic_size = ATOMIC_SIZE_32;
    if (!is_write) begin
      pool_in.req.opcode = OP_READ_ONCE;
    end else if (resend_valid) begin
      pool_in.req.opcode = wr_resend_opcode;
    end else begin
      pool_in.req.opcode = wr_req_opcode;
    end
    pool_in.src_port = PORT_ID_WIDTH'(IO_PORT_ID);
    pool_in.stamp    = fab_port_stamp - 1'b1;
  end

  lhn_port_req_pool #(
      .SLOTS     (REQ_CREDITS),
      .ERROR_HEAD(1'b0)
  ) u_req_pool (
      .clk               (clk),
      .rst_n             (rst_n),
      .in_valid          (pool_in_valid),
      .in_ready          (pool_in_ready),
      .in_msg            (pool_in),
      .in_error          (1'b0),
      .pool_fab_req_valid(port_fab_req_valid),
      .pool_fab_req      (port_fab_req),
      .fab_pool_req_ready(fab_port_req_ready),
      .error_valid       (),
      .error_txn_id      (),
      .error_ready       (1'b0),
      .free_count        ()
  );

  // ---------------------------------------------------------------------------
  // Responses
  // ---------------------------------------------------------------------------

  // Responses are taken only when a granted resend and a write grant can be
  // queued, so no message is ever dropped
  assign port_fab_rspo_ready = resend_fifo_ready && wr_wrgo_ready;
  assign rsp_take = fab_port_rspo_valid && port_fab_rspo_ready;
  assign rsp_is_write = fab_port_rspo.txn_id[IO_TXN_DIR_BIT];
  assign rsp_slot = fab_port_rspo.txn_id[IO_SLOT_WIDTH-1:0];
  assign unused_rspo = ^{fab_port_rspo.state, fab_port_rspo.retry_class};

  assign rd_error_valid = rsp_take && !rsp_is_write && (fab_port_rspo.opcode == RSPO_ERROR);
  assign wr_wrgo_valid = rsp_take && rsp_is_write && (fab_port_rspo.opcode == RSPO_WR_GO);
  assign wr_done_valid  = rsp_take && rsp_is_write
                        && ((fab_port_rspo.opcode == RSPO_COMP)
                            || (fab_port_rspo.opcode == RSPO_ERROR));

  // Retried requests wait per slice in the order they were retried. Every I/O
  // request is of the general class.
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_retry
    logic [TXN_ID_WIDTH-1:0] retry_out;

    assign retry_push[slice] = rsp_take && (fab_port_rspo.opcode == RSPO_RETRY)
                             && (fab_port_rspo.slice == SLICE_ID_WIDTH'(slice));
    assign retry_pop[slice]  = rsp_take && (fab_port_rspo.opcode == RSPO_CRD_GRANT)
                             && (fab_port_rspo.slice == SLICE_ID_WIDTH'(slice))
                             && retry_valid[slice];

    lhn_fifo #(
        .WIDTH  (TXN_ID_WIDTH),
        .DEPTH  (RetryDepth),
        .OUT_REG(1'b1)
    ) u_retry_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (retry_push[slice]),
        .in_ready (),
        .in_data  (fab_port_rspo.txn_id),
        .out_valid(retry_valid[slice]),
        .out_ready(retry_pop[slice]),
        .out_data (retry_out),
        .count    (),
        .full     (),
        .empty    ()
    );

    assign retry_txn_id[slice] = retry_out;
  end

  always_comb begin
    grant_hit    = 1'b0;
    grant_txn_id = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (retry_pop[slice]) begin
        grant_hit    = 1'b1;
        grant_txn_id = retry_txn_id[slice];
      end
    end
  end

  lhn_fifo #(
      .WIDTH(TXN_ID_WIDTH),
      .DEPTH(ResendDepth)
  ) u_resend_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant_hit),
      .in_ready (resend_fifo_ready),
      .in_data  (grant_txn_id),
      .out_valid(resend_valid),
      .out_ready(resend_take),
      .out_data (resend_fifo_out),
      .count    (),
      .full     (),
      .empty    ()
  );

  assign resend_txn_id = resend_fifo_out;

  // ---------------------------------------------------------------------------
  // Protocol events
  // ---------------------------------------------------------------------------

  always_comb begin
    event_d           = '0;
    event_d.err_class = ERR_PROTOCOL;
    event_d.syndrome  = CauseIoBadBurst;
    event_d.port      = PORT_ID_WIDTH'(IO_PORT_ID);
    if (rd_bad_valid) begin
      event_d.valid  = 1'b1;
      event_d.addr   = rd_bad_addr;
      event_d.opcode = OP_READ_ONCE;
    end else if (wr_bad_valid) begin
      event_d.valid  = 1'b1;
      event_d.addr   = wr_bad_addr;
      event_d.opcode = OP_WR_UNIQUE_PTL;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_q       <= '0;
      event_count_q <= '0;
    end else begin
      event_q       <= event_d;
      event_count_q <= EVENT_COUNT_WIDTH'(rd_bad_valid) + EVENT_COUNT_WIDTH'(wr_bad_valid);
    end
  end

  assign port_cfg_event       = event_q;
  assign port_cfg_event_count = event_count_q;

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
