// -----------------------------------------------------------------------------
// lhn_trk_grant.sv
// Retry FIFOs, entry reservations and credit grants
// -----------------------------------------------------------------------------

module lhn_trk_grant
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry state
    input lhn_trk_view_t [NUM_ENTRIES-1:0] entry_view,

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

    // Reservation of a free entry
    output logic              [NUM_ENTRIES-1:0] reserve_en,
    output lhn_trk_retry_id_t                   reserve_id,
    output lhn_retry_class_e                    reserve_class,

    // CRD_GRANT messages
    output logic            grant_valid,
    output lhn_trk_notice_t grant_notice,
    input  logic            grant_ready
);

  localparam int unsigned LinkDepth = NUM_ENTRIES;
  localparam int unsigned LinkCountWidth = $clog2(LinkDepth + 1);

  logic              [NUM_CLASSES-1:0]                     fifo_push;
  logic              [NUM_CLASSES-1:0]                     fifo_pop;
  logic              [NUM_CLASSES-1:0]                     fifo_head_valid;
  lhn_trk_retry_id_t [NUM_CLASSES-1:0]                     fifo_head_id;
  logic              [NUM_CLASSES-1:0]                     fifo_empty;

  logic              [NUM_CLASSES-1:0]                     link_push;
  logic              [NUM_CLASSES-1:0]                     link_in_ready;
  logic              [NUM_CLASSES-1:0]                     link_out_valid;
  logic              [NUM_CLASSES-1:0][   ENTRY_WIDTH-1:0] link_out_entry;
  logic              [NUM_CLASSES-1:0][LinkCountWidth-1:0] link_count;
  logic              [NUM_CLASSES-1:0]                     link_full;
  logic              [NUM_CLASSES-1:0]                     link_empty;
  logic                                                    unused_link_state;

  logic              [NUM_ENTRIES-1:0]                     is_free;
  logic              [NUM_ENTRIES-1:0]                     free_general;
  logic              [NUM_ENTRIES-1:0]                     evict_pool_free;
  logic              [NUM_CLASSES-1:0]                     class_ready;
  logic              [NUM_CLASSES-1:0]                     class_can;
  logic                                                    turn_q;
  lhn_retry_class_e                                        chosen;
  logic              [NUM_ENTRIES-1:0]                     chosen_entry;
  logic                                                    granting;

  // ---------------------------------------------------------------------------
  // Per-class queues
  // ---------------------------------------------------------------------------

  for (genvar class_index = 0; class_index < NUM_CLASSES; class_index++) begin : g_class
    assign fifo_push[class_index] = retry_push_valid && (retry_push_class == class_index);

    lhn_trk_retry_fifo u_retry_fifo (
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

    lhn_fifo #(
        .WIDTH  (ENTRY_WIDTH),
        .DEPTH  (LinkDepth),
        .OUT_REG(1'b0)
    ) u_link_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (link_push[class_index]),
        .in_ready (link_in_ready[class_index]),
        .in_data  (encode(chosen_entry)),
        .out_valid(link_out_valid[class_index]),
        .out_ready(link_pop[class_index]),
        .out_data (link_out_entry[class_index]),
        .count    (link_count[class_index]),
        .full     (link_full[class_index]),
        .empty    (link_empty[class_index])
    );

    assign link_head_valid[class_index] = link_out_valid[class_index];
    assign link_head_entry[class_index] = link_out_entry[class_index];
    assign retry_waiting[class_index] = !fifo_empty[class_index] || !link_empty[class_index];
    assign class_ready[class_index]     = fifo_head_valid[class_index] && link_in_ready[class_index] &&
                                          grant_ready;
  end

  // The link FIFOs hold at most one index per entry, so their counts are not needed
  assign unused_link_state = ^{link_count, link_full};

  // ---------------------------------------------------------------------------
  // Grant choice
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      is_free[index] = (entry_view[index].phase == PHASE_FREE);
    end
  end

  // A general entry serves the eviction FIFO only while no general request waits in the FIFO
  assign free_general = is_free & GENERAL_POOL;
  assign evict_pool_free = is_free & EVICT_POOL;

  assign class_can[CLASS_GENERAL] = class_ready[CLASS_GENERAL] && (|free_general);
  assign class_can[CLASS_EVICT]   = class_ready[CLASS_EVICT] &&
                                    ((|evict_pool_free) ||
                                     (fifo_empty[CLASS_GENERAL] && (|free_general)));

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

  assign reserve_en               = granting ? chosen_entry : '0;
  assign reserve_id               = fifo_head_id[chosen];
  assign reserve_class            = chosen;

  assign grant_valid              = granting;
  assign grant_notice.opcode      = RSPO_CRD_GRANT;
  assign grant_notice.port        = fifo_head_id[chosen].port;
  assign grant_notice.txn_id      = '0;
  assign grant_notice.retry_class = chosen;

endmodule
