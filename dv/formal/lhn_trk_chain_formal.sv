// -----------------------------------------------------------------------------
// lhn_trk_chain_formal.sv
// Formal harness for line chains and entry lifetime
// -----------------------------------------------------------------------------

module lhn_trk_chain_formal
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter int unsigned ACTIVE   = 3,
    parameter int unsigned BINV_AT  = ACTIVE - 1,
    parameter int unsigned LINE_BITS = 1
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    fab_trk_req_valid,
    input lhn_req_msg_t                            fab_trk_req,
    input logic                                    pipe_trk_binv_valid,
    input lhn_binv_req_t                           pipe_trk_binv,
    input logic                                    maint_trk_stall,
    input logic                                    notice_ready,
    input logic            [ACTIVE-1:0]            pass_free,
    input logic                                    result_valid,
    input lhn_pass_result_t                        result,
    input logic                                    snp_done_valid,
    input logic            [   ENTRY_WIDTH-1:0]    snp_done_entry,
    input lhn_snp_result_t                         snp_done_result,
    input logic                                    ack_valid,
    input logic            [   ENTRY_WIDTH-1:0]    ack_entry,
    input logic                                    da_rd_done_valid,
    input logic            [   ENTRY_WIDTH-1:0]    da_rd_done_entry,
    input logic                                    da_out_done_valid,
    input logic            [   ENTRY_WIDTH-1:0]    da_out_done_entry,
    input logic                                    mem_rd_done_valid,
    input logic            [   ENTRY_WIDTH-1:0]    mem_rd_done_entry,
    input logic                                    mem_rd_done_err,
    input logic                                    da_wr_done_valid,
    input logic            [   ENTRY_WIDTH-1:0]    da_wr_done_entry,
    input logic                                    mem_wr_done_valid,
    input logic            [   ENTRY_WIDTH-1:0]    mem_wr_done_entry,
    input logic                                    beat_valid,
    input logic            [   ENTRY_WIDTH-1:0]    beat_entry,
    input lhn_buf_mode_e                           beat_mode,
    input logic                                    beat_operand,
    input logic                                    beat_atomic,
    input logic                                    beat_old_poison,
    input logic            [ACTIVE-1:0]            rsp_sent,
    input logic            [ACTIVE-1:0]            dout_take,
    input logic            [ACTIVE-1:0]            dout_done,
    input logic            [ACTIVE-1:0]            da_wr_take,
    input logic            [ACTIVE-1:0]            mem_wr_take,
    input logic            [ACTIVE-1:0]            atomic_take,
    input logic                                    event_wbb_freed,
    input logic                                    event_da_space
);

  // Entry numbers of the cut, slot BINV_AT in the back-invalidation pool
  function automatic int unsigned slot_entry(input int unsigned slot);
    return (slot == BINV_AT) ? BINV_FIRST : slot;
  endfunction

  logic                                  first_cycle_q = 1'b1;
  lhn_trk_view_t  [ NUM_ENTRIES-1:0]     entry_view;
  lhn_trk_view_t  [      ACTIVE-1:0]     slot_view;
  lhn_trk_view_t                         idle_view;
  logic           [ NUM_ENTRIES-1:0]     take_en;
  lhn_trk_req_t                          take_req;
  logic                                  take_way_valid;
  logic           [SF_WAY_WIDTH-1:0]     take_way;
  logic           [ NUM_ENTRIES-1:0]     link_en;
  logic                                  link_head;
  logic                                  link_succ_valid;
  logic           [ ENTRY_WIDTH-1:0]     link_succ;
  logic           [ NUM_ENTRIES-1:0]     succ_en;
  logic           [ ENTRY_WIDTH-1:0]     succ_entry;
  logic           [ NUM_ENTRIES-1:0]     unhead_en;
  logic                                  new_valid;
  logic           [ ENTRY_WIDTH-1:0]     new_entry;
  lhn_trk_req_t                          new_req;
  logic           [ NUM_ENTRIES-1:0]     wake_en;
  logic           [ NUM_ENTRIES-1:0]     free_now;
  logic                                  event_entry_freed;
  logic                                  event_binv_freed;
  logic           [      ACTIVE-1:0]     pass_en;
  logic           [      ACTIVE-1:0]     slot_take;
  logic           [      ACTIVE-1:0]     slot_link;
  logic                                  binv_avail;
  logic           [ NUM_ENTRIES-1:0]     claim_block;
  logic                                  binv_claim_q;
  logic                                  link_claim;

  // Entries outside the cut stay busy on a line no request uses
  always_comb begin
    idle_view                = '0;
    idle_view.phase          = PHASE_WORK;
    idle_view.head           = 1'b1;
    idle_view.req.line_addr  = '1;
    entry_view               = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      entry_view[index] = idle_view;
    end
    for (int slot = 0; slot < ACTIVE; slot++) begin
      entry_view[slot_entry(slot)] = slot_view[slot];
      slot_take[slot]              = take_en[slot_entry(slot)];
      slot_link[slot]              = link_en[slot_entry(slot)];
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lhn_trk_alloc u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (1'b1),
      .fab_trk_req_valid   (fab_trk_req_valid),
      .fab_trk_req         (fab_trk_req),
      .trk_fab_req_ready   (),
      .pipe_trk_binv_valid (pipe_trk_binv_valid),
      .pipe_trk_binv       (pipe_trk_binv),
      .trk_pipe_binv_avail (binv_avail),
      .maint_trk_req_valid (1'b0),
      .maint_trk_req_line  ('0),
      .maint_trk_req_inv   (1'b0),
      .trk_maint_req_ready (),
      .trk_maint_idle      (),
      .maint_trk_hold_valid(1'b0),
      .maint_trk_hold_group('0),
      .maint_trk_stall     (maint_trk_stall),
      .maint_trk_bank_block('0),
      .trk_maint_window    (),
      .entry_view          (entry_view),
      .retry_waiting       ('0),
      .link_head_valid     ('0),
      .link_head_entry     ('0),
      .grant_reserve       ('0),
      .retry_queued        ('0),
      .retry_line_pending  (1'b0),
      .retry_granted       ('0),
      .reserve_full        ('0),
      .hold_claim          (),
      .hold_general        (),
      .retry_push_valid    (),
      .retry_push_class    (),
      .retry_push_id       (),
      .link_pop            (),
      .notice_valid        (),
      .notice              (),
      .notice_ready        (notice_ready),
      .take_en             (take_en),
      .take_req            (take_req),
      .take_way_valid      (take_way_valid),
      .take_way            (take_way),
      .link_en             (link_en),
      .link_head           (link_head),
      .link_succ_valid     (link_succ_valid),
      .link_succ           (link_succ),
      .succ_en             (succ_en),
      .succ_entry          (succ_entry),
      .unhead_en           (unhead_en),
      .new_valid           (new_valid),
      .new_entry           (new_entry),
      .new_req             (new_req),
      .claim_block         (claim_block),
      .binv_pending        (),
      .binv_pending_line   (),
      .resend_error        (),
      .resend_error_req    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  for (genvar slot = 0; slot < ACTIVE; slot++) begin : g_slot
    localparam int unsigned Entry = slot_entry(slot);

    lhn_trk_entry u_entry (
        .clk              (clk),
        .rst_n            (rst_n),
        .trk_entry_index  (ENTRY_WIDTH'(Entry)),
        .take_en          (take_en[Entry]),
        .take_req         (take_req),
        .take_way_valid   (take_way_valid),
        .take_way         (take_way),
        .reserve_en       (1'b0),
        .reserve_id       ('0),
        .reserve_class    (CLASS_GENERAL),
        .link_en          (link_en[Entry]),
        .link_head        (link_head),
        .link_succ_valid  (link_succ_valid),
        .link_succ        (link_succ),
        .succ_en          (succ_en[Entry]),
        .succ_entry       (succ_entry),
        .unhead_en        (unhead_en[Entry]),
        .wake_en          (wake_en[Entry]),
        .pass_en          (pass_en[slot]),
        .result_valid     (result_valid),
        .result           (result),
        .snp_done_valid   (snp_done_valid),
        .snp_done_entry   (snp_done_entry),
        .snp_done_result  (snp_done_result),
        .ack_valid        (ack_valid),
        .ack_entry        (ack_entry),
        .da_rd_done_valid (da_rd_done_valid),
        .da_rd_done_entry (da_rd_done_entry),
        .da_out_done_valid(da_out_done_valid),
        .da_out_done_entry(da_out_done_entry),
        .mem_rd_done_valid(mem_rd_done_valid),
        .mem_rd_done_entry(mem_rd_done_entry),
        .mem_rd_done_err  (mem_rd_done_err),
        .da_wr_done_valid (da_wr_done_valid),
        .da_wr_done_entry (da_wr_done_entry),
        .mem_wr_done_valid(mem_wr_done_valid),
        .mem_wr_done_entry(mem_wr_done_entry),
        .beat_valid       (beat_valid),
        .beat_entry       (beat_entry),
        .beat_mode        (beat_mode),
        .beat_operand     (beat_operand),
        .beat_atomic      (beat_atomic),
        .beat_old_poison  (beat_old_poison),
        .rsp_sent         (rsp_sent[slot]),
        .dout_take        (dout_take[slot]),
        .dout_done        (dout_done[slot]),
        .da_wr_take       (da_wr_take[slot]),
        .mem_wr_take      (mem_wr_take[slot]),
        .atomic_take      (atomic_take[slot]),
        .event_entry_freed(event_entry_freed),
        .event_binv_freed (event_binv_freed),
        .event_wbb_freed  (event_wbb_freed),
        .event_da_space   (event_da_space),
        .view             (slot_view[slot]),
        .snoop_error      ()
    );
  end

  // Frees and wake-ups, as the tracker makes them
  always_comb begin
    wake_en = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      free_now[index] = (entry_view[index].phase == PHASE_RELEASE);
      if (free_now[index] && entry_view[index].succ_valid) begin
        wake_en = wake_en | decode(entry_view[index].succ);
      end
    end
  end

  assign event_entry_freed = |free_now;
  assign event_binv_freed  = |(free_now & BINV_POOL);

  // The claim bit of the back-invalidation held by the allocator
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      binv_claim_q <= 1'b0;
    end else if (pipe_trk_binv_valid && binv_avail) begin
      binv_claim_q <= pipe_trk_binv.claim;
    end
  end

  assign link_claim = binv_claim_q && (new_req.opcode == OP_BINV);

  lhn_trk_chain_chk #(
      .ENTRIES(ACTIVE)
  ) u_chain_chk (
      .clk       (clk),
      .rst_n     (rst_n),
      .entry_view(slot_view),
      .take_en   (slot_take),
      .link_en   (slot_link),
      .link_claim(link_claim),
      .link_line (new_req.line_addr)
  );

  lhn_trk_chain_inv #(
      .ACTIVE   (ACTIVE),
      .BINV_AT  (BINV_AT),
      .LINE_BITS(LINE_BITS)
  ) u_chain_inv (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_view      (slot_view),
      .older          (u_chain_chk.older_q),
      .req_out_valid  (u_alloc.u_req_skid.out_valid_q),
      .req_out        (u_alloc.u_req_skid.out_data_q),
      .req_spare_valid(u_alloc.u_req_skid.skid_valid_q),
      .req_spare      (u_alloc.u_req_skid.skid_data_q),
      .binv_valid     (u_alloc.binv_valid_q),
      .binv_line      (u_alloc.binv_q.line_addr),
      .binv_claim     (u_alloc.binv_q.claim),
      .binv_claim_copy(binv_claim_q),
      .defer_valid    (u_alloc.defer_valid_q),
      .backlog_full   (u_alloc.backlog_full_q)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Lines of LINE_BITS, passes to chain heads not held by a claim as the
  // issue stage picks them, results to entries in a pass, and no resends or maintenance
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume ((fab_trk_req.req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH] >> LINE_BITS) == '0);
      assume ((pipe_trk_binv.line_addr >> LINE_BITS) == '0);
      assume (!fab_trk_req.req.resend);
      assume (fab_trk_req.req.opcode != OP_BINV);
      assume ((pass_free & (pass_free - 1'b1)) == '0);
      for (int slot = 0; slot < ACTIVE; slot++) begin
        assume (!pass_free[slot] ||
                (slot_view[slot].head && !claim_block[slot_entry(slot)] &&
                 ((slot_view[slot].phase == PHASE_LOOKUP) ||
                 (slot_view[slot].phase == PHASE_COMPLETE))) ||
                (new_valid && (new_entry == ENTRY_WIDTH'(slot_entry(slot)))));
      end
      assume (!result_valid || (entry_view[result.entry].phase == PHASE_PASS));
    end
  end

  assign pass_en = pass_free;

endmodule
