// -----------------------------------------------------------------------------
// lhn_fab_snp_switch_chk.sv
// Bound assertions for lhn_fab_snp_switch
// -----------------------------------------------------------------------------

module lhn_fab_snp_switch_chk
  import lhn_pkg::*;
(
    input logic                                                clk,
    input logic                                                rst_n,
    input logic         [   NUM_SLICES-1:0]                    head_valid,
    input lhn_snp_msg_t [   NUM_SLICES-1:0]                    head,
    input logic         [   NUM_SLICES-1:0]                    head_pop,
    input logic         [   NUM_SLICES-1:0][NUM_REQ_PORTS-1:0] sent_q,
    input logic         [   NUM_SLICES-1:0][NUM_REQ_PORTS-1:0] remaining,
    input logic         [   NUM_SLICES-1:0][NUM_REQ_PORTS-1:0] copy_sent,
    input logic         [NUM_REQ_PORTS-1:0]                    out_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    a_copy_once :
    assert property ((copy_sent[slice] & sent_q[slice]) == '0)
    else $error("slice %0d snoop copy sent twice", slice);

    a_copy_targeted :
    assert property ((copy_sent[slice] & ~head[slice].targets) != '0 |-> !head_valid[slice])
    else $error("slice %0d snoop copy sent to a port it does not target", slice);

    a_copy_needs_head :
    assert property (!head_valid[slice] |-> copy_sent[slice] == '0)
    else $error("slice %0d snoop copy sent without a head", slice);

    a_retire_complete :
    assert property (head_pop[slice] |-> (sent_q[slice] | copy_sent[slice]) == head[slice].targets)
    else $error("slice %0d snoop retired before every copy went", slice);

    a_sent_within_targets :
    assert property (head_valid[slice] |-> (sent_q[slice] & ~head[slice].targets) == '0)
    else $error("slice %0d snoop sent record outside its targets", slice);
  end

  for (genvar port = 0; port < NUM_REQ_PORTS; port++) begin : g_port
    logic [NUM_SLICES-1:0] wanted;
    logic [NUM_SLICES-1:0] granted;

    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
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

endmodule

bind lhn_fab_snp_switch lhn_fab_snp_switch_chk u_lhn_fab_snp_switch_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .head_valid(head_valid),
    .head      (head),
    .head_pop  (head_pop),
    .sent_q    (sent_q),
    .remaining (remaining),
    .copy_sent (copy_sent),
    .out_ready (out_ready)
);
