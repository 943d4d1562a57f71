// -----------------------------------------------------------------------------
// lhn_io_port_chk.sv
// Bound assertions for lhn_io_port
// -----------------------------------------------------------------------------

module lhn_io_port_chk
  import lhn_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  fab_port_rspo_valid,
    input lhn_rspo_opcode_e                      rspo_opcode,
    input logic             [SLICE_ID_WIDTH-1:0] rspo_slice,
    input lhn_retry_class_e                      rspo_class,
    input logic                                  port_fab_rspo_ready,
    input logic             [    NUM_SLICES-1:0] retry_push,
    input logic             [    NUM_SLICES-1:0] retry_valid,
    input logic                                  grant_hit,
    input logic                                  resend_fifo_ready,
    input logic                                  hn_io_r_valid,
    input lhn_axi_r_t                            hn_io_r,
    input logic                                  io_hn_r_ready,
    input logic                                  hn_io_b_valid,
    input lhn_axi_b_t                            hn_io_b,
    input logic                                  io_hn_b_ready
);

  logic rsp_take;

  assign rsp_take = fab_port_rspo_valid && port_fab_rspo_ready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_grant_has_retry :
  assert property (rsp_take && (rspo_opcode == RSPO_CRD_GRANT) |-> retry_valid[rspo_slice])
  else $error("credit grant from slice %0d with no retried request", rspo_slice);

  a_io_never_evicts :
  assert property (rsp_take && (rspo_opcode == RSPO_RETRY) |-> rspo_class == CLASS_GENERAL)
  else $error("I/O request retried in the eviction class");

  a_resend_room :
  assert property (grant_hit |-> resend_fifo_ready)
  else $error("resend queued while its queue was full");

  a_retry_once :
  assert property ($onehot0(retry_push))
  else $error("several retries in one cycle");

  a_r_stable :
  assert property (hn_io_r_valid && !io_hn_r_ready |=> hn_io_r_valid && $stable(hn_io_r))
  else $error("R changed while stalled");

  a_b_stable :
  assert property (hn_io_b_valid && !io_hn_b_ready |=> hn_io_b_valid && $stable(hn_io_b))
  else $error("B changed while stalled");

endmodule

bind lhn_io_port lhn_io_port_chk u_lhn_io_port_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .fab_port_rspo_valid(fab_port_rspo_valid),
    .rspo_opcode        (fab_port_rspo.opcode),
    .rspo_slice         (fab_port_rspo.slice),
    .rspo_class         (fab_port_rspo.retry_class),
    .port_fab_rspo_ready(port_fab_rspo_ready),
    .retry_push         (retry_push),
    .retry_valid        (retry_valid),
    .grant_hit          (grant_hit),
    .resend_fifo_ready  (resend_fifo_ready),
    .hn_io_r_valid      (hn_io_r_valid),
    .hn_io_r            (hn_io_r),
    .io_hn_r_ready      (io_hn_r_ready),
    .hn_io_b_valid      (hn_io_b_valid),
    .hn_io_b            (hn_io_b),
    .io_hn_b_ready      (io_hn_b_ready)
);
