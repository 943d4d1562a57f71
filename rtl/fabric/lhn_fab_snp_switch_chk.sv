// -----------------------------------------------------------------------------
// lhn_fab_snp_switch_chk.sv
// Bound assertions for lhn_fab_snp_switch
// -----------------------------------------------------------------------------

module lhn_fab_snp_switch_chk
  import lhn_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2,
    parameter int PORTS       = NUM_REQ_PORTS,
    parameter int SLICES      = NUM_SLICES
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic         [SLICES-1:0]            slc_fab_snp_valid,
    input lhn_snp_msg_t [SLICES-1:0]            slc_fab_snp,
    input logic         [SLICES-1:0]            fab_slc_snp_ready,
    input logic         [ PORTS-1:0]            fab_port_snp_valid,
    input lhn_snp_t     [ PORTS-1:0]            fab_port_snp,
    input logic         [ PORTS-1:0]            port_fab_snp_ready,
    input logic         [SLICES-1:0]            head_valid,
    input lhn_snp_msg_t [SLICES-1:0]            head,
    input logic         [SLICES-1:0]            head_pop,
    input logic         [SLICES-1:0][PORTS-1:0] sent_q,
    input logic         [SLICES-1:0][PORTS-1:0] remaining,
    input logic         [SLICES-1:0][PORTS-1:0] copy_sent,
    input logic         [ PORTS-1:0]            out_ready
);

  // A port's output register and its skid entry
  localparam int PortDepth = 2;
  localparam int SliceCountWidth = $clog2(QUEUE_DEPTH + 1);
  localparam int PortCountWidth = $clog2(PortDepth + 1);
  localparam int WaitBound = SLICES - 1;
  localparam int WaitWidth = $clog2(WaitBound + 2);

  logic         [   SLICES-1:0]                      slice_push;
  logic         [   SLICES-1:0][SliceCountWidth-1:0] slice_count;
  lhn_snp_msg_t [   SLICES-1:0][    QUEUE_DEPTH-1:0] slice_entries;
  logic         [    PORTS-1:0]                      port_push;
  logic         [    PORTS-1:0]                      port_pop;
  lhn_snp_t     [    PORTS-1:0]                      port_copy;
  logic         [    PORTS-1:0][ PortCountWidth-1:0] port_count;
  lhn_snp_t     [    PORTS-1:0][      PortDepth-1:0] port_entries;
  logic         [WaitWidth-1:0]                      wait_q        [SLICES][PORTS];
  logic         [   SLICES-1:0][          PORTS-1:0] copied_q;
  logic         [   SLICES-1:0]                      queue_ok;
  logic         [   SLICES-1:0]                      copy_ok;
  logic         [   SLICES-1:0]                      retire_ok;
  logic         [    PORTS-1:0]                      port_ok;
  logic         [    PORTS-1:0]                      single_ok;
  logic         [    PORTS-1:0]                      wait_ok;

  // ---------------------------------------------------------------------------
  // Reference slice queues
  // ---------------------------------------------------------------------------

  assign slice_push = slc_fab_snp_valid & fab_slc_snp_ready;

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_queue_slice
    lhn_ref_queue #(
        .WIDTH($bits(lhn_snp_msg_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_slice_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (slice_push[slice]),
        .pop      (head_pop[slice]),
        .push_data(slc_fab_snp[slice]),
        .entries  (slice_entries[slice]),
        .count    (slice_count[slice])
    );
  end

  // Copies each head has sent so far, recorded apart from the switch's own
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copied_q <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        copied_q[slice] <= head_pop[slice] ? '0 : (copied_q[slice] | copy_sent[slice]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference port outputs
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      logic [SLICES-1:0] granted;
      port_copy[port] = '0;
      for (int slice = 0; slice < SLICES; slice++) begin
        granted[slice] = copy_sent[slice][port];
        if (copy_sent[slice][port]) begin
          port_copy[port] = port_copy[port] | head[slice].snp;
        end
      end
      port_push[port] = granted != '0;
      port_pop[port]  = fab_port_snp_valid[port] && port_fab_snp_ready[port];
      single_ok[port] = (granted & (granted - 1'b1)) == '0;
    end
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_queue_port
    lhn_ref_queue #(
        .WIDTH($bits(lhn_snp_t)),
        .DEPTH(PortDepth)
    ) u_port_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (port_push[port]),
        .pop      (port_pop[port]),
        .push_data(port_copy[port]),
        .entries  (port_entries[port]),
        .count    (port_count[port])
    );
  end

  // ---------------------------------------------------------------------------
  // Copy wait
  // ---------------------------------------------------------------------------

  // Cycles a copy owed to a port waits while that port's output has room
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
          if (!remaining[slice][port] || copy_sent[slice][port]) begin
            wait_q[slice][port] <= '0;
          end else if (out_ready[port] && (32'(wait_q[slice][port]) <= WaitBound)) begin
            wait_q[slice][port] <= wait_q[slice][port] + 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      queue_ok[slice] = (head_valid[slice] == (slice_count[slice] != '0))
                      && (!head_valid[slice] || (head[slice] == slice_entries[slice][0]))
                      && ((32'(slice_count[slice]) + 32'(slice_push[slice])
                           - 32'(head_pop[slice])) <= QUEUE_DEPTH);
      copy_ok[slice] = ((copy_sent[slice] & copied_q[slice]) == '0)
                     && ((copy_sent[slice] & ~head[slice].targets[PORTS-1:0]) == '0)
                     && (head_valid[slice] || (copy_sent[slice] == '0))
                     && (head_valid[slice] || (copied_q[slice] == '0));
      retire_ok[slice] = !head_pop[slice]
                       || ((copied_q[slice] | copy_sent[slice]) == head[slice].targets[PORTS-1:0]);
    end
    for (int port = 0; port < PORTS; port++) begin
      port_ok[port] = (fab_port_snp_valid[port] == (port_count[port] != '0))
                    && (!fab_port_snp_valid[port] || (fab_port_snp[port] == port_entries[port][0]))
                    && ((32'(port_count[port]) + 32'(port_push[port])
                         - 32'(port_pop[port])) <= PortDepth);
      wait_ok[port] = 1'b1;
      for (int slice = 0; slice < SLICES; slice++) begin
        wait_ok[port] &= 32'(wait_q[slice][port]) <= WaitBound;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  // Each slice's head is its oldest snoop not yet retired. A head sends one
  // copy to each port of its target vector and to no other port, and
  // retires only when every copy has gone. Each port's output carries the
  // copies in the order sent, so every target receives exactly one copy per
  // snoop. A copy waits at most SLICES - 1 cycles in which its port's output
  // register has room.
  always @(posedge clk) begin
    if (rst_n) begin
      a_queue_order :
      assert (&queue_ok)
      else $error("snoop switch head disagrees with its slice queue, slices %b", queue_ok);

      a_copy_exact :
      assert (&copy_ok)
      else $error("snoop switch sent a copy twice or off its targets, slices %b", copy_ok);

      a_retire_after_copies :
      assert (&retire_ok)
      else $error("snoop switch retired a head before its copies, slices %b", retire_ok);

      a_port_order :
      assert (&port_ok)
      else $error("snoop switch port output disagrees with the copies sent, ports %b", port_ok);

      a_port_single :
      assert (&single_ok)
      else $error("snoop switch took several copies for one port, ports %b", single_ok);

      a_copy_wait :
      assert (&wait_ok)
      else $error("snoop copy waited more than %0d free cycles, ports %b", WaitBound, wait_ok);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_queue_order_sva :
  assert property (&queue_ok)
  else $error("snoop switch head disagrees with its slice queue, slices %b", queue_ok);

  a_port_order_sva :
  assert property (&port_ok)
  else $error("snoop switch port output disagrees with the copies sent, ports %b", port_ok);

  a_copy_wait_sva :
  assert property (&wait_ok)
  else $error("snoop copy waited more than %0d free cycles, ports %b", WaitBound, wait_ok);

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    a_copy_once :
    assert property ((copy_sent[slice] & sent_q[slice]) == '0)
    else $error("slice %0d snoop copy sent twice", slice);

    a_copy_targeted :
    assert property ((copy_sent[slice] & ~head[slice].targets[PORTS-1:0]) != '0 |-> !head_valid[slice])
    else $error("slice %0d snoop copy sent to a port it does not target", slice);

    a_copy_needs_head :
    assert property (!head_valid[slice] |-> copy_sent[slice] == '0)
    else $error("slice %0d snoop copy sent without a head", slice);

    a_retire_complete :
    assert property (head_pop[slice] |-> (sent_q[slice] | copy_sent[slice]) == head[slice].targets[PORTS-1:0])
    else $error("slice %0d snoop retired before every copy went", slice);

    a_sent_within_targets :
    assert property (head_valid[slice] |-> (sent_q[slice] & ~head[slice].targets[PORTS-1:0]) == '0)
    else $error("slice %0d snoop sent record outside its targets", slice);
  end

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic [SLICES-1:0] wanted;
    logic [SLICES-1:0] granted;

    always_comb begin
      for (int slice = 0; slice < SLICES; slice++) begin
        wanted[slice]  = remaining[slice][port];
        granted[slice] = copy_sent[slice][port];
      end
    end

    a_one_copy_per_port :
    assert property ($onehot0(granted))
    else $error("port %0d took several snoops in one cycle", port);

    // Nothing but the port's own output register holds a waiting copy back
    a_work_conserving :
    assert property ((wanted != '0) && out_ready[port] |-> granted != '0)
    else $error("port %0d output register was free but no snoop moved", port);
  end
`endif

endmodule

bind lhn_fab_snp_switch lhn_fab_snp_switch_chk #(
    .QUEUE_DEPTH(QUEUE_DEPTH),
    .PORTS      (PORTS),
    .SLICES     (SLICES)
) u_lhn_fab_snp_switch_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slc_fab_snp_valid (slc_fab_snp_valid),
    .slc_fab_snp       (slc_fab_snp),
    .fab_slc_snp_ready (fab_slc_snp_ready),
    .fab_port_snp_valid(fab_port_snp_valid),
    .fab_port_snp      (fab_port_snp),
    .port_fab_snp_ready(port_fab_snp_ready),
    .head_valid        (head_valid),
    .head              (head),
    .head_pop          (head_pop),
    .sent_q            (sent_q),
    .remaining         (remaining),
    .copy_sent         (copy_sent),
    .out_ready         (out_ready)
);
