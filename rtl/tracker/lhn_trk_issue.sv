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

    // Sets and banks the pipeline cannot take
    input lhn_pipe_busy_t pipe_trk_busy,

    // Issue
    output logic      [NUM_ENTRIES-1:0] pass_en,
    output logic                        trk_pipe_pass_valid,
    output lhn_pass_t                   trk_pipe_pass
);

  // Passes that left the pass register in the two preceding cycles
  localparam int unsigned IssuedDepth = 2;

  logic           [NUM_ENTRIES-1:0]                    is_lookup;
  logic           [NUM_ENTRIES-1:0]                    is_complete;
  logic           [NUM_ENTRIES-1:0]                    busy;
  logic           [NUM_ENTRIES-1:0]                    ready;
  logic           [NUM_ENTRIES-1:0]                    ready_complete;
  logic           [NUM_ENTRIES-1:0]                    request;
  logic           [NUM_ENTRIES-1:0]                    grant;
  logic                                                grant_valid;
  logic           [ENTRY_WIDTH-1:0]                    grant_index;
  logic                                                new_busy;
  logic                                                bypass;
  lhn_trk_view_t                                       grant_view;
  logic                                                pass_valid_d;
  lhn_pass_t                                           pass_d;
  logic                                                pass_valid_q;
  lhn_pass_t                                           pass_q;
  logic           [IssuedDepth-1:0]                    issued_valid_q;
  logic           [IssuedDepth-1:0][SLC_SET_WIDTH-1:0] issued_set_q;
  lhn_pipe_busy_t                                      next_busy;
  logic                                                unused_new_fields;

  // ---------------------------------------------------------------------------
  // Busy report of the next cycle
  // ---------------------------------------------------------------------------

  // A pass picked now reaches the pipeline from the pass register in the next
  // cycle, so it is checked against the busy report of that cycle and not the
  // current one. That report holds the pass register and the passes issued in
  // the two preceding cycles, and blocks the bank of the older of those two,
  // whose P4 write would meet the new pass's P1 read.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issued_valid_q <= '0;
    end else begin
      issued_valid_q <= {issued_valid_q[IssuedDepth-2:0], pass_valid_q};
    end
  end

  always_ff @(posedge clk) begin
    if (pass_valid_q) begin
      issued_set_q[0] <= slc_set_of(pass_q.line_addr);
    end
    for (int slot = 1; slot < IssuedDepth; slot++) begin
      if (issued_valid_q[slot-1]) begin
        issued_set_q[slot] <= issued_set_q[slot-1];
      end
    end
  end

  // The set is the low part of the line address, so it also gives the bank
  always_comb begin
    next_busy              = '0;
    next_busy.set_valid[0] = pass_valid_q;
    next_busy.set[0]       = slc_set_of(pass_q.line_addr);
    for (int slot = 0; slot < IssuedDepth; slot++) begin
      next_busy.set_valid[slot+1] = issued_valid_q[slot];
      next_busy.set[slot+1]       = issued_set_q[slot];
    end
    if (issued_valid_q[IssuedDepth-1]) begin
      next_busy.bank_block = NUM_BANKS'(1) <<
          bank_of(LINE_ADDR_WIDTH'(issued_set_q[IssuedDepth-1]));
    end
  end

  // ---------------------------------------------------------------------------
  // Set and bank masking
  // ---------------------------------------------------------------------------

  function automatic logic report_hit(input logic [LINE_ADDR_WIDTH-1:0] line,
                                      input lhn_pipe_busy_t report);
    logic hit;
    hit = report.bank_block[bank_of(line)];
    for (int slot = 0; slot < PIPE_BUSY_SLOTS; slot++) begin
      hit = hit || (report.set_valid[slot] && (report.set[slot] == slc_set_of(line)));
    end
    return hit;
  endfunction

  function automatic logic set_busy(input logic [LINE_ADDR_WIDTH-1:0] line,
                                    input lhn_pipe_busy_t next_report,
                                    input lhn_pipe_busy_t current_report);
    return report_hit(line, next_report) || report_hit(line, current_report);
  endfunction

  // The pipeline's current report is honoured as well, so that a set or bank it
  // holds beyond the stage timing above also blocks the pick
  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      is_lookup[index]   = (entry_view[index].phase == PHASE_LOOKUP);
      is_complete[index] = (entry_view[index].phase == PHASE_COMPLETE);
      busy[index]        = set_busy(entry_view[index].req.line_addr, next_busy, pipe_trk_busy);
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

  lhn_age_arb #(
      .N(NUM_ENTRIES)
  ) u_age_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (link_en),
      .request    (request),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  // A head linked this cycle is younger than every entry, so it goes only when no other is ready
  assign new_busy = set_busy(new_req.line_addr, next_busy, pipe_trk_busy);
  assign bypass   = !grant_valid && new_valid && !new_busy;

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
