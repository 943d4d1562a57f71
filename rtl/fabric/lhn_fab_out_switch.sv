// -----------------------------------------------------------------------------
// lhn_fab_out_switch.sv
// Slice-to-port switch with per-output round-robin
// -----------------------------------------------------------------------------

module lhn_fab_out_switch
  import lhn_pkg::*;
#(
    parameter int WIDTH       = 8,
    parameter int OUTPUTS     = NUM_PORTS,
    parameter int QUEUE_DEPTH = 5,
    parameter int WINDOW      = 3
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

  // The arbiter's index output is left open, the one-hot grant selects the data
  /* verilator lint_off PINCONNECTEMPTY */

  logic [NUM_SLICES-1:0][    WINDOW-1:0][  WIDTH-1:0] head_data;
  logic [NUM_SLICES-1:0][    WINDOW-1:0][OUTPUTS-1:0] head_dest;
  logic [NUM_SLICES-1:0][    WINDOW-1:0]              head_take;
  logic [   OUTPUTS-1:0][NUM_SLICES-1:0]              grant;
  logic [   OUTPUTS-1:0][NUM_SLICES-1:0]              taken;
  logic [   OUTPUTS-1:0]                              out_ready;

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
        .head_take(head_take[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Output arbitration and registers
  // ---------------------------------------------------------------------------

  // Each slice offers at most one window entry to an output. The output
  // register with its skid entry gives a ready taken from flops, so no queue
  // waits on a port's ready in the same cycle.
  for (genvar output_index = 0; output_index < OUTPUTS; output_index++) begin : g_output
    logic [NUM_SLICES-1:0] request;
    logic                  grant_valid;
    logic [     WIDTH-1:0] grant_data;

    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        request[slice] = 1'b0;
        for (int slot = 0; slot < WINDOW; slot++) begin
          request[slice] = request[slice] || head_dest[slice][slot][output_index];
        end
      end
    end

    lhn_rr_arb #(
        .N(NUM_SLICES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .accept     (out_ready[output_index]),
        .grant      (grant[output_index]),
        .grant_valid(grant_valid),
        .grant_index()
    );

    // One-hot AND-OR select of the granted window entry
    always_comb begin
      grant_data = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int slot = 0; slot < WINDOW; slot++) begin
          grant_data = grant_data | (head_data[slice][slot]
                                     & {WIDTH{grant[output_index][slice]
                                              && head_dest[slice][slot][output_index]}});
        end
      end
    end

    assign taken[output_index] = out_ready[output_index] ? grant[output_index] : '0;

    lhn_skid #(
        .WIDTH(WIDTH)
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (grant_valid),
        .in_ready (out_ready[output_index]),
        .in_data  (grant_data),
        .out_valid(dst_valid[output_index]),
        .out_ready(dst_ready[output_index]),
        .out_data (dst_data[output_index])
    );
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int slot = 0; slot < WINDOW; slot++) begin
        head_take[slice][slot] = 1'b0;
        for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
          if (taken[output_index][slice] && head_dest[slice][slot][output_index]) begin
            head_take[slice][slot] = 1'b1;
          end
        end
      end
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
