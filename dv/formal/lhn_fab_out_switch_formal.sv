// -----------------------------------------------------------------------------
// lhn_fab_out_switch_formal.sv
// Formal harness for the slice-to-port switch
// -----------------------------------------------------------------------------

module lhn_fab_out_switch_formal
  import lhn_pkg::*;
#(
    parameter int WIDTH       = 1,
    parameter int OUTPUTS     = 2,
    parameter int QUEUE_DEPTH = 3,
    parameter int WINDOW      = 2,
    parameter int SENDERS     = 2
) (
    input logic                                     clk,
    input logic                                     rst_n,
    input logic [NUM_SLICES-1:0]                    src_valid,
    input logic [NUM_SLICES-1:0][        WIDTH-1:0] src_data,
    input logic [NUM_SLICES-1:0][PORT_ID_WIDTH-1:0] src_port,
    input logic [   OUTPUTS-1:0]                    dst_ready
);

  logic                                     first_cycle_q = 1'b1;
  logic [NUM_SLICES-1:0]                    src_ready;
  logic [   OUTPUTS-1:0]                    dst_valid;
  logic [   OUTPUTS-1:0][        WIDTH-1:0] dst_data;
  logic [NUM_SLICES-1:0]                    held_q;
  logic [NUM_SLICES-1:0][        WIDTH-1:0] held_data_q;
  logic [NUM_SLICES-1:0][PORT_ID_WIDTH-1:0] held_port_q;

  lhn_fab_out_switch #(
      .WIDTH      (WIDTH),
      .OUTPUTS    (OUTPUTS),
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .WINDOW     (WINDOW)
  ) u_switch (
      .clk      (clk),
      .rst_n    (rst_n),
      .src_valid(src_valid),
      .src_data (src_data),
      .src_port (src_port),
      .src_ready(src_ready),
      .dst_valid(dst_valid),
      .dst_data (dst_data),
      .dst_ready(dst_ready)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Messages left waiting in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= src_valid & ~src_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_data_q <= src_data;
    held_port_q <= src_port;
  end

  // Only the first slices send. A slice names an existing port and holds its
  // message until taken.
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (slice >= SENDERS) begin
          assume (!src_valid[slice]);
        end
        if (src_valid[slice]) begin
          assume (32'(src_port[slice]) < OUTPUTS);
        end
        if (held_q[slice]) begin
          assume (src_valid[slice]);
          assume (src_data[slice] == held_data_q[slice]);
          assume (src_port[slice] == held_port_q[slice]);
        end
      end
    end
  end

endmodule
