// -----------------------------------------------------------------------------
// lhn_fab_req_switch.sv
// Request switch with oldest-stamp arbitration per slice
// -----------------------------------------------------------------------------

module lhn_fab_req_switch
  import lhn_pkg::*;
#(
    parameter int PORTS  = NUM_PORTS,
    parameter int SLICES = NUM_SLICES
) (
    input logic clk,
    input logic rst_n,

    // One request head per port and slice
    input  logic         [PORTS-1:0][SLICES-1:0] port_fab_req_valid,
    input  lhn_req_msg_t [PORTS-1:0][SLICES-1:0] port_fab_req,
    output logic         [PORTS-1:0][SLICES-1:0] fab_port_req_ready,

    // Slices
    output logic         [SLICES-1:0] fab_slc_req_valid,
    output lhn_req_msg_t [SLICES-1:0] fab_slc_req,
    input  logic         [SLICES-1:0] slc_fab_req_ready
);

  localparam int MsgWidth = $bits(lhn_req_msg_t);

  logic         [SLICES-1:0][PORTS-1:0] head_valid;
  lhn_req_msg_t [SLICES-1:0][PORTS-1:0] head;
  logic         [SLICES-1:0][PORTS-1:0] head_pop;
  logic         [SLICES-1:0]            out_ready;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic         [   PORTS-1:0][STAMP_WIDTH-1:0] stamp;
    logic         [   PORTS-1:0]                  grant;
    logic                                         grant_valid;
    lhn_req_msg_t                                 out_in;
    logic         [MsgWidth-1:0]                  out_data;

    // -------------------------------------------------------------------------
    // Head registers
    // -------------------------------------------------------------------------

    // Each port's head is registered with a spare entry behind it. The port
    // sees a ready taken from flops, and the next head of a port is in place
    // the cycle after its predecessor leaves, so no younger head from another
    // port can slip ahead of it.
    for (genvar port = 0; port < PORTS; port++) begin : g_port
      logic [MsgWidth-1:0] head_data;

      lhn_skid #(
          .WIDTH(MsgWidth)
      ) u_head (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (port_fab_req_valid[port][slice]),
          .in_ready (fab_port_req_ready[port][slice]),
          .in_data  (port_fab_req[port][slice]),
          .out_valid(head_valid[slice][port]),
          .out_ready(head_pop[slice][port]),
          .out_data (head_data)
      );

      assign head[slice][port] = lhn_req_msg_t'(head_data);
      assign stamp[port]       = head[slice][port].stamp;
    end

    // -------------------------------------------------------------------------
    // Arbitration
    // -------------------------------------------------------------------------

    lhn_fab_stamp_arb #(
        .N(PORTS)
    ) u_arb (
        .request    (head_valid[slice]),
        .stamp      (stamp),
        .grant      (grant),
        .grant_valid(grant_valid)
    );

    // One-hot AND-OR select of the granted head
    always_comb begin
      out_in = '0;
      for (int port = 0; port < PORTS; port++) begin
        out_in = out_in | (head[slice][port] & {MsgWidth{grant[port]}});
      end
    end

    assign head_pop[slice] = out_ready[slice] ? grant : '0;

    // -------------------------------------------------------------------------
    // Output register
    // -------------------------------------------------------------------------

    lhn_skid #(
        .WIDTH(MsgWidth)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (grant_valid),
        .in_ready (out_ready[slice]),
        .in_data  (out_in),
        .out_valid(fab_slc_req_valid[slice]),
        .out_ready(slc_fab_req_ready[slice]),
        .out_data (out_data)
    );

    assign fab_slc_req[slice] = lhn_req_msg_t'(out_data);
  end

endmodule
