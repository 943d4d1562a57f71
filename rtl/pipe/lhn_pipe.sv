// -----------------------------------------------------------------------------
// lhn_pipe.sv
// Slice pipeline with snoop filter and SLC tags
// -----------------------------------------------------------------------------

module lhn_pipe
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic           [SLICE_ID_WIDTH-1:0] strap_slice_id,
    output logic                                pipe_init_done,
    // Only the injection fields of the configuration are read here
    /* verilator lint_off UNUSEDSIGNAL */
    input  lhn_slice_cfg_t                      cfg_pipe_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                                pipe_cfg_inj_done,

    // Passes from the tracker and their results
    input  logic             trk_pipe_pass_valid,
    input  lhn_pass_t        trk_pipe_pass,
    output lhn_pipe_busy_t   pipe_trk_busy,
    output logic             pipe_trk_result_valid,
    output lhn_pass_result_t pipe_trk_result,

    // Way locks, address CAM and back-invalidation requests
    output logic                                 pipe_trk_lock_valid,
    output logic           [   SF_SET_WIDTH-1:0] pipe_trk_lock_set,
    input  lhn_lock_mask_t                       trk_pipe_lock,
    output logic                                 pipe_trk_cam_valid,
    output logic           [LINE_ADDR_WIDTH-1:0] pipe_trk_cam_line,
    input  logic                                 trk_pipe_cam_hit,
    input  logic                                 trk_pipe_binv_avail,
    output logic                                 pipe_trk_binv_valid,
    output lhn_binv_req_t                        pipe_trk_binv,

    // Actions
    output logic                                  pipe_snp_req_valid,
    output lhn_snp_req_t                          pipe_snp_req,
    output logic                                  pipe_mem_rd_valid,
    output lhn_mem_rd_req_t                       pipe_mem_rd,
    input  logic                                  mem_pipe_wbb_avail,
    input  logic            [ WBB_SLOT_WIDTH-1:0] mem_pipe_wbb_slot,
    output logic                                  pipe_mem_wbb_alloc_valid,
    output logic            [LINE_ADDR_WIDTH-1:0] pipe_mem_wbb_alloc_line,
    output logic                                  pipe_da_req_valid,
    output lhn_da_req_t                           pipe_da_req,
    input  logic            [      NUM_BANKS-1:0] da_pipe_space,

    // Sets read by maintenance walk passes
    output logic          pipe_maint_walk_valid,
    output lhn_walk_set_t pipe_maint_walk,

    // ECC events, one record per array and class
    output lhn_ras_event_t pipe_cfg_sf_corr_event,
    output lhn_ras_event_t pipe_cfg_sf_uncorr_event,
    output lhn_ras_event_t pipe_cfg_tag_corr_event,
    output lhn_ras_event_t pipe_cfg_tag_uncorr_event
);

  // ---------------------------------------------------------------------------
  // Declarations
  // ---------------------------------------------------------------------------

  // Initialization
  logic                                                          arrays_init_done;
  logic                                                          init_done_q;

  // Stages
  logic                                                          valid_p1;
  logic                                                          valid_p2;
  logic                                                          valid_p3;
  logic                                                          valid_p4;
  lhn_pass_t                                                     pass_p1;
  lhn_pass_t                                                     pass_p2;
  lhn_pass_t                                                     pass_p3;
  // Passes move whole, and synthesis drops the fields that P4 does not read
  /* verilator lint_off UNUSEDSIGNAL */
  lhn_pass_t                                                     pass_p4;
  /* verilator lint_on UNUSEDSIGNAL */

  // Hazard list
  logic                [  HAZARD_STAGES-1:0]                     hazard_valid;
  logic                [  HAZARD_STAGES-1:0][ SLC_SET_WIDTH-1:0] hazard_set;

  // Array ports
  logic                [        SF_WAYS-1:0][ SF_CODE_WIDTH-1:0] sf_code_p2;
  logic                [       SLC_WAYS-1:0][TAG_CODE_WIDTH-1:0] tag_code_p2;
  logic                [     PLRU_WIDTH-1:0]                     plru_p2;
  logic                [        SF_WAYS-1:0]                     sf_write_p4;
  logic                [        SF_WAYS-1:0][ SF_CODE_WIDTH-1:0] sf_code_p4;
  logic                [       SLC_WAYS-1:0]                     tag_write_p4;
  logic                [       SLC_WAYS-1:0][TAG_CODE_WIDTH-1:0] tag_code_p4;
  logic                                                          plru_write_p4;

  // P2
  logic                [     LFSR_WIDTH-1:0]                     lfsr_q;
  lhn_lock_mask_t                                                lock_p2;
  lhn_sf_entry_t       [        SF_WAYS-1:0]                     sf_entry_p2;
  lhn_pipe_ecc_view_t                                            sf_view_p2;
  lhn_slc_tag_t        [       SLC_WAYS-1:0]                     tag_entry_p2;
  lhn_pipe_ecc_view_t                                            tag_view_p2;
  logic                [       SLC_WAYS-1:0]                     tag_dirty_p2;

  // P3
  lhn_sf_entry_t       [        SF_WAYS-1:0]                     sf_entry_p3;
  lhn_pipe_ecc_view_t                                            sf_view_p3;
  lhn_slc_tag_t        [       SLC_WAYS-1:0]                     tag_entry_p3;
  lhn_pipe_ecc_view_t                                            tag_view_p3;
  logic                [       SLC_WAYS-1:0]                     tag_dirty_p3;
  lhn_lock_mask_t                                                lock_p3;
  logic                [     PLRU_WIDTH-1:0]                     plru_p3;
  logic                [        SF_WAYS-1:0]                     victim_ways_p3;
  logic                [   SF_WAY_WIDTH-1:0]                     victim_start_p3;
  logic                [        SF_WAYS-1:0]                     victim_onehot_p3;
  logic                [   SF_WAY_WIDTH-1:0]                     victim_way_p3;
  logic                [   SF_TAG_WIDTH-1:0]                     victim_tag_p3;
  logic                [LINE_ADDR_WIDTH-1:0]                     victim_line_p3;
  lhn_pipe_action_t                                              action_p3;
  lhn_pass_result_t                                              result_p3;
  lhn_pipe_ecc_event_t                                           sf_corr_p3;
  lhn_pipe_ecc_event_t                                           sf_uncorr_p3;
  lhn_pipe_ecc_event_t                                           tag_corr_p3;
  lhn_pipe_ecc_event_t                                           tag_uncorr_p3;
  logic                                                          victim_p3;
  lhn_sf_state_e                                                 lookup_state_p3;

  // P4
  // The allocation flags are read by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  lhn_pipe_action_t                                              action_p4;
  /* verilator lint_on UNUSEDSIGNAL */
  lhn_pass_result_t                                              result_p4;
  lhn_pipe_ecc_event_t                                           sf_corr_p4;
  lhn_pipe_ecc_event_t                                           sf_uncorr_p4;
  lhn_pipe_ecc_event_t                                           tag_corr_p4;
  lhn_pipe_ecc_event_t                                           tag_uncorr_p4;
  logic                [        SF_WAYS-1:0]                     sf_invalidate_p4;
  logic                [       SLC_WAYS-1:0]                     tag_invalidate_p4;
  logic                                                          binv_request;
  logic                                                          wbb_short;
  logic                                                          da_short;
  logic                                                          replay_p4;
  logic                                                          issue_p4;
  lhn_port_dest_t                                                port_p4;
  logic                                                          sf_decision_write;
  logic                                                          tag_decision_write;
  logic                [ SF_CHECK_WIDTH-1:0]                     sf_check_p4;
  logic                [ SF_CHECK_WIDTH-1:0]                     sf_empty_check;
  logic                [TAG_CHECK_WIDTH-1:0]                     tag_check_p4;
  logic                [TAG_CHECK_WIDTH-1:0]                     tag_empty_check;
  logic                [  SF_CODE_WIDTH-1:0]                     sf_code_new;
  logic                [  SF_CODE_WIDTH-1:0]                     sf_code_empty;
  logic                [ TAG_CODE_WIDTH-1:0]                     tag_code_new;
  logic                [ TAG_CODE_WIDTH-1:0]                     tag_code_empty;

  // SF state found by each entry's lookup
  lhn_sf_state_e       [    NUM_ENTRIES-1:0]                     lookup_state_q;
  logic                                                          lookup_state_write;

  // Error injection
  logic                                                          inject_open;
  logic                                                          inject_used_q;
  logic                                                          inject_done_q;
  logic                                                          inject_sf;
  logic                                                          inject_tag;
  logic                                                          inject_sf_ready;
  logic                                                          inject_tag_ready;
  logic                [        SF_WAYS-1:0]                     sf_write_plan;
  logic                [       SLC_WAYS-1:0]                     tag_write_plan;
  logic                [  SF_CODE_WIDTH-1:0]                     sf_flip;
  logic                [ TAG_CODE_WIDTH-1:0]                     tag_flip;
  logic                [   SF_WAY_WIDTH-1:0]                     sf_inject_way;
  logic                [  SLC_WAY_WIDTH-1:0]                     tag_inject_way;

  // ---------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
      valid_p4 <= 1'b0;
    end else begin
      valid_p1 <= trk_pipe_pass_valid;
      valid_p2 <= valid_p1;
      valid_p3 <= valid_p2;
      valid_p4 <= valid_p3;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_pipe_pass_valid) pass_p1 <= trk_pipe_pass;
    if (valid_p1) pass_p2 <= pass_p1;
    if (valid_p2) pass_p3 <= pass_p2;
    if (valid_p3) pass_p4 <= pass_p3;
  end

  // ---------------------------------------------------------------------------
  // Hazard list and bank write slots
  // ---------------------------------------------------------------------------

  // Every pass in P1 to P3 holds its SLC set until it writes in P4, so a later
  // pass of the set always reads what the older one wrote. The P3 entry is also
  // covered by the bank block, because one set lies in one bank.
  assign hazard_valid = {valid_p3, valid_p2, valid_p1};
  assign hazard_set = {
    slc_set_of(pass_p3.line_addr), slc_set_of(pass_p2.line_addr), slc_set_of(pass_p1.line_addr)
  };

  always_comb begin
    pipe_trk_busy = '0;
    for (int slot = 0; slot < int'(HAZARD_STAGES); slot++) begin
      pipe_trk_busy.set_valid[slot] = hazard_valid[slot];
      pipe_trk_busy.set[slot] = hazard_set[slot];
    end

    // A pass issued now reads in the cycle when the P3 pass writes
    pipe_trk_busy.bank_block = valid_p3 ? (NUM_BANKS'(1) << bank_of(pass_p3.line_addr)) : '0;
  end

  // ---------------------------------------------------------------------------
  // Initialization flag
  // ---------------------------------------------------------------------------

  // The flag reaches the slice's REQ ready from a flop of its own, one cycle
  // after the arrays finish, because the arrays' own flag drives every write
  // enable of the clearing pass and is slow to leave its buffer tree.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (arrays_init_done) begin
      init_done_q <= 1'b1;
    end
  end

  assign pipe_init_done = init_done_q;

  // ---------------------------------------------------------------------------
  // P1: array read and lock query
  // ---------------------------------------------------------------------------

  lhn_pipe_arrays u_arrays (
      .clk               (clk),
      .rst_n             (rst_n),
      .init_done         (arrays_init_done),
      .read_p1           (valid_p1),
      .read_bank_p1      (bank_of(pass_p1.line_addr)),
      .read_sf_index_p1  (pass_p1.line_addr[SF_SET_WIDTH-1:BANK_WIDTH]),
      .read_slc_index_p1 (pass_p1.line_addr[SLC_SET_WIDTH-1:BANK_WIDTH]),
      .sf_code_p2        (sf_code_p2),
      .tag_code_p2       (tag_code_p2),
      .plru_p2           (plru_p2),
      .write_bank_p4     (bank_of(pass_p4.line_addr)),
      .write_sf_index_p4 (pass_p4.line_addr[SF_SET_WIDTH-1:BANK_WIDTH]),
      .write_slc_index_p4(pass_p4.line_addr[SLC_SET_WIDTH-1:BANK_WIDTH]),
      .sf_write_p4       (sf_write_p4),
      .sf_code_p4        (sf_code_p4),
      .tag_write_p4      (tag_write_p4),
      .tag_code_p4       (tag_code_p4),
      .plru_write_p4     (plru_write_p4),
      .plru_p4           (action_p4.plru)
  );

  assign pipe_trk_lock_valid = valid_p1;
  assign pipe_trk_lock_set   = sf_set_of(pass_p1.line_addr);

  // ---------------------------------------------------------------------------
  // P2: correction and compare
  // ---------------------------------------------------------------------------

  // Taps 16, 14, 13, 11 give the maximal sequence
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr_q <= LFSR_WIDTH'(1);
    end else if (valid_p2) begin
      lfsr_q <= {lfsr_q[LFSR_WIDTH-2:0], lfsr_q[15] ^ lfsr_q[13] ^ lfsr_q[12] ^ lfsr_q[10]};
    end
  end

  // The pass's own recorded ways never lock it out. A lookup that waits on a
  // back-invalidation holds the victim way, and takes it on its replay.
  always_comb begin
    lock_p2 = trk_pipe_lock;
    if (pass_p2.sf_way_valid) lock_p2.sf_lock[pass_p2.sf_way] = 1'b0;
    if (pass_p2.slc_way_valid) lock_p2.slc_lock[pass_p2.slc_way] = 1'b0;
  end

  lhn_pipe_decode u_decode (
      .sf_code_p2  (sf_code_p2),
      .tag_code_p2 (tag_code_p2),
      .line_addr_p2(pass_p2.line_addr),
      .sf_entry_p2 (sf_entry_p2),
      .sf_view_p2  (sf_view_p2),
      .tag_entry_p2(tag_entry_p2),
      .tag_view_p2 (tag_view_p2),
      .tag_dirty_p2(tag_dirty_p2)
  );

  // ---------------------------------------------------------------------------
  // P3: decision
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (valid_p2) begin
      sf_entry_p3     <= sf_entry_p2;
      sf_view_p3      <= sf_view_p2;
      tag_entry_p3    <= tag_entry_p2;
      tag_view_p3     <= tag_view_p2;
      tag_dirty_p3    <= tag_dirty_p2;
      lock_p3         <= lock_p2;
      plru_p3         <= plru_p2;
      victim_start_p3 <= lfsr_q[SF_WAY_WIDTH-1:0];
      lookup_state_p3 <= lookup_state_q[pass_p2.entry];
    end
  end

  // The SF victim is picked and its line selected from registered state,
  // because the pick missed the clock at the end of P2. The CAM query in this
  // stage takes the line.
  assign victim_ways_p3 = sf_victim_ways(
      sf_view_p3.valid, sf_view_p3.uncorrectable, lock_p3.sf_lock
  );
  assign victim_p3 = sf_victim_needed(
      pass_p3.kind,
      pass_p3.opcode,
      pass_p3.sf_way_valid,
      sf_view_p3.hit,
      sf_view_p3.valid,
      sf_view_p3.uncorrectable,
      lock_p3.sf_lock
  );
  assign victim_onehot_p3 = sf_victim_pick(victim_ways_p3, victim_start_p3);

  always_comb begin
    victim_way_p3 = '0;
    victim_tag_p3 = '0;
    for (int way = 0; way < SF_WAYS; way++) begin
      if (victim_onehot_p3[way]) begin
        victim_way_p3 = victim_way_p3 | SF_WAY_WIDTH'(way);
        victim_tag_p3 = victim_tag_p3 | sf_entry_p3[way].tag;
      end
    end
  end

  assign victim_line_p3 = {victim_tag_p3, sf_set_of(pass_p3.line_addr)};

  lhn_pipe_decide u_decide (
      .pass_p3        (pass_p3),
      .sf_entry_p3    (sf_entry_p3),
      .sf_view_p3     (sf_view_p3),
      .tag_entry_p3   (tag_entry_p3),
      .tag_view_p3    (tag_view_p3),
      .tag_dirty_p3   (tag_dirty_p3),
      .lock_p3        (lock_p3),
      .plru_p3        (plru_p3),
      .victim_way_p3  (victim_way_p3),
      .victim_line_p3 (victim_line_p3),
      .victim_p3      (victim_p3),
      .lookup_state_p3(lookup_state_p3),
      .action_p3      (action_p3),
      .result_p3      (result_p3)
  );

  // Every way in error counts, and each class names its lowest way
  assign sf_corr_p3                = ecc_event(sf_view_p3.corrected, sf_view_p3.syndrome);
  assign sf_uncorr_p3              = ecc_event(sf_view_p3.uncorrectable, sf_view_p3.syndrome);
  assign tag_corr_p3               = ecc_event(tag_view_p3.corrected, tag_view_p3.syndrome);
  assign tag_uncorr_p3             = ecc_event(tag_view_p3.uncorrectable, tag_view_p3.syndrome);

  assign pipe_trk_cam_valid        = valid_p3 && victim_p3;
  assign pipe_trk_cam_line         = victim_line_p3;

  // A walk pass takes no table row and hands the set it read to the walker
  assign pipe_maint_walk_valid     = valid_p3 && (pass_p3.kind == PASS_WALK);
  assign pipe_maint_walk.line_addr = pass_p3.line_addr;
  assign pipe_maint_walk.sf_valid  = sf_view_p3.valid & ~sf_view_p3.uncorrectable;
  assign pipe_maint_walk.sf_entry  = sf_entry_p3;
  assign pipe_maint_walk.slc_valid = tag_view_p3.valid & ~tag_view_p3.uncorrectable;
  assign pipe_maint_walk.slc_tag   = tag_entry_p3;

  // ---------------------------------------------------------------------------
  // P4: replay check, array writes and actions
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (valid_p3) begin
      action_p4         <= action_p3;
      result_p4         <= result_p3;
      sf_corr_p4        <= sf_corr_p3;
      sf_uncorr_p4      <= sf_uncorr_p3;
      tag_corr_p4       <= tag_corr_p3;
      tag_uncorr_p4     <= tag_uncorr_p3;
      sf_invalidate_p4  <= sf_view_p3.uncorrectable;
      tag_invalidate_p4 <= tag_view_p3.uncorrectable;
    end
  end

  // Shortages of the memory interface and data array are found here, so the
  // pass replays without a side effect
  assign binv_request = action_p4.binv && trk_pipe_binv_avail;
  assign wbb_short    = action_p4.wbb_alloc && !mem_pipe_wbb_avail;
  assign da_short     = action_p4.da_read && !da_pipe_space[pipe_da_req.set[BANK_WIDTH-1:0]];
  assign replay_p4    = result_p4.replay || wbb_short || da_short;
  assign issue_p4     = valid_p4 && !replay_p4;

  always_comb begin
    pipe_trk_result = result_p4;
    if (action_p4.binv) begin
      pipe_trk_result.wake = trk_pipe_binv_avail ? WAKE_SF_WAY : WAKE_BINV_FREE;
      if (trk_pipe_binv_avail) begin
        pipe_trk_result.sf_way_valid = 1'b1;
        pipe_trk_result.sf_way       = action_p4.binv_way;
      end
    end else if (!result_p4.replay && (wbb_short || da_short)) begin
      pipe_trk_result               = '0;
      pipe_trk_result.kind          = result_p4.kind;
      pipe_trk_result.entry         = result_p4.entry;
      pipe_trk_result.replay        = 1'b1;
      pipe_trk_result.wake          = wbb_short ? WAKE_WBB_FREE : WAKE_DA_SPACE;
      pipe_trk_result.sf_way_valid  = pass_p4.sf_way_valid;
      pipe_trk_result.sf_way        = pass_p4.sf_way;
      pipe_trk_result.slc_way_valid = pass_p4.slc_way_valid;
      pipe_trk_result.slc_way       = pass_p4.slc_way;
      pipe_trk_result.slc_hit       = result_p4.slc_hit;
      pipe_trk_result.slc_dirty     = result_p4.slc_dirty;
      pipe_trk_result.sf_state      = result_p4.sf_state;
      pipe_trk_result.sf_presence   = result_p4.sf_presence;
      pipe_trk_result.sf_owner      = result_p4.sf_owner;
    end
  end

  assign pipe_trk_result_valid    = valid_p4;

  // Back-invalidation request
  assign pipe_trk_binv_valid      = valid_p4 && binv_request;
  assign pipe_trk_binv.line_addr  = action_p4.binv_line;
  assign pipe_trk_binv.sf_way     = action_p4.binv_way;
  assign pipe_trk_binv.claim      = trk_pipe_cam_hit;

  // Snoops
  assign pipe_snp_req_valid       = issue_p4 && action_p4.snoop;
  assign pipe_snp_req.entry       = pass_p4.entry;
  assign pipe_snp_req.req_opcode  = pass_p4.opcode;
  assign pipe_snp_req.owner_dirty = result_p4.sf_state == SF_O;
  assign pipe_snp_req.opcode      = action_p4.snoop_opcode;
  assign pipe_snp_req.targets     = action_p4.snoop_targets;
  assign pipe_snp_req.inv_targets = action_p4.snoop_inv_targets;
  assign pipe_snp_req.line_addr   = pass_p4.line_addr;
  assign pipe_snp_req.fwd_port    = pass_p4.src_port;
  assign pipe_snp_req.fwd_txn_id  = pass_p4.txn_id;

  // Data reads
  assign port_p4.tgt_port         = pass_p4.src_port;
  assign port_p4.txn_id           = pass_p4.txn_id;
  assign port_p4.htid             = htid_of(strap_slice_id, pass_p4.entry);
  assign port_p4.state            = result_p4.grant;

  assign pipe_da_req_valid        = issue_p4 && action_p4.da_read;
  assign pipe_da_req.op           = DA_READ;
  assign pipe_da_req.dest         = action_p4.da_dest;
  assign pipe_da_req.set          = slc_set_of(pass_p4.line_addr);
  assign pipe_da_req.way          = action_p4.da_way;
  assign pipe_da_req.entry        = pass_p4.entry;
  assign pipe_da_req.wbb_slot     = mem_pipe_wbb_slot;
  assign pipe_da_req.port         = port_p4;

  assign pipe_mem_rd_valid        = issue_p4 && action_p4.mem_read;
  assign pipe_mem_rd.entry        = pass_p4.entry;
  assign pipe_mem_rd.line_addr    = pass_p4.line_addr;
  assign pipe_mem_rd.dest         = action_p4.mem_dest;
  assign pipe_mem_rd.port         = port_p4;

  assign pipe_mem_wbb_alloc_valid = issue_p4 && action_p4.wbb_alloc;
  assign pipe_mem_wbb_alloc_line  = action_p4.wbb_line;

  // ---------------------------------------------------------------------------
  // P4: lookup state of the entry
  // ---------------------------------------------------------------------------

  // The completion pass takes its row from the SF state that its lookup found.
  // A way that turns uncorrectable in between reads as I, and its row would
  // otherwise repeat the SLC fill or the base read that the lookup has made.
  assign lookup_state_write       = issue_p4 && (pass_p4.kind == PASS_LOOKUP);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookup_state_q <= {NUM_ENTRIES{SF_I}};
    end else if (lookup_state_write) begin
      lookup_state_q[pass_p4.entry] <= result_p4.sf_state;
    end
  end

  // ---------------------------------------------------------------------------
  // P4: array write data and error injection
  // ---------------------------------------------------------------------------

  assign sf_decision_write  = issue_p4 && action_p4.sf_write;
  assign tag_decision_write = issue_p4 && action_p4.tag_write;
  assign plru_write_p4      = issue_p4 && action_p4.plru_write;

  // Uncorrectable ways are invalidated even when the pass replays
  always_comb begin
    sf_write_p4  = valid_p4 ? sf_invalidate_p4 : '0;
    tag_write_p4 = valid_p4 ? tag_invalidate_p4 : '0;
    if (sf_decision_write) sf_write_p4[action_p4.sf_way] = 1'b1;
    if (tag_decision_write) tag_write_p4[action_p4.tag_way] = 1'b1;
  end

  lhn_secded_enc #(
      .DATA_WIDTH (SF_DATA_WIDTH),
      .CHECK_WIDTH(SF_CHECK_WIDTH)
  ) u_sf_enc (
      .data  (action_p4.sf_entry),
      .poison(1'b0),
      .check (sf_check_p4)
  );

  lhn_secded_enc #(
      .DATA_WIDTH (SF_DATA_WIDTH),
      .CHECK_WIDTH(SF_CHECK_WIDTH)
  ) u_sf_empty_enc (
      .data  ('0),
      .poison(1'b0),
      .check (sf_empty_check)
  );

  lhn_secded_enc #(
      .DATA_WIDTH (TAG_DATA_WIDTH),
      .CHECK_WIDTH(TAG_CHECK_WIDTH)
  ) u_tag_enc (
      .data  (action_p4.tag_entry),
      .poison(1'b0),
      .check (tag_check_p4)
  );

  lhn_secded_enc #(
      .DATA_WIDTH (TAG_DATA_WIDTH),
      .CHECK_WIDTH(TAG_CHECK_WIDTH)
  ) u_tag_empty_enc (
      .data  ('0),
      .poison(1'b0),
      .check (tag_empty_check)
  );

  // The next code word written to the chosen array loses one or two data bits.
  // Data and the corrupted way do not wait for the replay decision, which only
  // gates the write enables and the injection's done flag.
  always_comb begin
    sf_write_plan  = valid_p4 ? sf_invalidate_p4 : '0;
    tag_write_plan = valid_p4 ? tag_invalidate_p4 : '0;
    if (valid_p4 && action_p4.sf_write) sf_write_plan[action_p4.sf_way] = 1'b1;
    if (valid_p4 && action_p4.tag_write) tag_write_plan[action_p4.tag_way] = 1'b1;
  end

  assign inject_open      = cfg_pipe_cfg.inj_arm && (!inject_used_q || cfg_pipe_cfg.inj_load);
  assign inject_sf_ready  = inject_open && (cfg_pipe_cfg.inj_array == INJ_SF) && |sf_write_plan;
  assign inject_tag_ready = inject_open && (cfg_pipe_cfg.inj_array == INJ_TAG) && |tag_write_plan;
  assign sf_inject_way = first_way(sf_write_plan);
  assign tag_inject_way = first_way(tag_write_plan);
  assign inject_sf = inject_sf_ready && sf_write_p4[sf_inject_way];
  assign inject_tag = inject_tag_ready && tag_write_p4[tag_inject_way];
  assign sf_flip = SF_CODE_WIDTH'(cfg_pipe_cfg.inj_double ? 2'b11 : 2'b01);
  assign tag_flip = TAG_CODE_WIDTH'(cfg_pipe_cfg.inj_double ? 2'b11 : 2'b01);

  assign sf_code_new = {sf_check_p4, action_p4.sf_entry};
  assign sf_code_empty = {sf_empty_check, SF_DATA_WIDTH'(0)};
  assign tag_code_new = {tag_check_p4, action_p4.tag_entry};
  assign tag_code_empty = {tag_empty_check, TAG_DATA_WIDTH'(0)};

  // The decision's way gets the new entry, an invalidated way the empty one.
  // The decision never takes a way that the pass invalidates.
  always_comb begin
    for (int way = 0; way < SF_WAYS; way++) begin
      sf_code_p4[way] = sf_code_empty;
      if (action_p4.sf_write && (action_p4.sf_way == SF_WAY_WIDTH'(way))) begin
        sf_code_p4[way] = sf_code_new;
      end
      if (inject_sf_ready && (sf_inject_way == SF_WAY_WIDTH'(way))) begin
        sf_code_p4[way] = sf_code_p4[way] ^ sf_flip;
      end
    end
    for (int way = 0; way < SLC_WAYS; way++) begin
      tag_code_p4[way] = tag_code_empty;
      if (action_p4.tag_write && (action_p4.tag_way == SLC_WAY_WIDTH'(way))) begin
        tag_code_p4[way] = tag_code_new;
      end
      if (inject_tag_ready && (tag_inject_way == SLC_WAY_WIDTH'(way))) begin
        tag_code_p4[way] = tag_code_p4[way] ^ tag_flip;
      end
    end
  end

  // One injection per arming, and ARM falls once the configuration block sees done.
  // An arming loaded again while PENDING stays set opens a new injection.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_used_q <= 1'b0;
      inject_done_q <= 1'b0;
    end else begin
      inject_used_q <= cfg_pipe_cfg.inj_arm &&
                       ((inject_used_q && !cfg_pipe_cfg.inj_load) || inject_sf || inject_tag);
      inject_done_q <= inject_sf || inject_tag;
    end
  end

  assign pipe_cfg_inj_done = inject_done_q;

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------

  lhn_ras_event_t                    ecc_base_p4;
  logic           [SF_SET_WIDTH-1:0] sf_set_p4;
  logic           [SF_SET_WIDTH-1:0] tag_set_p4;

  function automatic lhn_ras_event_t ecc_record(
      input lhn_ras_event_t base, input logic valid, input lhn_pipe_ecc_event_t summary,
      input lhn_err_class_e err_class, input logic [SF_SET_WIDTH-1:0] set);
    lhn_ras_event_t record;
    record           = base;
    record.valid     = valid && summary.valid;
    record.err_class = err_class;
    record.syndrome  = 8'(summary.syndrome);
    record.set       = set;
    record.way       = summary.way;
    record.extra     = summary.extra;
    return record;
  endfunction

  // Fields of the pass that every record carries
  always_comb begin
    ecc_base_p4        = '0;
    ecc_base_p4.addr   = {pass_p4.line_addr, LINE_OFFSET_WIDTH'(0)};
    ecc_base_p4.slice  = strap_slice_id;
    ecc_base_p4.port   = pass_p4.src_port;
    ecc_base_p4.opcode = pass_p4.opcode;
  end

  assign sf_set_p4 = sf_set_of(pass_p4.line_addr);
  assign tag_set_p4 = SF_SET_WIDTH'(slc_set_of(pass_p4.line_addr));

  assign pipe_cfg_sf_corr_event = ecc_record(
      ecc_base_p4, valid_p4, sf_corr_p4, ERR_SF_CORR, sf_set_p4
  );
  assign pipe_cfg_sf_uncorr_event = ecc_record(
      ecc_base_p4, valid_p4, sf_uncorr_p4, ERR_SF_UNCORR, sf_set_p4
  );
  assign pipe_cfg_tag_corr_event = ecc_record(
      ecc_base_p4, valid_p4, tag_corr_p4, ERR_TAG_CORR, tag_set_p4
  );
  assign pipe_cfg_tag_uncorr_event = ecc_record(
      ecc_base_p4, valid_p4, tag_uncorr_p4, ERR_TAG_UNCORR, tag_set_p4
  );

endmodule
