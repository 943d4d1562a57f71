// -----------------------------------------------------------------------------
// lhn_cfg_event_merge.sv
// Error event counts and first-event selection per class
// -----------------------------------------------------------------------------

module lhn_cfg_event_merge
  import lhn_pkg::*;
#(
    parameter int EVENT_COUNT_WIDTH = 2,
    localparam int SliceRecords = NUM_SLICES * SLICE_EVT_SOURCES,
    localparam int RecordEventsMax = 1 << RAS_EXTRA_WIDTH,
    localparam int PortEventsMax = (1 << EVENT_COUNT_WIDTH) - 1,
    localparam int ClassIncrWidth = $clog2(
        SliceRecords * RecordEventsMax + NUM_PORTS * PortEventsMax + 1
    ),
    localparam int PortIncrWidth = $clog2(SliceRecords * RecordEventsMax + PortEventsMax + 1)
) (
    input logic clk,
    input logic rst_n,

    // Event records, as produced
    input lhn_ras_event_t [NUM_SLICES-1:0][SLICE_EVT_SOURCES-1:0] slc_cfg_event,
    input lhn_ras_event_t [ NUM_PORTS-1:0]                        port_cfg_event,
    input logic           [ NUM_PORTS-1:0][EVENT_COUNT_WIDTH-1:0] port_cfg_event_count,

    // Merged, three cycles later
    output logic           [NUM_ERR_CLASSES-1:0][ClassIncrWidth-1:0] class_incr,
    output logic           [NUM_ERR_CLASSES-1:0]                     class_hit,
    output lhn_ras_event_t [NUM_ERR_CLASSES-1:0]                     class_first,
    output logic           [      NUM_PORTS-1:0][ PortIncrWidth-1:0] port_incr
);

  localparam int SliceSumWidth = $clog2(SLICE_EVT_SOURCES * RecordEventsMax + 1);
  localparam int PortSumWidth = $clog2(NUM_PORTS * PortEventsMax + 1);

  // Input stage
  logic           [   SliceRecords-1:0]                                           slice_valid_q;
  lhn_ras_event_t [   SliceRecords-1:0]                                           slice_event_q;
  logic           [      NUM_PORTS-1:0]                                           port_valid_q;
  lhn_ras_event_t [      NUM_PORTS-1:0]                                           port_event_q;
  logic           [      NUM_PORTS-1:0][EVENT_COUNT_WIDTH-1:0]                    port_count_q;

  // Partial sums and first events
  logic           [     NUM_SLICES-1:0][  NUM_ERR_CLASSES-1:0][SliceSumWidth-1:0] slice_class_sum;
  logic           [     NUM_SLICES-1:0][  NUM_ERR_CLASSES-1:0][SliceSumWidth-1:0] slice_class_sum_q;
  logic           [     NUM_SLICES-1:0][        NUM_PORTS-1:0][SliceSumWidth-1:0] slice_port_sum;
  logic           [     NUM_SLICES-1:0][        NUM_PORTS-1:0][SliceSumWidth-1:0] slice_port_sum_q;
  logic           [   PortSumWidth-1:0]                                           port_class_sum;
  logic           [   PortSumWidth-1:0]                                           port_class_sum_q;
  logic           [      NUM_PORTS-1:0][EVENT_COUNT_WIDTH-1:0]                    port_count_sum_q;
  logic           [NUM_ERR_CLASSES-1:0]                                           hit;
  lhn_ras_event_t [NUM_ERR_CLASSES-1:0]                                           first;
  logic           [NUM_ERR_CLASSES-1:0]                                           hit_q;
  lhn_ras_event_t [NUM_ERR_CLASSES-1:0]                                           first_q;

  // Totals
  logic           [NUM_ERR_CLASSES-1:0][   ClassIncrWidth-1:0]                    class_total;
  logic           [      NUM_PORTS-1:0][    PortIncrWidth-1:0]                    port_total;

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
        port_event_q[port].extra     <= '0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Partial sums per slice
  // ---------------------------------------------------------------------------

  // A record stands for 1 + extra events. The sums are registered per slice
  // before the totals, to keep the adder trees short.
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
        slice_class_sum[slice][class_index] = '0;
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        slice_port_sum[slice][port] = '0;
      end
      for (int source = 0; source < SLICE_EVT_SOURCES; source++) begin
        logic           [SliceSumWidth-1:0] events;
        lhn_err_class_e                     err_class;
        logic           [PORT_ID_WIDTH-1:0] port_id;
        events    = SliceSumWidth'(slice_event_q[slice*SLICE_EVT_SOURCES+source].extra) + 1'b1;
        err_class = slice_event_q[slice*SLICE_EVT_SOURCES+source].err_class;
        port_id   = slice_event_q[slice*SLICE_EVT_SOURCES+source].port;
        if (slice_valid_q[slice*SLICE_EVT_SOURCES+source]) begin
          for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
            if (err_class == lhn_err_class_e'(class_index)) begin
              slice_class_sum[slice][class_index] = slice_class_sum[slice][class_index] + events;
            end
          end
          for (int port = 0; port < NUM_PORTS; port++) begin
            if ((err_class == ERR_PROTOCOL) && (port_id == PORT_ID_WIDTH'(port))) begin
              slice_port_sum[slice][port] = slice_port_sum[slice][port] + events;
            end
          end
        end
      end
    end

    port_class_sum = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      port_class_sum = port_class_sum + PortSumWidth'(port_count_q[port]);
    end
  end

  // ---------------------------------------------------------------------------
  // First event per class
  // ---------------------------------------------------------------------------

  // Lowest slice record first, then the lowest port
  always_comb begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      hit[class_index]   = 1'b0;
      first[class_index] = '0;
      for (int record = SliceRecords - 1; record >= 0; record--) begin
        if (slice_valid_q[record]
            && (slice_event_q[record].err_class == lhn_err_class_e'(class_index))) begin
          hit[class_index]   = 1'b1;
          first[class_index] = slice_event_q[record];
        end
      end
    end
    if (!hit[ERR_PROTOCOL]) begin
      for (int port = NUM_PORTS - 1; port >= 0; port--) begin
        if (port_valid_q[port]) begin
          hit[ERR_PROTOCOL]   = 1'b1;
          first[ERR_PROTOCOL] = port_event_q[port];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_class_sum_q <= '0;
      slice_port_sum_q  <= '0;
      port_class_sum_q  <= '0;
      port_count_sum_q  <= '0;
      hit_q             <= '0;
    end else begin
      slice_class_sum_q <= slice_class_sum;
      slice_port_sum_q  <= slice_port_sum;
      port_class_sum_q  <= port_class_sum;
      port_count_sum_q  <= port_count_q;
      hit_q             <= hit;
    end
  end

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      if (hit[class_index]) begin
        first_q[class_index] <= first[class_index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Totals
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      class_total[class_index] = '0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        class_total[class_index] = class_total[class_index]
                                 + ClassIncrWidth'(slice_class_sum_q[slice][class_index]);
      end
    end
    class_total[ERR_PROTOCOL] = class_total[ERR_PROTOCOL] + ClassIncrWidth'(port_class_sum_q);

    for (int port = 0; port < NUM_PORTS; port++) begin
      port_total[port] = PortIncrWidth'(port_count_sum_q[port]);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        port_total[port] = port_total[port] + PortIncrWidth'(slice_port_sum_q[slice][port]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_incr <= '0;
      port_incr  <= '0;
      class_hit  <= '0;
    end else begin
      class_incr <= class_total;
      port_incr  <= port_total;
      class_hit  <= hit_q;
    end
  end

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      if (hit_q[class_index]) begin
        class_first[class_index] <= first_q[class_index];
      end
    end
  end

endmodule
