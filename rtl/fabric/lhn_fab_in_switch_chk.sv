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

  // The output register and its skid entry hold a slice's messages in flight
  localparam int ModelDepth = 2;
  localparam int ModelCountWidth = $clog2(ModelDepth + 1);
  localparam int WaitWidth = $clog2(SOURCES + 1);

  logic [NUM_SLICES-1:0][        SOURCES-1:0]            slice_request;
  logic [NUM_SLICES-1:0][        SOURCES-1:0]            slice_taken;
  logic [NUM_SLICES-1:0][          WIDTH-1:0]            taken_data;
  logic [NUM_SLICES-1:0]                                 delivered;
  logic [NUM_SLICES-1:0]                                 free_before_q;
  logic [NUM_SLICES-1:0][ModelCountWidth-1:0]            model_count;
  logic [NUM_SLICES-1:0][     ModelDepth-1:0][WIDTH-1:0] model_entries;
  logic [ WaitWidth-1:0]                                 wait_q        [NUM_SLICES][SOURCES];
  logic [NUM_SLICES-1:0]                                 order_ok;
  logic [NUM_SLICES-1:0]                                 room_ok;
  logic [NUM_SLICES-1:0]                                 take_ok;
  logic [NUM_SLICES-1:0]                                 wait_ok;

  // ---------------------------------------------------------------------------
  // Reference queues in acceptance order
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      taken_data[slice] = '0;
      for (int source = 0; source < SOURCES; source++) begin
        slice_request[slice][source] = src_valid[source] &&
                                       (src_slice[source] == SLICE_ID_WIDTH'(slice));
        slice_taken[slice][source] = slice_request[slice][source] && src_ready[source];
        if (slice_taken[slice][source]) begin
          taken_data[slice] = taken_data[slice] | src_data[source];
        end
      end
      delivered[slice] = dst_valid[slice] && dst_ready[slice];
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_model_slice
    lhn_ref_queue #(
        .WIDTH(WIDTH),
        .DEPTH(ModelDepth)
    ) u_model_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (slice_taken[slice] != '0),
        .pop      (delivered[slice]),
        .push_data(taken_data[slice]),
        .entries  (model_entries[slice]),
        .count    (model_count[slice])
    );
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_before_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        free_before_q[slice] <= !dst_valid[slice] || dst_ready[slice];
      end
    end
  end

  // Cycles a head waits while its slice's output was free in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < SOURCES; source++) begin
          wait_q[slice][source] <= '0;
        end
      end
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < SOURCES; source++) begin
          if (!slice_request[slice][source] || slice_taken[slice][source]) begin
            wait_q[slice][source] <= '0;
          end else if (free_before_q[slice] && (32'(wait_q[slice][source]) < SOURCES)) begin
            wait_q[slice][source] <= wait_q[slice][source] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      order_ok[slice] = (dst_valid[slice] == (model_count[slice] != '0)) &&
                        (!dst_valid[slice] || (dst_data[slice] === model_entries[slice][0]));
      room_ok[slice]  = (32'(model_count[slice]) + 32'(slice_taken[slice] != '0)
                         - 32'(delivered[slice])) <= ModelDepth;
      take_ok[slice] = ((slice_taken[slice] & (slice_taken[slice] - 1'b1)) == '0);
      wait_ok[slice] = 1'b1;
      for (int source = 0; source < SOURCES; source++) begin
        wait_ok[slice] &= 32'(wait_q[slice][source]) < SOURCES;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  // A slice's output must carry exactly the messages taken for it, in the
  // order taken, so none is lost, repeated or reordered. A head must be
  // taken within SOURCES - 1 cycles in which its slice's output was free.
  always @(posedge clk) begin
    if (rst_n) begin
      a_delivery_order :
      assert (&order_ok)
      else $error("switch output %b disagrees with the messages taken", order_ok);

      a_delivery_room :
      assert (&room_ok)
      else $error("switch took a message with its output full, slices %b", room_ok);

      a_take_single :
      assert (&take_ok)
      else $error("switch took several messages for one slice, slices %b", take_ok);

      a_wait_bound :
      assert (&wait_ok)
      else $error("switch head waited %0d free cycles or more, slices %b", SOURCES, wait_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_delivery_order_sva :
  assert property (&order_ok)
  else $error("switch output %b disagrees with the messages taken", order_ok);

  a_delivery_room_sva :
  assert property (&room_ok)
  else $error("switch took a message with its output full, slices %b", room_ok);

  a_wait_bound_sva :
  assert property (&wait_ok)
  else $error("switch head waited %0d free cycles or more, slices %b", SOURCES, wait_ok);

  a_ready_valid :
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
`endif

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
