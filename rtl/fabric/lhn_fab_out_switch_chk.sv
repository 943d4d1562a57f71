// -----------------------------------------------------------------------------
// lhn_fab_out_switch_chk.sv
// Bound assertions for lhn_fab_out_switch
// -----------------------------------------------------------------------------

module lhn_fab_out_switch_chk
  import lhn_pkg::*;
#(
    parameter int OUTPUTS = NUM_PORTS,
    parameter int WINDOW  = 3
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic [NUM_SLICES-1:0]                                 src_valid,
    input logic [NUM_SLICES-1:0][PORT_ID_WIDTH-1:0]              src_port,
    input logic [NUM_SLICES-1:0][       WINDOW-1:0][OUTPUTS-1:0] head_dest,
    input logic [   OUTPUTS-1:0]                                 out_ready,
    input logic [   OUTPUTS-1:0][   NUM_SLICES-1:0]              taken
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    a_port_in_range :
    assert property (src_valid[slice] |-> src_port[slice] < PORT_ID_WIDTH'(OUTPUTS))
    else $error("slice %0d sent to port %0d, which does not exist", slice, src_port[slice]);
  end

  for (genvar output_index = 0; output_index < OUTPUTS; output_index++) begin : g_output
    logic [NUM_SLICES-1:0] wanted;

    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        wanted[slice] = 1'b0;
        for (int slot = 0; slot < WINDOW; slot++) begin
          wanted[slice] = wanted[slice] || head_dest[slice][slot][output_index];
        end
      end
    end

    a_take_onehot :
    assert property ($onehot0(taken[output_index]))
    else $error("output %0d took several messages in one cycle", output_index);

    // Nothing but this class's own output register holds a waiting message back
    a_work_conserving :
    assert property ((wanted != '0) && out_ready[output_index] |-> taken[output_index] != '0)
    else $error("output %0d register was free but no message moved", output_index);

    a_taken_wanted :
    assert property ((taken[output_index] & ~wanted) == '0)
    else $error("output %0d took a message from a slice that offered none", output_index);
  end

endmodule

bind lhn_fab_out_switch lhn_fab_out_switch_chk #(
    .OUTPUTS(OUTPUTS),
    .WINDOW (WINDOW)
) u_lhn_fab_out_switch_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .src_valid(src_valid),
    .src_port (src_port),
    .head_dest(head_dest),
    .out_ready(out_ready),
    .taken    (taken)
);
