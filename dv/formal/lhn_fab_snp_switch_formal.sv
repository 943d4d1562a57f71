// -----------------------------------------------------------------------------
// lhn_fab_snp_switch_formal.sv
// Formal harness for the snoop multicast
// -----------------------------------------------------------------------------

module lhn_fab_snp_switch_formal
  import lhn_pkg::*;
#(
    parameter int QUEUE_DEPTH = 2,
    parameter int PORTS       = 3,
    parameter int SLICES      = 2,
    parameter int TAG_BITS    = 2
) (
    input logic                            clk,
    input logic                            rst_n,
    input logic [SLICES-1:0]               slc_fab_snp_valid,
    input logic [SLICES-1:0][   PORTS-1:0] slc_targets,
    input logic [SLICES-1:0][TAG_BITS-1:0] slc_tag,
    input logic [ PORTS-1:0]               port_fab_snp_ready
);

  logic                      first_cycle_q = 1'b1;
  lhn_snp_msg_t [SLICES-1:0] slc_fab_snp;
  logic         [SLICES-1:0] fab_slc_snp_ready;
  logic         [ PORTS-1:0] fab_port_snp_valid;
  lhn_snp_t     [ PORTS-1:0] fab_port_snp;

  // A snoop carries its slice in its HTID and a tag in the HTID's entry
  // bits. The targets beyond the harness's ports stay clear.
  always_comb begin
    for (int slice = 0; slice < SLICES; slice++) begin
      slc_fab_snp[slice]          = '0;
      slc_fab_snp[slice].snp.htid = htid_of(SLICE_ID_WIDTH'(slice), ENTRY_WIDTH'(slc_tag[slice]));
      slc_fab_snp[slice].targets  = NUM_REQ_PORTS'(slc_targets[slice]);
    end
  end

  lhn_fab_snp_switch #(
      .QUEUE_DEPTH(QUEUE_DEPTH),
      .PORTS      (PORTS),
      .SLICES     (SLICES)
  ) u_switch (
      .clk               (clk),
      .rst_n             (rst_n),
      .slc_fab_snp_valid (slc_fab_snp_valid),
      .slc_fab_snp       (slc_fab_snp),
      .fab_slc_snp_ready (fab_slc_snp_ready),
      .fab_port_snp_valid(fab_port_snp_valid),
      .fab_port_snp      (fab_port_snp),
      .port_fab_snp_ready(port_fab_snp_ready)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
  end

endmodule
