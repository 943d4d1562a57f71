// -----------------------------------------------------------------------------
// lhn_ctl_if.sv
// Clock and reset driven by the environment
// -----------------------------------------------------------------------------

// The environment classes drive and read these signals through virtual
// interfaces, which the linter does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL

interface lhn_ctl_if (
  input logic clk
);
  logic rst_n;
endinterface

// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
