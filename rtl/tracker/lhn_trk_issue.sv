// -----------------------------------------------------------------------------
// lhn_trk_issue.sv
// Oldest-first pass issue with set and bank masking
// -----------------------------------------------------------------------------

module lhn_trk_issue
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry state
    input lhn_trk_view_t [NUM_ENTRIES-1:0] entry_view,
    input logic          [NUM_ENTRIES-1:0] link_en,
    input logic          [NUM_ENTRIES-1:0] claim_block,

    // A chain head linked this cycle
    input logic                           new_valid,
    input logic         [ENTRY_WIDTH-1:0] new_entry,
    input lhn_trk_req_t                   new_req,

    // Walk pass of the maintenance engine, armed while it may issue
    input logic                     walk_pass_armed,
    input logic                     walk_pass_valid,
    input logic [SLC_SET_WIDTH-1:0] walk_pass_set,

    // Issue
    output logic      [NUM_ENTRIES-1:0] pass_en,
    output logic                        trk_pipe_pass_valid,
    output lhn_pass_t                   trk_pipe_pass
);

  logic          [    NUM_ENTRIES-1:0] is_lookup;
  logic          [    NUM_ENTRIES-1:0] is_complete;
  logic          [    NUM_ENTRIES-1:0] busy;
  logic          [    NUM_ENTRIES-1:0] ready;
  logic          [    NUM_ENTRIES-1:0] ready_complete;
  logic          [    NUM_ENTRIES-1:0] request;
  logic          [    NUM_ENTRIES-1:0] grant;
  logic                                grant_valid;
  logic          [    ENTRY_WIDTH-1:0] grant_index;
  logic                                new_busy;
  logic                                bypass;
  lhn_trk_view_t                       grant_view;
  logic                                pass_valid_d;
  lhn_pass_t                           pass_d;
  logic                                pass_valid_q;
  lhn_pass_t                           pass_q;
  logic          [  SLC_SET_WIDTH-1:0] pass_set;
  logic                                slot_valid;
  logic          [  SLC_SET_WIDTH-1:0] slot_set;
  logic                                first_valid_q;
  logic          [  SLC_SET_WIDTH-1:0] first_set_q;
  logic                                second_valid_q;
  logic          [     BANK_WIDTH-1:0] second_bank_q;
  logic          [LINE_ADDR_WIDTH-1:0] line_next         [NUM_ENTRIES];
  logic          [    NUM_ENTRIES-1:0] early_busy_d;
  logic          [    NUM_ENTRIES-1:0] early_busy_q;
  logic                                unused_new_fields;

  // ---------------------------------------------------------------------------
  // Passes in flight
  // ---------------------------------------------------------------------------

  // A pass picked now reaches the pipeline from the pass register in the next
  // cycle, so it is checked against the pipeline's busy report of that cycle.
  // That report holds the sets of the pass register and of the passes issued in
  // the two preceding cycles, and blocks the bank of the older of those two,
  // whose P4 write would meet the new pass's P1 read. The set is the low part of
  // the line address, so a bank match covers that pass's set as well.
  assign pass_set   = slc_set_of(pass_q.line_addr);

  // A walk pass takes an issue slot that the pass register left empty, and
  // it can write an uncorrectable way, so it enters the history like a pass
  assign slot_valid = pass_valid_q || walk_pass_valid;
  assign slot_set   = pass_valid_q ? pass_set : walk_pass_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_valid_q  <= 1'b0;
      second_valid_q <= 1'b0;
    end else begin
      first_valid_q  <= slot_valid;
      second_valid_q <= first_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_valid) begin
      first_set_q <= slot_set;
    end
    if (first_valid_q) begin
      second_bank_q <= first_set_q[BANK_WIDTH-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Set and bank masking
  // ---------------------------------------------------------------------------

  // The compares with the two older passes are made a cycle early and
  // registered, which keeps them off the pick. An entry linked now takes its
  // line from the link request.
  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      line_next[index] = link_en[index] ? new_req.line_addr : entry_view[index].req.line_addr;
      early_busy_d[index] = (pass_valid_q && (slc_set_of(line_next[index]) == pass_set)) ||
          (walk_pass_valid && (slc_set_of(line_next[index]) == walk_pass_set)) ||
          (first_valid_q && (bank_of(line_next[index]) == first_set_q[BANK_WIDTH-1:0]));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_busy_q <= '0;
    end else begin
      early_busy_q <= early_busy_d;
    end
  end

  // Whether the walk issues in this cycle is known too late for the pick, so
  // the set of its next pass is kept out for as long as the walk is armed
  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      is_lookup[index] = (entry_view[index].phase == PHASE_LOOKUP);
      is_complete[index] = (entry_view[index].phase == PHASE_COMPLETE);
      busy[index] = early_busy_q[index] ||
          (pass_valid_q && (slc_set_of(entry_view[index].req.line_addr) == pass_set)) ||
          (walk_pass_armed && (slc_set_of(entry_view[index].req.line_addr) == walk_pass_set));
    end
  end

  // ---------------------------------------------------------------------------
  // Oldest ready entry
  // ---------------------------------------------------------------------------

  // Completion passes go ahead of every lookup
  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      ready[index] = entry_view[index].head && (is_lookup[index] || is_complete[index]) &&
                     !busy[index] && !claim_block[index];
    end
  end

  assign ready_complete = ready & is_complete;
  assign request        = (|ready_complete) ? ready_complete : ready;

  // The arbiter's index output is left open. The grant is one-hot, so its
  // index is an OR of the granted positions, where the arbiter's own index is
  // a priority chain that missed the clock on pass_q.
  /* verilator lint_off PINCONNECTEMPTY */
  lhn_age_arb #(
      .N(NUM_ENTRIES)
  ) u_age_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (link_en),
      .request    (request),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign grant_index = encode(grant);

  // A head linked this cycle is younger than every entry, so it goes only when no other is ready
  assign new_busy = (pass_valid_q && (slc_set_of(
      new_req.line_addr
  ) == pass_set)) || (walk_pass_armed && (slc_set_of(
      new_req.line_addr
  ) == walk_pass_set)) || (first_valid_q && (slc_set_of(
      new_req.line_addr
  ) == first_set_q)) || (second_valid_q && (bank_of(
      new_req.line_addr
  ) == second_bank_q));
  assign bypass = !grant_valid && new_valid && !new_busy;

  always_comb begin
    grant_view = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (grant[index]) begin
        grant_view = grant_view | entry_view[index];
      end
    end
  end

  assign pass_en = grant | (bypass ? decode(new_entry) : '0);

  // A pass carries no atomic operation or byte offset
  assign unused_new_fields = ^{new_req.atomic_op, new_req.atomic_size, new_req.offset};

  // ---------------------------------------------------------------------------
  // Pass register
  // ---------------------------------------------------------------------------

  always_comb begin
    pass_valid_d = grant_valid || bypass;
    pass_d       = '0;
    if (grant_valid) begin
      pass_d.kind          = (grant_view.phase == PHASE_COMPLETE) ? PASS_COMPLETE : PASS_LOOKUP;
      pass_d.entry         = grant_index;
      pass_d.opcode        = grant_view.req.opcode;
      pass_d.line_addr     = grant_view.req.line_addr;
      pass_d.src_port      = grant_view.req.src_port;
      pass_d.txn_id        = grant_view.req.txn_id;
      pass_d.sf_way_valid  = grant_view.sf_way_valid;
      pass_d.sf_way        = grant_view.sf_way;
      pass_d.slc_way_valid = grant_view.slc_way_valid;
      pass_d.slc_way       = grant_view.slc_way;
      pass_d.snoop         = grant_view.snoop;
      pass_d.buf_dirty     = grant_view.buf_dirty;
      pass_d.mem_err       = grant_view.mem_err;
    end else begin
      pass_d.kind      = PASS_LOOKUP;
      pass_d.entry     = new_entry;
      pass_d.opcode    = new_req.opcode;
      pass_d.line_addr = new_req.line_addr;
      pass_d.src_port  = new_req.src_port;
      pass_d.txn_id    = new_req.txn_id;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_valid_q <= 1'b0;
    end else begin
      pass_valid_q <= pass_valid_d;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_valid_d) begin
      pass_q <= pass_d;
    end
  end

  assign trk_pipe_pass_valid = pass_valid_q;
  assign trk_pipe_pass       = pass_q;

endmodule
