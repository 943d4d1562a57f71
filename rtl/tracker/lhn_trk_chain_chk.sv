// -----------------------------------------------------------------------------
// lhn_trk_chain_chk.sv
// Bound assertions for chain order and entry lifetime
// -----------------------------------------------------------------------------

module lhn_trk_chain_chk
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter int unsigned ENTRIES = NUM_ENTRIES
) (
    input logic                                 clk,
    input logic                                 rst_n,
    // Only the phase, chain and line fields of each entry are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_trk_view_t  [ENTRIES-1:0]         entry_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           [ENTRIES-1:0]         take_en,
    input logic           [ENTRIES-1:0]         link_en,
    input logic                                 link_claim,
    input logic           [LINE_ADDR_WIDTH-1:0] link_line
);

  logic [ENTRIES-1:0]              is_linked;
  logic [ENTRIES-1:0]              is_active;
  logic [ENTRIES-1:0]              is_head;
  logic [ENTRIES-1:0]              is_leaving;
  logic [ENTRIES-1:0]              is_taken;
  logic [ENTRIES-1:0]              on_line;
  logic [ENTRIES-1:0]              allocated_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] older_q;
  logic [ENTRIES-1:0][ENTRIES-1:0] younger;
  logic [ENTRIES-1:0]              out_of_order;
  logic [ENTRIES-1:0]              two_active;
  logic [ENTRIES-1:0]              double_take;
  logic [ENTRIES-1:0]              stray_free;
  logic [ENTRIES-1:0]              last_ahead_leaving;
  logic [ENTRIES-1:0]              last_ahead_left_q;
  logic [ENTRIES-1:0]              late_head;

  // Entry classes
  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      is_linked[index]  = !((entry_view[index].phase == PHASE_FREE) ||
                            (entry_view[index].phase == PHASE_RESERVED) ||
                            (entry_view[index].phase == PHASE_PARKED));
      is_active[index]  = entry_view[index].looked_up || (entry_view[index].phase == PHASE_PASS);
      is_head[index]    = entry_view[index].head;
      is_leaving[index] = (entry_view[index].phase == PHASE_RELEASE);
      is_taken[index]   = !((entry_view[index].phase == PHASE_FREE) ||
                            (entry_view[index].phase == PHASE_RESERVED));
      on_line[index]    = is_linked[index] && !link_en[index] &&
                          (entry_view[index].req.line_addr == link_line);
    end
  end

  // Reference order of each line
  //
  // older_q[i][j] is set when entry i must leave its line before entry j. A
  // request goes behind every entry linked on its line. A claim goes behind
  // the entries that have looked up and ahead of the rest. The bits of an
  // entry are rewritten whenever it links, so stale bits of a freed entry are
  // masked by the linked vector until then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int target = 0; target < ENTRIES; target++) begin
        if (link_en[target]) begin
          for (int other = 0; other < ENTRIES; other++) begin
            older_q[other][target] <= on_line[other] && (!link_claim || is_active[other]);
            older_q[target][other] <= on_line[other] && link_claim && !is_active[other];
          end
        end
      end
    end
  end

  // Entries between their take and their release
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated_q <= '0;
    end else begin
      allocated_q <= (allocated_q | take_en) & ~is_leaving;
    end
  end

  // Two linked entries with an order bit share a line
  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      for (int other = 0; other < ENTRIES; other++) begin
        younger[index][other] = older_q[other][index];
      end
    end
    for (int index = 0; index < ENTRIES; index++) begin
      out_of_order[index] = (is_head[index] || is_leaving[index]) && is_linked[index] &&
                            ((younger[index] & is_linked) != '0);
      two_active[index]   = is_active[index] && is_linked[index] &&
                            ((older_q[index] & is_active & is_linked) != '0);
      double_take[index]  = take_en[index] && allocated_q[index];
      stray_free[index]   = (is_taken[index] != allocated_q[index]) ||
                            (is_leaving[index] && !allocated_q[index]);
    end
  end

  // Successor promotion
  //
  // An entry whose last linked entry ahead is being released must be its
  // line's head in the next cycle, when that entry is free. The order bits
  // rather than the successor pointers are followed, so an entry left out of
  // its chain is still caught.
  always_comb begin
    for (int index = 0; index < ENTRIES; index++) begin
      last_ahead_leaving[index] = is_linked[index] && ((younger[index] & is_linked) != '0) &&
                                  ((younger[index] & is_linked & ~is_leaving) == '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_ahead_left_q <= '0;
    end else begin
      last_ahead_left_q <= last_ahead_leaving;
    end
  end

  assign late_head = last_ahead_left_q & ~is_head;

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      a_chain_order :
      assert (out_of_order == '0)
      else $error("entries %b lead or leave their line ahead of an older entry", out_of_order);

      a_one_active_per_line :
      assert (two_active == '0)
      else $error("entries %b are active beside an older active entry of their line", two_active);

      a_take_once :
      assert (double_take == '0)
      else $error("entries %b taken again before their release", double_take);

      a_free_once :
      assert (stray_free == '0)
      else $error("entries %b busy or released without a take", stray_free);

      a_succ_head_within_1 :
      assert (late_head == '0)
      else $error("entries %b not head 1 cycle after the release ahead of them", late_head);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

`ifndef FORMAL
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_chain_order_sva :
  assert property (out_of_order == '0)
  else $error("entries %b lead or leave their line ahead of an older entry", out_of_order);

  a_one_active_per_line_sva :
  assert property (two_active == '0)
  else $error("entries %b are active beside an older active entry of their line", two_active);

  a_take_once_sva :
  assert property (double_take == '0)
  else $error("entries %b taken again before their release", double_take);

  a_free_once_sva :
  assert property (stray_free == '0)
  else $error("entries %b busy or released without a take", stray_free);

  // A released entry is free in the next cycle
  generate
    for (genvar index = 0; index < ENTRIES; index++) begin : g_release
      a_release_frees :
      assert property (is_leaving[index] |=> (entry_view[index].phase == PHASE_FREE))
      else $error("entry %0d stayed busy after its release", index);
    end
  endgenerate

  // The last entry ahead of a linked entry releases, and 1 cycle later that entry leads its line
  generate
    for (genvar index = 0; index < ENTRIES; index++) begin : g_succ_head
      a_succ_head_within_1_sva :
      assert property (last_ahead_leaving[index] |=> is_head[index])
      else $error("entry %0d not head 1 cycle after the release ahead of it", index);
    end
  endgenerate
`endif

endmodule

// The formal harness of the chain instantiates the checker at its own size
`ifndef FORMAL
bind lhn_trk_alloc lhn_trk_chain_chk u_lhn_trk_chain_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .entry_view(entry_view),
    .take_en   (take_en),
    .link_en   (link_en),
    .link_claim(link_claim),
    .link_line (link_req.line_addr)
);
`endif
