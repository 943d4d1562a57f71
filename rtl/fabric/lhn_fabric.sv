// -----------------------------------------------------------------------------
// lhn_fabric.sv
// Six class switches between the ports and the slices
// -----------------------------------------------------------------------------

module lhn_fabric
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Acceptance stamp for every port
    output logic [STAMP_WIDTH-1:0] fab_port_stamp,

    // REQ, ports to slices
    input  logic         [ NUM_PORTS-1:0][NUM_SLICES-1:0] port_fab_req_valid,
    input  lhn_req_msg_t [ NUM_PORTS-1:0][NUM_SLICES-1:0] port_fab_req,
    output logic         [ NUM_PORTS-1:0][NUM_SLICES-1:0] fab_port_req_ready,
    output logic         [NUM_SLICES-1:0]                 fab_slc_req_valid,
    output lhn_req_msg_t [NUM_SLICES-1:0]                 fab_slc_req,
    input  logic         [NUM_SLICES-1:0]                 slc_fab_req_ready,

    // RSP in, requester ports to slices
    input  logic          [NUM_REQ_PORTS-1:0] port_fab_rspi_valid,
    input  lhn_rspi_msg_t [NUM_REQ_PORTS-1:0] port_fab_rspi,
    output logic          [NUM_REQ_PORTS-1:0] fab_port_rspi_ready,
    output logic          [   NUM_SLICES-1:0] fab_slc_rsp_valid,
    output lhn_rspi_msg_t [   NUM_SLICES-1:0] fab_slc_rsp,
    input  logic          [   NUM_SLICES-1:0] slc_fab_rsp_ready,

    // DAT in, ports to slices
    input  logic          [ NUM_PORTS-1:0] port_fab_dati_valid,
    input  lhn_dati_msg_t [ NUM_PORTS-1:0] port_fab_dati,
    output logic          [ NUM_PORTS-1:0] fab_port_dati_ready,
    output logic          [NUM_SLICES-1:0] fab_slc_dat_valid,
    output lhn_dati_msg_t [NUM_SLICES-1:0] fab_slc_dat,
    input  logic          [NUM_SLICES-1:0] slc_fab_dat_ready,

    // SNP, slices to requester ports
    input  logic         [   NUM_SLICES-1:0] slc_fab_snp_valid,
    input  lhn_snp_msg_t [   NUM_SLICES-1:0] slc_fab_snp,
    output logic         [   NUM_SLICES-1:0] fab_slc_snp_ready,
    output logic         [NUM_REQ_PORTS-1:0] fab_port_snp_valid,
    output lhn_snp_t     [NUM_REQ_PORTS-1:0] fab_port_snp,
    input  logic         [NUM_REQ_PORTS-1:0] port_fab_snp_ready,

    // RSP out, slices to ports
    input  logic          [NUM_SLICES-1:0] slc_fab_rsp_valid,
    input  lhn_rspo_msg_t [NUM_SLICES-1:0] slc_fab_rsp,
    output logic          [NUM_SLICES-1:0] fab_slc_rsp_ready,
    output logic          [ NUM_PORTS-1:0] fab_port_rspo_valid,
    output lhn_rspo_t     [ NUM_PORTS-1:0] fab_port_rspo,
    input  logic          [ NUM_PORTS-1:0] port_fab_rspo_ready,

    // DAT out, slices to ports
    input  logic     [NUM_SLICES-1:0] slc_fab_dat_valid,
    input  lhn_dat_t [NUM_SLICES-1:0] slc_fab_dat,
    output logic     [NUM_SLICES-1:0] fab_slc_dat_ready,
    output logic     [ NUM_PORTS-1:0] fab_port_dato_valid,
    output lhn_dat_t [ NUM_PORTS-1:0] fab_port_dato,
    input  logic     [ NUM_PORTS-1:0] port_fab_dato_ready
);

  // Slice-side queue depths and windows of the outbound classes. A taken
  // entry stays one more cycle before it is removed, so each window holds one
  // slot more than the entries it offers in steady flow.
  localparam int SnpQueueDepth = 2;
  localparam int RspoQueueDepth = 3;
  localparam int RspoWindow = 2;
  localparam int DatoQueueDepth = 5;
  localparam int DatoWindow = 3;

  logic [STAMP_WIDTH-1:0] stamp_q;

  // ---------------------------------------------------------------------------
  // Acceptance stamp
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stamp_q <= '0;
    end else begin
      stamp_q <= stamp_q + 1'b1;
    end
  end

  assign fab_port_stamp = stamp_q;

  // ---------------------------------------------------------------------------
  // REQ
  // ---------------------------------------------------------------------------

  lhn_fab_req_switch u_req (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_fab_req_valid(port_fab_req_valid),
      .port_fab_req      (port_fab_req),
      .fab_port_req_ready(fab_port_req_ready),
      .fab_slc_req_valid (fab_slc_req_valid),
      .fab_slc_req       (fab_slc_req),
      .slc_fab_req_ready (slc_fab_req_ready)
  );

  // ---------------------------------------------------------------------------
  // RSP in
  // ---------------------------------------------------------------------------

  logic [NUM_REQ_PORTS-1:0][SLICE_ID_WIDTH-1:0] rspi_slice;

  always_comb begin
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      rspi_slice[port] = port_fab_rspi[port].rsp.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH];
    end
  end

  lhn_fab_in_switch #(
      .SOURCES(NUM_REQ_PORTS),
      .WIDTH  ($bits(lhn_rspi_msg_t))
  ) u_rspi (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(port_fab_rspi_valid),
      .src_data (port_fab_rspi),
      .src_slice(rspi_slice),
      .src_ready(fab_port_rspi_ready),
      .dst_valid(fab_slc_rsp_valid),
      .dst_data (fab_slc_rsp),
      .dst_ready(slc_fab_rsp_ready)
  );

  // ---------------------------------------------------------------------------
  // DAT in
  // ---------------------------------------------------------------------------

  logic [NUM_PORTS-1:0][SLICE_ID_WIDTH-1:0] dati_slice;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      dati_slice[port] = port_fab_dati[port].dat.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH];
    end
  end

  lhn_fab_in_switch #(
      .SOURCES(NUM_PORTS),
      .WIDTH  ($bits(lhn_dati_msg_t))
  ) u_dati (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(port_fab_dati_valid),
      .src_data (port_fab_dati),
      .src_slice(dati_slice),
      .src_ready(fab_port_dati_ready),
      .dst_valid(fab_slc_dat_valid),
      .dst_data (fab_slc_dat),
      .dst_ready(slc_fab_dat_ready)
  );

  // ---------------------------------------------------------------------------
  // SNP
  // ---------------------------------------------------------------------------

  lhn_fab_snp_switch #(
      .QUEUE_DEPTH(SnpQueueDepth)
  ) u_snp (
      .clk               (clk),
      .rst_n             (rst_n),
      .slc_fab_snp_valid (slc_fab_snp_valid),
      .slc_fab_snp       (slc_fab_snp),
      .fab_slc_snp_ready (fab_slc_snp_ready),
      .fab_port_snp_valid(fab_port_snp_valid),
      .fab_port_snp      (fab_port_snp),
      .port_fab_snp_ready(port_fab_snp_ready)
  );

  // ---------------------------------------------------------------------------
  // RSP out
  // ---------------------------------------------------------------------------

  logic [NUM_SLICES-1:0][$bits(lhn_rspo_t)-1:0] rspo_data;
  logic [NUM_SLICES-1:0][    PORT_ID_WIDTH-1:0] rspo_port;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      rspo_data[slice] = slc_fab_rsp[slice].rsp;
      rspo_port[slice] = slc_fab_rsp[slice].tgt_port;
    end
  end

  lhn_fab_out_switch #(
      .WIDTH      ($bits(lhn_rspo_t)),
      .OUTPUTS    (NUM_PORTS),
      .QUEUE_DEPTH(RspoQueueDepth),
      .WINDOW     (RspoWindow)
  ) u_rspo (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(slc_fab_rsp_valid),
      .src_data (rspo_data),
      .src_port (rspo_port),
      .src_ready(fab_slc_rsp_ready),
      .dst_valid(fab_port_rspo_valid),
      .dst_data (fab_port_rspo),
      .dst_ready(port_fab_rspo_ready)
  );

  // ---------------------------------------------------------------------------
  // DAT out
  // ---------------------------------------------------------------------------

  logic [NUM_SLICES-1:0][PORT_ID_WIDTH-1:0] dato_port;

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      dato_port[slice] = slc_fab_dat[slice].tgt_port;
    end
  end

  lhn_fab_out_switch #(
      .WIDTH      ($bits(lhn_dat_t)),
      .OUTPUTS    (NUM_PORTS),
      .QUEUE_DEPTH(DatoQueueDepth),
      .WINDOW     (DatoWindow)
  ) u_dato (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(slc_fab_dat_valid),
      .src_data (slc_fab_dat),
      .src_port (dato_port),
      .src_ready(fab_slc_dat_ready),
      .dst_valid(fab_port_dato_valid),
      .dst_data (fab_port_dato),
      .dst_ready(port_fab_dato_ready)
  );

endmodule
