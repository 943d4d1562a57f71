// -----------------------------------------------------------------------------
// lhn_fab_req_switch_chk.sv
// Bound assertions for lhn_fab_req_switch
// -----------------------------------------------------------------------------

module lhn_fab_req_switch_chk
  import lhn_pkg::*;
#(
    parameter int PORTS  = NUM_PORTS,
    parameter int SLICES = NUM_SLICES
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic         [ PORTS-1:0][SLICES-1:0] port_fab_req_valid,
    input lhn_req_msg_t [ PORTS-1:0][SLICES-1:0] port_fab_req,
    input logic         [ PORTS-1:0][SLICES-1:0] fab_port_req_ready,
    input logic         [SLICES-1:0]             fab_slc_req_valid,
    input lhn_req_msg_t [SLICES-1:0]             fab_slc_req,
    input logic         [SLICES-1:0]             slc_fab_req_ready,
    input logic         [SLICES-1:0][ PORTS-1:0] head_valid,
    input lhn_req_msg_t [SLICES-1:0][ PORTS-1:0] head,
    input logic         [SLICES-1:0][ PORTS-1:0] head_pop,
    input logic         [SLICES-1:0]             out_ready
);

  // Each port's head register and spare entry, and each slice's output
  // register and skid entry, hold two messages
  localparam int StageDepth = 2;
  localparam int CountWidth = $clog2(StageDepth + 1);
  localparam int WaitBound = 2 * (PORTS - 1);
  localparam int WaitWidth = $clog2(WaitBound + 2);
  localparam int AheadWidth = $clog2(WaitBound + 1);

  // A proof drives some fields and holds the rest constant. It compares only
  // the fields it drives, so that the registers of the rest drop out.
`ifdef LHN_REQ_KEY_MASK
  localparam lhn_req_msg_t KeyMask = `LHN_REQ_KEY_MASK;
