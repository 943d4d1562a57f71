// -----------------------------------------------------------------------------
// lhn_fab_req_switch_formal.sv
// Formal harness for the request switch
// -----------------------------------------------------------------------------

module lhn_fab_req_switch_formal
  import lhn_pkg::*;
#(
    parameter int PORTS      = 3,
    parameter int SLICES     = 2,
    parameter int STAMP_BITS = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [ PORTS-1:0][SLICES-1:0]                 port_fab_req_valid,
    input logic [ PORTS-1:0][SLICES-1:0][STAMP_BITS-1:0] port_stamp,
    input logic [SLICES-1:0]                             slc_fab_req_ready
);

  logic                                  first_cycle_q = 1'b1;
  lhn_req_msg_t [ PORTS-1:0][SLICES-1:0] port_fab_req;
  logic         [ PORTS-1:0][SLICES-1:0] fab_port_req_ready;
  logic         [SLICES-1:0]             fab_slc_req_valid;
  lhn_req_msg_t [SLICES-1:0]             fab_slc_req;
  logic         [ PORTS-1:0][SLICES-1:0] held_q;
  lhn_req_msg_t [ PORTS-1:0][SLICES-1:0] held_req_q;

  // A request carries its port, a stamp within a window of 2^STAMP_BITS and
  // a line address that hashes to its slice. The checker compares requests
  // by their stamps, the only field left free.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        port_fab_req[port][slice]          = '0;
        port_fab_req[port][slice].req.addr = PA_WIDTH'(slice) << LINE_OFFSET_WIDTH;
        port_fab_req[port][slice].src_port = PORT_ID_WIDTH'(port);
        port_fab_req[port][slice].stamp    = STAMP_WIDTH'(port_stamp[port][slice]);
      end
    end
  end

  lhn_fab_req_switch #(
      .PORTS (PORTS),
      .SLICES(SLICES)
  ) u_switch (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_fab_req_valid(port_fab_req_valid),
      .port_fab_req      (port_fab_req),
      .fab_port_req_ready(fab_port_req_ready),
      .fab_slc_req_valid (fab_slc_req_valid),
      .fab_slc_req       (fab_slc_req),
      .slc_fab_req_ready (slc_fab_req_ready)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Heads left waiting in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= port_fab_req_valid & ~fab_port_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_req_q <= port_fab_req;
  end

  // A port holds its head, unchanged, until the switch takes it
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          if (held_q[port][slice]) begin
            assume (port_fab_req_valid[port][slice]);
            assume (port_fab_req[port][slice] == held_req_q[port][slice]);
          end
        end
      end
    end
  end

endmodule
