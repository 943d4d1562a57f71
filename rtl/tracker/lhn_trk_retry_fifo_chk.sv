// -----------------------------------------------------------------------------
// lhn_trk_retry_fifo_chk.sv
// Bound assertions for lhn_trk_retry_fifo
// -----------------------------------------------------------------------------

module lhn_trk_retry_fifo_chk #(
    parameter  int unsigned DEPTH      = 1088,
    localparam int unsigned CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  push_valid,
    input logic                  retry_sent,
    input logic                  pop,
    input logic                  head_valid,
    input logic [CountWidth-1:0] count_q,
    input logic [CountWidth-1:0] unsent_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property ((count_q == CountWidth'(DEPTH)) |-> !push_valid || pop)
  else $error("retry FIFO overflow");

  a_count_bound :
  assert property (count_q <= CountWidth'(DEPTH))
  else $error("retry FIFO count %0d above depth", count_q);

  a_pop_head :
  assert property (pop |-> head_valid)
  else $error("retry FIFO popped without a ready head");

  a_unsent_bound :
  assert property (unsent_q <= count_q)
  else $error("retry FIFO has %0d unsent RETRY messages for %0d entries", unsent_q, count_q);

  a_sent_pending :
  assert property (retry_sent |-> (unsent_q != '0) || push_valid)
  else $error("RETRY message sent with none pending");

endmodule

bind lhn_trk_retry_fifo lhn_trk_retry_fifo_chk #(
    .DEPTH(DEPTH)
) u_lhn_trk_retry_fifo_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .push_valid(push_valid),
    .retry_sent(retry_sent),
    .pop       (pop),
    .head_valid(head_valid),
    .count_q   (count_q),
    .unsent_q  (unsent_q)
);
