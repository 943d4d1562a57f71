// -----------------------------------------------------------------------------
// lhn_fab_req_switch_chk.sv
// Bound assertions for lhn_fab_req_switch
// -----------------------------------------------------------------------------

module lhn_fab_req_switch_chk
  import lhn_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic         [ NUM_PORTS-1:0][NUM_SLICES-1:0] port_fab_req_valid,
    input lhn_req_msg_t [ NUM_PORTS-1:0][NUM_SLICES-1:0] port_fab_req,
    input logic         [ NUM_PORTS-1:0][NUM_SLICES-1:0] fab_port_req_ready,
    input logic         [NUM_SLICES-1:0]                 fab_slc_req_valid,
    input lhn_req_msg_t [NUM_SLICES-1:0]                 fab_slc_req,
    input logic         [NUM_SLICES-1:0]                 slc_fab_req_ready,
    input logic         [NUM_SLICES-1:0][ NUM_PORTS-1:0] head_valid,
    input lhn_req_msg_t [NUM_SLICES-1:0][ NUM_PORTS-1:0] head,
    input logic         [NUM_SLICES-1:0][ NUM_PORTS-1:0] head_pop,
    input logic         [NUM_SLICES-1:0]                 out_ready
);

  // Last request handed to each slice, in acceptance order
  logic         [NUM_SLICES-1:0] last_valid_q;
  lhn_req_msg_t [NUM_SLICES-1:0] last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (fab_slc_req_valid[slice] && slc_fab_req_ready[slice]) begin
          last_valid_q[slice] <= 1'b1;
          last_q[slice]       <= fab_slc_req[slice];
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    a_pop_onehot :
    assert property ($onehot0(head_pop[slice]))
    else $error("slice %0d took several heads in one cycle", slice);

    a_pop_valid :
    assert property ((head_pop[slice] & ~head_valid[slice]) == '0)
    else $error("slice %0d took an empty head", slice);

    // Nothing but the output register holds a waiting head back
    a_work_conserving :
    assert property ((head_valid[slice] != '0) && out_ready[slice] |-> head_pop[slice] != '0)
    else $error("slice %0d output was free but no head moved", slice);

    // The head taken is at least as old as every other registered head
    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_oldest
      for (genvar other = 0; other < NUM_PORTS; other++) begin : g_other
        if (other != port) begin : g_pair
          a_oldest :
          assert property (head_pop[slice][port] && head_valid[slice][other] |-> !stamp_older(
              head[slice][other].stamp, head[slice][port].stamp
          ) && ((head[slice][other].stamp != head[slice][port].stamp) || (other > port)))
          else $error("slice %0d took port %0d ahead of older port %0d", slice, port, other);
        end
      end
    end

    a_out_stable :
    assert property (fab_slc_req_valid[slice] && !slc_fab_req_ready[slice]
                     |=> fab_slc_req_valid[slice] && $stable(
        fab_slc_req[slice]
    ))
    else $error("request to slice %0d changed while stalled", slice);

    a_routed :
    assert property (fab_slc_req_valid[slice] |-> slice_of(
        fab_slc_req[slice].req.addr
    ) == SLICE_ID_WIDTH'(slice))
    else $error("request routed to slice %0d hashes elsewhere", slice);

    // Acceptance order: stamp, then port
    a_order :
    assert property (fab_slc_req_valid[slice] && slc_fab_req_ready[slice] && last_valid_q[slice]
                     |-> !stamp_older(
        fab_slc_req[slice].stamp, last_q[slice].stamp
    ) && ((fab_slc_req[slice].stamp != last_q[slice].stamp) ||
          (fab_slc_req[slice].src_port > last_q[slice].src_port)))
    else
      $error(
          "slice %0d got stamp %0d port %0d after stamp %0d port %0d",
          slice,
          fab_slc_req[slice].stamp,
          fab_slc_req[slice].src_port,
          last_q[slice].stamp,
          last_q[slice].src_port
      );

    for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
      a_head_stable :
      assert property (port_fab_req_valid[port][slice] && !fab_port_req_ready[port][slice]
                       |=> port_fab_req_valid[port][slice]
                           && $stable(
          port_fab_req[port][slice]
      ))
      else $error("port %0d head for slice %0d changed while waiting", port, slice);
    end
  end

endmodule

bind lhn_fab_req_switch lhn_fab_req_switch_chk u_lhn_fab_req_switch_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .port_fab_req_valid(port_fab_req_valid),
    .port_fab_req      (port_fab_req),
    .fab_port_req_ready(fab_port_req_ready),
    .fab_slc_req_valid (fab_slc_req_valid),
    .fab_slc_req       (fab_slc_req),
    .slc_fab_req_ready (slc_fab_req_ready),
    .head_valid        (head_valid),
    .head              (head),
    .head_pop          (head_pop),
    .out_ready         (out_ready)
);
