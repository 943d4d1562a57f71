// -----------------------------------------------------------------------------
// lhn_fab_out_switch.sv
// Slice-to-port switch with per-output round-robin
// -----------------------------------------------------------------------------

module lhn_fab_out_switch
  import lhn_pkg::*;
#(
    parameter int WIDTH       = 8,
    parameter int OUTPUTS     = NUM_PORTS,
    parameter int QUEUE_DEPTH = 4,
    parameter int WINDOW      = 2
) (
    input logic clk,
    input logic rst_n,

    // Slices
    input  logic [NUM_SLICES-1:0]                    src_valid,
    input  logic [NUM_SLICES-1:0][        WIDTH-1:0] src_data,
    input  logic [NUM_SLICES-1:0][PORT_ID_WIDTH-1:0] src_port,
    output logic [NUM_SLICES-1:0]                    src_ready,

    // Ports
    output logic [OUTPUTS-1:0]            dst_valid,
    output logic [OUTPUTS-1:0][WIDTH-1:0] dst_data,
    input  logic [OUTPUTS-1:0]            dst_ready
);

  localparam int SliceIndexWidth = $clog2(NUM_SLICES);
  localparam int WindowIndexWidth = (WINDOW > 1) ? $clog2(WINDOW) : 1;

  logic [NUM_SLICES-1:0][    WINDOW-1:0][  WIDTH-1:0] head_data;
  logic [NUM_SLICES-1:0][    WINDOW-1:0][OUTPUTS-1:0] head_dest;
  logic [NUM_SLICES-1:0][    WINDOW-1:0]              head_pop;
  logic [   OUTPUTS-1:0][NUM_SLICES-1:0]              grant;
  logic [   OUTPUTS-1:0][NUM_SLICES-1:0]              taken;

  // ---------------------------------------------------------------------------
  // Slice queues
  // ---------------------------------------------------------------------------

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [OUTPUTS-1:0] dest;

    always_comb begin
      for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
        dest[output_index] = src_port[slice] == PORT_ID_WIDTH'(output_index);
      end
    end

    lhn_fab_out_queue #(
        .WIDTH  (WIDTH),
        .OUTPUTS(OUTPUTS),
        .DEPTH  (QUEUE_DEPTH),
        .WINDOW (WINDOW)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (src_valid[slice]),
        .in_ready (src_ready[slice]),
        .in_data  (src_data[slice]),
        .in_dest  (dest),
        .head_data(head_data[slice]),
        .head_dest(head_dest[slice]),
        .head_pop (head_pop[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Output arbitration
  // ---------------------------------------------------------------------------

  // Each slice offers at most one window entry to an output
  for (genvar output_index = 0; output_index < OUTPUTS; output_index++) begin : g_output
    logic [     NUM_SLICES-1:0]                       request;
    logic [     NUM_SLICES-1:0][WindowIndexWidth-1:0] position;
    logic [SliceIndexWidth-1:0]                       grant_index;

    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        request[slice]  = 1'b0;
        position[slice] = '0;
        for (int slot = 0; slot < WINDOW; slot++) begin
          if (head_dest[slice][slot][output_index]) begin
            request[slice]  = 1'b1;
            position[slice] = WindowIndexWidth'(slot);
          end
        end
      end
    end

    lhn_rr_arb #(
        .N(NUM_SLICES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .accept     (dst_ready[output_index]),
        .grant      (grant[output_index]),
        .grant_valid(dst_valid[output_index]),
        .grant_index(grant_index)
    );

    assign dst_data[output_index] = head_data[grant_index][position[grant_index]];
    assign taken[output_index]    = dst_ready[output_index] ? grant[output_index] : '0;
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        head_pop[slice][slot] = 1'b0;
        for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
          if (taken[output_index][slice] && head_dest[slice][slot][output_index]) begin
            head_pop[slice][slot] = 1'b1;
          end
        end
      end
    end
  end

endmodule
