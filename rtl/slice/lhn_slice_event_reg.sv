// -----------------------------------------------------------------------------
// lhn_slice_event_reg.sv
// Error record registers at the slice boundary
// -----------------------------------------------------------------------------

module lhn_slice_event_reg
  import lhn_pkg::*;
#(
    parameter int unsigned RECORDS = 2
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  lhn_ras_event_t [RECORDS-1:0] source_event,
    output lhn_ras_event_t [RECORDS-1:0] slc_cfg_event
);

  logic           [RECORDS-1:0] valid_q;
  lhn_ras_event_t [RECORDS-1:0] record_q;

  // Only the valid bits need a reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      for (int record = 0; record < RECORDS; record++) begin
        valid_q[record] <= source_event[record].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int record = 0; record < RECORDS; record++) begin
      if (source_event[record].valid) begin
        record_q[record] <= source_event[record];
      end
    end
  end

  always_comb begin
    for (int record = 0; record < RECORDS; record++) begin
      slc_cfg_event[record]       = record_q[record];
      slc_cfg_event[record].valid = valid_q[record];
    end
  end

endmodule
