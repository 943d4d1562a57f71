// -----------------------------------------------------------------------------
// lhn_trk_bucket_inv.sv
// Inductive invariants of the retried-line counts
// -----------------------------------------------------------------------------

module lhn_trk_bucket_inv
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter  int unsigned RETRY_DEPTH     = 3,
    parameter  int unsigned LINK_DEPTH      = 2,
    parameter  int unsigned LINE_BITS       = 4,
    localparam int unsigned RetryCountWidth = $clog2(RETRY_DEPTH + 1),
    localparam int unsigned LinkCountWidth  = $clog2(LINK_DEPTH + 1),
    localparam int unsigned LinkIndexWidth  = (LINK_DEPTH > 1) ? $clog2(LINK_DEPTH) : 1
) (
    input logic                                                   clk,
    input logic                                                   rst_n,
    // Unit state
    input logic        [NUM_CLASSES-1:0][RetryCountWidth-1:0]      fifo_count,
    input logic        [NUM_CLASSES-1:0][RetryCountWidth-1:0]      fifo_unsent,
    input logic        [NUM_CLASSES-1:0]                           link_write_wrap,
    input logic        [NUM_CLASSES-1:0][ LinkIndexWidth-1:0]      link_write_index,
    input logic        [NUM_CLASSES-1:0]                           link_read_wrap,
    input logic        [NUM_CLASSES-1:0][ LinkIndexWidth-1:0]      link_read_index,
    // Reference queues of the checker
    input logic        [NUM_CLASSES-1:0][RetryCountWidth-1:0]      retry_count,
    input logic        [NUM_CLASSES-1:0][RetryCountWidth-1:0]      unsent_count,
    input int unsigned                                            retry_head [NUM_CLASSES],
    input int unsigned                                            retry_tail [NUM_CLASSES],
    input logic        [    RETRY_DEPTH-1:0]                       retry_live [NUM_CLASSES],
    input logic        [LINE_ADDR_WIDTH-1:0]                       retry_line [NUM_CLASSES][RETRY_DEPTH],
    input logic        [NUM_CLASSES-1:0][ LinkCountWidth-1:0]      link_count,
    input int unsigned                                            link_head  [NUM_CLASSES],
    input int unsigned                                            link_tail  [NUM_CLASSES],
    input logic        [     LINK_DEPTH-1:0]                       link_live  [NUM_CLASSES],
    input logic        [LINE_ADDR_WIDTH-1:0]                       link_line  [NUM_CLASSES][LINK_DEPTH],
    // Harness counts
    input logic        [NUM_CLASSES-1:0][RetryCountWidth-1:0]      queued,
    input logic        [NUM_CLASSES-1:0][RetryCountWidth-1:0]      unsent
);

  logic [NUM_CLASSES-1:0] retry_ok;
  logic [NUM_CLASSES-1:0] link_ok;
  logic [NUM_CLASSES-1:0] count_ok;
  int unsigned            link_used [NUM_CLASSES];

  // Slots from the head up to the count are live, and only those. The
  // pointers wrap by a subtraction, because a modulo of a register is slow to
  // solve.
  function automatic logic in_window(input int unsigned slot, input int unsigned head,
                                     input int unsigned count, input int unsigned depth);
    int unsigned offset;
    offset = (slot >= head) ? slot - head : slot + depth - head;
    return offset < count;
  endfunction

  function automatic int unsigned wrap_add(input int unsigned head, input int unsigned count,
                                           input int unsigned depth);
    int unsigned sum;
    sum = head + count;
    return (sum >= depth) ? sum - depth : sum;
  endfunction

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      retry_ok[class_index] = (retry_head[class_index] < RETRY_DEPTH) &&
                              (retry_tail[class_index] < RETRY_DEPTH) &&
                              (32'(retry_count[class_index]) <= RETRY_DEPTH) &&
                              (wrap_add(retry_head[class_index], 32'(retry_count[class_index]),
                                        RETRY_DEPTH) == retry_tail[class_index]) &&
                              (unsent_count[class_index] <= retry_count[class_index]);
      for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
        if (retry_live[class_index][slot] !=
            in_window(slot, retry_head[class_index], 32'(retry_count[class_index]), RETRY_DEPTH)) begin
          retry_ok[class_index] = 1'b0;
        end
        if (retry_live[class_index][slot] &&
            ((retry_line[class_index][slot] >> LINE_BITS) != '0)) begin
          retry_ok[class_index] = 1'b0;
        end
      end

      link_ok[class_index] = (link_head[class_index] < LINK_DEPTH) &&
                             (link_tail[class_index] < LINK_DEPTH) &&
                             (32'(link_count[class_index]) <= LINK_DEPTH) &&
                             (wrap_add(link_head[class_index], 32'(link_count[class_index]),
                                       LINK_DEPTH) == link_tail[class_index]);
      for (int slot = 0; slot < LINK_DEPTH; slot++) begin
        if (link_live[class_index][slot] !=
            in_window(slot, link_head[class_index], 32'(link_count[class_index]), LINK_DEPTH)) begin
          link_ok[class_index] = 1'b0;
        end
        if (link_live[class_index][slot] && ((link_line[class_index][slot] >> LINE_BITS) != '0)) begin
          link_ok[class_index] = 1'b0;
        end
      end

      // Occupancy of the unit's link queue from its two slots
      if (link_write_wrap[class_index] == link_read_wrap[class_index]) begin
        link_used[class_index] = 32'(link_write_index[class_index]) -
                                 32'(link_read_index[class_index]);
      end else begin
        link_used[class_index] = LINK_DEPTH + 32'(link_write_index[class_index]) -
                                 32'(link_read_index[class_index]);
      end

      count_ok[class_index] = (32'(link_write_index[class_index]) < LINK_DEPTH) &&
                              (32'(link_read_index[class_index]) < LINK_DEPTH) &&
                              (link_used[class_index] == 32'(link_count[class_index])) &&
                              (fifo_count[class_index] == retry_count[class_index]) &&
                              (fifo_unsent[class_index] == unsent_count[class_index]) &&
                              (queued[class_index] == retry_count[class_index]) &&
                              (unsent[class_index] == unsent_count[class_index]);
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, proved with the line counts
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      a_inv_retry_queue :
      assert (&retry_ok)
      else $error("the reference retry queue is malformed");

      a_inv_link_queue :
      assert (&link_ok)
      else $error("the reference link queue is malformed");

      a_inv_counts :
      assert (&count_ok)
      else $error("the unit counts differ from the reference queues");
    end
  end

endmodule
