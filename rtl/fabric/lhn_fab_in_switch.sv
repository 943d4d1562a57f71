// -----------------------------------------------------------------------------
// lhn_fab_in_switch.sv
// Port-to-slice switch routed by a slice index
// -----------------------------------------------------------------------------

module lhn_fab_in_switch
  import lhn_pkg::*;
#(
    parameter int SOURCES = NUM_PORTS,
    parameter int WIDTH   = 8
) (
    input logic clk,
    input logic rst_n,

    // Source queue heads
    input  logic [SOURCES-1:0]                     src_valid,
    input  logic [SOURCES-1:0][         WIDTH-1:0] src_data,
    input  logic [SOURCES-1:0][SLICE_ID_WIDTH-1:0] src_slice,
    output logic [SOURCES-1:0]                     src_ready,

    // Slices
    output logic [NUM_SLICES-1:0]            dst_valid,
    output logic [NUM_SLICES-1:0][WIDTH-1:0] dst_data,
    input  logic [NUM_SLICES-1:0]            dst_ready
);

  // The arbiter's index output is left open, the one-hot grant selects the data
  /* verilator lint_off PINCONNECTEMPTY */

  logic [NUM_SLICES-1:0][SOURCES-1:0] grant;
  logic [NUM_SLICES-1:0]              skid_ready;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [SOURCES-1:0] request;
    logic               grant_valid;
    logic [  WIDTH-1:0] grant_data;

    always_comb begin
      for (int source = 0; source < SOURCES; source++) begin
        request[source] = src_valid[source] && (src_slice[source] == SLICE_ID_WIDTH'(slice));
      end
    end

    lhn_rr_arb #(
        .N(SOURCES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .accept     (skid_ready[slice]),
        .grant      (grant[slice]),
        .grant_valid(grant_valid),
        .grant_index()
    );

    // One-hot AND-OR select of the granted source
    always_comb begin
      grant_data = '0;
      for (int source = 0; source < SOURCES; source++) begin
        grant_data = grant_data | (src_data[source] & {WIDTH{grant[slice][source]}});
      end
    end

    lhn_skid #(
        .WIDTH(WIDTH)
    ) u_skid (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (grant_valid),
        .in_ready (skid_ready[slice]),
        .in_data  (grant_data),
        .out_valid(dst_valid[slice]),
        .out_ready(dst_ready[slice]),
        .out_data (dst_data[slice])
    );
  end

  // A head has one slice, so at most one output takes it
  always_comb begin
    src_ready = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (skid_ready[slice]) begin
        src_ready = src_ready | grant[slice];
      end
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
