// -----------------------------------------------------------------------------
// lhn_fab_snp_switch.sv
// Snoop multicast from slices to requester ports
// -----------------------------------------------------------------------------

module lhn_fab_snp_switch
  import lhn_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2
) (
    input logic clk,
    input logic rst_n,

    // Slices
    input  logic         [NUM_SLICES-1:0] slc_fab_snp_valid,
    input  lhn_snp_msg_t [NUM_SLICES-1:0] slc_fab_snp,
    output logic         [NUM_SLICES-1:0] fab_slc_snp_ready,

    // Requester ports
    output logic     [NUM_REQ_PORTS-1:0] fab_port_snp_valid,
    output lhn_snp_t [NUM_REQ_PORTS-1:0] fab_port_snp,
    input  logic     [NUM_REQ_PORTS-1:0] port_fab_snp_ready
);

  localparam int SliceIndexWidth = $clog2(NUM_SLICES);

  // Library cell outputs that the switch does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  logic         [   NUM_SLICES-1:0]                    head_valid;
  lhn_snp_msg_t [   NUM_SLICES-1:0]                    head;
  logic         [   NUM_SLICES-1:0]                    head_pop;
  logic         [   NUM_SLICES-1:0][NUM_REQ_PORTS-1:0] sent_q;
  logic         [   NUM_SLICES-1:0][NUM_REQ_PORTS-1:0] remaining;
  logic         [   NUM_SLICES-1:0][NUM_REQ_PORTS-1:0] copy_sent;
  logic         [NUM_REQ_PORTS-1:0][   NUM_SLICES-1:0] grant;

  // ---------------------------------------------------------------------------
  // Slice queues
  // ---------------------------------------------------------------------------

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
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

    assign head[slice]      = lhn_snp_msg_t'(head_data);
    assign remaining[slice] = head_valid[slice] ? (head[slice].targets & ~sent_q[slice]) : '0;
  end

  // ---------------------------------------------------------------------------
  // Copies
  // ---------------------------------------------------------------------------

  for (genvar port = 0; port < NUM_REQ_PORTS; port++) begin : g_port
    logic [     NUM_SLICES-1:0] request;
    logic [SliceIndexWidth-1:0] grant_index;

    always_comb begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        request[slice] = remaining[slice][port];
      end
    end

    lhn_rr_arb #(
        .N(NUM_SLICES)
    ) u_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (request),
        .accept     (port_fab_snp_ready[port]),
        .grant      (grant[port]),
        .grant_valid(fab_port_snp_valid[port]),
        .grant_index(grant_index)
    );

    assign fab_port_snp[port] = head[grant_index].snp;
  end

  // A head retires in the cycle its last copy goes
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int port = 0; port < NUM_REQ_PORTS; port++) begin
        copy_sent[slice][port] = grant[port][slice] && port_fab_snp_ready[port];
      end
      head_pop[slice] = head_valid[slice] && ((remaining[slice] & ~copy_sent[slice]) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sent_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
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
