// -----------------------------------------------------------------------------
// lhn_fab_in_switch_chk.sv
// Bound assertions for lhn_fab_in_switch
// -----------------------------------------------------------------------------

module lhn_fab_in_switch_chk
  import lhn_pkg::*;
#(
    parameter int SOURCES = NUM_PORTS,
    parameter int WIDTH   = 8
) (
    input logic                                      clk,
    input logic                                      rst_n,
    input logic [   SOURCES-1:0]                     src_valid,
    input logic [   SOURCES-1:0][         WIDTH-1:0] src_data,
    input logic [   SOURCES-1:0][SLICE_ID_WIDTH-1:0] src_slice,
    input logic [   SOURCES-1:0]                     src_ready,
    input logic [NUM_SLICES-1:0]                     dst_valid,
    input logic [NUM_SLICES-1:0][         WIDTH-1:0] dst_data,
    input logic [NUM_SLICES-1:0]                     dst_ready,
    input logic [NUM_SLICES-1:0]                     skid_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_ready_valid :
  assert property ((src_ready & ~src_valid) == '0)
  else $error("switch took an empty source");

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [SOURCES-1:0] request;
    logic [SOURCES-1:0] taken;

    always_comb begin
      for (int source = 0; source < SOURCES; source++) begin
        request[source] = src_valid[source] && (src_slice[source] == SLICE_ID_WIDTH'(slice));
        taken[source]   = request[source] && src_ready[source];
      end
    end

    a_take_onehot :
    assert property ($onehot0(taken))
    else $error("slice %0d took several messages in one cycle", slice);

    // Nothing but this class's own output register holds a waiting message back
    a_work_conserving :
    assert property ((request != '0) && skid_ready[slice] |-> taken != '0)
    else $error("slice %0d output was free but no message moved", slice);

    a_out_stable :
    assert property (dst_valid[slice] && !dst_ready[slice] |=> dst_valid[slice] && $stable(
        dst_data[slice]
    ))
    else $error("message to slice %0d changed while stalled", slice);
  end

  for (genvar source = 0; source < SOURCES; source++) begin : g_source
    a_head_stable :
    assert property (src_valid[source] && !src_ready[source] |=> src_valid[source] && $stable(
        src_data[source]
    ))
    else $error("source %0d head changed while waiting", source);
  end

endmodule

bind lhn_fab_in_switch lhn_fab_in_switch_chk #(
    .SOURCES(SOURCES),
    .WIDTH  (WIDTH)
) u_lhn_fab_in_switch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .src_valid (src_valid),
    .src_data  (src_data),
    .src_slice (src_slice),
    .src_ready (src_ready),
    .dst_valid (dst_valid),
    .dst_data  (dst_data),
    .dst_ready (dst_ready),
    .skid_ready(skid_ready)
);
