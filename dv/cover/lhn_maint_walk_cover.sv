// -----------------------------------------------------------------------------
// lhn_maint_walk_cover.sv
// Operations, ranges and traffic of the maintenance walk
// -----------------------------------------------------------------------------

// Only the maintenance fields of the configuration are read here
/* verilator lint_off UNUSEDSIGNAL */
module lhn_maint_walk_cover
  import lhn_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input lhn_slice_cfg_t             cfg_maint_cfg,
    input logic                       start,
    input logic                       range_empty,
    input logic [LINE_ADDR_WIDTH-1:0] base_q,
    input logic [LINE_ADDR_WIDTH-1:0] limit_q,
    input logic                       maint_trk_req_valid,
    input logic [LINE_ADDR_WIDTH-1:0] maint_trk_req_line,
    input logic                       trk_maint_req_ready,
    input logic                       maint_cfg_busy,
    input logic                       trk_pipe_pass_valid
);
  /* verilator lint_on UNUSEDSIGNAL */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic request;

  assign request = maint_trk_req_valid && trk_maint_req_ready;

  c_maint_clean: cover property (start && cfg_maint_cfg.maint_op == MAINT_CLEAN && !range_empty);
  c_maint_clean_inv: cover property (start && cfg_maint_cfg.maint_op == MAINT_CLEAN_INV && !range_empty);
  c_maint_flush: cover property (start && cfg_maint_cfg.maint_op == MAINT_FLUSH);
  c_maint_empty_range: cover property (start && range_empty);
  c_maint_line_at_base: cover property (request && maint_trk_req_line == base_q);
  c_maint_line_below_limit: cover property (request && maint_trk_req_line == limit_q - 1'b1);
  c_maint_traffic_during_walk: cover property (maint_cfg_busy && trk_pipe_pass_valid);

endmodule

bind lhn_maint_walk lhn_maint_walk_cover u_lhn_maint_walk_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_maint_cfg      (cfg_maint_cfg),
    .start              (start),
    .range_empty        (range_empty),
    .base_q             (base_q),
    .limit_q            (limit_q),
    .maint_trk_req_valid(maint_trk_req_valid),
    .maint_trk_req_line (maint_trk_req_line),
    .trk_maint_req_ready(trk_maint_req_ready),
    .maint_cfg_busy     (maint_cfg_busy),
    .trk_pipe_pass_valid(trk_pipe_pass_valid)
);
