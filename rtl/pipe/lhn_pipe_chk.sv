// -----------------------------------------------------------------------------
// lhn_pipe_chk.sv
// Bound assertions for lhn_pipe
// -----------------------------------------------------------------------------

// Whole records are bound, and each property reads a few fields of them
/* verilator lint_off UNUSEDSIGNAL */
module lhn_pipe_chk
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               pipe_init_done,
    input logic                               trk_pipe_pass_valid,
    input lhn_pass_t                          trk_pipe_pass,
    input lhn_pipe_busy_t                     pipe_trk_busy,
    input logic                               pipe_trk_result_valid,
    input lhn_pass_result_t                   pipe_trk_result,
    input logic                               valid_p1,
    input logic                               valid_p2,
    input logic                               valid_p3,
    input logic                               valid_p4,
    input lhn_pass_t                          pass_p1,
    input lhn_pass_t                          pass_p3,
    input lhn_pass_t                          pass_p4,
    input lhn_pipe_ecc_view_t                 sf_view_p3,
    input lhn_pipe_ecc_view_t                 tag_view_p3,
    input lhn_lock_mask_t                     lock_p3,
    input lhn_pipe_action_t                   action_p3,
    input lhn_pipe_action_t                   action_p4,
    input lhn_pass_result_t                   result_p4,
    input logic                               issue_p4,
    input logic               [  SF_WAYS-1:0] sf_write_p4,
    input logic               [  SF_WAYS-1:0] sf_invalidate_p4,
    input logic               [ SLC_WAYS-1:0] tag_invalidate_p4,
    input logic               [ SLC_WAYS-1:0] tag_write_p4,
    input logic                               plru_write_p4,
    input logic                               pipe_trk_cam_valid,
    input logic                               trk_pipe_binv_avail,
    input logic                               pipe_trk_binv_valid,
    input logic                               pipe_snp_req_valid,
    input logic                               pipe_mem_rd_valid,
    input logic                               mem_pipe_wbb_avail,
    input logic                               pipe_mem_wbb_alloc_valid,
    input logic                               pipe_da_req_valid,
    input lhn_da_req_t                        pipe_da_req,
    input logic               [NUM_BANKS-1:0] da_pipe_space
);
  /* verilator lint_on UNUSEDSIGNAL */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic                     pass_hazard;
  logic                     write_any_p4;
  logic [ SF_SET_WIDTH-1:0] write_sf_set;
  logic [SLC_SET_WIDTH-1:0] write_slc_set;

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

  assign write_any_p4  = |{sf_write_p4, tag_write_p4, plru_write_p4};
  assign write_sf_set  = sf_set_of(pass_p4.line_addr);
  assign write_slc_set = slc_set_of(pass_p4.line_addr);

  // ---------------------------------------------------------------------------
  // Initialization and the tracker's side of the hazard rules
  // ---------------------------------------------------------------------------

  a_init_before_pass :
  assert property (trk_pipe_pass_valid |-> pipe_init_done)
  else $error("lhn_pipe received a pass before initialization finished");

  a_init_stays :
  assert property (pipe_init_done |=> pipe_init_done)
  else $error("lhn_pipe init_done fell without a reset");

  // An immediate assertion of one expression, which a formal run can also take
  always @(posedge clk) begin
    if (rst_n) begin
      a_pass_hazard :
      assert (!(trk_pipe_pass_valid && pass_hazard))
      else $error("lhn_pipe received a pass to a busy set or a blocked bank");
    end
  end

  // ---------------------------------------------------------------------------
  // One pass per stage, result in P4
  // ---------------------------------------------------------------------------

  a_stage_p2 :
  assert property (valid_p2 == $past(valid_p1))
  else $error("lhn_pipe P2 does not hold the pass that left P1");

  a_stage_p3 :
  assert property (valid_p3 == $past(valid_p2))
  else $error("lhn_pipe P3 does not hold the pass that left P2");

  a_stage_p4 :
  assert property (valid_p4 == $past(valid_p3))
  else $error("lhn_pipe P4 does not hold the pass that left P3");

  property p_result_in_p4;
    logic [ENTRY_WIDTH-1:0] entry;
    (trk_pipe_pass_valid,
    entry = trk_pipe_pass.entry
    ) |-> ##4 (pipe_trk_result_valid && (pipe_trk_result.entry == entry));
  endproperty

  a_result_in_p4 :
  assert property (p_result_in_p4)
  else $error("lhn_pipe result did not follow its pass by four cycles");

  a_result_only_in_p4 :
  assert property (pipe_trk_result_valid == valid_p4)
  else $error("lhn_pipe result outside P4");

  // ---------------------------------------------------------------------------
  // Bank slots
  // ---------------------------------------------------------------------------

  a_no_bank_collision :
  assert property (valid_p1 && valid_p4 && write_any_p4 |-> bank_of(
      pass_p1.line_addr
  ) != bank_of(
      pass_p4.line_addr
  ))
  else $error("lhn_pipe P1 read and P4 write met on bank %0d", bank_of(pass_p1.line_addr));

  a_write_in_p4 :
  assert property (write_any_p4 |-> valid_p4)
  else $error("lhn_pipe array write without a pass in P4");

  // ---------------------------------------------------------------------------
  // Way locks and victims
  // ---------------------------------------------------------------------------

  a_sf_hit_onehot :
  assert property (valid_p3 |-> $onehot0(sf_view_p3.hit & ~sf_view_p3.uncorrectable))
  else $error("lhn_pipe SF set holds line %h in two ways", pass_p3.line_addr);

  a_tag_hit_onehot :
  assert property (valid_p3 |-> $onehot0(tag_view_p3.hit & ~tag_view_p3.uncorrectable))
  else $error("lhn_pipe SLC set holds line %h in two ways", pass_p3.line_addr);

  a_sf_allocate_unlocked :
  assert property (valid_p3 && action_p3.sf_allocate |-> !lock_p3.sf_lock[action_p3.sf_way])
  else $error("lhn_pipe allocated locked SF way %0d", action_p3.sf_way);

  a_slc_allocate_unlocked :
  assert property (valid_p3 && action_p3.tag_allocate |-> !lock_p3.slc_lock[action_p3.tag_way])
  else $error("lhn_pipe chose locked SLC way %0d as a victim", action_p3.tag_way);

  a_binv_victim_unlocked :
  assert property (valid_p3 && action_p3.binv |-> !lock_p3.sf_lock[action_p3.binv_way])
  else $error("lhn_pipe chose locked SF way %0d for back-invalidation", action_p3.binv_way);

  a_cam_with_victim :
  assert property (pipe_trk_cam_valid == (valid_p3 && action_p3.binv))
  else $error("lhn_pipe CAM query and SF victim path disagree in P3");

  a_decision_not_invalidated :
  assert property (valid_p4 |-> !(action_p4.sf_write && sf_invalidate_p4[action_p4.sf_way]) &&
                               !(action_p4.tag_write && tag_invalidate_p4[action_p4.tag_way]))
  else $error("lhn_pipe wrote a new entry into a way that the pass invalidates");

  // ---------------------------------------------------------------------------
  // Actions only with space, nothing on replay
  // ---------------------------------------------------------------------------

  a_binv_avail :
  assert property (pipe_trk_binv_valid |-> trk_pipe_binv_avail)
  else $error("lhn_pipe requested a back-invalidation with none available");

  a_wbb_avail :
  assert property (pipe_mem_wbb_alloc_valid |-> mem_pipe_wbb_avail)
  else $error("lhn_pipe took a write-back slot with none free");

  a_da_space :
  assert property (pipe_da_req_valid |-> da_pipe_space[pipe_da_req.set[BANK_WIDTH-1:0]])
  else $error("lhn_pipe issued a data array request without space");

  a_victim_read_with_slot :
  assert property (pipe_mem_wbb_alloc_valid |-> pipe_da_req_valid && (pipe_da_req.dest == DEST_WBB))
  else $error("lhn_pipe took a write-back slot without reading the line into it");

  a_replay_has_wake :
  assert property (pipe_trk_result_valid && pipe_trk_result.replay |->
                   (pipe_trk_result.wake != WAKE_NONE))
  else $error("lhn_pipe replayed a pass without a wake event");

  a_replay_quiet :
  assert property (pipe_trk_result_valid && pipe_trk_result.replay |->
                   !issue_p4 && !pipe_snp_req_valid && !pipe_mem_rd_valid && !pipe_da_req_valid &&
                   !pipe_mem_wbb_alloc_valid && !plru_write_p4)
  else $error("lhn_pipe replayed a pass that also issued work");

  a_binv_only_on_replay :
  assert property (pipe_trk_binv_valid |-> pipe_trk_result.replay &&
                   (pipe_trk_result.wake == WAKE_SF_WAY) && pipe_trk_result.sf_way_valid)
  else $error("lhn_pipe requested a back-invalidation without recording the way");

  // ---------------------------------------------------------------------------
  // No line in two ways of a set
  // ---------------------------------------------------------------------------

  // Shadow copies of the valid tags, kept from the writes in P4, keyed by set and way
  logic [ SF_TAG_WIDTH-1:0] sf_shadow     [int];
  logic [SLC_TAG_WIDTH-1:0] tag_shadow    [int];
  logic                     sf_duplicate;
  logic                     tag_duplicate;

  function automatic int shadow_key(int set, int way);
    return set * SF_WAYS + way;
  endfunction

  always_comb begin
    sf_duplicate  = 1'b0;
    tag_duplicate = 1'b0;
    if (valid_p4 && issue_p4 && action_p4.sf_write && (action_p4.sf_entry.state != SF_I)) begin
      for (int way = 0; way < SF_WAYS; way++) begin
        if ((SF_WAY_WIDTH'(way) != action_p4.sf_way) && !sf_write_p4[way] && sf_shadow.exists(
                shadow_key(int'(write_sf_set), way)
            ) && (sf_shadow[shadow_key(
                int'(write_sf_set), way
            )] == action_p4.sf_entry.tag)) begin
          sf_duplicate = 1'b1;
        end
      end
    end
    if (valid_p4 && issue_p4 && action_p4.tag_write && action_p4.tag_entry.valid) begin
      for (int way = 0; way < SLC_WAYS; way++) begin
        if ((SLC_WAY_WIDTH'(way) != action_p4.tag_way) && !tag_write_p4[way] && tag_shadow.exists(
                shadow_key(int'(write_slc_set), way)
            ) && (tag_shadow[shadow_key(
                int'(write_slc_set), way
            )] == action_p4.tag_entry.tag)) begin
          tag_duplicate = 1'b1;
        end
      end
    end
  end

  // The shadow model updates its associative arrays in place
  /* verilator lint_off BLKSEQ */
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_shadow.delete();
      tag_shadow.delete();
    end else begin
      for (int way = 0; way < SF_WAYS; way++) begin
        if (sf_write_p4[way]) begin
          if (issue_p4 && action_p4.sf_write && (action_p4.sf_way == SF_WAY_WIDTH'(way)) &&
              (action_p4.sf_entry.state != SF_I)) begin
            sf_shadow[shadow_key(int'(write_sf_set), way)] = action_p4.sf_entry.tag;
          end else begin
            sf_shadow.delete(shadow_key(int'(write_sf_set), way));
          end
        end
      end
      for (int way = 0; way < SLC_WAYS; way++) begin
        if (tag_write_p4[way]) begin
          if (issue_p4 && action_p4.tag_write && (action_p4.tag_way == SLC_WAY_WIDTH'(way)) &&
              action_p4.tag_entry.valid) begin
            tag_shadow[shadow_key(int'(write_slc_set), way)] = action_p4.tag_entry.tag;
          end else begin
            tag_shadow.delete(shadow_key(int'(write_slc_set), way));
          end
        end
      end
    end
  end
  /* verilator lint_on BLKSEQ */

  a_sf_no_duplicate :
  assert property (!sf_duplicate)
  else $error("lhn_pipe wrote SF line %h into a second way of its set", pass_p4.line_addr);

  a_tag_no_duplicate :
  assert property (!tag_duplicate)
  else $error("lhn_pipe wrote SLC line %h into a second way of its set", pass_p4.line_addr);

  // ---------------------------------------------------------------------------
  // One base read and one SLC fill per transaction
  // ---------------------------------------------------------------------------

  // A completion pass repeats neither the base read nor the SLC fill of its
  // lookup. Reads into the write-back buffer are victims and write-backs.
  logic                   base_read_p4;
  logic                   fill_p4;
  logic                   lookup_issue_p4;
  logic                   complete_issue_p4;
  logic [NUM_ENTRIES-1:0] lookup_base_read_q;
  logic [NUM_ENTRIES-1:0] lookup_fill_q;

  assign base_read_p4 = pipe_mem_rd_valid || (pipe_da_req_valid && (pipe_da_req.dest != DEST_WBB));
  assign fill_p4 = issue_p4 && result_p4.slc_fill;
  assign lookup_issue_p4 = issue_p4 && (pass_p4.kind == PASS_LOOKUP);
  assign complete_issue_p4 = issue_p4 && (pass_p4.kind == PASS_COMPLETE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_base_read_q <= '0;
      lookup_fill_q      <= '0;
    end else if (lookup_issue_p4) begin
      lookup_base_read_q[pass_p4.entry] <= base_read_p4;
      lookup_fill_q[pass_p4.entry]      <= fill_p4;
    end
  end

  a_one_base_read :
  assert property (complete_issue_p4 && lookup_base_read_q[pass_p4.entry] |-> !base_read_p4)
  else
    $error(
        "lhn_pipe completion of entry %0d read line %h again from %0s",
        $sampled(
            pass_p4.entry
        ),
        $sampled(
            pass_p4.line_addr
        ),
        $sampled(
            pipe_mem_rd_valid
        ) ? "memory" : "the SLC"
    );

  a_one_fill :
  assert property (complete_issue_p4 && lookup_fill_q[pass_p4.entry] |-> !fill_p4)
  else
    $error(
        "lhn_pipe completion of entry %0d filled line %h again",
        $sampled(
            pass_p4.entry
        ),
        $sampled(
            pass_p4.line_addr
        )
    );

endmodule

bind lhn_pipe lhn_pipe_chk u_lhn_pipe_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .pipe_init_done          (pipe_init_done),
    .trk_pipe_pass_valid     (trk_pipe_pass_valid),
    .trk_pipe_pass           (trk_pipe_pass),
    .pipe_trk_busy           (pipe_trk_busy),
    .pipe_trk_result_valid   (pipe_trk_result_valid),
    .pipe_trk_result         (pipe_trk_result),
    .valid_p1                (valid_p1),
    .valid_p2                (valid_p2),
    .valid_p3                (valid_p3),
    .valid_p4                (valid_p4),
    .pass_p1                 (pass_p1),
    .pass_p3                 (pass_p3),
    .pass_p4                 (pass_p4),
    .sf_view_p3              (sf_view_p3),
    .tag_view_p3             (tag_view_p3),
    .lock_p3                 (lock_p3),
    .action_p3               (action_p3),
    .action_p4               (action_p4),
    .result_p4               (result_p4),
    .issue_p4                (issue_p4),
    .sf_write_p4             (sf_write_p4),
    .sf_invalidate_p4        (sf_invalidate_p4),
    .tag_invalidate_p4       (tag_invalidate_p4),
    .tag_write_p4            (tag_write_p4),
    .plru_write_p4           (plru_write_p4),
    .pipe_trk_cam_valid      (pipe_trk_cam_valid),
    .trk_pipe_binv_avail     (trk_pipe_binv_avail),
    .pipe_trk_binv_valid     (pipe_trk_binv_valid),
    .pipe_snp_req_valid      (pipe_snp_req_valid),
    .pipe_mem_rd_valid       (pipe_mem_rd_valid),
    .mem_pipe_wbb_avail      (mem_pipe_wbb_avail),
    .pipe_mem_wbb_alloc_valid(pipe_mem_wbb_alloc_valid),
    .pipe_da_req_valid       (pipe_da_req_valid),
    .pipe_da_req             (pipe_da_req),
    .da_pipe_space           (da_pipe_space)
);
