// -----------------------------------------------------------------------------
// lhn_trk_grant.sv
// Retry FIFOs, entry reservations and credit grants
// -----------------------------------------------------------------------------

module lhn_trk_grant
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter int unsigned RETRY_DEPTH = RETRY_FIFO_DEPTH,
    parameter int unsigned LINK_DEPTH  = RESERVE_DEPTH,
    parameter int unsigned BUCKETS     = RETRY_BUCKETS
) (
    input logic clk,
    input logic rst_n,

    // Entry state
    input lhn_trk_view_t [NUM_ENTRIES-1:0] entry_view,

    // Line of the request in the request stage, retried or tested for acceptance
    input logic [LINE_ADDR_WIDTH-1:0] request_line,

    // Retried requests and their RETRY messages
    input logic                                retry_push_valid,
    input lhn_retry_class_e                    retry_push_class,
    input lhn_trk_retry_id_t                   retry_push_id,
    input logic              [NUM_CLASSES-1:0] retry_sent,

    // Reservations in grant order, removed as they are linked
    input  logic [NUM_CLASSES-1:0]                  link_pop,
    output logic [NUM_CLASSES-1:0]                  link_head_valid,
    output logic [NUM_CLASSES-1:0][ENTRY_WIDTH-1:0] link_head_entry,
    output logic [NUM_CLASSES-1:0]                  retry_waiting,
    output logic [NUM_CLASSES-1:0]                  retry_queued,
    output logic                                    retry_line_pending,
    output logic [NUM_CLASSES-1:0]                  retry_granted,
    output logic [NUM_CLASSES-1:0]                  reserve_full,

    // A held newcomer's claim on the next free entry of its class
    input logic [NUM_CLASSES-1:0] hold_claim,
    input logic                   hold_general,

    // Reservation of a free entry
    output logic              [NUM_ENTRIES-1:0] reserve_en,
    output lhn_trk_retry_id_t                   reserve_id,
    output lhn_retry_class_e                    reserve_class,

    // CRD_GRANT messages
    output logic            grant_valid,
    output lhn_trk_notice_t grant_notice,
    input  logic            grant_ready
);

  localparam int unsigned LinkIndexWidth = (LINK_DEPTH > 1) ? $clog2(LINK_DEPTH) : 1;
  localparam int unsigned LinkCountWidth = $clog2(LINK_DEPTH + 1);
  localparam logic [LinkIndexWidth-1:0] LastLinkIndex = LinkIndexWidth'(LINK_DEPTH - 1);
  localparam int unsigned BucketWidth = $clog2(BUCKETS);
  localparam int unsigned BucketCountWidth = 3;
  // Retried requests not yet linked, in the retry FIFOs or the link queues
  localparam int unsigned PendingWidth = $clog2(NUM_CLASSES * (RETRY_DEPTH + LINK_DEPTH) + 1);
  localparam logic [BucketCountWidth-1:0] BucketFull = '1;

  typedef struct packed {
    logic                      wrap;
    logic [LinkIndexWidth-1:0] index;
  } lhn_trk_link_slot_t;

  logic              [  NUM_CLASSES-1:0]                                            fifo_push;
  logic              [  NUM_CLASSES-1:0]                                            fifo_pop;
  logic              [  NUM_CLASSES-1:0]                                            fifo_head_valid;
  lhn_trk_retry_id_t [  NUM_CLASSES-1:0]                                            fifo_head_id;
  logic              [  NUM_CLASSES-1:0]                                            fifo_empty;

  logic              [  NUM_CLASSES-1:0]                                            link_push;
  logic              [  NUM_CLASSES-1:0]                                            link_in_ready;
  logic              [  NUM_CLASSES-1:0]                                            link_out_valid;
  logic              [  NUM_CLASSES-1:0][    ENTRY_WIDTH-1:0]                       link_out_entry;
  logic              [  NUM_CLASSES-1:0]                                            link_empty;

  logic              [  NUM_ENTRIES-1:0]                                            is_free;
  logic              [  NUM_ENTRIES-1:0]                                            free_general;
  logic              [  NUM_ENTRIES-1:0]                                            evict_pool_free;
  logic              [  NUM_CLASSES-1:0]                                            class_ready;
  logic              [  NUM_CLASSES-1:0]                                            class_can;
  logic                                                                             turn_q;
  lhn_retry_class_e                                                                 chosen;
  logic              [  NUM_ENTRIES-1:0]                                            chosen_entry;
  logic              [  ENTRY_WIDTH-1:0]                                            chosen_index;
  logic                                                                             granting;

  logic              [BUCKET_TABLES-1:0][        BUCKETS-1:0][BucketCountWidth-1:0] bucket_count_q;
  logic              [ PendingWidth-1:0]                                            pending_q;
  logic                                                                             pending_add;
  logic                                                                             pending_remove;
  logic              [BUCKET_TABLES-1:0][        BUCKETS-1:0]                       bucket_add;
  logic              [BUCKET_TABLES-1:0][        BUCKETS-1:0]                       bucket_remove;
  logic              [BUCKET_TABLES-1:0]                                            bucket_set;
  logic              [  NUM_CLASSES-1:0]                                            link_from_park;
  logic              [  NUM_CLASSES-1:0][LINE_ADDR_WIDTH-1:0]                       linked_line;
  logic                                                                             line_pending;

  // ---------------------------------------------------------------------------
  // Per-class queues
  // ---------------------------------------------------------------------------

  function automatic lhn_trk_link_slot_t next_link_slot(input lhn_trk_link_slot_t slot);
    lhn_trk_link_slot_t next;
    if (slot.index == LastLinkIndex) begin
      next.wrap  = !slot.wrap;
      next.index = '0;
    end else begin
      next.wrap  = slot.wrap;
      next.index = slot.index + 1'b1;
    end
    return next;
  endfunction

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    assign fifo_push[class_index] = retry_push_valid && (retry_push_class == class_index);

    lhn_trk_retry_fifo #(
        .DEPTH(RETRY_DEPTH)
    ) u_retry_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .push_valid(fifo_push[class_index]),
        .push_id   (retry_push_id),
        .retry_sent(retry_sent[class_index]),
        .head_valid(fifo_head_valid[class_index]),
        .head_id   (fifo_head_id[class_index]),
        .pop       (fifo_pop[class_index]),
        .empty     (fifo_empty[class_index])
    );

    // Reservations in grant order
    lhn_trk_link_slot_t                      link_write_slot_q;
    lhn_trk_link_slot_t                      link_write_slot_next;
    lhn_trk_link_slot_t                      link_read_slot_q;
    lhn_trk_link_slot_t                      link_read_slot_next;
    logic                                    link_in_push;
    logic                                    link_out_pop;
    logic                                    link_more_than_one;
    logic                                    link_head_en;
    logic               [   ENTRY_WIDTH-1:0] link_head_d;
    logic               [   ENTRY_WIDTH-1:0] link_head_q;
    logic               [    LINK_DEPTH-1:0] link_entry_en;
    logic               [   ENTRY_WIDTH-1:0] link_entry_q         [LINK_DEPTH];
    logic               [LinkCountWidth-1:0] link_count;
    logic                                    link_full_q;

    assign link_empty[class_index] = link_write_slot_q == link_read_slot_q;
    assign link_in_ready[class_index] = !link_full_q;
    assign link_out_valid[class_index] = !link_empty[class_index];
    assign link_in_push = link_push[class_index] && link_in_ready[class_index];
    assign link_out_pop = link_pop[class_index] && link_out_valid[class_index];

    assign link_write_slot_next = next_link_slot(link_write_slot_q);
    assign link_read_slot_next = next_link_slot(link_read_slot_q);

    // The pop moves the read slot alone and keeps off any count, because it
    // arrives late from the linking stage. Occupancy comes from the two slots.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_write_slot_q <= '0;
        link_read_slot_q  <= '0;
      end else begin
        if (link_in_push) begin
          link_write_slot_q <= link_write_slot_next;
        end
        if (link_out_pop) begin
          link_read_slot_q <= link_read_slot_next;
        end
      end
    end

    // The full flag is a register so the grant and the claim read it early.
    // The pop only selects its next value, since the pop arrives late.
    assign link_count = (link_write_slot_q.wrap == link_read_slot_q.wrap) ?
        LinkCountWidth'(link_write_slot_q.index) - LinkCountWidth'(link_read_slot_q.index) :
        LinkCountWidth'(LINK_DEPTH) + LinkCountWidth'(link_write_slot_q.index) -
        LinkCountWidth'(link_read_slot_q.index);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        link_full_q <= 1'b0;
      end else if (link_in_push && !link_out_pop) begin
        link_full_q <= (link_count == LinkCountWidth'(LINK_DEPTH - 1));
      end else if (!link_in_push && link_out_pop) begin
        link_full_q <= 1'b0;
      end
    end

    assign reserve_full[class_index] = link_full_q;

    // Link storage
    always_comb begin
      for (int index = 0; index < LINK_DEPTH; index++) begin
        link_entry_en[index] = link_in_push && (link_write_slot_q.index == LinkIndexWidth'(index));
      end
    end

    always_ff @(posedge clk) begin
      for (int index = 0; index < LINK_DEPTH; index++) begin
        if (link_entry_en[index]) begin
          link_entry_q[index] <= chosen_index;
        end
      end
    end

    // The head is read from a register, off the index path of the entry views
    assign link_more_than_one = !link_empty[class_index] &&
                                (link_read_slot_next != link_write_slot_q);
    assign link_head_en = link_out_pop || (link_empty[class_index] && link_in_push);
    assign link_head_d = link_more_than_one ? link_entry_q[link_read_slot_next.index] : chosen_index;

    always_ff @(posedge clk) begin
      if (link_head_en) begin
        link_head_q <= link_head_d;
      end
    end

    assign link_out_entry[class_index] = link_head_q;

    assign link_head_valid[class_index] = link_out_valid[class_index];
    assign link_head_entry[class_index] = link_out_entry[class_index];
    assign retry_waiting[class_index] = !fifo_empty[class_index] ||
                                        (!link_empty[class_index] && line_pending);
    assign retry_queued[class_index] = !fifo_empty[class_index];
    assign class_ready[class_index]     = fifo_head_valid[class_index] && link_in_ready[class_index] &&
                                          grant_ready;
  end

  // ---------------------------------------------------------------------------
  // Lines of retried requests
  // ---------------------------------------------------------------------------

  // A newcomer must not link ahead of an older retried request of its line, but
  // one of another line may go while granted reservations are still unfilled.
  // Holding every newcomer back then would keep the class in retry for as long
  // as newcomers keep arriving, and double the REQ traffic. The lines of
  // retried requests are counted from the retry to the link in two tables of
  // hash buckets, and a line is pending only while both of its buckets are set.
  function automatic logic [BucketWidth-1:0] bucket_of(input logic [LINE_ADDR_WIDTH-1:0] line,
                                                       input int unsigned table_index);
    return BucketWidth'(retry_bucket(line, BucketWidth, table_index));
  endfunction

  // A parked reservation links from its entry, any other from the request stage
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      link_from_park[class_index] =
          (entry_view[link_head_entry[class_index]].phase == PHASE_PARKED);
      linked_line[class_index] = link_from_park[class_index] ?
          entry_view[link_head_entry[class_index]].req.line_addr : request_line;
    end
  end

  always_comb begin
    bucket_add    = '0;
    bucket_remove = '0;
    for (int table_index = 0; table_index < BUCKET_TABLES; table_index++) begin
      if (retry_push_valid) begin
        bucket_add[table_index][bucket_of(request_line, table_index)] = 1'b1;
      end
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (link_pop[class_index]) begin
          bucket_remove[table_index][bucket_of(linked_line[class_index], table_index)] = 1'b1;
        end
      end
    end
  end

  assign pending_add    = retry_push_valid;
  assign pending_remove = |link_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= '0;
    end else if (pending_add != pending_remove) begin
      pending_q <= pending_add ? pending_q + 1'b1 : pending_q - 1'b1;
    end
  end

  // Both classes never link in one cycle, so a bucket moves by one at most. A
  // full bucket stops counting and stays in use until every retried request
  // has linked, which keeps it from reading empty too early.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bucket_count_q <= '0;
    end else if ((pending_q == PendingWidth'(1)) && pending_remove && !pending_add) begin
      bucket_count_q <= '0;
    end else begin
      for (int table_index = 0; table_index < BUCKET_TABLES; table_index++) begin
        for (int bucket = 0; bucket < BUCKETS; bucket++) begin
          if (bucket_count_q[table_index][bucket] == BucketFull) begin
            bucket_count_q[table_index][bucket] <= BucketFull;
          end else if (bucket_add[table_index][bucket] && !bucket_remove[table_index][bucket]) begin
            bucket_count_q[table_index][bucket] <= bucket_count_q[table_index][bucket] + 1'b1;
          end else if (!bucket_add[table_index][bucket] && bucket_remove[table_index][bucket]) begin
            bucket_count_q[table_index][bucket] <= bucket_count_q[table_index][bucket] - 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    for (int table_index = 0; table_index < BUCKET_TABLES; table_index++) begin
      bucket_set[table_index] = (
          bucket_count_q[table_index][bucket_of(request_line, table_index)] != '0);
    end
  end

  assign line_pending = &bucket_set;
  assign retry_line_pending = line_pending;

  // ---------------------------------------------------------------------------
  // Grant choice
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      is_free[index] = (entry_view[index].phase == PHASE_FREE);
    end
  end

  // A general entry serves the eviction FIFO only while no general request
  // waits in the FIFO or is held. A class whose held newcomer has its turn
  // leaves the free entry to it.
  assign free_general = is_free & GENERAL_POOL;
  assign evict_pool_free = is_free & EVICT_POOL;

  assign class_can[CLASS_GENERAL] = class_ready[CLASS_GENERAL] && !hold_claim[CLASS_GENERAL] &&
                                    (|free_general);
  assign class_can[CLASS_EVICT]   = class_ready[CLASS_EVICT] && !hold_claim[CLASS_EVICT] &&
                                    ((|evict_pool_free) ||
                                     (fifo_empty[CLASS_GENERAL] && !hold_general &&
                                      (|free_general)));

  always_comb begin
    if (class_can[CLASS_GENERAL] && class_can[CLASS_EVICT]) begin
      chosen = turn_q ? CLASS_EVICT : CLASS_GENERAL;
    end else if (class_can[CLASS_EVICT]) begin
      chosen = CLASS_EVICT;
    end else begin
      chosen = CLASS_GENERAL;
    end
  end

  assign granting = |class_can;

  always_comb begin
    if (chosen == CLASS_GENERAL) begin
      chosen_entry = highest(free_general);
    end else if (|evict_pool_free) begin
      chosen_entry = highest(evict_pool_free);
    end else begin
      chosen_entry = highest(free_general);
    end
  end

  assign chosen_index = encode(chosen_entry);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_q <= 1'b0;
    end else if (&class_can) begin
      turn_q <= !turn_q;
    end
  end

  always_comb begin
    fifo_pop  = '0;
    link_push = '0;
    if (granting) begin
      fifo_pop[chosen]  = 1'b1;
      link_push[chosen] = 1'b1;
    end
  end

  assign retry_granted            = fifo_pop;

  assign reserve_en               = granting ? chosen_entry : '0;
  assign reserve_id               = fifo_head_id[chosen];
  assign reserve_class            = chosen;

  assign grant_valid              = granting;
  assign grant_notice.opcode      = RSPO_CRD_GRANT;
  assign grant_notice.port        = fifo_head_id[chosen].port;
  assign grant_notice.txn_id      = '0;
  assign grant_notice.retry_class = chosen;

endmodule