`else
  localparam lhn_req_msg_t KeyMask = '1;
`endif

  function automatic logic same_request(input lhn_req_msg_t a, input lhn_req_msg_t b);
    return ((a ^ b) & KeyMask) == '0;
  endfunction

  // Arbitration rank: stamp, then port
  function automatic logic ranks_ahead(input logic [STAMP_WIDTH-1:0] stamp, input int port,
                                       input logic [STAMP_WIDTH-1:0] other_stamp,
                                       input int other_port);
    return stamp_older(stamp, other_stamp) || ((stamp == other_stamp) && (port < other_port));
  endfunction

  logic         [   SLICES-1:0][     PORTS-1:0]                 accepted;
  logic         [   SLICES-1:0][     PORTS-1:0]                 late_older;
  logic         [   SLICES-1:0][     PORTS-1:0]                 source_ok;
  logic         [   SLICES-1:0][     PORTS-1:0][CountWidth-1:0] head_count;
  lhn_req_msg_t [   SLICES-1:0][     PORTS-1:0][StageDepth-1:0] head_entries;
  logic         [   SLICES-1:0]                                 slice_pop;
  lhn_req_msg_t [   SLICES-1:0]                                 popped;
  logic         [   SLICES-1:0]                                 delivered;
  logic         [   SLICES-1:0][CountWidth-1:0]                 out_count;
  lhn_req_msg_t [   SLICES-1:0][StageDepth-1:0]                 out_entries;
  logic         [WaitWidth-1:0]                                 wait_q       [SLICES][PORTS];
  logic         [   SLICES-1:0][     PORTS-1:0][AheadWidth-1:0] ahead_count;
  logic         [   SLICES-1:0]                                 head_ok;
  logic         [   SLICES-1:0]                                 pop_ok;
  logic         [   SLICES-1:0]                                 out_ok;
  logic         [   SLICES-1:0]                                 routed_ok;
  logic         [   SLICES-1:0]                                 oldest_ok;
  logic         [   SLICES-1:0]                                 wait_ok;
  logic         [   SLICES-1:0]                                 ahead_ok;

  // ---------------------------------------------------------------------------
  // Reference head queues per port and slice
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      slice_pop[slice] = head_pop[slice] != '0;
      popped[slice]    = '0;
      delivered[slice] = fab_slc_req_valid[slice] && slc_fab_req_ready[slice];
      for (int port = 0; port < PORTS; port++) begin
        accepted[slice][port] = port_fab_req_valid[port][slice] && fab_port_req_ready[port][slice];
        source_ok[slice][port] = !port_fab_req_valid[port][slice]
                               || (32'(port_fab_req[port][slice].src_port) == port);
        if (head_pop[slice][port]) begin
          popped[slice] = popped[slice] | head[slice][port];
        end
      end
    end
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_head_slice
    for (genvar port = 0; port < PORTS; port++) begin : g_head_port
      lhn_ref_queue #(
          .WIDTH($bits(lhn_req_msg_t)),
          .DEPTH(StageDepth)
      ) u_head_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .push     (accepted[slice][port]),
          .pop      (head_pop[slice][port]),
          .push_data(port_fab_req[port][slice]),
          .entries  (head_entries[slice][port]),
          .count    (head_count[slice][port])
      );
    end
  end

  // ---------------------------------------------------------------------------
  // Reference output queues per slice
  // ---------------------------------------------------------------------------

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_out_slice
    lhn_ref_queue #(
        .WIDTH($bits(lhn_req_msg_t)),
        .DEPTH(StageDepth)
    ) u_out_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (slice_pop[slice]),
        .pop      (delivered[slice]),
        .push_data(popped[slice]),
        .entries  (out_entries[slice]),
        .count    (out_count[slice])
    );
  end

  // ---------------------------------------------------------------------------
  // Head wait
  // ---------------------------------------------------------------------------

  // A message taken from another port that ranks ahead of a waiting head
  // restarts its count, so the bound holds for any stamps
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int port = 0; port < PORTS; port++) begin
        late_older[slice][port] = 1'b0;
        for (int other = 0; other < PORTS; other++) begin
          if ((other != port) && accepted[slice][other] && ranks_ahead(
                  port_fab_req[other][slice].stamp, other, head[slice][port].stamp, port
              )) begin
            late_older[slice][port] = 1'b1;
          end
        end
      end
    end
  end

  // Messages queued at other ports that rank ahead of each head
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int port = 0; port < PORTS; port++) begin
        ahead_count[slice][port] = '0;
        for (int other = 0; other < PORTS; other++) begin
          for (int slot = 0; slot < StageDepth; slot++) begin
            if ((other != port) && (slot < 32'(head_count[slice][other])) && ranks_ahead(
                    head_entries[slice][other][slot].stamp, other, head[slice][port].stamp, port
                )) begin
              ahead_count[slice][port] = ahead_count[slice][port] + 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int port = 0; port < PORTS; port++) begin
          wait_q[slice][port] <= '0;
        end
      end
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        for (int port = 0; port < PORTS; port++) begin
          if (!head_valid[slice][port] || head_pop[slice][port] || late_older[slice][port]) begin
            wait_q[slice][port] <= '0;
          end else if (out_ready[slice] && (32'(wait_q[slice][port]) <= WaitBound)) begin
            wait_q[slice][port] <= wait_q[slice][port] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks per slice
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      head_ok[slice] = 1'b1;
      oldest_ok[slice] = 1'b1;
      wait_ok[slice] = 1'b1;
      ahead_ok[slice] = 1'b1;
      pop_ok[slice] = ((head_pop[slice] & (head_pop[slice] - 1'b1)) == '0)
                    && ((head_pop[slice] & ~head_valid[slice]) == '0);
      out_ok[slice] = (fab_slc_req_valid[slice] == (out_count[slice] != '0))
                    && (!fab_slc_req_valid[slice] || same_request(fab_slc_req[slice],
                                                                  out_entries[slice][0])) &&
          (32'(out_count[slice]) + 32'(slice_pop[slice]) - 32'(delivered[slice]) <= StageDepth);
      routed_ok[slice] = !fab_slc_req_valid[slice] ||
          (slice_of(fab_slc_req[slice].req.addr) == SLICE_ID_WIDTH'(slice));
      for (int port = 0; port < PORTS; port++) begin
        head_ok[slice] &= (head_valid[slice][port] == (head_count[slice][port] != '0))
                        && (!head_valid[slice][port]
                            || same_request(
            head[slice][port], head_entries[slice][port][0]
        )) && (32'(head_count[slice][port]) + 32'(accepted[slice][port]) -
               32'(head_pop[slice][port]) <= StageDepth);
        wait_ok[slice] &= 32'(wait_q[slice][port]) <= WaitBound;
        ahead_ok[slice] &= head_valid[slice][port] ?
            (32'(wait_q[slice][port]) + 32'(ahead_count[slice][port]) <= WaitBound) :
            (wait_q[slice][port] == '0);
        for (int other = 0; other < PORTS; other++) begin
          if ((other != port) && head_pop[slice][port] && head_valid[slice][other]) begin
            oldest_ok[slice] &= !stamp_older(head[slice][other].stamp, head[slice][port].stamp) &&
                ((head[slice][other].stamp != head[slice][port].stamp) || (other > port));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  // Each port's head register holds that port's oldest message to the slice
  // not yet taken, at most one head is taken per cycle, and the slice's
  // output register carries the heads taken, in the order taken. So every
  // message accepted leaves once, and each port's messages to a slice leave
  // in the order accepted. A head that no later message ranks ahead of is
  // taken within 2 (PORTS - 1) cycles in which its slice's output register
  // has room.
  //
  // A head's count plus the messages queued at other ports that rank ahead
  // of it never passes the bound. Every cycle counted takes one of those
  // messages, and a later one that ranks ahead restarts the count. This is
  // the invariant that lets induction prove the bound.
  always @(posedge clk) begin
    if (rst_n) begin
      a_head_order :
      assert (&head_ok)
      else $error("request switch head disagrees with its port's messages, slices %b", head_ok);

      a_pop_single :
      assert (&pop_ok)
      else $error("request switch took several or empty heads, slices %b", pop_ok);

      a_out_order :
      assert (&out_ok)
      else $error("request switch output disagrees with the heads taken, slices %b", out_ok);

      a_routed_now :
      assert (&routed_ok)
      else $error("request switch routed a request to a slice it does not hash to, %b", routed_ok);

      a_oldest_now :
      assert (&oldest_ok)
      else $error("request switch took a head ahead of an older one, slices %b", oldest_ok);

      a_wait_bound :
      assert (&wait_ok)
      else $error("request head waited more than %0d free cycles, slices %b", WaitBound, wait_ok);

      a_wait_ahead :
      assert (&ahead_ok)
      else
        $error("request head wait and the messages ahead pass %0d, slices %b", WaitBound, ahead_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
  // Last request handed to each slice, in acceptance order
  logic         [SLICES-1:0] last_valid_q;
  lhn_req_msg_t [SLICES-1:0] last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if (fab_slc_req_valid[slice] && slc_fab_req_ready[slice]) begin
          last_valid_q[slice] <= 1'b1;
          last_q[slice]       <= fab_slc_req[slice];
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_head_order_sva :
  assert property (&head_ok)
  else $error("request switch head disagrees with its port's messages, slices %b", head_ok);

  a_out_order_sva :
  assert property (&out_ok)
  else $error("request switch output disagrees with the heads taken, slices %b", out_ok);

  a_wait_bound_sva :
  assert property (&wait_ok)
  else $error("request head waited more than %0d free cycles, slices %b", WaitBound, wait_ok);

  a_wait_ahead_sva :
  assert property (&ahead_ok)
  else $error("request head wait and the messages ahead pass %0d, slices %b", WaitBound, ahead_ok);

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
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
    a_oldest :
    assert property (oldest_ok[slice])
    else $error("slice %0d took a head ahead of an older one", slice);

    a_out_stable :
    assert property (fab_slc_req_valid[slice] && !slc_fab_req_ready[slice]
                     |=> fab_slc_req_valid[slice] && $stable(
        fab_slc_req[slice]
    ))
    else $error("request to slice %0d changed while stalled", slice);

    a_routed :
    assert property (routed_ok[slice])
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

    for (genvar port = 0; port < PORTS; port++) begin : g_port
      a_head_stable :
      assert property (port_fab_req_valid[port][slice] && !fab_port_req_ready[port][slice]
                       |=> port_fab_req_valid[port][slice]
                           && $stable(
          port_fab_req[port][slice]
      ))
      else $error("port %0d head for slice %0d changed while waiting", port, slice);

      a_source_named :
      assert property (source_ok[slice][port])
      else $error("port %0d sent a request for slice %0d naming another port", port, slice);
    end
  end
`endif

endmodule

bind lhn_fab_req_switch lhn_fab_req_switch_chk #(
    .PORTS (PORTS),
    .SLICES(SLICES)
) u_lhn_fab_req_switch_chk (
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
