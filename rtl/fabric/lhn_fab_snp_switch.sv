// -----------------------------------------------------------------------------
// lhn_fab_snp_switch.sv
// Snoop multicast from slices to requester ports
// -----------------------------------------------------------------------------

module lhn_fab_snp_switch
  import lhn_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2,
    parameter int PORTS       = NUM_REQ_PORTS,
    parameter int SLICES      = NUM_SLICES
) (
    input logic clk,
    input logic rst_n,

    // Slices
    input  logic         [SLICES-1:0] slc_fab_snp_valid,
    input  lhn_snp_msg_t [SLICES-1:0] slc_fab_snp,
    output logic         [SLICES-1:0] fab_slc_snp_ready,

    // Requester ports
    output logic     [PORTS-1:0] fab_port_snp_valid,
    output lhn_snp_t [PORTS-1:0] fab_port_snp,
    input  logic     [PORTS-1:0] port_fab_snp_ready
);

  localparam int SliceIndexWidth = $clog2(SLICES);

  // Library cell outputs that the switch does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  logic         [SLICES-1:0]             head_valid;
  lhn_snp_msg_t [SLICES-1:0]             head;
  logic         [SLICES-1:0]             head_pop;
  logic         [SLICES-1:0][ PORTS-1:0] sent_q;
  logic         [SLICES-1:0][ PORTS-1:0] remaining;
  logic         [SLICES-1:0][ PORTS-1:0] copy_sent;
  logic         [ PORTS-1:0][SLICES-1:0] grant;
  logic         [ PORTS-1:0]             out_ready;

  // ---------------------------------------------------------------------------
  // Slice queues
  // ---------------------------------------------------------------------------

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
    logic [$bits(lhn_snp_msg_t)-1:0] head_data;

    lhn_fifo #(
        .WIDTH  ($bits(lhn_snp_msg_t)),
        .DEPTH  (QUEUE_DEPTH),
        .OUT_REG(1'b1)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slc_fab_snp_valid[slice]),
        .in_ready (fab_slc_snp_ready[slice]),
        .in_data  (slc_fab_snp[slice]),
        .out_valid(head_valid[slice]),
        .out_ready(head_pop[slice]),
        .out_data (head_data),
        .count    (),
        .full     (),
        .empty    ()
    );

    assign head[slice] = lhn_snp_msg_t'(head_data);
    assign remaining[slice] = head_valid[slice] ? (head[slice].targets[PORTS-1:0] & ~sent_q[slice]) : '0;
  end

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------

  // Each port's copy goes through an output register with a skid entry, so
  // the snoop queues never wait on a port's ready in the same cycle
  for (genvar port = 0; port < PORTS; port++) begin : g_port
    logic     [          SLICES-1:0] request;
    logic                            grant_valid;
    logic     [ SliceIndexWidth-1:0] grant_index;
    lhn_snp_t                        grant_snp;
    logic     [$bits(lhn_snp_t)-1:0] out_data;

    always_comb begin
      for (int slice = 0; slice < SLICES; slice++) begin
        request[slice] = remaining[slice][port];
      end
    end

    lhn_rr_arb #(
        .N(SLICES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .accept     (out_ready[port]),
        .grant      (grant[port]),
        .grant_valid(grant_valid),
        .grant_index(grant_index)
    );

    assign grant_snp = head[grant_index].snp;

    lhn_skid #(
        .WIDTH($bits(lhn_snp_t))
    ) u_out (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (grant_valid),
        .in_ready (out_ready[port]),
        .in_data  (grant_snp),
        .out_valid(fab_port_snp_valid[port]),
        .out_ready(port_fab_snp_ready[port]),
        .out_data (out_data)
    );

    assign fab_port_snp[port] = lhn_snp_t'(out_data);
  end

  // A head retires in the cycle its last copy goes
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      for (int port = 0; port < PORTS; port++) begin
        copy_sent[slice][port] = grant[port][slice] && out_ready[port];
      end
      head_pop[slice] = head_valid[slice] && ((remaining[slice] & ~copy_sent[slice]) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      for (int slice = 0; slice < SLICES; slice++) begin
        if (head_pop[slice]) begin
          sent_q[slice] <= '0;
        end else begin
          sent_q[slice] <= sent_q[slice] | copy_sent[slice];
        end
      end
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
