// -----------------------------------------------------------------------------
// lhn_trk_alloc_chk.sv
// Bound assertions for the registered REQ ready
// -----------------------------------------------------------------------------

module lhn_trk_alloc_chk (
    input logic clk,
    input logic rst_n,
    input logic init_done,
    input logic trk_fab_req_ready,
    input logic req_ready
);

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_req_ready_has_room :
  assert property (trk_fab_req_ready |-> req_ready)
  else $error("lhn_trk_alloc offered REQ ready with its buffer full");

  a_req_ready_exact :
  assert property (1'b1 |=> trk_fab_req_ready == ($past(init_done) && req_ready))
  else $error("lhn_trk_alloc REQ ready differs from the buffer's ready");

endmodule

bind lhn_trk_alloc lhn_trk_alloc_chk u_lhn_trk_alloc_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .init_done        (init_done),
    .trk_fab_req_ready(trk_fab_req_ready),
    .req_ready        (req_ready)
);
