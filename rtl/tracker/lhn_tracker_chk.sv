// -----------------------------------------------------------------------------
// lhn_tracker_chk.sv
// Bound assertions for lhn_tracker
// -----------------------------------------------------------------------------

module lhn_tracker_chk
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter int unsigned RESERVE_BOUND = 20000
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             init_done,
    input logic                             trk_fab_req_ready,
    input logic                             trk_fab_rsp_valid,
    input lhn_rspo_msg_t                    trk_fab_rsp,
    input logic                             fab_trk_rsp_ready,
    input logic                             trk_dout_valid,
    input lhn_dat_t                         trk_dout,
    input logic                             dout_trk_ready,
    input logic                             trk_da_wr_valid,
    input lhn_da_wr_t                       trk_da_wr,
    input logic                             da_trk_wr_ready,
    input logic                             trk_mem_wr_valid,
    input lhn_wbb_wr_t                      trk_mem_wr,
    input logic                             mem_trk_wr_ready,
    input logic                             pipe_trk_result_valid,
    input logic           [ENTRY_WIDTH-1:0] pipe_trk_result_entry,
    input logic                             trk_pipe_binv_avail,
    input logic                             pipe_trk_binv_valid,
    input logic                             trk_atomic_req_valid,
    input logic                             atomic_trk_req_ready,
    input logic           [ENTRY_WIDTH-1:0] trk_atomic_req_entry,
    input logic                             atomic_trk_rsp_valid,
    input logic           [ENTRY_WIDTH-1:0] atomic_trk_rsp_entry,
    input lhn_trk_view_t  [NUM_ENTRIES-1:0] entry_view,
    input logic           [NUM_ENTRIES-1:0] take_en,
    input logic           [NUM_ENTRIES-1:0] reserve_en,
    input logic           [NUM_ENTRIES-1:0] link_en,
    input logic           [NUM_ENTRIES-1:0] pass_en,
    input logic           [NUM_CLASSES-1:0] link_pop,
    input logic                             da_out_done_valid,
    input logic           [ENTRY_WIDTH-1:0] da_out_done_entry,
    input logic                             maint_trk_pass_armed,
    input logic                             maint_trk_pass_valid,
    input logic                             trk_pipe_pass_valid,
    // A pass is checked by its line only
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_pass_t                        trk_pipe_pass,
    /* verilator lint_on UNUSEDSIGNAL */
    input lhn_pipe_busy_t                   pipe_trk_busy
);

  localparam logic [NUM_ENTRIES-1:0] MaintPool = pool_mask(MAINT_FIRST, MAINT_ENTRIES);

  logic        [NUM_ENTRIES-1:0] linked;
  logic        [NUM_ENTRIES-1:0] holds_line;
  logic        [NUM_ENTRIES-1:0] two_heads;
  logic        [NUM_ENTRIES-1:0] two_tails;
  logic        [NUM_ENTRIES-1:0] bad_link;
  logic        [NUM_ENTRIES-1:0] two_preds;
  logic        [NUM_ENTRIES-1:0] bad_pool;
  logic        [NUM_ENTRIES-1:0] reserve_overdue;
  int unsigned                   reserved_cycles [NUM_ENTRIES];
  logic                          pass_hazard;

  // ---------------------------------------------------------------------------
  // Chain and pool state
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      linked[index]     = !((entry_view[index].phase == PHASE_FREE) ||
                            (entry_view[index].phase == PHASE_RESERVED) ||
                            (entry_view[index].phase == PHASE_PARKED));
      holds_line[index] = linked[index] || (entry_view[index].phase == PHASE_PARKED);
    end
  end

  always_comb begin
    int predecessors;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      two_heads[index] = 1'b0;
      two_tails[index] = 1'b0;
      for (int other = index + 1; other < NUM_ENTRIES; other++) begin
        if (linked[index] && linked[other] &&
            (entry_view[index].req.line_addr == entry_view[other].req.line_addr)) begin
          two_heads[index] = two_heads[index] || (entry_view[index].head && entry_view[other].head);
          two_tails[index] = two_tails[index] ||
                             (!entry_view[index].succ_valid && !entry_view[other].succ_valid);
        end
      end

      bad_link[index] = 1'b0;
      if (linked[index] && entry_view[index].succ_valid) begin
        bad_link[index] = !linked[entry_view[index].succ] ||
                          entry_view[entry_view[index].succ].head ||
                          (entry_view[entry_view[index].succ].req.line_addr !=
                           entry_view[index].req.line_addr);
      end

      predecessors = 0;
      for (int other = 0; other < NUM_ENTRIES; other++) begin
        if (linked[other] && entry_view[other].succ_valid &&
            (entry_view[other].succ == ENTRY_WIDTH'(index))) begin
          predecessors++;
        end
      end
      two_preds[index] = (predecessors > 1);

      bad_pool[index]  = 1'b0;
      if (holds_line[index]) begin
        if (EVICT_POOL[index]) begin
          bad_pool[index] = !is_eviction(entry_view[index].req.opcode);
        end else if (BINV_POOL[index]) begin
          bad_pool[index] = (entry_view[index].req.opcode != OP_BINV);
        end else if (GENERAL_POOL[index]) begin
          bad_pool[index] = (entry_view[index].req.opcode == OP_BINV) ||
                            (entry_view[index].req.opcode == OP_CLEAN) ||
                            (entry_view[index].req.opcode == OP_CLEAN_INV);
        end else if (MaintPool[index]) begin
          bad_pool[index] = (entry_view[index].req.opcode != OP_CLEAN) &&
                            (entry_view[index].req.opcode != OP_CLEAN_INV);
        end
      end
      if (MaintPool[index] && (entry_view[index].phase == PHASE_RESERVED)) begin
        bad_pool[index] = 1'b1;
      end
    end
  end

  // Reservations waiting for their resend
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int index = 0; index < NUM_ENTRIES; index++) begin
        reserved_cycles[index] <= 0;
      end
    end else begin
      for (int index = 0; index < NUM_ENTRIES; index++) begin
        if (entry_view[index].phase == PHASE_RESERVED) begin
          reserved_cycles[index] <= reserved_cycles[index] + 1;
        end else begin
          reserved_cycles[index] <= 0;
        end
      end
    end
  end

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      reserve_overdue[index] = (reserved_cycles[index] > RESERVE_BOUND);
    end
  end

  // A pass meets the pipeline's busy report of the cycle it is presented in
  always_comb begin
    pass_hazard = pipe_trk_busy.bank_block[bank_of(trk_pipe_pass.line_addr)];
    for (int slot = 0; slot < PIPE_BUSY_SLOTS; slot++) begin
      if (pipe_trk_busy.set_valid[slot] && (pipe_trk_busy.set[slot] == slc_set_of(
              trk_pipe_pass.line_addr
          ))) begin
        pass_hazard = 1'b1;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  a_req_ready_after_init :
  assert property (!init_done |-> !trk_fab_req_ready)
  else $error("tracker took a request before initialization finished");

  a_rsp_stable :
  assert property (trk_fab_rsp_valid && !fab_trk_rsp_ready |=> trk_fab_rsp_valid && $stable(
      trk_fab_rsp
  ))
  else $error("tracker RSP out changed while stalled");

  a_dout_stable :
  assert property (trk_dout_valid && !dout_trk_ready |=> trk_dout_valid && $stable(trk_dout))
  else $error("tracker DAT out changed while stalled");

  a_da_wr_stable :
  assert property (trk_da_wr_valid && !da_trk_wr_ready |=> trk_da_wr_valid && $stable(trk_da_wr))
  else $error("tracker data array write changed while stalled");

  a_mem_wr_stable :
  assert property (trk_mem_wr_valid && !mem_trk_wr_ready |=> trk_mem_wr_valid && $stable(
      trk_mem_wr
  ))
  else $error("tracker memory write changed while stalled");

  a_binv_when_avail :
  assert property (pipe_trk_binv_valid |-> trk_pipe_binv_avail)
  else $error("back-invalidation requested with no entry available");

  // ---------------------------------------------------------------------------
  // Atomics unit
  // ---------------------------------------------------------------------------

  a_atomic_room :
  assert property (trk_atomic_req_valid |-> atomic_trk_req_ready)
  else $error("atomic request sent with no room in the atomics unit");

  a_atomic_req_entry :
  assert property (trk_atomic_req_valid |->
                   (entry_view[trk_atomic_req_entry].req.opcode == OP_ATOMIC) &&
                   (entry_view[trk_atomic_req_entry].phase == PHASE_WORK))
  else $error("atomic request for entry %0d, which runs no atomic", trk_atomic_req_entry);

  a_atomic_rsp_entry :
  assert property (atomic_trk_rsp_valid |->
                   (entry_view[atomic_trk_rsp_entry].req.opcode == OP_ATOMIC) &&
                   (entry_view[atomic_trk_rsp_entry].phase == PHASE_WORK))
  else $error("atomic result for entry %0d, which runs no atomic", atomic_trk_rsp_entry);

  // ---------------------------------------------------------------------------
  // Direct data array reads
  // ---------------------------------------------------------------------------

  // A beat that leaves the array after its entry was freed or reused carries
  // an HTID that names another transaction
  a_da_done_live :
  assert property (da_out_done_valid |-> (entry_view[da_out_done_entry].phase == PHASE_WORK))
  else $error("direct read of entry %0d left the data array after it finished", da_out_done_entry);

  // ---------------------------------------------------------------------------
  // Allocation and issue
  // ---------------------------------------------------------------------------

  a_take_once :
  assert property ($onehot0(take_en) && $onehot0(reserve_en) && ((take_en & reserve_en) == '0))
  else $error("more than one entry taken or reserved in a cycle");

  for (genvar index = 0; index < NUM_ENTRIES; index++) begin : g_entry
    a_take_idle :
    assert property (take_en[index] |-> (entry_view[index].phase == PHASE_FREE) ||
                                        (entry_view[index].phase == PHASE_RESERVED))
    else $error("entry %0d allocated while in use", index);

    a_reserve_free :
    assert property (reserve_en[index] |-> (entry_view[index].phase == PHASE_FREE))
    else $error("entry %0d reserved while in use", index);

    a_pass_head :
    assert property (pass_en[index] && !link_en[index] |->
                     entry_view[index].head &&
                     ((entry_view[index].phase == PHASE_LOOKUP) ||
                      (entry_view[index].phase == PHASE_COMPLETE)))
    else $error("entry %0d issued while not a ready chain head", index);

    a_reservation_filled :
    assert property (!reserve_overdue[index])
    else $error("entry %0d reserved for %0d cycles without its resend", index, RESERVE_BOUND);
  end

  // An immediate assertion of one expression, which a formal run can also take
  always @(posedge clk) begin
    if (rst_n) begin
      a_pass_clear :
      assert (!(trk_pipe_pass_valid && pass_hazard))
      else $error("tracker issued a pass to a busy set or a blocked bank");
    end
  end

  // The issue stage keeps the set of an armed walk's next pass free, which
  // covers the walk's own issue cycle only if the walk issues while armed
  a_walk_armed :
  assert property (maint_trk_pass_valid |-> maint_trk_pass_armed && !trk_pipe_pass_valid)
  else $error("walk pass issued while not armed or beside a tracker pass");

  a_one_pass :
  assert property ($onehot0(pass_en))
  else $error("more than one pass issued in a cycle");

  // The retried-line count of the grant stage moves by one per cycle
  a_one_link_pop :
  assert property ($onehot0(link_pop))
  else $error("reservations of both classes linked in one cycle");

  a_result_in_pass :
  assert property (pipe_trk_result_valid |->
                   (entry_view[pipe_trk_result_entry].phase == PHASE_PASS))
  else $error("result for entry %0d, which has no pass in flight", pipe_trk_result_entry);

  // ---------------------------------------------------------------------------
  // Chains and pools
  // ---------------------------------------------------------------------------

  a_one_head_per_line :
  assert property (two_heads == '0)
  else $error("two chain heads on one line, entries %b", two_heads);

  a_one_tail_per_line :
  assert property (two_tails == '0)
  else $error("two chain tails on one line, entries %b", two_tails);

  a_links_consistent :
  assert property (bad_link == '0)
  else $error("successor link broken at entries %b", bad_link);

  a_one_predecessor :
  assert property (two_preds == '0)
  else $error("entries with two predecessors %b", two_preds);

  a_pool_use :
  assert property (bad_pool == '0)
  else $error("entry used outside its pool %b", bad_pool);

endmodule

bind lhn_tracker lhn_tracker_chk u_lhn_tracker_chk (
    .clk                  (clk),
    .rst_n                (rst_n),
    .init_done            (init_done),
    .trk_fab_req_ready    (trk_fab_req_ready),
    .trk_fab_rsp_valid    (trk_fab_rsp_valid),
    .trk_fab_rsp          (trk_fab_rsp),
    .fab_trk_rsp_ready    (fab_trk_rsp_ready),
    .trk_dout_valid       (trk_dout_valid),
    .trk_dout             (trk_dout),
    .dout_trk_ready       (dout_trk_ready),
    .trk_da_wr_valid      (trk_da_wr_valid),
    .trk_da_wr            (trk_da_wr),
    .da_trk_wr_ready      (da_trk_wr_ready),
    .trk_mem_wr_valid     (trk_mem_wr_valid),
    .trk_mem_wr           (trk_mem_wr),
    .mem_trk_wr_ready     (mem_trk_wr_ready),
    .pipe_trk_result_valid(pipe_trk_result_valid),
    .pipe_trk_result_entry(pipe_trk_result.entry),
    .trk_pipe_binv_avail  (trk_pipe_binv_avail),
    .pipe_trk_binv_valid  (pipe_trk_binv_valid),
    .trk_atomic_req_valid (trk_atomic_req_valid),
    .atomic_trk_req_ready (atomic_trk_req_ready),
    .trk_atomic_req_entry (trk_atomic_req_entry),
    .atomic_trk_rsp_valid (atomic_trk_rsp_valid),
    .atomic_trk_rsp_entry (atomic_trk_rsp_entry),
    .entry_view           (entry_view),
    .take_en              (take_en),
    .reserve_en           (reserve_en),
    .link_en              (link_en),
    .pass_en              (pass_en),
    .link_pop             (link_pop),
    .da_out_done_valid    (dout_trk_da_done_valid),
    .da_out_done_entry    (dout_trk_da_done_entry),
    .maint_trk_pass_armed (maint_trk_pass_armed),
    .maint_trk_pass_valid (maint_trk_pass_valid),
    .trk_pipe_pass_valid  (trk_pipe_pass_valid),
    .trk_pipe_pass        (trk_pipe_pass),
    .pipe_trk_busy        (pipe_trk_busy)
);
