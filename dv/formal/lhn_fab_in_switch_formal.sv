// -----------------------------------------------------------------------------
// lhn_fab_in_switch_formal.sv
// Formal harness for the port-to-slice switch
// -----------------------------------------------------------------------------

module lhn_fab_in_switch_formal
  import lhn_pkg::*;
#(
    parameter int SOURCES = 3,
    parameter int WIDTH   = 2
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [   SOURCES-1:0]                     src_valid,
    input logic [   SOURCES-1:0][         WIDTH-1:0] src_data,
    input logic [   SOURCES-1:0][SLICE_ID_WIDTH-1:0] src_slice,
    input logic [NUM_SLICES-1:0]                     dst_ready
);

  logic                                      first_cycle_q = 1'b1;
  logic [   SOURCES-1:0]                     src_ready;
  logic [NUM_SLICES-1:0]                     dst_valid;
  logic [NUM_SLICES-1:0][         WIDTH-1:0] dst_data;
  logic [   SOURCES-1:0]                     held_q;
  logic [   SOURCES-1:0][         WIDTH-1:0] held_data_q;
  logic [   SOURCES-1:0][SLICE_ID_WIDTH-1:0] held_slice_q;

  lhn_fab_in_switch #(
      .SOURCES(SOURCES),
      .WIDTH  (WIDTH)
  ) u_switch (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(src_valid),
      .src_data (src_data),
      .src_slice(src_slice),
      .src_ready(src_ready),
      .dst_valid(dst_valid),
      .dst_data (dst_data),
      .dst_ready(dst_ready)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Heads left waiting in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= src_valid & ~src_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_data_q  <= src_data;
    held_slice_q <= src_slice;
  end

  // A source holds its head, unchanged, until the switch takes it
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int source = 0; source < SOURCES; source++) begin
        if (held_q[source]) begin
          assume (src_valid[source]);
          assume (src_data[source] == held_data_q[source]);
          assume (src_slice[source] == held_slice_q[source]);
        end
      end
    end
  end

endmodule
