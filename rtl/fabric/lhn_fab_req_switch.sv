// -----------------------------------------------------------------------------
// lhn_fab_req_switch.sv
// Request switch with oldest-stamp arbitration per slice
// -----------------------------------------------------------------------------

module lhn_fab_req_switch
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // One request head per port and slice
    input  logic         [NUM_PORTS-1:0][NUM_SLICES-1:0] port_fab_req_valid,
    input  lhn_req_msg_t [NUM_PORTS-1:0][NUM_SLICES-1:0] port_fab_req,
    output logic         [NUM_PORTS-1:0][NUM_SLICES-1:0] fab_port_req_ready,

    // Slices
    output logic         [NUM_SLICES-1:0] fab_slc_req_valid,
    output lhn_req_msg_t [NUM_SLICES-1:0] fab_slc_req,
    input  logic         [NUM_SLICES-1:0] slc_fab_req_ready
);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic         [           NUM_PORTS-1:0]                  request;
    logic         [           NUM_PORTS-1:0][STAMP_WIDTH-1:0] stamp;
    logic         [           NUM_PORTS-1:0]                  grant;
    logic                                                     grant_valid;
    logic                                                     skid_ready;
    lhn_req_msg_t                                             skid_in;
    logic         [$bits(lhn_req_msg_t)-1:0]                  skid_out;

    // -------------------------------------------------------------------------
    // Arbitration
    // -------------------------------------------------------------------------

    always_comb begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        request[port] = port_fab_req_valid[port][slice];
        stamp[port]   = port_fab_req[port][slice].stamp;
      end
    end

    lhn_fab_stamp_arb #(
        .N(NUM_PORTS)
    ) u_arb (
        .request    (request),
        .stamp      (stamp),
        .grant      (grant),
        .grant_valid(grant_valid)
    );

    // One-hot AND-OR select of the granted head
    always_comb begin
      skid_in = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        skid_in = skid_in | (port_fab_req[port][slice] & {$bits(lhn_req_msg_t) {grant[port]}});
      end
    end

    always_comb begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        fab_port_req_ready[port][slice] = grant[port] && skid_ready;
      end
    end

    // -------------------------------------------------------------------------
    // Output register
    // -------------------------------------------------------------------------

    lhn_skid #(
        .WIDTH($bits(lhn_req_msg_t))
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (grant_valid),
        .in_ready (skid_ready),
        .in_data  (skid_in),
        .out_valid(fab_slc_req_valid[slice]),
        .out_ready(slc_fab_req_ready[slice]),
        .out_data (skid_out)
    );

    assign fab_slc_req[slice] = lhn_req_msg_t'(skid_out);
  end

endmodule
