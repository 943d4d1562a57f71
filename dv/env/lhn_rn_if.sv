// -----------------------------------------------------------------------------
// lhn_rn_if.sv
// Links of one requester port
// -----------------------------------------------------------------------------

// The environment classes drive and read these signals through virtual
// interfaces, which the linter does not follow.
// verilator lint_off UNDRIVEN
// verilator lint_off UNUSEDSIGNAL

interface lhn_rn_if (
  input logic clk,
  input logic rst_n
);
  import lhn_pkg::*;

  // Credited links, requester to home
  logic      rn_hn_req_valid;
  lhn_req_t  rn_hn_req;
  logic      hn_rn_req_credit;
  logic      rn_hn_rsp_valid;
  lhn_rspi_t rn_hn_rsp;
  logic      hn_rn_rsp_credit;
  logic      rn_hn_dat_valid;
  lhn_dat_t  rn_hn_dat;
  logic      hn_rn_dat_credit;

  // Valid and ready links, home to requester
  logic      hn_rn_snp_valid;
  lhn_snp_t  hn_rn_snp;
  logic      rn_hn_snp_ready;
  logic      hn_rn_rsp_valid;
  lhn_rspo_t hn_rn_rsp;
  logic      rn_hn_rsp_ready;
  logic      hn_rn_dat_valid;
  lhn_dat_t  hn_rn_dat;
  logic      rn_hn_dat_ready;

  // ---------------------------------------------------------------------------
  // Home side rules
  // ---------------------------------------------------------------------------

  // Outbound messages hold while stalled
  snp_hold_a : assert property (@(posedge clk) disable iff (!rst_n)
    hn_rn_snp_valid && !rn_hn_snp_ready |=> hn_rn_snp_valid && $stable(hn_rn_snp));
  rsp_hold_a : assert property (@(posedge clk) disable iff (!rst_n)
    hn_rn_rsp_valid && !rn_hn_rsp_ready |=> hn_rn_rsp_valid && $stable(hn_rn_rsp));
  dat_hold_a : assert property (@(posedge clk) disable iff (!rst_n)
    hn_rn_dat_valid && !rn_hn_dat_ready |=> hn_rn_dat_valid && $stable(hn_rn_dat));

  // Quiet outputs in reset
  reset_quiet_a : assert property (@(posedge clk)
    !rst_n |-> !hn_rn_req_credit && !hn_rn_rsp_credit && !hn_rn_dat_credit &&
               !hn_rn_snp_valid && !hn_rn_rsp_valid && !hn_rn_dat_valid);

  // Known controls out of reset
  known_a : assert property (@(posedge clk) disable iff (!rst_n)
    !$isunknown({hn_rn_req_credit, hn_rn_rsp_credit, hn_rn_dat_credit,
                 hn_rn_snp_valid, hn_rn_rsp_valid, hn_rn_dat_valid}));

endinterface

// verilator lint_on UNDRIVEN
// verilator lint_on UNUSEDSIGNAL
