// -----------------------------------------------------------------------------
// lhn_trk_event.sv
// Protocol error records to the RAS block
// -----------------------------------------------------------------------------

module lhn_trk_event
  import lhn_pkg::*;
#(
    parameter int unsigned SOURCES = 4
) (
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic           [SOURCES-1:0] source_valid,
    input  lhn_ras_event_t [SOURCES-1:0] source_event,
    output lhn_ras_event_t               trk_cfg_event
);

  logic           [SOURCES-1:0] pending_q;
  lhn_ras_event_t [SOURCES-1:0] held_q;
  logic           [SOURCES-1:0] pending_d;
  logic           [SOURCES-1:0] load;
  logic           [SOURCES-1:0] send;
  logic                         send_any;
  lhn_ras_event_t               out_d;
  lhn_ras_event_t               out_q;

  // ---------------------------------------------------------------------------
  // One held record per source
  // ---------------------------------------------------------------------------

  // A record arriving while its source still holds one is dropped, so bursts of one kind are undercounted
  always_comb begin
    send     = '0;
    send_any = 1'b0;
    out_d    = '0;
    for (int source = 0; source < SOURCES; source++) begin
      if (pending_q[source] && !send_any) begin
        send[source] = 1'b1;
        send_any     = 1'b1;
        out_d        = held_q[source];
      end
    end
    out_d.valid = send_any;
    load        = source_valid & (~pending_q | send);
    pending_d   = (pending_q & ~send) | load;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
      out_q     <= '0;
    end else begin
      pending_q <= pending_d;
      out_q     <= out_d;
    end
  end

  always_ff @(posedge clk) begin
    for (int source = 0; source < SOURCES; source++) begin
      if (load[source]) begin
        held_q[source] <= source_event[source];
      end
    end
  end

  assign trk_cfg_event = out_q;

endmodule
