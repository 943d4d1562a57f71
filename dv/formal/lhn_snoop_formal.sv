// -----------------------------------------------------------------------------
// lhn_snoop_formal.sv
// Formal harness for the snoop engine's answer collection
// -----------------------------------------------------------------------------

module lhn_snoop_formal
  import lhn_pkg::*;
#(
    parameter int unsigned ENTRIES = 2
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,
    input logic                      pipe_snp_req_valid,
    input lhn_snp_req_t              pipe_snp_req,
    input logic                      fab_snp_snp_ready,
    input logic                      fab_snp_rsp_valid,
    input lhn_rspi_msg_t             fab_snp_rsp,
    input logic                      fab_snp_dat_valid,
    input lhn_dati_msg_t             fab_snp_dat
);

  logic                                first_cycle_q = 1'b1;
  logic                                snp_fab_snp_valid;
  lhn_snp_msg_t                        snp_fab_snp;
  logic                                snp_trk_done_valid;
  logic              [ENTRY_WIDTH-1:0] snp_trk_done_entry;
  lhn_snp_result_t                     snp_trk_done_result;
  logic            [PORT_ID_WIDTH-1:0] snp_trk_done_port;
  lhn_ras_event_t                      snp_cfg_event;
  logic              [    ENTRIES-1:0] busy_q;

  lhn_snoop #(
      .ENTRIES(ENTRIES)
  ) u_snoop (
      .clk                (clk),
      .rst_n              (rst_n),
      .strap_slice_id     (strap_slice_id),
      .pipe_snp_req_valid (pipe_snp_req_valid),
      .pipe_snp_req       (pipe_snp_req),
      .snp_fab_snp_valid  (snp_fab_snp_valid),
      .snp_fab_snp        (snp_fab_snp),
      .fab_snp_snp_ready  (fab_snp_snp_ready),
      .fab_snp_rsp_valid  (fab_snp_rsp_valid),
      .fab_snp_rsp        (fab_snp_rsp),
      .fab_snp_dat_valid  (fab_snp_dat_valid),
      .fab_snp_dat        (fab_snp_dat),
      .snp_trk_done_valid (snp_trk_done_valid),
      .snp_trk_done_entry (snp_trk_done_entry),
      .snp_trk_done_result(snp_trk_done_result),
      .snp_trk_done_port  (snp_trk_done_port),
      .snp_cfg_event      (snp_cfg_event)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // An entry holds one snoop request until the engine reports it done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      for (int entry = 0; entry < ENTRIES; entry++) begin
        if (pipe_snp_req_valid && (pipe_snp_req.entry == ENTRY_WIDTH'(entry))) begin
          busy_q[entry] <= 1'b1;
        end else if (snp_trk_done_valid && (snp_trk_done_entry == ENTRY_WIDTH'(entry))) begin
          busy_q[entry] <= 1'b0;
        end
      end
    end
  end

  // The decision never names a port both as a target and as an invalidation
  // target. Answers, data beats and the fabric's ready are free. The line and
  // forward fields only travel with the message, so they are held at zero.
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n && pipe_snp_req_valid) begin
      assume (32'(pipe_snp_req.entry) < ENTRIES);
      assume (!busy_q[pipe_snp_req.entry]);
      assume ((pipe_snp_req.targets & pipe_snp_req.inv_targets) == '0);
      assume (pipe_snp_req.line_addr == '0);
      assume (pipe_snp_req.fwd_port == '0);
      assume (pipe_snp_req.fwd_txn_id == '0);
    end
  end

endmodule
