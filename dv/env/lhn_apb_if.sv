// -----------------------------------------------------------------------------
// lhn_apb_if.sv
// APB4 register link and interrupt
// -----------------------------------------------------------------------------

// The environment classes drive and read these signals through virtual
// interfaces, which the linter does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL

interface lhn_apb_if (
  input logic clk,
  input logic rst_n
);
  import lhn_pkg::*;

  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [APB_ADDR_WIDTH-1:0]   paddr;
  logic [APB_DATA_WIDTH-1:0]   pwdata;
  logic [APB_DATA_WIDTH/8-1:0] pstrb;
  logic [2:0]                  pprot;
  logic                        pready;
  logic [APB_DATA_WIDTH-1:0]   prdata;
  logic                        pslverr;
  logic                        irq;

  // Ready low through reset, and at most one wait state, taken by an access
  // whose setup phase met the end of reset
  pready_a : assert property (@(posedge clk) disable iff (!rst_n) psel && penable && !pready |=> pready);
  reset_ready_a : assert property (@(posedge clk) !rst_n |-> !pready && !irq);

endinterface

// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
