// -----------------------------------------------------------------------------
// lhn_trk_grant_chk.sv
// Bound assertions for lhn_trk_grant
// -----------------------------------------------------------------------------

module lhn_trk_grant_chk
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter  int unsigned RETRY_DEPTH     = RETRY_FIFO_DEPTH,
    parameter  int unsigned LINK_DEPTH      = RESERVE_DEPTH,
    parameter  int unsigned BUCKETS         = RETRY_BUCKETS,
    localparam int unsigned RetryCountWidth = $clog2(RETRY_DEPTH + 1),
    localparam int unsigned LinkCountWidth  = $clog2(LINK_DEPTH + 1),
    localparam int unsigned BudgetWidth     = $clog2(3 * RETRY_DEPTH + 1),
    localparam int unsigned BucketWidth     = $clog2(BUCKETS),
    localparam int unsigned BucketCountWidth = 3,
    localparam int unsigned PendingWidth    = $clog2(NUM_CLASSES * (RETRY_DEPTH + LINK_DEPTH) + 1),
    localparam int unsigned LiveWidth       = $clog2(NUM_CLASSES * (RETRY_DEPTH + LINK_DEPTH) + 1)
) (
    input logic                                                 clk,
    input logic                                                 rst_n,
    // Only the phase of each entry is checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_trk_view_t     [NUM_ENTRIES-1:0]                  entry_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              [LINE_ADDR_WIDTH-1:0]              request_line,
    input logic                                                 line_pending,
    input logic              [BUCKET_TABLES-1:0][BUCKETS-1:0][BucketCountWidth-1:0] bucket_count,
    input logic              [PendingWidth-1:0]                  pending_count,
    input logic                                                 retry_push_valid,
    input lhn_retry_class_e                                     retry_push_class,
    input lhn_trk_retry_id_t                                    retry_push_id,
    input logic              [NUM_CLASSES-1:0]                  retry_sent,
    input logic              [NUM_CLASSES-1:0]                  link_pop,
    input logic              [NUM_CLASSES-1:0]                  link_head_valid,
    input logic              [NUM_CLASSES-1:0][ENTRY_WIDTH-1:0] link_head_entry,
    input logic              [NUM_CLASSES-1:0]                  link_in_ready,
    input logic              [NUM_ENTRIES-1:0]                  reserve_en,
    input lhn_trk_retry_id_t                                    reserve_id,
    input lhn_retry_class_e                                     reserve_class,
    input logic                                                 grant_valid,
    // A CRD_GRANT carries no txn_id
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_trk_notice_t                                      grant_notice,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                                                 grant_ready,
    input logic                                                 hold_general
);

  logic [NUM_ENTRIES-1:0] is_free;
  logic [NUM_CLASSES-1:0] pushed;
  logic [NUM_CLASSES-1:0] granted;
  logic [NUM_CLASSES-1:0][RetryCountWidth-1:0] retry_count_q;
  logic [NUM_CLASSES-1:0][RetryCountWidth-1:0] unsent_count_q;
  lhn_trk_retry_id_t retry_entry_q[NUM_CLASSES][RETRY_DEPTH];
  int unsigned retry_head_q[NUM_CLASSES];
  int unsigned retry_tail_q[NUM_CLASSES];
  logic [NUM_CLASSES-1:0][LinkCountWidth-1:0] link_count_q;
  logic [NUM_CLASSES-1:0] link_room;
  logic [ENTRY_WIDTH-1:0] link_entry_q[NUM_CLASSES][LINK_DEPTH];
  int unsigned link_head_q[NUM_CLASSES];
  int unsigned link_tail_q[NUM_CLASSES];
  lhn_trk_retry_id_t [NUM_CLASSES-1:0] retry_oldest;
  logic [NUM_CLASSES-1:0][ENTRY_WIDTH-1:0] link_oldest;
  logic [NUM_CLASSES-1:0] head_sent;
  logic [NUM_CLASSES-1:0] pool_free;
  logic [NUM_CLASSES-1:0] could_grant;
  logic [NUM_CLASSES-1:0][2:0] wait_q;
  logic [NUM_CLASSES-1:0] order_ok;
  logic [NUM_CLASSES-1:0] link_ok;
  logic [NUM_CLASSES-1:0] progress_ok;
  logic reserve_ok;
  logic [NUM_CLASSES-1:0] room_ok;
  logic link_pop_ok;
  logic [RETRY_DEPTH-1:0] retry_live_q[NUM_CLASSES];
  logic [BudgetWidth-1:0] retry_budget_q[NUM_CLASSES][RETRY_DEPTH];
  logic [NUM_CLASSES-1:0] held_back;
  logic [NUM_CLASSES-1:0] bound_ok;
  logic [LINE_ADDR_WIDTH-1:0] retry_line_q[NUM_CLASSES][RETRY_DEPTH];
  logic [LINE_ADDR_WIDTH-1:0] link_line_q[NUM_CLASSES][LINK_DEPTH];
  logic [LINK_DEPTH-1:0] link_live_q[NUM_CLASSES];
  logic line_waits;
  logic [BUCKET_TABLES-1:0][BUCKETS-1:0][LiveWidth-1:0] live_in_bucket;
  logic [LiveWidth-1:0] live_total;
  logic buckets_ok;

  // ---------------------------------------------------------------------------
  // Reference queues
  // ---------------------------------------------------------------------------

  // Retried requests in first-retry order, removed as they are granted, and
  // reserved entries in grant order, removed as they are linked
  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      is_free[index] = (entry_view[index].phase == PHASE_FREE);
    end
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      pushed[class_index]  = retry_push_valid &&
                             (retry_push_class == lhn_retry_class_e'(class_index));
      granted[class_index] = grant_valid && grant_ready &&
                             (reserve_class == lhn_retry_class_e'(class_index));
    end
  end

  // Circular reference queues, so a grant moves no entries
  function automatic int unsigned next_slot(input int unsigned slot, input int unsigned depth);
    return (slot == depth - 1) ? 0 : slot + 1;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_count_q  <= '0;
      unsent_count_q <= '0;
      link_count_q   <= '0;
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        retry_head_q[class_index] <= 0;
        retry_tail_q[class_index] <= 0;
        link_head_q[class_index]  <= 0;
        link_tail_q[class_index]  <= 0;
      end
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        retry_count_q[class_index] <= retry_count_q[class_index]
                                      + RetryCountWidth'(pushed[class_index])
                                      - RetryCountWidth'(granted[class_index]);
        unsent_count_q[class_index] <= unsent_count_q[class_index]
                                       + RetryCountWidth'(pushed[class_index])
                                       - RetryCountWidth'(retry_sent[class_index]);
        link_count_q[class_index] <= link_count_q[class_index]
                                     + LinkCountWidth'(granted[class_index])
                                     - LinkCountWidth'(link_pop[class_index]);
        if (pushed[class_index]) begin
          retry_tail_q[class_index] <= next_slot(retry_tail_q[class_index], RETRY_DEPTH);
        end
        if (granted[class_index]) begin
          retry_head_q[class_index] <= next_slot(retry_head_q[class_index], RETRY_DEPTH);
          link_tail_q[class_index]  <= next_slot(link_tail_q[class_index], LINK_DEPTH);
        end
        if (link_pop[class_index]) begin
          link_head_q[class_index] <= next_slot(link_head_q[class_index], LINK_DEPTH);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (pushed[class_index]) begin
        retry_entry_q[class_index][retry_tail_q[class_index]] <= retry_push_id;
      end
      if (granted[class_index]) begin
        link_entry_q[class_index][link_tail_q[class_index]] <= encode(reserve_en);
      end
    end
  end

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      retry_oldest[class_index] = retry_entry_q[class_index][retry_head_q[class_index]];
      link_oldest[class_index]  = link_entry_q[class_index][link_head_q[class_index]];
    end
  end

  // ---------------------------------------------------------------------------
  // Grant conditions
  // ---------------------------------------------------------------------------

  // RETRY messages leave in retry order, so the oldest request's has left
  // once fewer are unsent than queued. A general entry serves an eviction
  // only while no general request waits or is held. A reservation takes a
  // place in its class's queue from its grant until it links.
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      head_sent[class_index] = (unsent_count_q[class_index] < retry_count_q[class_index]);
      link_room[class_index] = (32'(link_count_q[class_index]) < LINK_DEPTH);
    end
    pool_free[CLASS_GENERAL] = (is_free & GENERAL_POOL) != '0;
    pool_free[CLASS_EVICT]   = ((is_free & EVICT_POOL) != '0) ||
                               ((retry_count_q[CLASS_GENERAL] == '0) && !hold_general &&
                                ((is_free & GENERAL_POOL) != '0));
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      could_grant[class_index] = head_sent[class_index] && pool_free[class_index] &&
                                 grant_ready && link_room[class_index];
    end
  end

  // Cycles a class could be granted but was not, since its last grant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (granted[class_index]) begin
          wait_q[class_index] <= '0;
        end else if (could_grant[class_index] && (wait_q[class_index] != 3'd7)) begin
          wait_q[class_index] <= wait_q[class_index] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Wait bound per retried request
  // ---------------------------------------------------------------------------

  // A request with k retried requests of its class ahead is granted within
  // 3(k + 1) cycles in which its class could be granted but was not
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      held_back[class_index] = could_grant[class_index] && !granted[class_index];
      bound_ok[class_index]  = 1'b1;
      for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
        if (held_back[class_index] && retry_live_q[class_index][slot] &&
            (retry_budget_q[class_index][slot] == '0)) begin
          bound_ok[class_index] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        retry_live_q[class_index] <= '0;
        for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
          retry_budget_q[class_index][slot] <= '0;
        end
      end
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
          if (pushed[class_index] && (retry_tail_q[class_index] == slot)) begin
            retry_live_q[class_index][slot]   <= 1'b1;
            retry_budget_q[class_index][slot] <= BudgetWidth'(3 * (32'(retry_count_q[class_index]) -
                                                 32'(granted[class_index]) + 1));
          end else if (granted[class_index] && (retry_head_q[class_index] == slot)) begin
            retry_live_q[class_index][slot] <= 1'b0;
          end else if (held_back[class_index] && retry_live_q[class_index][slot] &&
                       (retry_budget_q[class_index][slot] != '0)) begin
            retry_budget_q[class_index][slot] <= retry_budget_q[class_index][slot] - 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lines of retried requests until they link
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        link_live_q[class_index] <= '0;
      end
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        for (int slot = 0; slot < LINK_DEPTH; slot++) begin
          if (granted[class_index] && (link_tail_q[class_index] == slot)) begin
            link_live_q[class_index][slot] <= 1'b1;
          end else if (link_pop[class_index] && (link_head_q[class_index] == slot)) begin
            link_live_q[class_index][slot] <= 1'b0;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (pushed[class_index]) begin
        retry_line_q[class_index][retry_tail_q[class_index]] <= request_line;
      end
      if (granted[class_index]) begin
        link_line_q[class_index][link_tail_q[class_index]] <=
            retry_line_q[class_index][retry_head_q[class_index]];
      end
    end
  end

  // A newcomer must see its line pending while a retried request of that line has not linked
  always_comb begin
    line_waits = 1'b0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
        if (retry_live_q[class_index][slot] && (retry_line_q[class_index][slot] == request_line)) begin
          line_waits = 1'b1;
        end
      end
      for (int slot = 0; slot < LINK_DEPTH; slot++) begin
        if (link_live_q[class_index][slot] && (link_line_q[class_index][slot] == request_line)) begin
          line_waits = 1'b1;
        end
      end
    end
  end

  // Each bucket counts the unlinked retried requests of its lines until it is full
  function automatic logic [BucketWidth-1:0] bucket_of(input logic [LINE_ADDR_WIDTH-1:0] line,
                                                       input int unsigned table_index);
    return BucketWidth'(retry_bucket(line, BucketWidth, table_index));
  endfunction

`ifdef FORMAL
  // Counted from the reference queues, which a proof relates to the buckets
  always_comb begin
    live_in_bucket = '0;
    live_total     = '0;
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      for (int slot = 0; slot < RETRY_DEPTH; slot++) begin
        if (retry_live_q[class_index][slot]) begin
          for (int table_index = 0; table_index < BUCKET_TABLES; table_index++) begin
            live_in_bucket[table_index][bucket_of(retry_line_q[class_index][slot], table_index)] += 1'b1;
          end
          live_total += 1'b1;
        end
      end
      for (int slot = 0; slot < LINK_DEPTH; slot++) begin
        if (link_live_q[class_index][slot]) begin
          for (int table_index = 0; table_index < BUCKET_TABLES; table_index++) begin
            live_in_bucket[table_index][bucket_of(link_line_q[class_index][slot], table_index)] += 1'b1;
          end
          live_total += 1'b1;
        end
      end
    end
  end
`else
  // Counted as requests retry and link, since a scan of the full FIFOs per cycle is too slow
  logic [BUCKET_TABLES-1:0][BUCKETS-1:0][LiveWidth-1:0] live_in_bucket_q;
  logic [LiveWidth-1:0] live_total_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_in_bucket_q <= '0;
      live_total_q     <= '0;
    end else begin
      for (int table_index = 0; table_index < BUCKET_TABLES; table_index++) begin
        for (int bucket = 0; bucket < BUCKETS; bucket++) begin
          live_in_bucket_q[table_index][bucket] <= live_in_bucket_q[table_index][bucket]
              + LiveWidth'(retry_push_valid &&
                           (bucket_of(request_line, table_index) == BucketWidth'(bucket)))
              - LiveWidth'(link_pop[0] &&
                           (bucket_of(link_line_q[0][link_head_q[0]], table_index) == BucketWidth'(bucket)))
              - LiveWidth'(link_pop[1] &&
                           (bucket_of(link_line_q[1][link_head_q[1]], table_index) == BucketWidth'(bucket)));
        end
      end
      live_total_q <= live_total_q + LiveWidth'(retry_push_valid) - LiveWidth'(link_pop[0])
                      - LiveWidth'(link_pop[1]);
    end
  end

  assign live_in_bucket = live_in_bucket_q;
  assign live_total     = live_total_q;
`endif

  always_comb begin
    buckets_ok = 1'b1;
    for (int table_index = 0; table_index < BUCKET_TABLES; table_index++) begin
      for (int bucket = 0; bucket < BUCKETS; bucket++) begin
        if ((bucket_count[table_index][bucket] != '1) &&
            (32'(bucket_count[table_index][bucket]) != 32'(live_in_bucket[table_index][bucket]))) begin
          buckets_ok = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      order_ok[class_index] = !granted[class_index] ||
                              (head_sent[class_index] &&
                               (reserve_id == retry_oldest[class_index]) &&
                               (grant_notice.port == retry_oldest[class_index].port) &&
                               (grant_notice.retry_class == reserve_class) &&
                               (grant_notice.opcode == RSPO_CRD_GRANT));
      link_ok[class_index] = (link_head_valid[class_index] == (link_count_q[class_index] != '0)) &&
                             (!link_head_valid[class_index] ||
                              (link_head_entry[class_index] == link_oldest[class_index]));
      progress_ok[class_index] = (wait_q[class_index] <= 3'd3);
      room_ok[class_index] = (link_in_ready[class_index] == link_room[class_index]);
    end

    reserve_ok = 1'b1;
    if (grant_valid) begin
      reserve_ok = ((reserve_en & (reserve_en - 1'b1)) == '0) && (reserve_en != '0) &&
                   ((reserve_en & ~is_free) == '0);
      if (reserve_class == CLASS_GENERAL) begin
        reserve_ok &= (reserve_en & ~GENERAL_POOL) == '0;
      end else if ((is_free & EVICT_POOL) != '0) begin
        reserve_ok &= (reserve_en & ~EVICT_POOL) == '0;
      end else begin
        reserve_ok &= ((reserve_en & ~GENERAL_POOL) == '0) && (retry_count_q[CLASS_GENERAL] == '0) &&
                      !hold_general;
      end
    end

    link_pop_ok = ((link_pop & (link_pop - 1'b1)) == '0) && ((link_pop & ~link_head_valid) == '0);
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  // Each grant must go to the oldest retried request of its class whose RETRY
  // has left, so every retried request is granted once and in retry order.
  // Reservations must link in grant order, and a class's queue must take them
  // exactly while it has room. A class must be granted within three
  // cycles in which it could be, one to load its FIFO head from RAM, one for a
  // grant to the other class and one for an entry taken by a held newcomer.
  always @(posedge clk) begin
    if (rst_n) begin
      a_grant_order :
      assert (&order_ok)
      else $error("lhn_trk_grant granted out of retry order, classes %b", order_ok);

      a_grant_entry :
      assert (reserve_ok)
      else $error("lhn_trk_grant reserved %h, outside the free entries of its class", reserve_en);

      a_link_order :
      assert (&link_ok)
      else $error("lhn_trk_grant link head out of grant order, classes %b", link_ok);

      a_reserve_room :
      assert (&room_ok)
      else $error("lhn_trk_grant reservation queue room differs from its count, classes %b", room_ok);

      a_grant_progress :
      assert (&progress_ok)
      else $error("lhn_trk_grant held back a class that could be granted, classes %b", progress_ok);

      a_retry_wait_bound :
      assert (&bound_ok)
      else $error("lhn_trk_grant held a retried request past its wait bound, classes %b", bound_ok);

      a_line_pending :
      assert (!line_waits || line_pending)
      else $error("lhn_trk_grant line %h of a retried request not yet linked reads as free",
                  request_line);

      a_bucket_count :
      assert (buckets_ok && (32'(pending_count) == 32'(live_total)))
      else $error("lhn_trk_grant retried-line counts differ from the requests not yet linked");

      // The retried-line counter moves each bucket by one at most per cycle
      a_link_pop_single :
      assert (link_pop_ok)
      else $error("lhn_trk_grant link pops %b with heads %b", link_pop, link_head_valid);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_grant_order_sva :
  assert property (&order_ok)
  else $error("lhn_trk_grant granted out of retry order, classes %b", order_ok);

  a_grant_entry_sva :
  assert property (reserve_ok)
  else $error("lhn_trk_grant reserved %h, outside the free entries of its class", reserve_en);

  a_link_order_sva :
  assert property (&link_ok)
  else $error("lhn_trk_grant link head out of grant order, classes %b", link_ok);

  a_reserve_room_sva :
  assert property (&room_ok)
  else $error("lhn_trk_grant reservation queue room differs from its count, classes %b", room_ok);

  a_grant_progress_sva :
  assert property (&progress_ok)
  else $error("lhn_trk_grant held back a class that could be granted, classes %b", progress_ok);

  a_retry_wait_bound_sva :
  assert property (&bound_ok)
  else $error("lhn_trk_grant held a retried request past its wait bound, classes %b", bound_ok);

  a_line_pending_sva :
  assert property (line_waits |-> line_pending)
  else $error("lhn_trk_grant line %h of a retried request not yet linked reads as free",
              request_line);

  a_bucket_count_sva :
  assert property (buckets_ok && (32'(pending_count) == 32'(live_total)))
  else $error("lhn_trk_grant retried-line counts differ from the requests not yet linked");

  a_link_pop_single_sva :
  assert property ($onehot0(link_pop) && ((link_pop & ~link_head_valid) == '0))
  else $error("lhn_trk_grant link pops %b with heads %b", link_pop, link_head_valid);

  a_retry_room :
  assert property ((32'(retry_count_q[0]) <= RETRY_DEPTH) && (32'(retry_count_q[1]) <= RETRY_DEPTH))
  else $error("lhn_trk_grant holds more retried requests than its FIFOs");
`endif

endmodule

bind lhn_trk_grant lhn_trk_grant_chk #(
    .RETRY_DEPTH(RETRY_DEPTH),
    .LINK_DEPTH (LINK_DEPTH),
    .BUCKETS    (BUCKETS)
) u_lhn_trk_grant_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .entry_view      (entry_view),
    .request_line    (request_line),
    .line_pending    (line_pending),
    .bucket_count    (bucket_count_q),
    .pending_count   (pending_q),
    .retry_push_valid(retry_push_valid),
    .retry_push_class(retry_push_class),
    .retry_push_id   (retry_push_id),
    .retry_sent      (retry_sent),
    .link_pop        (link_pop),
    .link_head_valid (link_head_valid),
    .link_head_entry (link_head_entry),
    .link_in_ready   (link_in_ready),
    .reserve_en      (reserve_en),
    .reserve_id      (reserve_id),
    .reserve_class   (reserve_class),
    .grant_valid     (grant_valid),
    .grant_notice    (grant_notice),
    .grant_ready     (grant_ready),
    .hold_general    (hold_general)
);
