// -----------------------------------------------------------------------------
// lhn_pipe_cover.sv
// Outcome cells and way choices of the slice pipeline
// -----------------------------------------------------------------------------

// Whole records are bound, and each cover point reads a few fields of them
/* verilator lint_off UNUSEDSIGNAL */
module lhn_pipe_cover
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   valid_p3,
    input lhn_pass_t                              pass_p3,
    input lhn_pass_result_t                       result_p3,
    input lhn_pipe_action_t                       action_p3,
    input lhn_pipe_ecc_view_t                     sf_view_p3,
    input lhn_pipe_ecc_view_t                     tag_view_p3,
    input logic               [     SLC_WAYS-1:0] tag_dirty_p3,
    input lhn_lock_mask_t                         lock_p3,
    input logic                                   issue_p4,
    input lhn_pass_t                              pass_p4,
    input lhn_pass_result_t                       result_p4,
    input lhn_pipe_action_t                       action_p4,
    input logic                                   pipe_trk_binv_valid,
    input lhn_binv_req_t                          pipe_trk_binv,
    input logic                                   mem_pipe_wbb_avail,
    input logic                   [NUM_BANKS-1:0] da_pipe_space
);
  /* verilator lint_on UNUSEDSIGNAL */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Lookup outcome
  // ---------------------------------------------------------------------------

  logic             lookup;
  lhn_opcode_e      opcode;
  lhn_sf_state_e    state;
  logic             holder;
  logic             owner;
  logic             perr;
  logic             slc_miss;
  logic             slc_clean;
  logic             slc_dirty;
  logic             read_op;
  logic             evict_op;
  logic             snoop_fwd_unique;
  logic             snoop_inv_data;

  assign lookup    = issue_p4 && (pass_p4.kind == PASS_LOOKUP);
  assign opcode    = pass_p4.opcode;
  assign state     = result_p4.sf_state;
  assign holder    = (32'(pass_p4.src_port) < NUM_REQ_PORTS)
                     && result_p4.sf_presence[pass_p4.src_port[REQ_ID_WIDTH-1:0]];
  assign owner     = holder && ((state == SF_O) || (state == SF_U))
                     && (result_p4.sf_owner == pass_p4.src_port[REQ_ID_WIDTH-1:0]);
  assign perr      = result_p4.protocol_err;
  assign slc_miss  = !result_p4.slc_hit;
  assign slc_clean = result_p4.slc_hit && !result_p4.slc_dirty;
  assign slc_dirty = result_p4.slc_hit && result_p4.slc_dirty;
  assign read_op   = (opcode == OP_RD_SHARED) || (opcode == OP_RD_UNIQUE);
  assign evict_op  = (opcode == OP_WB_DIRTY) || (opcode == OP_WB_CLEAN) || (opcode == OP_EVICT);

  assign snoop_fwd_unique = action_p4.snoop && (action_p4.snoop_opcode == SNP_FWD_UNIQUE);
  assign snoop_inv_data   = action_p4.snoop && (action_p4.snoop_opcode == SNP_INV_DATA);

  // ---------------------------------------------------------------------------
  // Reads
  // ---------------------------------------------------------------------------

  c_r1_slc_miss: cover property (lookup && opcode == OP_RD_SHARED && state == SF_I && slc_miss);
  c_r1_slc_clean: cover property (lookup && opcode == OP_RD_SHARED && state == SF_I && slc_clean);
  c_r1_slc_dirty: cover property (lookup && opcode == OP_RD_SHARED && state == SF_I && slc_dirty);
  c_r2_slc_miss: cover property (lookup && opcode == OP_RD_SHARED && state == SF_S && !perr && slc_miss);
  c_r2_slc_clean: cover property (lookup && opcode == OP_RD_SHARED && state == SF_S && !perr && slc_clean);
  c_r2_slc_dirty: cover property (lookup && opcode == OP_RD_SHARED && state == SF_S && !perr && slc_dirty);
  c_r3: cover property (lookup && opcode == OP_RD_SHARED && state == SF_O && !perr);
  c_r4: cover property (lookup && opcode == OP_RD_SHARED && state == SF_U && !perr);
  c_r5_slc_miss: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_I && slc_miss);
  c_r5_slc_clean: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_I && slc_clean);
  c_r5_slc_dirty: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_I && slc_dirty);
  c_r6_slc_miss: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_S && slc_miss);
  c_r6_slc_clean: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_S && slc_clean);
  c_r6_slc_dirty: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_S && slc_dirty);
  c_r7: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_O && snoop_fwd_unique);
  c_r8: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_O && snoop_inv_data);
  c_r9: cover property (lookup && opcode == OP_RD_UNIQUE && state == SF_U && !perr);
  c_r10: cover property (lookup && read_op && perr);

  // ---------------------------------------------------------------------------
  // Upgrades
  // ---------------------------------------------------------------------------

  c_u1: cover property (lookup && opcode == OP_UPGRADE && state == SF_S && holder);
  c_u2: cover property (lookup && opcode == OP_UPGRADE && state == SF_O && owner);
  c_u3: cover property (lookup && opcode == OP_UPGRADE && state == SF_O && holder && !owner);
  c_u4: cover property (lookup && opcode == OP_UPGRADE && state == SF_U && perr);
  c_u5: cover property (lookup && opcode == OP_UPGRADE && result_p4.resp == RESP_COMP_FAIL);

  // ---------------------------------------------------------------------------
  // Evictions
  // ---------------------------------------------------------------------------

  c_e1_slc_miss: cover property (lookup && opcode == OP_WB_DIRTY && owner && slc_miss);
  c_e1_slc_hit: cover property (lookup && opcode == OP_WB_DIRTY && owner && !slc_miss);
  c_e2: cover property (lookup && opcode == OP_WB_CLEAN && state == SF_U && owner && slc_miss);
  c_e3: cover property (lookup && opcode == OP_WB_CLEAN && state == SF_U && owner && !slc_miss);
  c_e4: cover property (lookup && opcode == OP_EVICT && state == SF_U && owner);
  c_e5: cover property (lookup && evict_op && !holder);
  c_e6: cover property (lookup && evict_op && holder && !owner);
  c_e7: cover property (lookup && evict_op && perr);

  // ---------------------------------------------------------------------------
  // Writes and atomics
  // ---------------------------------------------------------------------------

  c_w1_slc_miss: cover property (lookup && opcode == OP_WR_UNIQUE_PTL && state == SF_I && slc_miss);
  c_w1_slc_clean: cover property (lookup && opcode == OP_WR_UNIQUE_PTL && state == SF_I && slc_clean);
  c_w1_slc_dirty: cover property (lookup && opcode == OP_WR_UNIQUE_PTL && state == SF_I && slc_dirty);
  c_w2_slc_miss: cover property (lookup && opcode == OP_WR_UNIQUE_PTL && state == SF_S && slc_miss);
  c_w2_slc_clean: cover property (lookup && opcode == OP_WR_UNIQUE_PTL && state == SF_S && slc_clean);
  c_w2_slc_dirty: cover property (lookup && opcode == OP_WR_UNIQUE_PTL && state == SF_S && slc_dirty);
  c_w3: cover property (lookup && opcode == OP_WR_UNIQUE_PTL && state == SF_O);
  c_w4: cover property (lookup && opcode == OP_WR_UNIQUE_PTL && state == SF_U);
  c_w5_slc_miss: cover property (lookup && opcode == OP_WR_UNIQUE_FULL && state == SF_I && slc_miss);
  c_w5_slc_clean: cover property (lookup && opcode == OP_WR_UNIQUE_FULL && state == SF_I && slc_clean);
  c_w5_slc_dirty: cover property (lookup && opcode == OP_WR_UNIQUE_FULL && state == SF_I && slc_dirty);
  c_w6_sf_s: cover property (lookup && opcode == OP_WR_UNIQUE_FULL && state == SF_S);
  c_w6_sf_o: cover property (lookup && opcode == OP_WR_UNIQUE_FULL && state == SF_O);
  c_w6_sf_u: cover property (lookup && opcode == OP_WR_UNIQUE_FULL && state == SF_U);
  c_a1_slc_miss: cover property (lookup && opcode == OP_ATOMIC && state == SF_I && slc_miss);
  c_a1_slc_clean: cover property (lookup && opcode == OP_ATOMIC && state == SF_I && slc_clean);
  c_a1_slc_dirty: cover property (lookup && opcode == OP_ATOMIC && state == SF_I && slc_dirty);
  c_a2: cover property (lookup && opcode == OP_ATOMIC && state == SF_S);
  c_a3: cover property (lookup && opcode == OP_ATOMIC && state == SF_O);
  c_a4: cover property (lookup && opcode == OP_ATOMIC && state == SF_U);

  // ---------------------------------------------------------------------------
  // READ_ONCE and internal transactions
  // ---------------------------------------------------------------------------

  c_o1_slc_miss: cover property (lookup && opcode == OP_READ_ONCE && (state inside {SF_I, SF_S}) && slc_miss);
  c_o1_slc_clean: cover property (lookup && opcode == OP_READ_ONCE && (state inside {SF_I, SF_S}) && slc_clean);
  c_o1_slc_dirty: cover property (lookup && opcode == OP_READ_ONCE && (state inside {SF_I, SF_S}) && slc_dirty);
  c_o2: cover property (lookup && opcode == OP_READ_ONCE && state == SF_O);
  c_o3: cover property (lookup && opcode == OP_READ_ONCE && state == SF_U);
  c_b1: cover property (lookup && opcode == OP_BINV && state == SF_S);
  c_b2: cover property (lookup && opcode == OP_BINV && state == SF_O);
  c_b3: cover property (lookup && opcode == OP_BINV && state == SF_U);
  c_c1_slc_dirty: cover property (lookup && opcode == OP_CLEAN && (state inside {SF_I, SF_S}) && slc_dirty);
  c_c1_other: cover property (lookup && opcode == OP_CLEAN && (state inside {SF_I, SF_S}) && !slc_dirty);
  c_c2: cover property (lookup && opcode == OP_CLEAN && state == SF_O);
  c_c3: cover property (lookup && opcode == OP_CLEAN && state == SF_U);
  c_i1_slc_dirty: cover property (lookup && opcode == OP_CLEAN_INV && (state inside {SF_I, SF_S}) && slc_dirty);
  c_i1_other: cover property (lookup && opcode == OP_CLEAN_INV && (state inside {SF_I, SF_S}) && !slc_dirty);
  c_i2: cover property (lookup && opcode == OP_CLEAN_INV && state == SF_O);
  c_i3: cover property (lookup && opcode == OP_CLEAN_INV && state == SF_U);

  // ---------------------------------------------------------------------------
  // SF and SLC ways
  // ---------------------------------------------------------------------------

  logic                     decided;
  logic [SLC_WAY_WIDTH-1:0] tag_way;
  logic                     no_slc_way;

  assign decided    = valid_p3 && !result_p3.replay;
  assign tag_way    = action_p3.tag_way;
  assign no_slc_way = &(lock_p3.slc_lock | tag_view_p3.uncorrectable);

  c_sf_invalid_way: cover property (decided && action_p3.sf_allocate);
  c_sf_victim_binv: cover property (pipe_trk_binv_valid && !pipe_trk_binv.claim);
  c_sf_claim: cover property (pipe_trk_binv_valid && pipe_trk_binv.claim);
  c_slc_hit: cover property (decided && pass_p3.kind == PASS_LOOKUP && result_p3.slc_hit);
  c_slc_invalid_way: cover property (decided && action_p3.tag_allocate && !tag_view_p3.valid[tag_way]);
  c_slc_clean_victim: cover property (decided && action_p3.tag_allocate && tag_view_p3.valid[tag_way]
                                      && !tag_dirty_p3[tag_way]);
  c_slc_dirty_victim: cover property (decided && action_p3.tag_allocate && tag_view_p3.valid[tag_way]
                                      && tag_dirty_p3[tag_way]);
  c_slc_no_way: cover property (decided && no_slc_way && !result_p3.slc_hit && result_p3.mem_write);

  // ---------------------------------------------------------------------------
  // Buffers full
  // ---------------------------------------------------------------------------

  c_wbb_full: cover property (!mem_pipe_wbb_avail);
  c_data_queue_full: cover property (da_pipe_space != '1);

  // ---------------------------------------------------------------------------
  // Counts for directed tests
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && pipe_trk_binv_valid && pipe_trk_binv.claim) lhn_cover_count_pkg::add_sf_claim();
    if (rst_n && pipe_trk_binv_valid && !pipe_trk_binv.claim) lhn_cover_count_pkg::add_sf_victim();
    if (rst_n && !mem_pipe_wbb_avail) lhn_cover_count_pkg::add_wbb_full();
  end

endmodule

bind lhn_pipe lhn_pipe_cover u_lhn_pipe_cover (
    .clk                (clk),
    .rst_n              (rst_n),
    .valid_p3           (valid_p3),
    .pass_p3            (pass_p3),
    .result_p3          (result_p3),
    .action_p3          (action_p3),
    .sf_view_p3         (sf_view_p3),
    .tag_view_p3        (tag_view_p3),
    .tag_dirty_p3       (tag_dirty_p3),
    .lock_p3            (lock_p3),
    .issue_p4           (issue_p4),
    .pass_p4            (pass_p4),
    .result_p4          (result_p4),
    .action_p4          (action_p4),
    .pipe_trk_binv_valid(pipe_trk_binv_valid),
    .pipe_trk_binv      (pipe_trk_binv),
    .mem_pipe_wbb_avail (mem_pipe_wbb_avail),
    .da_pipe_space      (da_pipe_space)
);
