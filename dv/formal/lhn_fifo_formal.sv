// -----------------------------------------------------------------------------
// lhn_fifo_formal.sv
// Formal harness for both FIFO output styles
// -----------------------------------------------------------------------------

module lhn_fifo_formal (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] in_valid,
    input logic [2:0] in_data   [2],
    input logic [1:0] out_ready
);

  logic first_cycle_q = 1'b1;

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Start from reset
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

  // Direct and registered outputs
  for (genvar variant = 0; variant < 2; variant++) begin : g_variant
    logic       in_ready;
    logic       out_valid;
    logic [2:0] out_data;
    logic [2:0] count;
    logic       full;
    logic       empty;

    lhn_fifo #(
        .WIDTH  (3),
        .DEPTH  (4),
        .OUT_REG(variant == 1)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid[variant]),
        .in_ready (in_ready),
        .in_data  (in_data[variant]),
        .out_valid(out_valid),
        .out_ready(out_ready[variant]),
        .out_data (out_data),
        .count    (count),
        .full     (full),
        .empty    (empty)
    );
  end

endmodule
