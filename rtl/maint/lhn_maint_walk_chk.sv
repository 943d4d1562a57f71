// -----------------------------------------------------------------------------
// lhn_maint_walk_chk.sv
// Assertions of the maintenance walk
// -----------------------------------------------------------------------------

module lhn_maint_walk_chk
  import lhn_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          cfg_maint_start,
    input logic                                          trk_pipe_pass_valid,
    input logic                                          maint_pipe_pass_valid,
    input lhn_pass_kind_e                                maint_pass_kind,
    input logic           [SLC_SET_WIDTH-BANK_WIDTH-1:0] maint_pass_group,
    input logic                                          pipe_maint_walk_valid,
    input logic           [SLC_SET_WIDTH-BANK_WIDTH-1:0] walk_group,
    input logic                                          maint_trk_hold_valid,
    input logic           [SLC_SET_WIDTH-BANK_WIDTH-1:0] maint_trk_hold_group,
    input logic                                          maint_trk_req_valid,
    input logic           [         LINE_ADDR_WIDTH-1:0] maint_trk_req_line,
    input logic                                          trk_maint_req_ready,
    input logic                                          maint_mem_drain_mark,
    input logic                                          maint_cfg_busy,
    input logic                                          maint_cfg_done,
    input logic           [             SLC_SET_WIDTH:0] maint_cfg_walked,
    input logic           [             SLC_SET_WIDTH:0] target_q,
    input logic           [         LINE_ADDR_WIDTH-1:0] base_q,
    input logic           [         LINE_ADDR_WIDTH-1:0] limit_q,
    input lhn_maint_op_e                                 op_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Start and status
  // ---------------------------------------------------------------------------

  a_start_idle :
  assert property (cfg_maint_start |-> !maint_cfg_busy)
  else $error("lhn_maint_walk started while busy");

  a_start_busy :
  assert property (cfg_maint_start |=> maint_cfg_busy && !maint_cfg_done)
  else $error("lhn_maint_walk did not report busy after a start");

  a_busy_done :
  assert property (!(maint_cfg_busy && maint_cfg_done))
  else $error("lhn_maint_walk reports busy and done at once");

  a_walked_limit :
  assert property (32'(maint_cfg_walked) <= SLC_SETS)
  else $error("lhn_maint_walk walked more than every set index");

  a_walked_target :
  assert property (maint_cfg_walked <= target_q)
  else $error("lhn_maint_walk walked past the groups of its range");

  a_done_after_drain :
  assert property ($rose(maint_cfg_done) |-> $past(maint_cfg_busy))
  else $error("lhn_maint_walk reported done without a walk");

  a_mark_busy :
  assert property (maint_mem_drain_mark |-> maint_cfg_busy)
  else $error("lhn_maint_walk marked the drain set while idle");

  // ---------------------------------------------------------------------------
  // Walk passes
  // ---------------------------------------------------------------------------

  a_pass_slot :
  assert property (maint_pipe_pass_valid |-> !trk_pipe_pass_valid)
  else $error("lhn_maint_walk issued a walk pass into a tracker pass");

  a_pass_kind :
  assert property (maint_pipe_pass_valid |-> maint_pass_kind == PASS_WALK)
  else $error("lhn_maint_walk issued a pass that is not a walk pass");

  a_pass_held :
  assert property (maint_pipe_pass_valid |-> maint_trk_hold_valid &&
                   (maint_pass_group == maint_trk_hold_group))
  else $error("lhn_maint_walk issued a walk pass outside its hold");

  a_walk_set_held :
  assert property (pipe_maint_walk_valid |-> maint_trk_hold_valid &&
                   (walk_group == maint_trk_hold_group))
  else $error("lhn_maint_walk received a set it does not hold");

  // ---------------------------------------------------------------------------
  // Entry requests
  // ---------------------------------------------------------------------------

  a_request_stable :
  assert property (maint_trk_req_valid && !trk_maint_req_ready |=> maint_trk_req_valid && $stable(
      maint_trk_req_line
  ))
  else $error("lhn_maint_walk request changed while waiting");

  a_ready_valid :
  assert property (trk_maint_req_ready |-> maint_trk_req_valid)
  else $error("lhn_maint_walk request taken while not valid");

  a_request_range :
  assert property (maint_trk_req_valid && (op_q != MAINT_FLUSH) |->
                   (maint_trk_req_line >= base_q) && (maint_trk_req_line < limit_q))
  else $error("lhn_maint_walk requested a line outside the range");

endmodule

bind lhn_maint_walk lhn_maint_walk_chk u_lhn_maint_walk_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .cfg_maint_start      (cfg_maint_cfg.maint_start),
    .trk_pipe_pass_valid  (trk_pipe_pass_valid),
    .maint_pipe_pass_valid(maint_pipe_pass_valid),
    .maint_pass_kind      (maint_pipe_pass.kind),
    .maint_pass_group     (maint_pipe_pass.line_addr[SLC_SET_WIDTH-1:BANK_WIDTH]),
    .pipe_maint_walk_valid(pipe_maint_walk_valid),
    .walk_group           (pipe_maint_walk.line_addr[SLC_SET_WIDTH-1:BANK_WIDTH]),
    .maint_trk_hold_valid (maint_trk_hold_valid),
    .maint_trk_hold_group (maint_trk_hold_group),
    .maint_trk_req_valid  (maint_trk_req_valid),
    .maint_trk_req_line   (maint_trk_req_line),
    .trk_maint_req_ready  (trk_maint_req_ready),
    .maint_mem_drain_mark (maint_mem_drain_mark),
    .maint_cfg_busy       (maint_cfg_busy),
    .maint_cfg_done       (maint_cfg_done),
    .maint_cfg_walked     (maint_cfg_walked),
    .target_q             (target_q),
    .base_q               (base_q),
    .limit_q              (limit_q),
    .op_q                 (op_q)
);
