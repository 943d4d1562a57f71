// -----------------------------------------------------------------------------
// lhn_trk_event.sv
// Protocol error records to the RAS block
// -----------------------------------------------------------------------------

module lhn_trk_event
  import lhn_pkg::*;
#(
    parameter int unsigned SOURCES = TRK_EVT_SOURCES
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic           [SOURCES-1:0] source_valid,
    input  lhn_ras_event_t [SOURCES-1:0] source_event,
    output lhn_ras_event_t [SOURCES-1:0] trk_cfg_event
);

  logic           [SOURCES-1:0] valid_q;
  lhn_ras_event_t [SOURCES-1:0] record_q;

  // ---------------------------------------------------------------------------
  // One register per source
  // ---------------------------------------------------------------------------

  // Each source has its own lane to the RAS block, which counts every lane in
  // every cycle, so no record waits and none is lost. Only the valid bits need
  // a reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= source_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (source_valid[source]) begin
        record_q[source] <= source_event[source];
      end
    end
  end

  always_comb begin
    for (int source = 0; source < SOURCES; source++) begin
      trk_cfg_event[source]       = record_q[source];
      trk_cfg_event[source].valid = valid_q[source];
    end
  end

endmodule
