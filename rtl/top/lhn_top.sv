// -----------------------------------------------------------------------------
// lhn_top.sv
// Lisburn-HN home node top level
// -----------------------------------------------------------------------------

module lhn_top
  import lhn_pkg::*;
(
  input  logic                                  clk,
  input  logic                                  rst_n,

  // Requester links, REQ (credited)
  input  logic [NUM_REQ_PORTS-1:0]              rn_hn_req_valid,
  input  lhn_req_t [NUM_REQ_PORTS-1:0]          rn_hn_req,
  output logic [NUM_REQ_PORTS-1:0]              hn_rn_req_credit,

  // Requester links, RSP in (credited)
  input  logic [NUM_REQ_PORTS-1:0]              rn_hn_rsp_valid,
  input  lhn_rspi_t [NUM_REQ_PORTS-1:0]         rn_hn_rsp,
  output logic [NUM_REQ_PORTS-1:0]              hn_rn_rsp_credit,

  // Requester links, DAT in (credited per beat)
  input  logic [NUM_REQ_PORTS-1:0]              rn_hn_dat_valid,
  input  lhn_dat_t [NUM_REQ_PORTS-1:0]          rn_hn_dat,
  output logic [NUM_REQ_PORTS-1:0]              hn_rn_dat_credit,

  // Requester links, SNP
  output logic [NUM_REQ_PORTS-1:0]              hn_rn_snp_valid,
  output lhn_snp_t [NUM_REQ_PORTS-1:0]          hn_rn_snp,
  input  logic [NUM_REQ_PORTS-1:0]              rn_hn_snp_ready,

  // Requester links, RSP out
  output logic [NUM_REQ_PORTS-1:0]              hn_rn_rsp_valid,
  output lhn_rspo_t [NUM_REQ_PORTS-1:0]         hn_rn_rsp,
  input  logic [NUM_REQ_PORTS-1:0]              rn_hn_rsp_ready,

  // Requester links, DAT out
  output logic [NUM_REQ_PORTS-1:0]              hn_rn_dat_valid,
  output lhn_dat_t [NUM_REQ_PORTS-1:0]          hn_rn_dat,
  input  logic [NUM_REQ_PORTS-1:0]              rn_hn_dat_ready,

  // I/O coherence port, AXI4 slave
  input  logic                                  io_hn_aw_valid,
  input  lhn_axi_ax_t                           io_hn_aw,
  output logic                                  hn_io_aw_ready,
  input  logic                                  io_hn_w_valid,
  input  lhn_axi_w_t                            io_hn_w,
  output logic                                  hn_io_w_ready,
  output logic                                  hn_io_b_valid,
  output lhn_axi_b_t                            hn_io_b,
  input  logic                                  io_hn_b_ready,
  input  logic                                  io_hn_ar_valid,
  input  lhn_axi_ax_t                           io_hn_ar,
  output logic                                  hn_io_ar_ready,
  output logic                                  hn_io_r_valid,
  output lhn_axi_r_t                            hn_io_r,
  input  logic                                  io_hn_r_ready,

  // Memory AXI4 masters, one per slice
  output logic [NUM_SLICES-1:0]                 hn_mem_aw_valid,
  output lhn_axi_ax_t [NUM_SLICES-1:0]          hn_mem_aw,
  input  logic [NUM_SLICES-1:0]                 mem_hn_aw_ready,
  output logic [NUM_SLICES-1:0]                 hn_mem_w_valid,
  output lhn_axi_w_t [NUM_SLICES-1:0]           hn_mem_w,
  input  logic [NUM_SLICES-1:0]                 mem_hn_w_ready,
  input  logic [NUM_SLICES-1:0]                 mem_hn_b_valid,
  input  lhn_axi_b_t [NUM_SLICES-1:0]           mem_hn_b,
  output logic [NUM_SLICES-1:0]                 hn_mem_b_ready,
  output logic [NUM_SLICES-1:0]                 hn_mem_ar_valid,
  output lhn_axi_ax_t [NUM_SLICES-1:0]          hn_mem_ar,
  input  logic [NUM_SLICES-1:0]                 mem_hn_ar_ready,
  input  logic [NUM_SLICES-1:0]                 mem_hn_r_valid,
  input  lhn_axi_r_t [NUM_SLICES-1:0]           mem_hn_r,
  output logic [NUM_SLICES-1:0]                 hn_mem_r_ready,

  // APB4 slave
  input  logic                                  apb_hn_psel,
  input  logic                                  apb_hn_penable,
  input  logic                                  apb_hn_pwrite,
  input  logic [APB_ADDR_WIDTH-1:0]             apb_hn_paddr,
  input  logic [APB_DATA_WIDTH-1:0]             apb_hn_pwdata,
  input  logic [APB_DATA_WIDTH/8-1:0]           apb_hn_pstrb,
  input  logic [2:0]                            apb_hn_pprot,
  output logic                                  hn_apb_pready,
  output logic [APB_DATA_WIDTH-1:0]             hn_apb_prdata,
  output logic                                  hn_apb_pslverr,

  // Interrupt, level
  output logic                                  hn_irq
);

endmodule
