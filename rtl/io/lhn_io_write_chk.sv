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
    localparam int SlotWidth  = $clog2(SLOTS),
    localparam int BurstWidth = $bits(lhn_io_burst_t)
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 init_done,
    input logic                                 io_hn_aw_valid,
    input logic           [   AXI_ID_WIDTH-1:0] io_hn_aw_id,
    input logic           [                7:0] io_hn_aw_len,
    input logic           [       PA_WIDTH-1:0] io_hn_aw_addr,
    input logic           [                2:0] io_hn_aw_size,
    input lhn_axi_burst_e                       io_hn_aw_burst,
    input logic                                 hn_io_aw_ready,
    input logic                                 io_hn_w_valid,
    input logic                                 hn_io_w_ready,
    input logic                                 hn_io_b_valid,
    input logic           [   AXI_ID_WIDTH-1:0] hn_io_b_id,
    input logic                                 io_hn_b_ready,
    input logic           [       TableWidth:0] accept_ptr_q,
    input logic           [       TableWidth:0] w_ptr_q,
    input logic           [       TableWidth:0] b_ptr_q,
    input logic           [        SlotWidth:0] head_q,
    input logic           [        SlotWidth:0] issue_q,
    input logic           [        SlotWidth:0] tail_q,
    input logic                                 wr_req_valid,
    input logic                                 wr_req_ready,
    input logic           [     TableWidth-1:0] issue_txn,
    input logic           [   AXI_ID_WIDTH-1:0] table_id      [WRITES],
    input logic           [         WRITES-1:0] table_complete,
    input logic                                 b_valid,
    input logic                                 b_ready,
    input logic           [     TableWidth-1:0] slot_txn      [ SLOTS],
    input logic           [          SLOTS-1:0] slot_done,
    input logic                                 wrgo_valid,
    input logic                                 wrgo_ready,
    input logic                                 w_valid,
    input logic                                 w_started_q,
    input logic                                 w_incr,
    input logic                                 w_bad,
    input logic           [LINE_ADDR_WIDTH-1:0] w_line_q,
    input logic           [LINE_ADDR_WIDTH-1:0] w_slot_line,

    // Unit state that the induction invariants tie to the reference
    input logic [           TableWidth:0] writes_open_q,
    input logic [IO_LINE_COUNT_WIDTH-1:0] table_lines       [WRITES],
    input logic [IO_LINE_COUNT_WIDTH-1:0] table_done        [WRITES],
    input logic [             WRITES-1:0] table_wdone,
    input logic [                    7:0] w_beat_q,
    input logic [           PA_WIDTH-1:0] w_addr_q,
    input logic [         BurstWidth-1:0] w_burst,
    input logic                           b_out_valid,
    input logic                           b_skid_valid,
    input logic [       AXI_ID_WIDTH-1:0] b_out_id,
    input logic [       AXI_ID_WIDTH-1:0] b_skid_id,
    input logic [           TableWidth:0] desc_write_ptr,
    input logic [           TableWidth:0] desc_fetch_ptr,
    input logic                           desc_fetch_pending,
    input logic [         BurstWidth-1:0] desc_ram          [WRITES],
    input logic [         BurstWidth-1:0] desc_read_data,
    input logic [                    1:0] stage_count,
    input logic [                    1:0] stage_read_ptr,
    input logic [                    1:0] stage_write_ptr,
    input logic [         BurstWidth-1:0] stage_entry       [     3],
    input logic [         BurstWidth-1:0] stage_out
);

  localparam int SeqWidth = TableWidth + 1;

  // ---------------------------------------------------------------------------
  // Reference write table
  // ---------------------------------------------------------------------------

  // Writes in acceptance order, with their ID, length, whether all their data
  // is in and whether their B response has been transferred
  logic                              aw_take;
  logic                              w_take;
  logic                              b_take;
  logic           [    SeqWidth-1:0] accept_seq_q;
  logic           [    SeqWidth-1:0] w_seq_q;
  logic           [    SeqWidth-1:0] b_seq_q;
  logic           [    SeqWidth-1:0] writes_open;
  logic           [             7:0] ref_beat_q;
  logic           [AXI_ID_WIDTH-1:0] ref_id_q         [WRITES];
  logic           [             7:0] ref_len_q        [WRITES];
  logic           [    PA_WIDTH-1:0] ref_addr_q       [WRITES];
  logic           [             2:0] ref_size_q       [WRITES];
  lhn_axi_burst_e                    ref_type_q       [WRITES];
  lhn_io_burst_t                     ref_burst        [WRITES];
  logic           [      WRITES-1:0] ref_live_q;
  logic           [      WRITES-1:0] ref_wdone_q;
  logic           [      WRITES-1:0] lines_open;
  logic           [      WRITES-1:0] ref_done;
  logic           [      WRITES-1:0] b_match;
  logic           [      WRITES-1:0] b_entry;
  logic           [      WRITES-1:0] issue_older_open;
  logic                              issue_ok;
  logic                              b_order_ok;
  logic                              pointer_ok;
  logic                              b_fifo_ok;
  logic           [      WRITES-1:0] older_open;
  logic                              issue_table_ok;

  assign aw_take = io_hn_aw_valid && hn_io_aw_ready;
  assign w_take  = io_hn_w_valid && hn_io_w_ready;
  assign b_take  = hn_io_b_valid && io_hn_b_ready;

  // Entries are reset so that fields held constant in a proof stay constant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_seq_q <= '0;
      w_seq_q      <= '0;
      b_seq_q      <= '0;
      ref_beat_q   <= '0;
      ref_live_q   <= '0;
      ref_wdone_q  <= '0;
      for (int entry = 0; entry < WRITES; entry++) begin
        ref_id_q[entry]   <= '0;
        ref_len_q[entry]  <= '0;
        ref_addr_q[entry] <= '0;
        ref_size_q[entry] <= '0;
        ref_type_q[entry] <= AXI_BURST_FIXED;
      end
    end else begin
      if (aw_take) begin
        accept_seq_q                             <= accept_seq_q + 1'b1;
        ref_id_q[accept_seq_q[TableWidth-1:0]]   <= io_hn_aw_id;
        ref_len_q[accept_seq_q[TableWidth-1:0]]  <= io_hn_aw_len;
        ref_addr_q[accept_seq_q[TableWidth-1:0]] <= io_hn_aw_addr;
        ref_size_q[accept_seq_q[TableWidth-1:0]] <= io_hn_aw_size;
        ref_type_q[accept_seq_q[TableWidth-1:0]] <= io_hn_aw_burst;
      end
      if (b_take) begin
        b_seq_q <= b_seq_q + 1'b1;
      end
      if (w_take) begin
        if (ref_beat_q == ref_len_q[w_seq_q[TableWidth-1:0]]) begin
          w_seq_q <= w_seq_q + 1'b1;
          ref_beat_q <= '0;
        end else begin
          ref_beat_q <= ref_beat_q + 1'b1;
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
              && (ref_beat_q == ref_len_q[entry])) begin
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
  // Induction invariants
  // ---------------------------------------------------------------------------

  // These tie the unit's table, line slots, descriptor queue and B buffer to
  // the reference, so that the rules above follow by induction from any state
  // that meets them
  localparam int StageDepth = 3;
  localparam int CountWidth = IO_LINE_COUNT_WIDTH;

  lhn_io_burst_t                  head_burst;
  logic          [     SLOTS-1:0] slot_in_ring;
  logic          [     SLOTS-1:0] slot_unissued;
  logic          [CountWidth-1:0] open_count    [WRITES];
  logic          [CountWidth-1:0] alloc_count   [WRITES];
  logic          [    WRITES-1:0] entry_ok;
  logic          [    WRITES-1:0] desc_ram_ok;
  logic                           order_ok;
  logic                           ring_ok;
  logic                           w_engine_ok;
  logic                           b_buffer_ok;
  logic                           desc_ok;
  logic                           stage_ok;

  // Entry within the sequence numbers [first, last)
  function automatic logic in_span(input logic [TableWidth-1:0] entry,
                                   input logic [SeqWidth-1:0] first,
                                   input logic [SeqWidth-1:0] last);
    logic [TableWidth-1:0] offset;
    offset = entry - first[TableWidth-1:0];
    return SeqWidth'(offset) < (last - first);
  endfunction

  // Stage pointer after count steps, modulo the stage depth
  function automatic logic [1:0] stage_step(input logic [1:0] pointer, input logic [1:0] count);
    logic [2:0] sum;
    sum = 3'(pointer) + 3'(count);
    return (sum >= 3'(StageDepth)) ? 2'(sum - 3'(StageDepth)) : 2'(sum);
  endfunction

  // Page offset of a beat of an increasing burst
  function automatic logic [IO_PAGE_WIDTH-1:0] incr_offset(
      input logic [IO_PAGE_WIDTH-1:0] start, input logic [2:0] size, input logic [7:0] beat);
    logic [IO_PAGE_WIDTH-1:0] step;
    step = IO_PAGE_WIDTH'(1) << size;
    return (start & ~(step - 1'b1)) + (IO_PAGE_WIDTH'(beat) << size);
  endfunction

  always_comb begin
    for (int entry = 0; entry < WRITES; entry++) begin
      ref_burst[entry] = burst_of(ref_id_q[entry], ref_addr_q[entry], ref_len_q[entry],
                                  ref_size_q[entry], ref_type_q[entry]);
    end
  end

  assign head_burst = ref_burst[w_seq_q[TableWidth-1:0]];

  // Pointer order: answered, B taken, data in, accepted
  assign order_ok = (accept_ptr_q == accept_seq_q) && (w_ptr_q == w_seq_q)
                  && (writes_open_q == writes_open)
                  && (writes_open <= SeqWidth'(WRITES))
                  && ((accept_seq_q - w_seq_q) <= (accept_seq_q - b_ptr_q))
                  && ((accept_seq_q - b_ptr_q) <= writes_open);

  // Slots held, and slots not yet issued, which carry no answer
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [SlotWidth-1:0] offset;
      offset              = SlotWidth'(slot) - tail_q[SlotWidth-1:0];
      slot_in_ring[slot]  = (SlotWidth + 1)'(offset) < (head_q - tail_q);
      offset              = SlotWidth'(slot) - issue_q[SlotWidth-1:0];
      slot_unissued[slot] = (SlotWidth + 1)'(offset) < (head_q - issue_q);
    end
  end

  assign ring_ok = ((head_q - issue_q) <= (head_q - tail_q))
                 && ((head_q - tail_q) <= (SlotWidth + 1)'(SLOTS))
                 && ((slot_unissued & slot_done) == '0);

  // Lines of each write still waiting for an answer, and lines given slots so
  // far. An increasing burst has slots up to the line of its previous beat, and
  // any other burst takes all of its lines with its first beat.
  always_comb begin
    for (int entry = 0; entry < WRITES; entry++) begin
      open_count[entry] = '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_in_ring[slot] && !slot_done[slot]) begin
          if (slot_txn[slot] == TableWidth'(entry)) begin
            open_count[entry] = open_count[entry] + 1'b1;
          end
        end
      end
      alloc_count[entry] = '0;
      if (ref_wdone_q[entry]) begin
        alloc_count[entry] = ref_burst[entry].lines;
      end else if ((w_seq_q[TableWidth-1:0] == TableWidth'(entry)) && w_started_q
                   && !head_burst.bad) begin
        if (head_burst.burst == AXI_BURST_INCR) begin
          alloc_count[entry] = CountWidth'(w_line_q - head_burst.first_line) + 1'b1;
        end else begin
          alloc_count[entry] = head_burst.lines;
        end
      end
    end
  end

  // Each live write matches its reference and its answered and waiting lines
  // add up to the lines it was given. A write whose B response has left the
  // table is complete, and a write no longer live has no line waiting.
  always_comb begin
    for (int entry = 0; entry < WRITES; entry++) begin
      logic live;
      logic data_in;
      logic answered;
      live     = in_span(TableWidth'(entry), b_seq_q, accept_seq_q);
      data_in  = in_span(TableWidth'(entry), b_seq_q, w_seq_q);
      answered = in_span(TableWidth'(entry), b_seq_q, b_ptr_q);
      if (ref_live_q[entry]) begin
        entry_ok[entry] = live && (table_id[entry] == ref_id_q[entry])
                        && (table_lines[entry] == ref_burst[entry].lines)
                        && (table_wdone[entry] == ref_wdone_q[entry])
                        && (ref_wdone_q[entry] == data_in)
                        && ((table_done[entry] + open_count[entry]) == alloc_count[entry])
                        && (!answered || table_complete[entry]);
      end else begin
        entry_ok[entry] = !live && (open_count[entry] == '0);
      end
    end
  end

  // The W engine follows the head burst beat by beat
  always_comb begin
    logic [IO_PAGE_WIDTH-1:0] beat_offset;
    logic [IO_PAGE_WIDTH-LINE_OFFSET_WIDTH-1:0] prev_line;
    beat_offset = incr_offset(head_burst.addr[IO_PAGE_WIDTH-1:0], head_burst.size, ref_beat_q);
    prev_line = (IO_PAGE_WIDTH - LINE_OFFSET_WIDTH)
        '(incr_offset(head_burst.addr[IO_PAGE_WIDTH-1:0], head_burst.size, ref_beat_q - 1'b1) >>
          LINE_OFFSET_WIDTH);
    w_engine_ok = (w_beat_q == ref_beat_q) && (w_started_q == (ref_beat_q != '0))
                && (!w_started_q || w_valid);
    if (w_valid) begin
      w_engine_ok = w_engine_ok && (lhn_io_burst_t'(w_burst) == head_burst)
                  && (ref_beat_q <= head_burst.len);
    end
    if (w_started_q && (head_burst.burst == AXI_BURST_INCR) && !head_burst.bad) begin
      w_engine_ok = w_engine_ok
                  && (w_addr_q == {head_burst.addr[PA_WIDTH-1:IO_PAGE_WIDTH],
                                   beat_offset})
                  && (w_line_q == {head_burst.addr[PA_WIDTH-1:IO_PAGE_WIDTH], prev_line});
    end
  end

  // The B buffer holds the writes from the oldest live one up to the table's
  // B pointer, in order
  assign b_buffer_ok = (!b_skid_valid || b_out_valid)
                     && ((b_ptr_q - b_seq_q) == (SeqWidth'(b_out_valid) + SeqWidth'(b_skid_valid)))
                     && (!b_out_valid || (b_out_id == ref_id_q[b_seq_q[TableWidth-1:0]]))
                     && (!b_skid_valid
                         || (b_skid_id == ref_id_q[b_seq_q[TableWidth-1:0]+1'b1]));

  // The descriptor queue holds the bursts of the writes whose data is not yet
  // all in. Its RAM is written at the table's own index.
  always_comb begin
    for (int entry = 0; entry < WRITES; entry++) begin
      desc_ram_ok[entry] = !in_span(TableWidth'(entry), desc_fetch_ptr, desc_write_ptr) ||
          (lhn_io_burst_t'(desc_ram[entry]) == ref_burst[entry]);
    end
  end

  assign desc_ok = (desc_write_ptr == accept_seq_q)
                 && ((SeqWidth'(stage_count) + SeqWidth'(desc_fetch_pending))
                     == (desc_fetch_ptr - w_seq_q))
                 && ((32'(stage_count) + 32'(desc_fetch_pending)) <= StageDepth)
                 && ((desc_write_ptr - desc_fetch_ptr) <= (desc_write_ptr - w_seq_q))
                 && (desc_ram_ok == '1)
                 && (!desc_fetch_pending
                     || (lhn_io_burst_t'(desc_read_data)
                         == ref_burst[desc_fetch_ptr[TableWidth-1:0]-1'b1]));

  always_comb begin
    stage_ok = (32'(stage_read_ptr) < StageDepth) &&
        (stage_write_ptr == stage_step(stage_read_ptr, stage_count));
    stage_ok = stage_ok && (w_valid == (stage_count != '0));
    stage_ok = stage_ok && (!w_valid || (lhn_io_burst_t'(stage_out) == head_burst));
    for (int position = 1; position < StageDepth; position++) begin
      if (32'(stage_count) > position) begin
        stage_ok = stage_ok &&
            (lhn_io_burst_t'(stage_entry[stage_step(stage_read_ptr, 2'(position))]) ==
             ref_burst[w_seq_q[TableWidth-1:0]+TableWidth'(position)]);
      end
    end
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

  // A write counts as complete only once its data is in and every one of its
  // lines is answered, checked against the slots, and B responses leave in
  // acceptance order
  always @(posedge clk) begin
    if (rst_n) begin
      a_same_id_visible_now :
      assert (issue_ok)
      else $error("write line issued before older writes %b of its ID were done", issue_older_open);

      a_same_id_b_now :
      assert (b_order_ok)
      else $error("B for ID %0h sent before the oldest write of that ID was done", hn_io_b_id);

      a_b_order_now :
      assert (b_fifo_ok)
      else $error("B for ID %0h out of acceptance order", hn_io_b_id);
    end
  end

  // Induction invariants
  always @(posedge clk) begin
    if (rst_n) begin
      a_inv_order_now :
      assert (order_ok)
      else $error("write pointers out of step with the writes accepted");

      a_inv_ring_now :
      assert (ring_ok)
      else $error("line slot pointers out of order or an unissued slot answered");

      a_inv_entries_now :
      assert (entry_ok == '1)
      else $error("write table entries %b differ from the reference or their lines", ~entry_ok);

      a_inv_w_engine_now :
      assert (w_engine_ok)
      else $error("W engine out of step with its burst");

      a_inv_b_buffer_now :
      assert (b_buffer_ok)
      else $error("B buffer holds other writes than those answered");

      a_inv_desc_now :
      assert (desc_ok)
      else $error("burst descriptor RAM differs from the writes accepted");

      a_inv_stage_now :
      assert (stage_ok)
      else $error("burst descriptor stage differs from the writes accepted");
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
  // the AWIDs accepted
  a_same_id_visible_sva :
  assert property (issue_ok)
  else $error("write line issued before older writes %b of its ID were done", issue_older_open);

  a_same_id_b_sva :
  assert property (b_order_ok)
  else $error("B for ID %0h sent before the oldest write of that ID was done", hn_io_b_id);

  a_inv_order_sva :
  assert property (order_ok)
  else $error("write pointers out of step with the writes accepted");

  a_inv_ring_sva :
  assert property (ring_ok)
  else $error("line slot pointers out of order or an unissued slot answered");

  a_inv_entries_sva :
  assert property (entry_ok == '1)
  else $error("write table entries %b differ from the reference or their lines", ~entry_ok);

  a_inv_w_engine_sva :
  assert property (w_engine_ok)
  else $error("W engine out of step with its burst");

  a_inv_b_buffer_sva :
  assert property (b_buffer_ok)
  else $error("B buffer holds other writes than those answered");

  a_inv_desc_sva :
  assert property (desc_ok)
  else $error("burst descriptor RAM differs from the writes accepted");

  a_inv_stage_sva :
  assert property (stage_ok)
  else $error("burst descriptor stage differs from the writes accepted");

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
    .clk               (clk),
    .rst_n             (rst_n),
    .init_done         (init_done),
    .io_hn_aw_valid    (io_hn_aw_valid),
    .io_hn_aw_id       (io_hn_aw.id),
    .io_hn_aw_len      (io_hn_aw.len),
    .io_hn_aw_addr     (io_hn_aw.addr),
    .io_hn_aw_size     (io_hn_aw.size),
    .io_hn_aw_burst    (io_hn_aw.burst),
    .hn_io_aw_ready    (hn_io_aw_ready),
    .io_hn_w_valid     (io_hn_w_valid),
    .hn_io_w_ready     (hn_io_w_ready),
    .hn_io_b_valid     (hn_io_b_valid),
    .hn_io_b_id        (hn_io_b.id),
    .io_hn_b_ready     (io_hn_b_ready),
    .accept_ptr_q      (accept_ptr_q),
    .w_ptr_q           (w_ptr_q),
    .b_ptr_q           (b_ptr_q),
    .head_q            (head_q),
    .issue_q           (issue_q),
    .tail_q            (tail_q),
    .wr_req_valid      (issue_send),
    .wr_req_ready      (issue_ready),
    .issue_txn         (issue_txn),
    .table_id          (table_id_q),
    .table_complete    (table_complete),
    .b_valid           (b_valid),
    .b_ready           (b_ready),
    .slot_txn          (slot_txn_q),
    .slot_done         (slot_done_q),
    .wrgo_valid        (wrgo_valid),
    .wrgo_ready        (wrgo_ready),
    .w_valid           (w_valid),
    .w_started_q       (w_started_q),
    .w_incr            (w_burst.burst == AXI_BURST_INCR),
    .w_bad             (w_burst.bad),
    .w_line_q          (w_line_q),
    .w_slot_line       (slot_line_q[w_slot_q]),
    .writes_open_q     (writes_open_q),
    .table_lines       (table_lines_q),
    .table_done        (table_done_q),
    .table_wdone       (table_wdone_q),
    .w_beat_q          (w_beat_q),
    .w_addr_q          (w_addr_q),
    .w_burst           (w_burst),
    .b_out_valid       (u_b_skid.out_valid_q),
    .b_skid_valid      (u_b_skid.skid_valid_q),
    .b_out_id          (u_b_skid.out_data_q[$bits(lhn_axi_b_t)-1-:AXI_ID_WIDTH]),
    .b_skid_id         (u_b_skid.skid_data_q[$bits(lhn_axi_b_t)-1-:AXI_ID_WIDTH]),
    .desc_write_ptr    (u_desc.write_ptr_q),
    .desc_fetch_ptr    (u_desc.fetch_ptr_q),
    .desc_fetch_pending(u_desc.fetch_pending_q),
    .desc_ram          (u_desc.u_ram.g_flop.memory_q),
    .desc_read_data    (u_desc.u_ram.g_flop.read_data_q),
    .stage_count       (u_desc.u_stage.count_q),
    .stage_read_ptr    (u_desc.u_stage.read_pointer_q),
    .stage_write_ptr   (u_desc.u_stage.write_pointer_q),
    .stage_entry       (u_desc.u_stage.entry_q),
    .stage_out         (u_desc.u_stage.g_out_reg.out_data_q)
);
