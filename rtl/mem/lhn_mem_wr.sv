// -----------------------------------------------------------------------------
// lhn_mem_wr.sv
// Write-back buffer, write table and AXI4 write channels
// -----------------------------------------------------------------------------

module lhn_mem_wr
  import lhn_pkg::*;
#(
    localparam int unsigned TableIdWidth = $clog2(WRITE_TABLE_SIZE)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,
    input logic                      init_done,

    // Write-back buffer slots for SLC victims
    output logic                                mem_pipe_wbb_avail,
    output logic          [ WBB_SLOT_WIDTH-1:0] mem_pipe_wbb_slot,
    input  logic                                pipe_mem_wbb_alloc_valid,
    input  logic          [LINE_ADDR_WIDTH-1:0] pipe_mem_wbb_alloc_line,
    input  logic                                da_mem_wbb_valid,
    input  lhn_wbb_fill_t                       da_mem_wbb,

    // Line writes from the tracker
    input  logic                          trk_mem_wr_valid,
    input  lhn_wbb_wr_t                   trk_mem_wr,
    output logic                          mem_trk_wr_ready,
    output logic                          mem_trk_wr_done_valid,
    output logic        [ENTRY_WIDTH-1:0] mem_trk_wr_done_entry,
    output logic                          mem_trk_wbb_freed,
    output logic                          mem_maint_idle,
    input  logic                          maint_mem_drain_mark,
    output logic                          mem_maint_drained,

    // Pending writes seen by the read side
    output logic [WRITE_TABLE_SIZE-1:0]                      wr_rd_tail,
    output logic [WRITE_TABLE_SIZE-1:0][LINE_ADDR_WIDTH-1:0] wr_rd_line,
    output logic                                             wr_rd_alloc_valid,
    output logic [    TableIdWidth-1:0]                      wr_rd_alloc_id,
    output logic [ LINE_ADDR_WIDTH-1:0]                      wr_rd_alloc_line,
    output logic                                             wr_rd_free_valid,
    output logic [    TableIdWidth-1:0]                      wr_rd_free_id,

    // AXI4 write channels
    output logic        slc_mem_aw_valid,
    output lhn_axi_ax_t slc_mem_aw,
    input  logic        mem_slc_aw_ready,
    output logic        slc_mem_w_valid,
    output lhn_axi_w_t  slc_mem_w,
    input  logic        mem_slc_w_ready,
    input  logic        mem_slc_b_valid,
    input  lhn_axi_b_t  mem_slc_b,
    output logic        slc_mem_b_ready,

    // Failed writes and poisoned data sent to memory
    output logic           wr_b_evt_valid,
    output lhn_ras_event_t wr_b_evt,
    input  logic           wr_b_evt_ready,
    output logic           wr_w_evt_valid,
    output lhn_ras_event_t wr_w_evt,
    input  logic           wr_w_evt_ready
);

  localparam int unsigned SlotRows = WBB_LINES * BEATS_PER_LINE;
  localparam int unsigned SlotRowWidth = WBB_SLOT_WIDTH + 1;
  localparam int unsigned BeatWidth = DATA_WIDTH + WORDS_PER_BEAT;
  localparam int unsigned WDataDepth = 3;
  localparam int unsigned WDataCountW = $clog2(WDataDepth + 1);
  localparam int unsigned OrderCountW = $clog2(WRITE_TABLE_SIZE + 1);
  localparam int unsigned EvtCountW = 2;

  typedef struct packed {
    logic [DATA_WIDTH-1:0]     data;
    logic [WORDS_PER_BEAT-1:0] poison;
    logic                      last;
    logic [TableIdWidth-1:0]   id;
  } w_beat_t;

  function automatic logic [TableIdWidth-1:0] first_table(input logic [WRITE_TABLE_SIZE-1:0] vec);
    logic [TableIdWidth-1:0] index;
    index = '0;
    for (int bit_index = WRITE_TABLE_SIZE - 1; bit_index >= 0; bit_index--) begin
      if (vec[bit_index]) begin
        index = TableIdWidth'(bit_index);
      end
    end
    return index;
  endfunction

  function automatic logic [WBB_SLOT_WIDTH-1:0] first_slot(input logic [WBB_LINES-1:0] vec);
    logic [WBB_SLOT_WIDTH-1:0] index;
    index = '0;
    for (int bit_index = WBB_LINES - 1; bit_index >= 0; bit_index--) begin
      if (vec[bit_index]) begin
        index = WBB_SLOT_WIDTH'(bit_index);
      end
    end
    return index;
  endfunction

  function automatic logic [WRITE_TABLE_SIZE-1:0] beats_complete(
      input logic [WRITE_TABLE_SIZE-1:0][1:0] beats);
    logic [WRITE_TABLE_SIZE-1:0] complete;
    for (int id = 0; id < WRITE_TABLE_SIZE; id++) begin
      complete[id] = beats[id] == 2'd2;
    end
    return complete;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------

  lhn_ras_event_t                                                   b_evt_in;
  lhn_ras_event_t                                                   w_evt_in;
  logic                                                             b_evt_push;
  logic                                                             w_evt_push;
  logic                                                             b_evt_room;
  logic                                                             w_evt_room;
  logic           [$bits(lhn_ras_event_t)-1:0]                      b_evt_out;
  logic           [$bits(lhn_ras_event_t)-1:0]                      w_evt_out;
  logic           [             EvtCountW-1:0]                      b_evt_count;
  logic           [             EvtCountW-1:0]                      w_evt_count;
  logic                                                             b_evt_full;
  logic                                                             w_evt_full;
  logic                                                             b_evt_empty;
  logic                                                             w_evt_empty;

  logic           [      WRITE_TABLE_SIZE-1:0]                      table_valid_q;
  logic           [      WRITE_TABLE_SIZE-1:0]                      table_tail_q;
  logic           [      WRITE_TABLE_SIZE-1:0]                      table_dep_valid_q;
  logic           [      WRITE_TABLE_SIZE-1:0]                      table_issued_q;
  logic           [      WRITE_TABLE_SIZE-1:0][   TableIdWidth-1:0] table_dep_q;
  logic           [      WRITE_TABLE_SIZE-1:0][                1:0] table_beats_q;
  logic           [      WRITE_TABLE_SIZE-1:0][LINE_ADDR_WIDTH-1:0] table_line_q;
  logic           [      WRITE_TABLE_SIZE-1:0][ WBB_SLOT_WIDTH-1:0] table_slot_q;
  logic           [             WBB_LINES-1:0]                      slot_valid_q;
  logic           [      WRITE_TABLE_SIZE-1:0]                      drain_q;
  logic           [             WBB_LINES-1:0][   TableIdWidth-1:0] slot_table_q;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  logic           [             WBB_LINES-1:0]                      slot_free;
  logic           [      WRITE_TABLE_SIZE-1:0]                      table_free;
  logic                                                             slot_any;
  logic                                                             table_any;
  logic           [        WBB_SLOT_WIDTH-1:0]                      alloc_slot;
  logic           [          TableIdWidth-1:0]                      alloc_id;
  logic                                                             alloc_valid;
  logic                                                             alloc_from_trk;
  logic           [       LINE_ADDR_WIDTH-1:0]                      alloc_line;
  logic           [      WRITE_TABLE_SIZE-1:0]                      alloc_prev;
  logic                                                             trk_take;
  logic                                                             b_take;
  logic           [          TableIdWidth-1:0]                      b_id;
  logic           [      WRITE_TABLE_SIZE-1:0]                      b_free;

  assign slot_free = ~slot_valid_q;
  assign table_free = ~table_valid_q;
  assign slot_any = |slot_free;
  assign table_any = |table_free;
  assign alloc_slot = first_slot(slot_free);
  assign alloc_id = first_table(table_free);

  // Every write holds a table entry from allocation to its B, so the table also counts the buffer.
  // The pipeline allocates in the cycle it sees mem_pipe_wbb_avail and the tracker then waits, so
  // one free slot and one free entry are enough.
  assign mem_pipe_wbb_avail = slot_any && table_any;
  assign mem_pipe_wbb_slot = alloc_slot;

  // The victim data has the RAM write port and the pipeline has the allocation, ahead of the tracker
  assign mem_trk_wr_ready = !da_mem_wbb_valid &&
                            (trk_mem_wr.beat || (slot_any && table_any && !pipe_mem_wbb_alloc_valid));
  assign trk_take = trk_mem_wr_valid && mem_trk_wr_ready;

  assign alloc_from_trk = trk_take && !trk_mem_wr.beat;
  assign alloc_valid = pipe_mem_wbb_alloc_valid || alloc_from_trk;
  assign alloc_line = pipe_mem_wbb_alloc_valid ? pipe_mem_wbb_alloc_line : trk_mem_wr.line_addr;

  assign b_take = mem_slc_b_valid && slc_mem_b_ready;
  assign b_id = mem_slc_b.id[TableIdWidth-1:0];
  assign b_free = b_take ? (WRITE_TABLE_SIZE'(1'b1) << b_id) : '0;

  // The youngest write of the line, unless its B arrives now
  always_comb begin
    for (int id = 0; id < WRITE_TABLE_SIZE; id++) begin
      alloc_prev[id] = table_valid_q[id] && table_tail_q[id] && !b_free[id] &&
                       (table_line_q[id] == alloc_line);
    end
  end

  assign wr_rd_tail        = table_valid_q & table_tail_q & ~b_free;
  assign wr_rd_line        = table_line_q;
  assign wr_rd_alloc_valid = alloc_valid;
  assign wr_rd_alloc_id    = alloc_id;
  assign wr_rd_alloc_line  = alloc_line;
  assign wr_rd_free_valid  = b_take;
  assign wr_rd_free_id     = b_id;

  // ---------------------------------------------------------------------------
  // Buffer data
  // ---------------------------------------------------------------------------

  logic                      beat_write;
  logic [  TableIdWidth-1:0] beat_id;
  logic [  SlotRowWidth-1:0] beat_row;
  logic [     BeatWidth-1:0] beat_data;
  logic [WBB_SLOT_WIDTH-1:0] trk_slot_q;
  logic [  TableIdWidth-1:0] trk_id_q;
  logic                      w_read;
  logic [  SlotRowWidth-1:0] w_read_row;
  logic [     BeatWidth-1:0] w_read_data;

  always_ff @(posedge clk) begin
    if (alloc_from_trk) begin
      trk_slot_q <= alloc_slot;
      trk_id_q   <= alloc_id;
    end
  end

  always_comb begin
    if (da_mem_wbb_valid) begin
      beat_id   = slot_table_q[da_mem_wbb.slot];
      beat_row  = {da_mem_wbb.slot, da_mem_wbb.beat};
      beat_data = {da_mem_wbb.data, da_mem_wbb.poison};
    end else if (trk_mem_wr.beat) begin
      beat_id   = trk_id_q;
      beat_row  = {trk_slot_q, 1'b1};
      beat_data = {trk_mem_wr.data, trk_mem_wr.poison};
    end else begin
      beat_id   = alloc_id;
      beat_row  = {alloc_slot, 1'b0};
      beat_data = {trk_mem_wr.data, trk_mem_wr.poison};
    end
  end

  assign beat_write = da_mem_wbb_valid || trk_take;

  lhn_ram_1r1w #(
      .WIDTH(BeatWidth),
      .DEPTH(SlotRows)
  ) u_wbb_ram (
      .clk          (clk),
      .write_enable (beat_write),
      .write_mask   (1'b1),
      .write_address(beat_row),
      .write_data   (beat_data),
      .read_enable  (w_read),
      .read_address (w_read_row),
      .read_data    (w_read_data)
  );

  // Tracker write done once its last beat is in the buffer
  logic                   wr_done_q;
  logic [ENTRY_WIDTH-1:0] wr_done_entry_q;
  logic                   wr_done_d;

  assign wr_done_d = trk_take && trk_mem_wr.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_q <= 1'b0;
    end else begin
      wr_done_q <= wr_done_d;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_done_d) begin
      wr_done_entry_q <= trk_mem_wr.entry;
    end
  end

  assign mem_trk_wr_done_valid = wr_done_q;
  assign mem_trk_wr_done_entry = wr_done_entry_q;

  // ---------------------------------------------------------------------------
  // Address issue
  // ---------------------------------------------------------------------------

  logic        [WRITE_TABLE_SIZE-1:0] aw_candidate;
  logic        [WRITE_TABLE_SIZE-1:0] aw_grant;
  logic                               aw_grant_valid;
  logic        [    TableIdWidth-1:0] aw_pick;
  logic                               aw_valid_q;
  lhn_axi_ax_t                        aw_q;
  logic                               aw_load;
  logic                               order_ready;
  logic                               order_valid;
  logic                               order_pop;
  logic        [    TableIdWidth-1:0] order_id;
  logic        [     OrderCountW-1:0] order_count;
  logic                               order_full;
  logic                               order_empty;

  // A write leaves only with its data in and every older write of its line answered
  assign aw_candidate = table_valid_q & ~table_issued_q & ~table_dep_valid_q & beats_complete(
      table_beats_q
  );


  lhn_rr_arb #(
      .N(WRITE_TABLE_SIZE)
  ) u_aw_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (aw_candidate),
      .accept     (aw_load),
      .grant      (aw_grant),
      .grant_valid(aw_grant_valid),
      .grant_index(aw_pick)
  );

  assign aw_load = aw_grant_valid && init_done && (!aw_valid_q || mem_slc_aw_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
    end else if (aw_load || mem_slc_aw_ready) begin
      aw_valid_q <= aw_load;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_load) begin
      aw_q.id    <= AXI_ID_WIDTH'(aw_pick);
      aw_q.addr  <= {table_line_q[aw_pick], LINE_OFFSET_WIDTH'(0)};
      aw_q.len   <= 8'(BEATS_PER_LINE - 1);
      aw_q.size  <= 3'($clog2(DATA_WIDTH / 8));
      aw_q.burst <= AXI_BURST_INCR;
      aw_q.lock  <= 1'b0;
      aw_q.cache <= 4'b0011;
      aw_q.prot  <= 3'b000;
      aw_q.qos   <= 4'h0;
    end
  end

  assign slc_mem_aw_valid = aw_valid_q;
  assign slc_mem_aw       = aw_q;

  // Data follows the addresses in issue order
  lhn_fifo #(
      .WIDTH(TableIdWidth),
      .DEPTH(WRITE_TABLE_SIZE)
  ) u_order_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_load),
      .in_ready (order_ready),
      .in_data  (aw_pick),
      .out_valid(order_valid),
      .out_ready(order_pop),
      .out_data (order_id),
      .count    (order_count),
      .full     (order_full),
      .empty    (order_empty)
  );

  // ---------------------------------------------------------------------------
  // Write data
  // ---------------------------------------------------------------------------

  logic                          w_beat_q;
  logic                          w_inflight_q;
  logic                          w_inflight_last_q;
  logic    [   TableIdWidth-1:0] w_inflight_id_q;
  w_beat_t                       w_in;
  logic                          w_in_ready;
  logic                          w_out_valid;
  logic                          w_out_ready;
  logic    [$bits(w_beat_t)-1:0] w_out_data;
  w_beat_t                       w_head;
  logic    [    WDataCountW-1:0] w_count;
  logic                          w_full;
  logic                          w_empty;
  logic                          w_take;
  logic                          w_line_poison_q;
  logic                          w_head_poison;
  logic                          slot_release;
  logic    [ WBB_SLOT_WIDTH-1:0] order_slot;

  assign order_slot   = table_slot_q[order_id];
  assign w_read       = order_valid && ((32'(w_count) + 32'(w_inflight_q)) < WDataDepth);
  assign w_read_row   = {order_slot, w_beat_q};
  assign order_pop    = w_read && w_beat_q;

  // The slot frees once its last beat has been read out
  assign slot_release = order_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat_q     <= 1'b0;
      w_inflight_q <= 1'b0;
    end else begin
      if (w_read) begin
        w_beat_q <= !w_beat_q;
      end
      w_inflight_q <= w_read;
    end
  end

  always_ff @(posedge clk) begin
    if (w_read) begin
      w_inflight_last_q <= w_beat_q;
      w_inflight_id_q   <= order_id;
    end
  end

  assign w_in.data   = w_read_data[BeatWidth-1:WORDS_PER_BEAT];
  assign w_in.poison = w_read_data[WORDS_PER_BEAT-1:0];
  assign w_in.last   = w_inflight_last_q;
  assign w_in.id     = w_inflight_id_q;

  // The head leaves an output register, because W valid and data are block
  // outputs
  lhn_fifo #(
      .WIDTH  ($bits(w_beat_t)),
      .DEPTH  (WDataDepth),
      .OUT_REG(1'b1)
  ) u_w_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_inflight_q),
      .in_ready (w_in_ready),
      .in_data  (w_in),
      .out_valid(w_out_valid),
      .out_ready(w_out_ready),
      .out_data (w_out_data),
      .count    (w_count),
      .full     (w_full),
      .empty    (w_empty)
  );

  assign w_head          = w_beat_t'(w_out_data);
  assign w_head_poison   = w_line_poison_q || (w_head.poison != '0);

  // The last beat of a poisoned line waits for room to log it. Only this path fills that queue,
  // so the room cannot be lost while the beat is offered.
  assign slc_mem_w_valid = w_out_valid && (!(w_head.last && w_head_poison) || w_evt_room);
  assign slc_mem_w.data  = w_head.data;
  assign slc_mem_w.strb  = '1;
  assign slc_mem_w.last  = w_head.last;
  assign w_take          = slc_mem_w_valid && mem_slc_w_ready;
  assign w_out_ready     = w_take;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_line_poison_q <= 1'b0;
    end else if (w_take) begin
      w_line_poison_q <= !w_head.last && w_head_poison;
    end
  end

  // ---------------------------------------------------------------------------
  // Write responses
  // ---------------------------------------------------------------------------

  logic b_error;

  assign b_error         = mem_slc_b.resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR};
  // BREADY stays low through reset and initialization, when no write can be outstanding
  assign slc_mem_b_ready = b_evt_room && init_done;

  // ---------------------------------------------------------------------------
  // Table and slot update
  // ---------------------------------------------------------------------------

  logic [TableIdWidth-1:0] alloc_dep;

  assign alloc_dep = first_table(alloc_prev);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid_q     <= '0;
      table_tail_q      <= '0;
      table_dep_valid_q <= '0;
      table_issued_q    <= '0;
      table_dep_q       <= '0;
      table_beats_q     <= '0;
      slot_valid_q      <= '0;
      slot_table_q      <= '0;
    end else begin
      for (int id = 0; id < WRITE_TABLE_SIZE; id++) begin
        if (alloc_valid && (alloc_id == TableIdWidth'(id))) begin
          table_valid_q[id]     <= 1'b1;
          table_tail_q[id]      <= 1'b1;
          table_dep_valid_q[id] <= |alloc_prev;
          table_dep_q[id]       <= alloc_dep;
          table_issued_q[id]    <= 1'b0;
          table_beats_q[id]     <= alloc_from_trk ? 2'd1 : 2'd0;
        end else begin
          if (b_free[id]) begin
            table_valid_q[id] <= 1'b0;
          end
          if (b_free[id] || (alloc_valid && alloc_prev[id])) begin
            table_tail_q[id] <= 1'b0;
          end
          if (b_take && table_dep_valid_q[id] && (table_dep_q[id] == b_id)) begin
            table_dep_valid_q[id] <= 1'b0;
          end
          if (aw_load && (aw_pick == TableIdWidth'(id))) begin
            table_issued_q[id] <= 1'b1;
          end
          if (beat_write && (beat_id == TableIdWidth'(id))) begin
            table_beats_q[id] <= table_beats_q[id] + 2'd1;
          end
        end
      end

      for (int slot = 0; slot < WBB_LINES; slot++) begin
        if (alloc_valid && (alloc_slot == WBB_SLOT_WIDTH'(slot))) begin
          slot_valid_q[slot] <= 1'b1;
          slot_table_q[slot] <= alloc_id;
        end else if (slot_release && (order_slot == WBB_SLOT_WIDTH'(slot))) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int id = 0; id < WRITE_TABLE_SIZE; id++) begin
      if (alloc_valid && (alloc_id == TableIdWidth'(id))) begin
        table_line_q[id] <= alloc_line;
        table_slot_q[id] <= alloc_slot;
      end
    end
  end

  // Wake for replayed allocations, on a freed slot or a freed table entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_trk_wbb_freed <= 1'b0;
    end else begin
      mem_trk_wbb_freed <= slot_release || b_take;
    end
  end

  assign mem_maint_idle = table_valid_q == '0;

  // Writes pending at the mark, each left once its B response is taken. Every
  // line in the write-back buffer has its table entry, so the table covers both.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_q <= '0;
    end else if (maint_mem_drain_mark) begin
      drain_q <= (table_valid_q | (alloc_valid ? (WRITE_TABLE_SIZE'(1'b1) << alloc_id) : '0)) &
                 ~b_free;
    end else begin
      drain_q <= drain_q & ~b_free;
    end
  end

  assign mem_maint_drained = (drain_q == '0);

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  assign b_evt_push = b_take && b_error;
  assign w_evt_push = w_take && w_head.last && w_head_poison;

  always_comb begin
    b_evt_in           = '0;
    b_evt_in.valid     = 1'b1;
    b_evt_in.err_class = ERR_MEM_WRITE;
    b_evt_in.syndrome  = 8'(mem_slc_b.resp);
    b_evt_in.addr      = {table_line_q[b_id], LINE_OFFSET_WIDTH'(0)};
    b_evt_in.slice     = strap_slice_id;
    b_evt_in.set       = sf_set_of(table_line_q[b_id]);

    w_evt_in           = '0;
    w_evt_in.valid     = 1'b1;
    w_evt_in.err_class = ERR_POISON_WR;
    w_evt_in.addr      = {table_line_q[w_head.id], LINE_OFFSET_WIDTH'(0)};
    w_evt_in.slice     = strap_slice_id;
    w_evt_in.set       = sf_set_of(table_line_q[w_head.id]);
  end

  lhn_fifo #(
      .WIDTH($bits(lhn_ras_event_t)),
      .DEPTH(2)
  ) u_b_evt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_evt_push),
      .in_ready (b_evt_room),
      .in_data  (b_evt_in),
      .out_valid(wr_b_evt_valid),
      .out_ready(wr_b_evt_ready),
      .out_data (b_evt_out),
      .count    (b_evt_count),
      .full     (b_evt_full),
      .empty    (b_evt_empty)
  );

  lhn_fifo #(
      .WIDTH($bits(lhn_ras_event_t)),
      .DEPTH(2)
  ) u_w_evt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_evt_push),
      .in_ready (w_evt_room),
      .in_data  (w_evt_in),
      .out_valid(wr_w_evt_valid),
      .out_ready(wr_w_evt_ready),
      .out_data (w_evt_out),
      .count    (w_evt_count),
      .full     (w_evt_full),
      .empty    (w_evt_empty)
  );

  assign wr_b_evt = lhn_ras_event_t'(b_evt_out);
  assign wr_w_evt = lhn_ras_event_t'(w_evt_out);

  logic unused_status;
  assign unused_status = ^{order_ready, order_count, order_full, order_empty, w_in_ready, w_full,
                           w_empty, b_evt_count, b_evt_full, b_evt_empty, w_evt_count, w_evt_full,
                           w_evt_empty, aw_grant, mem_slc_b.id, trk_mem_wr.line_addr,
                           trk_mem_wr.entry};

endmodule
