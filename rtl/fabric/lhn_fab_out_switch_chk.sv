// -----------------------------------------------------------------------------
// lhn_fab_out_switch_chk.sv
// Bound assertions for lhn_fab_out_switch
// -----------------------------------------------------------------------------

module lhn_fab_out_switch_chk
  import lhn_pkg::*;
#(
    parameter int WIDTH       = 8,
    parameter int OUTPUTS     = NUM_PORTS,
    parameter int QUEUE_DEPTH = 5,
    parameter int WINDOW      = 3
) (
    input logic                                                  clk,
    input logic                                                  rst_n,
    input logic [NUM_SLICES-1:0]                                 src_valid,
    input logic [NUM_SLICES-1:0][        WIDTH-1:0]              src_data,
    input logic [NUM_SLICES-1:0][PORT_ID_WIDTH-1:0]              src_port,
    input logic [NUM_SLICES-1:0]                                 src_ready,
    input logic [   OUTPUTS-1:0]                                 dst_valid,
    input logic [   OUTPUTS-1:0][        WIDTH-1:0]              dst_data,
    input logic [   OUTPUTS-1:0]                                 dst_ready,
    input logic [NUM_SLICES-1:0][       WINDOW-1:0][OUTPUTS-1:0] head_dest,
    input logic [   OUTPUTS-1:0]                                 out_ready,
    input logic [   OUTPUTS-1:0][   NUM_SLICES-1:0]              taken
);

  // A message is in its slice queue or in the output register and its skid entry
  localparam int RefDepth = QUEUE_DEPTH + 2;
  localparam int RefCountWidth = $clog2(RefDepth + 1);
  localparam int TagDepth = 2;
  localparam int TagCountWidth = $clog2(TagDepth + 1);
  localparam int SliceIndexWidth = $clog2(NUM_SLICES);
  localparam int WaitWidth = $clog2(NUM_SLICES + 1);

  logic [NUM_SLICES-1:0] accepted;
  logic [OUTPUTS-1:0] delivered;
  logic [OUTPUTS-1:0] free_before_q;
  logic [NUM_SLICES-1:0][OUTPUTS-1:0] ref_push;
  logic [NUM_SLICES-1:0][OUTPUTS-1:0] ref_pop;
  logic [NUM_SLICES-1:0][OUTPUTS-1:0][RefCountWidth-1:0] ref_count;
  logic [NUM_SLICES-1:0][OUTPUTS-1:0][RefDepth-1:0][WIDTH-1:0] ref_entries;
  logic [OUTPUTS-1:0][TagCountWidth-1:0] tag_count;
  logic [OUTPUTS-1:0][TagDepth-1:0][SliceIndexWidth-1:0] tag_entries;
  logic [OUTPUTS-1:0][SliceIndexWidth-1:0] taken_slice;
  logic [OUTPUTS-1:0][SliceIndexWidth-1:0] tag_head;
  logic [WaitWidth-1:0] wait_q[OUTPUTS][NUM_SLICES];
  logic [OUTPUTS-1:0][NUM_SLICES-1:0] offered;
  logic [OUTPUTS-1:0] order_ok;
  logic [OUTPUTS-1:0] wait_ok;
  logic [NUM_SLICES-1:0] room_ok;

  // ---------------------------------------------------------------------------
  // Reference queues per slice and output
  // ---------------------------------------------------------------------------

  // Each output register's messages are tagged with their slice as they are
  // taken, which tells the reference queue each delivery must match
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      accepted[slice] = src_valid[slice] && src_ready[slice];
    end
    for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
      delivered[output_index]   = dst_valid[output_index] && dst_ready[output_index];
      tag_head[output_index]    = tag_entries[output_index][0];
      taken_slice[output_index] = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        offered[output_index][slice] = 1'b0;
        for (int slot = 0; slot < WINDOW; slot++) begin
          offered[output_index][slice] |= head_dest[slice][slot][output_index];
        end
        if (taken[output_index][slice]) begin
          taken_slice[output_index] |= SliceIndexWidth'(slice);
        end
        ref_push[slice][output_index] = accepted[slice] &&
                                        (src_port[slice] == PORT_ID_WIDTH'(output_index));
        ref_pop[slice][output_index]  = delivered[output_index] &&
                                        (tag_head[output_index] == SliceIndexWidth'(slice));
      end
    end
  end

  for (genvar output_index = 0; output_index < OUTPUTS; output_index++) begin : g_ref_output
    lhn_ref_queue #(
        .WIDTH(SliceIndexWidth),
        .DEPTH(TagDepth)
    ) u_tag_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (taken[output_index] != '0),
        .pop      (delivered[output_index]),
        .push_data(taken_slice[output_index]),
        .entries  (tag_entries[output_index]),
        .count    (tag_count[output_index])
    );

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_ref_slice
      lhn_ref_queue #(
          .WIDTH(WIDTH),
          .DEPTH(RefDepth)
      ) u_ref_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (ref_push[slice][output_index]),
          .pop      (ref_pop[slice][output_index]),
          .push_data(src_data[slice]),
          .entries  (ref_entries[slice][output_index]),
          .count    (ref_count[slice][output_index])
      );
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_before_q <= '0;
    end else begin
      free_before_q <= ~dst_valid | dst_ready;
    end
  end

  // Cycles an offered slice waits while its output register was free in the cycle before
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          wait_q[output_index][slice] <= '0;
        end
      end
    end else begin
      for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (!offered[output_index][slice] || taken[output_index][slice]) begin
            wait_q[output_index][slice] <= '0;
          end else if (free_before_q[output_index] &&
                       (32'(wait_q[output_index][slice]) < NUM_SLICES)) begin
            wait_q[output_index][slice] <= wait_q[output_index][slice] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
      order_ok[output_index] = (dst_valid[output_index] == (tag_count[output_index] != '0)) &&
          (!dst_valid[output_index] ||
           ((ref_count[tag_head[output_index]][output_index] != '0) &&
            (dst_data[output_index] === ref_entries[tag_head[output_index]][output_index][0])));
      wait_ok[output_index] = 1'b1;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        wait_ok[output_index] &= 32'(wait_q[output_index][slice]) < NUM_SLICES;
      end
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      room_ok[slice] = 1'b1;
      for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
        room_ok[slice] &= (32'(ref_count[slice][output_index])
                           + 32'(ref_push[slice][output_index])
                           - 32'(ref_pop[slice][output_index])) <= RefDepth;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  // Each output must deliver a slice's messages to it in the order the slice
  // sent them, none lost or repeated. A slice offering a message must be
  // taken within NUM_SLICES - 1 cycles in which the output register was free.
  always @(posedge clk) begin
    if (rst_n) begin
      a_delivery_order :
      assert (&order_ok)
      else $error("switch output %b disagrees with the messages sent to it", order_ok);

      a_delivery_room :
      assert (&room_ok)
      else $error("switch holds more messages than its queues, slices %b", room_ok);

      a_wait_bound :
      assert (&wait_ok)
      else $error("switch slice waited %0d free cycles or more, outputs %b", NUM_SLICES, wait_ok);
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
  else $error("switch output %b disagrees with the messages sent to it", order_ok);

  a_delivery_room_sva :
  assert property (&room_ok)
  else $error("switch holds more messages than its queues, slices %b", room_ok);

  a_wait_bound_sva :
  assert property (&wait_ok)
  else $error("switch slice waited %0d free cycles or more, outputs %b", NUM_SLICES, wait_ok);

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
`endif

endmodule

bind lhn_fab_out_switch lhn_fab_out_switch_chk #(
    .WIDTH      (WIDTH),
    .OUTPUTS    (OUTPUTS),
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .WINDOW     (WINDOW)
) u_lhn_fab_out_switch_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .src_valid(src_valid),
    .src_data (src_data),
    .src_port (src_port),
    .src_ready(src_ready),
    .dst_valid(dst_valid),
    .dst_data (dst_data),
    .dst_ready(dst_ready),
    .head_dest(head_dest),
    .out_ready(out_ready),
    .taken    (taken)
);
