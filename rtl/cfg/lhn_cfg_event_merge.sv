// -----------------------------------------------------------------------------
// lhn_cfg_event_merge.sv
// Error event counts and first-event selection per class
// -----------------------------------------------------------------------------

module lhn_cfg_event_merge
  import lhn_pkg::*;
#(
    parameter  int EVENT_COUNT_WIDTH = 2,
    localparam int SliceRecords      = NUM_SLICES * SLICE_EVT_SOURCES,
    localparam int PortEventsMax     = (1 << EVENT_COUNT_WIDTH) - 1,
    localparam int ClassIncrWidth    = $clog2(SliceRecords + NUM_PORTS * PortEventsMax + 1),
    localparam int PortIncrWidth     = $clog2(SliceRecords + PortEventsMax + 1)
) (
    input logic clk,
    input logic rst_n,

    // Event records, as produced
    input lhn_ras_event_t [NUM_SLICES-1:0][SLICE_EVT_SOURCES-1:0] slc_cfg_event,
    input lhn_ras_event_t [ NUM_PORTS-1:0]                        port_cfg_event,
    input logic           [ NUM_PORTS-1:0][EVENT_COUNT_WIDTH-1:0] port_cfg_event_count,

    // Merged, one cycle later
    output logic           [NUM_ERR_CLASSES-1:0][ClassIncrWidth-1:0] class_incr,
    output logic           [NUM_ERR_CLASSES-1:0]                     class_hit,
    output lhn_ras_event_t [NUM_ERR_CLASSES-1:0]                     class_first,
    output logic           [      NUM_PORTS-1:0][ PortIncrWidth-1:0] port_incr
);

  logic           [SliceRecords-1:0]                        slice_valid_q;
  lhn_ras_event_t [SliceRecords-1:0]                        slice_event_q;
  logic           [   NUM_PORTS-1:0]                        port_valid_q;
  lhn_ras_event_t [   NUM_PORTS-1:0]                        port_event_q;
  logic           [   NUM_PORTS-1:0][EVENT_COUNT_WIDTH-1:0] port_count_q;

  // ---------------------------------------------------------------------------
  // Input registers
  // ---------------------------------------------------------------------------

  // The records arrive from every corner of the block, so they are registered
  // before any decoding. Only the valid bits need a reset.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_valid_q <= '0;
      port_valid_q  <= '0;
      port_count_q  <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < SLICE_EVT_SOURCES; source++) begin
          slice_valid_q[slice*SLICE_EVT_SOURCES+source] <= slc_cfg_event[slice][source].valid;
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        port_valid_q[port] <= port_cfg_event[port].valid;
      end
      port_count_q <= port_cfg_event_count;
    end
  end

  // The slice field is set from the record's position and the class of a port
  // record is always PROTOCOL, whatever the sender filled in
  always_ff @(posedge clk) begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int source = 0; source < SLICE_EVT_SOURCES; source++) begin
        if (slc_cfg_event[slice][source].valid) begin
          slice_event_q[slice*SLICE_EVT_SOURCES+source]       <= slc_cfg_event[slice][source];
          slice_event_q[slice*SLICE_EVT_SOURCES+source].valid <= 1'b1;
          slice_event_q[slice*SLICE_EVT_SOURCES+source].slice <= SLICE_ID_WIDTH'(slice);
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port_cfg_event[port].valid) begin
        port_event_q[port]           <= port_cfg_event[port];
        port_event_q[port].valid     <= 1'b1;
        port_event_q[port].err_class <= ERR_PROTOCOL;
        port_event_q[port].slice     <= '0;
        port_event_q[port].set       <= '0;
        port_event_q[port].way       <= '0;
        port_event_q[port].port      <= PORT_ID_WIDTH'(port);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counts per class and per port
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      class_incr[class_index] = '0;
      for (int record = 0; record < SliceRecords; record++) begin
        if (slice_valid_q[record]
            && (slice_event_q[record].err_class == lhn_err_class_e'(class_index))) begin
          class_incr[class_index] = class_incr[class_index] + 1'b1;
        end
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      class_incr[ERR_PROTOCOL] = class_incr[ERR_PROTOCOL] + ClassIncrWidth'(port_count_q[port]);
    end

    for (int port = 0; port < NUM_PORTS; port++) begin
      port_incr[port] = PortIncrWidth'(port_count_q[port]);
      for (int record = 0; record < SliceRecords; record++) begin
        if (slice_valid_q[record] && (slice_event_q[record].err_class == ERR_PROTOCOL)
            && (slice_event_q[record].port == PORT_ID_WIDTH'(port))) begin
          port_incr[port] = port_incr[port] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // First event per class
  // ---------------------------------------------------------------------------

  // Lowest slice record first, then the lowest port
  always_comb begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      class_hit[class_index]   = 1'b0;
      class_first[class_index] = '0;
      for (int record = SliceRecords - 1; record >= 0; record--) begin
        if (slice_valid_q[record]
            && (slice_event_q[record].err_class == lhn_err_class_e'(class_index))) begin
          class_hit[class_index]   = 1'b1;
          class_first[class_index] = slice_event_q[record];
        end
      end
    end
    if (!class_hit[ERR_PROTOCOL]) begin
      for (int port = NUM_PORTS - 1; port >= 0; port--) begin
        if (port_valid_q[port]) begin
          class_hit[ERR_PROTOCOL]   = 1'b1;
          class_first[ERR_PROTOCOL] = port_event_q[port];
        end
      end
    end
  end

endmodule
