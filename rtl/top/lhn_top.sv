// -----------------------------------------------------------------------------
// lhn_top.sv
// Lisburn-HN home node top level
// -----------------------------------------------------------------------------

module lhn_top
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requester links, REQ (credited)
    input  logic     [NUM_REQ_PORTS-1:0] rn_hn_req_valid,
    input  lhn_req_t [NUM_REQ_PORTS-1:0] rn_hn_req,
    output logic     [NUM_REQ_PORTS-1:0] hn_rn_req_credit,

    // Requester links, RSP in (credited)
    input  logic      [NUM_REQ_PORTS-1:0] rn_hn_rsp_valid,
    input  lhn_rspi_t [NUM_REQ_PORTS-1:0] rn_hn_rsp,
    output logic      [NUM_REQ_PORTS-1:0] hn_rn_rsp_credit,

    // Requester links, DAT in (credited per beat)
    input  logic     [NUM_REQ_PORTS-1:0] rn_hn_dat_valid,
    input  lhn_dat_t [NUM_REQ_PORTS-1:0] rn_hn_dat,
    output logic     [NUM_REQ_PORTS-1:0] hn_rn_dat_credit,

    // Requester links, SNP
    output logic     [NUM_REQ_PORTS-1:0] hn_rn_snp_valid,
    output lhn_snp_t [NUM_REQ_PORTS-1:0] hn_rn_snp,
    input  logic     [NUM_REQ_PORTS-1:0] rn_hn_snp_ready,

    // Requester links, RSP out
    output logic      [NUM_REQ_PORTS-1:0] hn_rn_rsp_valid,
    output lhn_rspo_t [NUM_REQ_PORTS-1:0] hn_rn_rsp,
    input  logic      [NUM_REQ_PORTS-1:0] rn_hn_rsp_ready,

    // Requester links, DAT out
    output logic     [NUM_REQ_PORTS-1:0] hn_rn_dat_valid,
    output lhn_dat_t [NUM_REQ_PORTS-1:0] hn_rn_dat,
    input  logic     [NUM_REQ_PORTS-1:0] rn_hn_dat_ready,

    // I/O coherence port, AXI4 slave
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

    // Memory AXI4 masters, one per slice
    output logic        [NUM_SLICES-1:0] hn_mem_aw_valid,
    output lhn_axi_ax_t [NUM_SLICES-1:0] hn_mem_aw,
    input  logic        [NUM_SLICES-1:0] mem_hn_aw_ready,
    output logic        [NUM_SLICES-1:0] hn_mem_w_valid,
    output lhn_axi_w_t  [NUM_SLICES-1:0] hn_mem_w,
    input  logic        [NUM_SLICES-1:0] mem_hn_w_ready,
    input  logic        [NUM_SLICES-1:0] mem_hn_b_valid,
    input  lhn_axi_b_t  [NUM_SLICES-1:0] mem_hn_b,
    output logic        [NUM_SLICES-1:0] hn_mem_b_ready,
    output logic        [NUM_SLICES-1:0] hn_mem_ar_valid,
    output lhn_axi_ax_t [NUM_SLICES-1:0] hn_mem_ar,
    input  logic        [NUM_SLICES-1:0] mem_hn_ar_ready,
    input  logic        [NUM_SLICES-1:0] mem_hn_r_valid,
    input  lhn_axi_r_t  [NUM_SLICES-1:0] mem_hn_r,
    output logic        [NUM_SLICES-1:0] hn_mem_r_ready,

    // APB4 slave
    input  logic                        apb_hn_psel,
    input  logic                        apb_hn_penable,
    input  logic                        apb_hn_pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] apb_hn_paddr,
    input  logic [  APB_DATA_WIDTH-1:0] apb_hn_pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] apb_hn_pstrb,
    input  logic [                 2:0] apb_hn_pprot,
    output logic                        hn_apb_pready,
    output logic [  APB_DATA_WIDTH-1:0] hn_apb_prdata,
    output logic                        hn_apb_pslverr,

    // Interrupt, level
    output logic hn_irq
);

  // Protocol event counts per port, one record per port and cycle
  localparam int EventCountWidth = 2;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  logic                                                         rst_sync_n;
  logic              [  STAMP_WIDTH-1:0]                        fab_port_stamp;
  logic                                                         cfg_port_init_done;

  // Ports and fabric
  logic              [    NUM_PORTS-1:0][       NUM_SLICES-1:0] port_fab_req_valid;
  lhn_req_msg_t      [    NUM_PORTS-1:0][       NUM_SLICES-1:0] port_fab_req;
  logic              [    NUM_PORTS-1:0][       NUM_SLICES-1:0] fab_port_req_ready;
  logic              [NUM_REQ_PORTS-1:0]                        port_fab_rspi_valid;
  lhn_rspi_msg_t     [NUM_REQ_PORTS-1:0]                        port_fab_rspi;
  logic              [NUM_REQ_PORTS-1:0]                        fab_port_rspi_ready;
  logic              [    NUM_PORTS-1:0]                        port_fab_dati_valid;
  lhn_dati_msg_t     [    NUM_PORTS-1:0]                        port_fab_dati;
  logic              [    NUM_PORTS-1:0]                        fab_port_dati_ready;
  logic              [NUM_REQ_PORTS-1:0]                        fab_port_snp_valid;
  lhn_snp_t          [NUM_REQ_PORTS-1:0]                        fab_port_snp;
  logic              [NUM_REQ_PORTS-1:0]                        port_fab_snp_ready;
  logic              [    NUM_PORTS-1:0]                        fab_port_rspo_valid;
  lhn_rspo_t         [    NUM_PORTS-1:0]                        fab_port_rspo;
  logic              [    NUM_PORTS-1:0]                        port_fab_rspo_ready;
  logic              [    NUM_PORTS-1:0]                        fab_port_dato_valid;
  lhn_dat_t          [    NUM_PORTS-1:0]                        fab_port_dato;
  logic              [    NUM_PORTS-1:0]                        port_fab_dato_ready;
  lhn_ras_event_t    [    NUM_PORTS-1:0]                        port_cfg_event;
  logic              [    NUM_PORTS-1:0][  EventCountWidth-1:0] port_cfg_event_count;

  // Fabric and slices
  logic              [   NUM_SLICES-1:0]                        fab_slc_req_valid;
  lhn_req_msg_t      [   NUM_SLICES-1:0]                        fab_slc_req;
  logic              [   NUM_SLICES-1:0]                        slc_fab_req_ready;
  logic              [   NUM_SLICES-1:0]                        fab_slc_rsp_valid;
  lhn_rspi_msg_t     [   NUM_SLICES-1:0]                        fab_slc_rsp;
  logic              [   NUM_SLICES-1:0]                        slc_fab_rsp_ready;
  logic              [   NUM_SLICES-1:0]                        fab_slc_dat_valid;
  lhn_dati_msg_t     [   NUM_SLICES-1:0]                        fab_slc_dat;
  logic              [   NUM_SLICES-1:0]                        slc_fab_dat_ready;
  logic              [   NUM_SLICES-1:0]                        slc_fab_snp_valid;
  lhn_snp_msg_t      [   NUM_SLICES-1:0]                        slc_fab_snp;
  logic              [   NUM_SLICES-1:0]                        fab_slc_snp_ready;
  logic              [   NUM_SLICES-1:0]                        slc_fab_rsp_valid;
  lhn_rspo_msg_t     [   NUM_SLICES-1:0]                        slc_fab_rsp;
  logic              [   NUM_SLICES-1:0]                        fab_slc_rsp_ready;
  logic              [   NUM_SLICES-1:0]                        slc_fab_dat_valid;
  lhn_dat_t          [   NUM_SLICES-1:0]                        slc_fab_dat;
  logic              [   NUM_SLICES-1:0]                        fab_slc_dat_ready;

  // Slices and configuration
  lhn_slice_cfg_t    [   NUM_SLICES-1:0]                        cfg_slc_cfg;
  lhn_slice_status_t [   NUM_SLICES-1:0]                        slc_cfg_status;
  lhn_ras_event_t    [   NUM_SLICES-1:0][SLICE_EVT_SOURCES-1:0] slc_cfg_event;

  // ---------------------------------------------------------------------------
  // Reset synchronizer
  // ---------------------------------------------------------------------------

  lhn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  // ---------------------------------------------------------------------------
  // Requester ports
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_REQ_PORTS; port++) begin : g_req_port
    lhn_req_port #(
        .EVENT_COUNT_WIDTH(EventCountWidth)
    ) u_req_port (
        .clk                 (clk),
        .rst_n               (rst_sync_n),
        .strap_port_id       (PORT_ID_WIDTH'(port)),
        .cfg_port_init_done  (cfg_port_init_done),
        .fab_port_stamp      (fab_port_stamp),
        .rn_hn_req_valid     (rn_hn_req_valid[port]),
        .rn_hn_req           (rn_hn_req[port]),
        .hn_rn_req_credit    (hn_rn_req_credit[port]),
        .rn_hn_rsp_valid     (rn_hn_rsp_valid[port]),
        .rn_hn_rsp           (rn_hn_rsp[port]),
        .hn_rn_rsp_credit    (hn_rn_rsp_credit[port]),
        .rn_hn_dat_valid     (rn_hn_dat_valid[port]),
        .rn_hn_dat           (rn_hn_dat[port]),
        .hn_rn_dat_credit    (hn_rn_dat_credit[port]),
        .hn_rn_snp_valid     (hn_rn_snp_valid[port]),
        .hn_rn_snp           (hn_rn_snp[port]),
        .rn_hn_snp_ready     (rn_hn_snp_ready[port]),
        .hn_rn_rsp_valid     (hn_rn_rsp_valid[port]),
        .hn_rn_rsp           (hn_rn_rsp[port]),
        .rn_hn_rsp_ready     (rn_hn_rsp_ready[port]),
        .hn_rn_dat_valid     (hn_rn_dat_valid[port]),
        .hn_rn_dat           (hn_rn_dat[port]),
        .rn_hn_dat_ready     (rn_hn_dat_ready[port]),
        .port_fab_req_valid  (port_fab_req_valid[port]),
        .port_fab_req        (port_fab_req[port]),
        .fab_port_req_ready  (fab_port_req_ready[port]),
        .port_fab_rspi_valid (port_fab_rspi_valid[port]),
        .port_fab_rspi       (port_fab_rspi[port]),
        .fab_port_rspi_ready (fab_port_rspi_ready[port]),
        .port_fab_dati_valid (port_fab_dati_valid[port]),
        .port_fab_dati       (port_fab_dati[port]),
        .fab_port_dati_ready (fab_port_dati_ready[port]),
        .fab_port_snp_valid  (fab_port_snp_valid[port]),
        .fab_port_snp        (fab_port_snp[port]),
        .port_fab_snp_ready  (port_fab_snp_ready[port]),
        .fab_port_rspo_valid (fab_port_rspo_valid[port]),
        .fab_port_rspo       (fab_port_rspo[port]),
        .port_fab_rspo_ready (port_fab_rspo_ready[port]),
        .fab_port_dato_valid (fab_port_dato_valid[port]),
        .fab_port_dato       (fab_port_dato[port]),
        .port_fab_dato_ready (port_fab_dato_ready[port]),
        .port_cfg_event      (port_cfg_event[port]),
        .port_cfg_event_count(port_cfg_event_count[port])
    );
  end

  // ---------------------------------------------------------------------------
  // I/O coherence port
  // ---------------------------------------------------------------------------

  lhn_io_port #(
      .EVENT_COUNT_WIDTH(EventCountWidth)
  ) u_io_port (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .cfg_port_init_done  (cfg_port_init_done),
      .fab_port_stamp      (fab_port_stamp),
      .io_hn_aw_valid      (io_hn_aw_valid),
      .io_hn_aw            (io_hn_aw),
      .hn_io_aw_ready      (hn_io_aw_ready),
      .io_hn_w_valid       (io_hn_w_valid),
      .io_hn_w             (io_hn_w),
      .hn_io_w_ready       (hn_io_w_ready),
      .hn_io_b_valid       (hn_io_b_valid),
      .hn_io_b             (hn_io_b),
      .io_hn_b_ready       (io_hn_b_ready),
      .io_hn_ar_valid      (io_hn_ar_valid),
      .io_hn_ar            (io_hn_ar),
      .hn_io_ar_ready      (hn_io_ar_ready),
      .hn_io_r_valid       (hn_io_r_valid),
      .hn_io_r             (hn_io_r),
      .io_hn_r_ready       (io_hn_r_ready),
      .port_fab_req_valid  (port_fab_req_valid[IO_PORT_ID]),
      .port_fab_req        (port_fab_req[IO_PORT_ID]),
      .fab_port_req_ready  (fab_port_req_ready[IO_PORT_ID]),
      .port_fab_dati_valid (port_fab_dati_valid[IO_PORT_ID]),
      .port_fab_dati       (port_fab_dati[IO_PORT_ID]),
      .fab_port_dati_ready (fab_port_dati_ready[IO_PORT_ID]),
      .fab_port_rspo_valid (fab_port_rspo_valid[IO_PORT_ID]),
      .fab_port_rspo       (fab_port_rspo[IO_PORT_ID]),
      .port_fab_rspo_ready (port_fab_rspo_ready[IO_PORT_ID]),
      .fab_port_dato_valid (fab_port_dato_valid[IO_PORT_ID]),
      .fab_port_dato       (fab_port_dato[IO_PORT_ID]),
      .port_fab_dato_ready (port_fab_dato_ready[IO_PORT_ID]),
      .port_cfg_event      (port_cfg_event[IO_PORT_ID]),
      .port_cfg_event_count(port_cfg_event_count[IO_PORT_ID])
  );

  // ---------------------------------------------------------------------------
  // Fabric
  // ---------------------------------------------------------------------------

  lhn_fabric u_fabric (
      .clk                (clk),
      .rst_n              (rst_sync_n),
      .fab_port_stamp     (fab_port_stamp),
      .port_fab_req_valid (port_fab_req_valid),
      .port_fab_req       (port_fab_req),
      .fab_port_req_ready (fab_port_req_ready),
      .fab_slc_req_valid  (fab_slc_req_valid),
      .fab_slc_req        (fab_slc_req),
      .slc_fab_req_ready  (slc_fab_req_ready),
      .port_fab_rspi_valid(port_fab_rspi_valid),
      .port_fab_rspi      (port_fab_rspi),
      .fab_port_rspi_ready(fab_port_rspi_ready),
      .fab_slc_rsp_valid  (fab_slc_rsp_valid),
      .fab_slc_rsp        (fab_slc_rsp),
      .slc_fab_rsp_ready  (slc_fab_rsp_ready),
      .port_fab_dati_valid(port_fab_dati_valid),
      .port_fab_dati      (port_fab_dati),
      .fab_port_dati_ready(fab_port_dati_ready),
      .fab_slc_dat_valid  (fab_slc_dat_valid),
      .fab_slc_dat        (fab_slc_dat),
      .slc_fab_dat_ready  (slc_fab_dat_ready),
      .slc_fab_snp_valid  (slc_fab_snp_valid),
      .slc_fab_snp        (slc_fab_snp),
      .fab_slc_snp_ready  (fab_slc_snp_ready),
      .fab_port_snp_valid (fab_port_snp_valid),
      .fab_port_snp       (fab_port_snp),
      .port_fab_snp_ready (port_fab_snp_ready),
      .slc_fab_rsp_valid  (slc_fab_rsp_valid),
      .slc_fab_rsp        (slc_fab_rsp),
      .fab_slc_rsp_ready  (fab_slc_rsp_ready),
      .fab_port_rspo_valid(fab_port_rspo_valid),
      .fab_port_rspo      (fab_port_rspo),
      .port_fab_rspo_ready(port_fab_rspo_ready),
      .slc_fab_dat_valid  (slc_fab_dat_valid),
      .slc_fab_dat        (slc_fab_dat),
      .fab_slc_dat_ready  (fab_slc_dat_ready),
      .fab_port_dato_valid(fab_port_dato_valid),
      .fab_port_dato      (fab_port_dato),
      .port_fab_dato_ready(port_fab_dato_ready)
  );

  // ---------------------------------------------------------------------------
  // Slices
  // ---------------------------------------------------------------------------

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    lhn_slice u_slice (
        .clk              (clk),
        .rst_n            (rst_sync_n),
        .strap_slice_id   (SLICE_ID_WIDTH'(slice)),
        .fab_slc_req_valid(fab_slc_req_valid[slice]),
        .fab_slc_req      (fab_slc_req[slice]),
        .slc_fab_req_ready(slc_fab_req_ready[slice]),
        .fab_slc_rsp_valid(fab_slc_rsp_valid[slice]),
        .fab_slc_rsp      (fab_slc_rsp[slice]),
        .slc_fab_rsp_ready(slc_fab_rsp_ready[slice]),
        .fab_slc_dat_valid(fab_slc_dat_valid[slice]),
        .fab_slc_dat      (fab_slc_dat[slice]),
        .slc_fab_dat_ready(slc_fab_dat_ready[slice]),
        .slc_fab_snp_valid(slc_fab_snp_valid[slice]),
        .slc_fab_snp      (slc_fab_snp[slice]),
        .fab_slc_snp_ready(fab_slc_snp_ready[slice]),
        .slc_fab_rsp_valid(slc_fab_rsp_valid[slice]),
        .slc_fab_rsp      (slc_fab_rsp[slice]),
        .fab_slc_rsp_ready(fab_slc_rsp_ready[slice]),
        .slc_fab_dat_valid(slc_fab_dat_valid[slice]),
        .slc_fab_dat      (slc_fab_dat[slice]),
        .fab_slc_dat_ready(fab_slc_dat_ready[slice]),
        .slc_mem_aw_valid (hn_mem_aw_valid[slice]),
        .slc_mem_aw       (hn_mem_aw[slice]),
        .mem_slc_aw_ready (mem_hn_aw_ready[slice]),
        .slc_mem_w_valid  (hn_mem_w_valid[slice]),
        .slc_mem_w        (hn_mem_w[slice]),
        .mem_slc_w_ready  (mem_hn_w_ready[slice]),
        .mem_slc_b_valid  (mem_hn_b_valid[slice]),
        .mem_slc_b        (mem_hn_b[slice]),
        .slc_mem_b_ready  (hn_mem_b_ready[slice]),
        .slc_mem_ar_valid (hn_mem_ar_valid[slice]),
        .slc_mem_ar       (hn_mem_ar[slice]),
        .mem_slc_ar_ready (mem_hn_ar_ready[slice]),
        .mem_slc_r_valid  (mem_hn_r_valid[slice]),
        .mem_slc_r        (mem_hn_r[slice]),
        .slc_mem_r_ready  (hn_mem_r_ready[slice]),
        .cfg_slc_cfg      (cfg_slc_cfg[slice]),
        .cfg_slc_init_done(cfg_port_init_done),
        .slc_cfg_status   (slc_cfg_status[slice]),
        .slc_cfg_event    (slc_cfg_event[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Configuration, RAS and maintenance registers
  // ---------------------------------------------------------------------------

  lhn_cfg_ras #(
      .EVENT_COUNT_WIDTH(EventCountWidth)
  ) u_cfg_ras (
      .clk                 (clk),
      .rst_n               (rst_sync_n),
      .apb_hn_psel         (apb_hn_psel),
      .apb_hn_penable      (apb_hn_penable),
      .apb_hn_pwrite       (apb_hn_pwrite),
      .apb_hn_paddr        (apb_hn_paddr),
      .apb_hn_pwdata       (apb_hn_pwdata),
      .apb_hn_pstrb        (apb_hn_pstrb),
      .apb_hn_pprot        (apb_hn_pprot),
      .hn_apb_pready       (hn_apb_pready),
      .hn_apb_prdata       (hn_apb_prdata),
      .hn_apb_pslverr      (hn_apb_pslverr),
      .cfg_slc_cfg         (cfg_slc_cfg),
      .slc_cfg_status      (slc_cfg_status),
      .slc_cfg_event       (slc_cfg_event),
      .cfg_port_init_done  (cfg_port_init_done),
      .port_cfg_event      (port_cfg_event),
      .port_cfg_event_count(port_cfg_event_count),
      .hn_irq              (hn_irq)
  );

endmodule
