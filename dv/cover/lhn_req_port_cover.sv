// -----------------------------------------------------------------------------
// lhn_req_port_cover.sv
// Requests of one port to every slice at once
// -----------------------------------------------------------------------------

module lhn_req_port_cover
  import lhn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic [NUM_SLICES-1:0] port_fab_req_valid,
    input logic [NUM_SLICES-1:0] fab_port_req_ready
);

  // Count for directed tests
  always @(posedge clk) begin
    if (rst_n && (&port_fab_req_valid)) lhn_cover_count_pkg::add_request_all_slices_valid();
    if (rst_n && (&(port_fab_req_valid & fab_port_req_ready))) lhn_cover_count_pkg::add_request_all_slices();
  end

endmodule

bind lhn_req_port lhn_req_port_cover u_lhn_req_port_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_fab_req_valid(port_fab_req_valid),
    .fab_port_req_ready(fab_port_req_ready)
);
