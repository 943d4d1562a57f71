// -----------------------------------------------------------------------------
// lhn_io_write_chk.sv
// Bound assertions for lhn_io_write
// -----------------------------------------------------------------------------

module lhn_io_write_chk
  import lhn_pkg::*;
  import lhn_io_pkg::*;
#(
    parameter  int WRITES     = IO_WRITES_MAX,
    parameter  int SLOTS      = IO_SLOTS,
    localparam int TableWidth = $clog2(WRITES),
    localparam int SlotWidth  = $clog2(SLOTS)
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input logic                       io_hn_aw_valid,
    input logic [   AXI_ID_WIDTH-1:0] io_hn_aw_id,
    input logic [                7:0] io_hn_aw_len,
    input logic                       hn_io_aw_ready,
    input logic                       io_hn_w_valid,
    input logic                       hn_io_w_ready,
    input logic                       hn_io_b_valid,
    input logic [   AXI_ID_WIDTH-1:0] hn_io_b_id,
    input logic                       io_hn_b_ready,
    input logic [       TableWidth:0] accept_ptr_q,
    input logic [       TableWidth:0] w_ptr_q,
    input logic [       TableWidth:0] b_ptr_q,
    input logic [        SlotWidth:0] head_q,
    input logic [        SlotWidth:0] issue_q,
    input logic [        SlotWidth:0] tail_q,
    input logic                       wr_req_valid,
    input logic                       wr_req_ready,
    input logic [     TableWidth-1:0] issue_txn,
    input logic [   AXI_ID_WIDTH-1:0] table_id      [WRITES],
    input logic [         WRITES-1:0] table_complete,
    input logic                       b_valid,
    input logic                       b_ready,
    input logic [     TableWidth-1:0] slot_txn      [ SLOTS],
    input logic [          SLOTS-1:0] slot_done,
    input logic                       wrgo_valid,
    input logic                       wrgo_ready,
    input logic                       w_valid,
    input logic                       w_started_q,
    input logic                       w_incr,
    input logic                       w_bad,
    input logic [LINE_ADDR_WIDTH-1:0] w_line_q,
    input logic [LINE_ADDR_WIDTH-1:0] w_slot_line
);

  localparam int SeqWidth = TableWidth + 1;

  // ---------------------------------------------------------------------------
  // Reference write table
  // ---------------------------------------------------------------------------

  // Writes in acceptance order, with their ID, length, whether all their data
  // is in and whether their B response has been transferred
  logic                    aw_take;
  logic                    w_take;
  logic                    b_take;
  logic [    SeqWidth-1:0] accept_seq_q;
  logic [    SeqWidth-1:0] w_seq_q;
  logic [    SeqWidth-1:0] b_seq_q;
  logic [    SeqWidth-1:0] writes_open;
  logic [             7:0] w_beat_q;
  logic [AXI_ID_WIDTH-1:0] ref_id_q         [WRITES];
  logic [             7:0] ref_len_q        [WRITES];
  logic [      WRITES-1:0] ref_live_q;
  logic [      WRITES-1:0] ref_wdone_q;
  logic [      WRITES-1:0] lines_open;
  logic [      WRITES-1:0] ref_done;
  logic [      WRITES-1:0] b_match;
  logic [      WRITES-1:0] b_entry;
  logic [      WRITES-1:0] issue_older_open;
  logic                    issue_ok;
  logic                    b_order_ok;
  logic                    pointer_ok;
  logic                    b_fifo_ok;
  logic [      WRITES-1:0] older_open;
  logic                    issue_table_ok;

  assign aw_take = io_hn_aw_valid && hn_io_aw_ready;
  assign w_take  = io_hn_w_valid && hn_io_w_ready;
  assign b_take  = hn_io_b_valid && io_hn_b_ready;

  // Entries are reset so that fields held constant in a proof stay constant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seq_q <= '0;
      w_seq_q      <= '0;
      b_seq_q      <= '0;
      w_beat_q     <= '0;
      ref_live_q   <= '0;
      ref_wdone_q  <= '0;
      for (int entry = 0; entry < WRITES; entry++) begin
        ref_id_q[entry]  <= '0;
        ref_len_q[entry] <= '0;
      end
    end else begin
      if (aw_take) begin
        accept_seq_q                            <= accept_seq_q + 1'b1;
        ref_id_q[accept_seq_q[TableWidth-1:0]]  <= io_hn_aw_id;
        ref_len_q[accept_seq_q[TableWidth-1:0]] <= io_hn_aw_len;
      end
      if (b_take) begin
        b_seq_q <= b_seq_q + 1'b1;
      end
      if (w_take) begin
        if (w_beat_q == ref_len_q[w_seq_q[TableWidth-1:0]]) begin
          w_seq_q  <= w_seq_q + 1'b1;
          w_beat_q <= '0;
        end else begin
          w_beat_q <= w_beat_q + 1'b1;
        end
      end
      for (int entry = 0; entry < WRITES; entry++) begin
        if (aw_take && (accept_seq_q[TableWidth-1:0] == TableWidth'(entry))) begin
          ref_live_q[entry]  <= 1'b1;
          ref_wdone_q[entry] <= 1'b0;
        end else begin
          if (b_take && b_entry[entry]) begin
            ref_live_q[entry] <= 1'b0;
          end
          if (w_take && (w_seq_q[TableWidth-1:0] == TableWidth'(entry))
              && (w_beat_q == ref_len_q[entry])) begin
            ref_wdone_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // A write is done once all its data is in and none of its line slots waits
  // for an answer
  always_comb begin
    lines_open = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [SlotWidth-1:0] offset;
      offset = SlotWidth'(slot) - tail_q[SlotWidth-1:0];
      if (((SlotWidth + 1)'(offset) < (head_q - tail_q)) && !slot_done[slot]) begin
        lines_open[slot_txn[slot]] = 1'b1;
      end
    end
    ref_done = ref_wdone_q & ~lines_open;
  end

  // The B response answers the oldest live write of its ID, found by walking
  // the table from the oldest accepted entry
  always_comb begin
    logic found;
    found   = 1'b0;
    b_match = '0;
    b_entry = '0;
    for (int offset = 0; offset < WRITES; offset++) begin
      logic [TableWidth-1:0] entry;
      entry = accept_seq_q[TableWidth-1:0] + TableWidth'(offset);
      b_match[entry] = ref_live_q[entry] && (ref_id_q[entry] == hn_io_b_id);
      if (b_match[entry] && !found) begin
        b_entry[entry] = 1'b1;
        found          = 1'b1;
      end
    end
    b_order_ok = !b_take || (found && ((b_entry & ~ref_done) == '0));
  end

  // Live writes of the issuing line's ID that were accepted before it
  always_comb begin
    logic [TableWidth-1:0] issue_age;
    issue_age = issue_txn - accept_seq_q[TableWidth-1:0];
    issue_older_open = '0;
    for (int entry = 0; entry < WRITES; entry++) begin
      logic [TableWidth-1:0] age;
      age = TableWidth'(entry) - accept_seq_q[TableWidth-1:0];
      if (ref_live_q[entry] && (age < issue_age) && (ref_id_q[entry] == ref_id_q[issue_txn])
          && !ref_done[entry]) begin
        issue_older_open[entry] = 1'b1;
      end
    end
    issue_ok = !(wr_req_valid && wr_req_ready)
             || (ref_live_q[issue_txn] && (issue_older_open == '0));
  end

  assign writes_open = accept_seq_q - b_seq_q;

  assign pointer_ok = (accept_ptr_q[TableWidth-1:0] == accept_seq_q[TableWidth-1:0])
                    && (w_ptr_q[TableWidth-1:0] == w_seq_q[TableWidth-1:0]);

  // B responses in acceptance order
  assign b_fifo_ok = !b_take || ((accept_seq_q != b_seq_q)
                                 && (hn_io_b_id == ref_id_q[b_seq_q[TableWidth-1:0]]));

  // The table's own view: older entries of the issuing write's ID that are
  // not complete
  always_comb begin
    logic [TableWidth-1:0] issue_age;
    issue_age  = issue_txn - b_ptr_q[TableWidth-1:0];
    older_open = '0;
    for (int entry = 0; entry < WRITES; entry++) begin
      logic [TableWidth-1:0] age;
      age = TableWidth'(entry) - b_ptr_q[TableWidth-1:0];
      if ((age < issue_age) && (table_id[entry] == table_id[issue_txn])
          && !table_complete[entry]) begin
        older_open[entry] = 1'b1;
      end
    end
    issue_table_ok = !(wr_req_valid && wr_req_ready) || (older_open == '0);
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  // A line of a write issues only when every older write of its ID is
  // complete by the table, and a B response is offered only for the oldest
  // write and only once it is complete
  always @(posedge clk) begin
    if (rst_n) begin
      a_same_id_order_now :
      assert (issue_table_ok)
      else $error("write line issued before older writes %b of its ID completed", older_open);

      a_b_complete_now :
      assert (!b_valid || table_complete[b_ptr_q[TableWidth-1:0]])
      else $error("B offered for an incomplete write");
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Checked against the slots rather than the table's counts, and against
  // the AWIDs accepted. These are left to simulation because the proof
  // engine did not decide them.
  a_same_id_visible_sva :
  assert property (issue_ok)
  else $error("write line issued before older writes %b of its ID were done", issue_older_open);

  a_same_id_b_sva :
  assert property (b_order_ok)
  else $error("B for ID %0h sent before the oldest write of that ID was done", hn_io_b_id);

  a_table_pointers_sva :
  assert property (pointer_ok)
  else $error("write table pointers differ from the writes accepted");

  a_b_order_sva :
  assert property (b_fifo_ok)
  else $error("B for ID %0h out of acceptance order", hn_io_b_id);

  // Writes accepted and not yet answered never outnumber the table
  a_table_bound :
  assert property (writes_open <= SeqWidth'(WRITES))
  else $error("%0d writes open in a table of %0d", writes_open, WRITES);

  a_ready_after_init :
  assert property ((hn_io_aw_ready || hn_io_w_ready) |-> init_done)
  else $error("AWREADY or WREADY before the slices are initialized");

  a_table_order :
  assert property (((accept_ptr_q - w_ptr_q) <= (accept_ptr_q - b_ptr_q))
                   && ((accept_ptr_q - b_ptr_q) <= (TableWidth + 1)'(WRITES)))
  else $error("write table pointers out of order");

  a_ring_order :
  assert property (((head_q - issue_q) <= (head_q - tail_q))
                   && ((head_q - tail_q) <= (SlotWidth + 1)'(SLOTS)))
  else $error("write slot pointers out of order");

  a_grant_room :
  assert property (wrgo_valid |-> wrgo_ready)
  else $error("write grant arrived with its queue full");

  // A line of a write starts only when every older write of its ID is complete
  for (genvar entry = 0; entry < WRITES; entry++) begin : g_order
    logic [TableWidth-1:0] entry_age;
    logic [TableWidth-1:0] issue_age;

    assign entry_age = TableWidth'(entry) - b_ptr_q[TableWidth-1:0];
    assign issue_age = issue_txn - b_ptr_q[TableWidth-1:0];

    a_same_id_order :
    assert property (wr_req_valid && wr_req_ready && (entry_age < issue_age)
                     && (table_id[entry] == table_id[issue_txn])
                     |-> table_complete[entry])
    else $error("write line issued before older write %0d of its ID completed", entry);
  end

  // The previous beat's line is the line of the slot that an increasing burst fills
  a_w_line :
  assert property (w_valid && w_started_q && w_incr && !w_bad |-> w_line_q == w_slot_line)
  else $error("W engine line %0h differs from its slot's line %0h", w_line_q, w_slot_line);

  a_b_complete :
  assert property (b_valid |-> table_complete[b_ptr_q[TableWidth-1:0]])
  else $error("B offered for an incomplete write");

  // Lines of the write answering B, found from the slots rather than its count
  logic [SLOTS-1:0] b_slot_open;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [SlotWidth-1:0] offset;
      offset = SlotWidth'(slot) - tail_q[SlotWidth-1:0];
      b_slot_open[slot] = ((SlotWidth + 1)'(offset) < (head_q - tail_q))
                        && (slot_txn[slot] == b_ptr_q[TableWidth-1:0])
                        && !slot_done[slot];
    end
  end

  a_b_lines_done :
  assert property (b_valid && b_ready |-> (b_slot_open == '0) && (w_ptr_q != b_ptr_q))
  else
    $error(
        "B sent for write %0d with lines %h not answered", $sampled(b_ptr_q), $sampled(b_slot_open)
    );
`endif

endmodule

bind lhn_io_write lhn_io_write_chk #(
    .WRITES(WRITES),
    .SLOTS (SLOTS)
) u_lhn_io_write_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .io_hn_aw_valid(io_hn_aw_valid),
    .io_hn_aw_id   (io_hn_aw.id),
    .io_hn_aw_len  (io_hn_aw.len),
    .hn_io_aw_ready(hn_io_aw_ready),
    .io_hn_w_valid (io_hn_w_valid),
    .hn_io_w_ready (hn_io_w_ready),
    .hn_io_b_valid (hn_io_b_valid),
    .hn_io_b_id    (hn_io_b.id),
    .io_hn_b_ready (io_hn_b_ready),
    .accept_ptr_q  (accept_ptr_q),
    .w_ptr_q       (w_ptr_q),
    .b_ptr_q       (b_ptr_q),
    .head_q        (head_q),
    .issue_q       (issue_q),
    .tail_q        (tail_q),
    .wr_req_valid  (issue_send),
    .wr_req_ready  (issue_ready),
    .issue_txn     (issue_txn),
    .table_id      (table_id_q),
    .table_complete(table_complete),
    .b_valid       (b_valid),
    .b_ready       (b_ready),
    .slot_txn      (slot_txn_q),
    .slot_done     (slot_done_q),
    .wrgo_valid    (wrgo_valid),
    .wrgo_ready    (wrgo_ready),
    .w_valid       (w_valid),
    .w_started_q   (w_started_q),
    .w_incr        (w_burst.burst == AXI_BURST_INCR),
    .w_bad         (w_burst.bad),
    .w_line_q      (w_line_q),
    .w_slot_line   (slot_line_q[w_slot_q])
);
