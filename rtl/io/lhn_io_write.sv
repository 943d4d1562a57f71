// -----------------------------------------------------------------------------
// lhn_io_write.sv
// I/O port write transactions, line slots and B channel
// -----------------------------------------------------------------------------

module lhn_io_write
  import lhn_pkg::*;
  import lhn_io_pkg::*;
#(
    parameter int WRITES = IO_WRITES_MAX,
    parameter int SLOTS  = IO_SLOTS
) (
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 write channels
    input  logic        io_hn_aw_valid,
    input  lhn_axi_ax_t io_hn_aw,
    output logic        hn_io_aw_ready,
    input  logic        io_hn_w_valid,
    input  lhn_axi_w_t  io_hn_w,
    output logic        hn_io_w_ready,
    output logic        hn_io_b_valid,
    output lhn_axi_b_t  hn_io_b,
    input  logic        io_hn_b_ready,

    // Line requests
    output logic                              wr_req_valid,
    output logic        [  IO_SLOT_WIDTH-1:0] wr_req_slot,
    output logic        [LINE_ADDR_WIDTH-1:0] wr_req_line,
    output lhn_opcode_e                       wr_req_opcode,
    input  logic                              wr_req_ready,
    input  logic        [  IO_SLOT_WIDTH-1:0] resend_slot,
    output logic        [LINE_ADDR_WIDTH-1:0] resend_line,
    output lhn_opcode_e                       resend_opcode,

    // Responses from the home
    input  logic                     wrgo_valid,
    input  logic [IO_SLOT_WIDTH-1:0] wrgo_slot,
    input  logic [   HTID_WIDTH-1:0] wrgo_htid,
    output logic                     wrgo_ready,
    input  logic                     done_valid,
    input  logic [IO_SLOT_WIDTH-1:0] done_slot,
    input  logic                     done_error,

    // Write data to the home
    output logic     dat_valid,
    output lhn_dat_t dat,
    input  logic     dat_ready,

    // Illegal bursts
    output logic                bad_burst_valid,
    output logic [PA_WIDTH-1:0] bad_burst_addr
);

  localparam int TableDepth = WRITES;
  localparam int TableWidth = $clog2(WRITES);
  localparam int SlotWidth = $clog2(SLOTS);
  localparam int PointerWidth = TableWidth + 1;
  localparam int RingWidth = SlotWidth + 1;
  localparam int SpaceWidth = $clog2(SLOTS + IO_MAX_WRAP_LINES + 1);
  localparam int RamDepth = SLOTS * BEATS_PER_LINE;
  localparam int LineStrbWidth = BE_WIDTH * BEATS_PER_LINE;
  localparam int DatDepth = 4;
  localparam int DatCountWidth = $clog2(DatDepth + 1);
  localparam int GrantDepth = SLOTS;

  typedef struct packed {
    logic [SlotWidth-1:0]  slot;
    logic [HTID_WIDTH-1:0] htid;
  } grant_t;

  typedef struct packed {
    logic [SlotWidth-1:0]       slot;
    logic [LINE_ADDR_WIDTH-1:0] line;
    lhn_opcode_e                opcode;
  } line_req_t;

  // Transaction table
  logic          [IO_LINE_COUNT_WIDTH-1:0] table_lines_q     [TableDepth];
  logic          [       AXI_ID_WIDTH-1:0] table_id_q        [TableDepth];
  logic          [         TableDepth-1:0] table_wdone_q;
  logic          [         TableDepth-1:0] table_err_q;
  logic          [IO_LINE_COUNT_WIDTH-1:0] table_done_q      [TableDepth];
  logic          [         TableDepth-1:0] table_complete;
  logic          [       PointerWidth-1:0] accept_ptr_q;
  logic          [       PointerWidth-1:0] w_ptr_q;
  logic          [       PointerWidth-1:0] b_ptr_q;
  logic                                    table_full;
  logic                                    aw_take;
  logic                                    b_done;
  logic          [       PointerWidth-1:0] writes_open_q;
  lhn_io_burst_t                           aw_burst;

  // W engine
  lhn_io_burst_t                           w_burst;
  logic                                    w_valid;
  logic                                    w_started_q;
  logic          [           PA_WIDTH-1:0] w_addr_q;
  logic          [           PA_WIDTH-1:0] w_addr;
  logic          [    LINE_ADDR_WIDTH-1:0] w_line_q;
  logic          [                    7:0] w_beat_q;
  logic          [          SlotWidth-1:0] w_base_q;
  logic          [          SlotWidth-1:0] w_slot_q;
  logic          [          SlotWidth-1:0] w_slot;
  logic          [IO_LINE_COUNT_WIDTH-1:0] w_index;
  logic                                    w_new_line;
  logic          [         SpaceWidth-1:0] w_alloc_count;
  logic                                    w_space;
  logic                                    w_take;
  logic                                    w_last;
  logic          [     AXI_STRB_WIDTH-1:0] w_strb;
  logic          [              SLOTS-1:0] w_alloc_mask;
  logic          [              SLOTS-1:0] w_ready_mask;
  logic          [              SLOTS-1:0][SlotWidth-1:0] w_slot_place;
  logic                                    unused_write;

  // Line slots
  logic          [          RingWidth-1:0] head_q;
  logic          [          RingWidth-1:0] issue_q;
  logic          [          RingWidth-1:0] tail_q;
  logic          [          RingWidth-1:0] used;
  logic          [         SpaceWidth-1:0] used_space;
  logic          [    LINE_ADDR_WIDTH-1:0] slot_line_q       [     SLOTS];
  logic          [         TableWidth-1:0] slot_txn_q        [     SLOTS];
  logic          [      LineStrbWidth-1:0] slot_strb_q       [     SLOTS];
  logic          [              SLOTS-1:0] slot_ready_q;
  logic          [              SLOTS-1:0] slot_done_q;
  logic          [          SlotWidth-1:0] issue_slot;
  logic          [          SlotWidth-1:0] done_index;
  logic          [          SlotWidth-1:0] resend_index;
  logic          [         TableWidth-1:0] issue_txn;
  logic                                    issue_blocked;
  logic                                    issue_go;
  logic                                    issue_skip;
  logic                                    tail_free;
  logic                                    issue_send;
  logic                                    issue_ready;
  line_req_t                               issue_req;
  line_req_t                               issue_out;

  // Data to the home
  logic                                    grant_valid;
  grant_t                                  grant_in;
  logic          [     $bits(grant_t)-1:0] grant_out;
  grant_t                                  grant_head;
  logic                                    send_beat_q;
  logic                                    send_issue;
  logic                                    send_pipe_valid_q;
  logic          [         HTID_WIDTH-1:0] send_pipe_htid_q;
  logic                                    send_pipe_beat_q;
  logic          [           BE_WIDTH-1:0] send_pipe_be_q;
  logic          [         DATA_WIDTH-1:0] ram_read_data;
  lhn_dat_t                                dat_in;
  logic          [   $bits(lhn_dat_t)-1:0] dat_fifo_out;
  logic          [      DatCountWidth-1:0] dat_fifo_count;

  // B channel
  logic                                    b_valid;
  lhn_axi_b_t                              b_in;
  logic                                    b_ready;
  logic          [ $bits(lhn_axi_b_t)-1:0] b_out;

  // Library cell outputs that the write path does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Transaction table
  // ---------------------------------------------------------------------------

  // A write counts as outstanding until its B response has been transferred
  assign table_full = writes_open_q == PointerWidth'(TableDepth);
  assign hn_io_aw_ready = init_done && !table_full;
  assign aw_take = io_hn_aw_valid && hn_io_aw_ready;
  assign aw_burst = burst_of(
      io_hn_aw.id, io_hn_aw.addr, io_hn_aw.len, io_hn_aw.size, io_hn_aw.burst
  );
  assign bad_burst_valid = aw_take && aw_burst.bad;
  assign bad_burst_addr = io_hn_aw.addr;

  always_ff @(posedge clk) begin
    if (aw_take) begin
      table_lines_q[accept_ptr_q[TableWidth-1:0]] <= aw_burst.lines;
      table_id_q[accept_ptr_q[TableWidth-1:0]]    <= io_hn_aw.id;
    end
  end

  // Slot numbers from the home, at the ring's width
  assign done_index   = done_slot[SlotWidth-1:0];
  assign resend_index = resend_slot[SlotWidth-1:0];

  // A transaction is complete once all its data is in and every line answered
  always_comb begin
    for (int entry = 0; entry < TableDepth; entry++) begin
      table_complete[entry] = table_wdone_q[entry] && (table_done_q[entry] == table_lines_q[entry]);
    end
  end

  // ---------------------------------------------------------------------------
  // Burst descriptors
  // ---------------------------------------------------------------------------

  // The W engine takes bursts in acceptance order, so their descriptors wait
  // in a RAM queue rather than in the table
  lhn_io_desc_queue #(
      .WIDTH($bits(lhn_io_burst_t)),
      .DEPTH(TableDepth)
  ) u_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_data  (aw_burst),
      .out_valid(w_valid),
      .out_data (w_burst),
      .out_ready(w_take && w_last)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_wdone_q <= '0;
      table_err_q   <= '0;
      for (int entry = 0; entry < TableDepth; entry++) begin
        table_done_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < TableDepth; entry++) begin
        if (aw_take && (accept_ptr_q[TableWidth-1:0] == TableWidth'(entry))) begin
          table_wdone_q[entry] <= 1'b0;
          table_err_q[entry]   <= aw_burst.bad;
          table_done_q[entry]  <= '0;
        end else begin
          if (w_take && w_last && (w_ptr_q[TableWidth-1:0] == TableWidth'(entry))) begin
            table_wdone_q[entry] <= 1'b1;
          end
          table_done_q[entry] <= table_done_q[entry]
              + IO_LINE_COUNT_WIDTH'(done_valid && (slot_txn_q[done_index] == TableWidth'(entry)))
              + IO_LINE_COUNT_WIDTH'(issue_skip && (issue_txn == TableWidth'(entry)));
          if (done_valid && done_error && (slot_txn_q[done_index] == TableWidth'(entry))) begin
            table_err_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // W engine
  // ---------------------------------------------------------------------------

  // An increasing burst takes a slot for each line as its data reaches it. A
  // wrapping or fixed burst takes all of its lines, at most eight, up front,
  // because its beats visit them out of order.
  assign w_addr = w_started_q ? w_addr_q : w_burst.addr;
  assign w_last = w_beat_q == w_burst.len;
  assign w_index = IO_LINE_COUNT_WIDTH'(w_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH] - w_burst.first_line);

  // The line of the previous beat stands for the line of the current slot,
  // so the slot table is not read on the way to WREADY
  assign w_new_line = !w_burst.bad
                    && (!w_started_q
                        || ((w_burst.burst == AXI_BURST_INCR)
                            && (w_addr_q[PA_WIDTH-1:LINE_OFFSET_WIDTH] != w_line_q)));
  // The room check adds at a width that holds a full ring and the longest
  // wrapping burst, which at 32 slots is the ring pointer's own width
  assign w_alloc_count = !w_new_line ? '0
                       : (w_burst.burst == AXI_BURST_INCR) ? SpaceWidth'(1)
                       : SpaceWidth'(w_burst.lines);
  assign used = head_q - tail_q;
  assign used_space = used;
  assign w_space = (used_space + w_alloc_count) <= SpaceWidth'(SLOTS);
  assign hn_io_w_ready = init_done && w_valid && w_space;
  assign w_take = io_hn_w_valid && hn_io_w_ready;

  always_comb begin
    if (w_burst.burst == AXI_BURST_INCR) begin
      w_slot = w_new_line ? head_q[SlotWidth-1:0] : w_slot_q;
    end else begin
      w_slot = (w_started_q ? w_base_q : head_q[SlotWidth-1:0]) + SlotWidth'(w_index);
    end
  end

  assign w_strb = io_hn_w.strb & beat_lanes(w_burst.size, w_addr[4:0]);
  assign unused_write = ^{io_hn_w.last, w_burst, io_hn_aw.lock, io_hn_aw.cache, io_hn_aw.prot,
                          io_hn_aw.qos};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr_q  <= '0;
      writes_open_q <= '0;
      w_ptr_q       <= '0;
      w_started_q   <= 1'b0;
      w_beat_q      <= '0;
      head_q        <= '0;
    end else begin
      if (aw_take) begin
        accept_ptr_q <= accept_ptr_q + 1'b1;
      end
      if (aw_take != b_done) begin
        writes_open_q <= aw_take ? writes_open_q + 1'b1 : writes_open_q - 1'b1;
      end
      if (w_take) begin
        head_q <= head_q + w_alloc_count[RingWidth-1:0];
        if (w_last) begin
          w_ptr_q     <= w_ptr_q + 1'b1;
          w_started_q <= 1'b0;
          w_beat_q    <= '0;
        end else begin
          w_started_q <= 1'b1;
          w_beat_q    <= w_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      w_addr_q <= next_beat_addr(w_burst.burst, w_burst.len, w_burst.size, w_addr);
      w_line_q <= w_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      w_slot_q <= w_slot;
      if (!w_started_q) begin
        w_base_q <= head_q[SlotWidth-1:0];
      end
    end
  end

  // Slots given out and slots whose data is complete, this cycle
  always_comb begin
    w_alloc_mask = '0;
    w_ready_mask = '0;
    for (int offset = 0; offset < IO_MAX_WRAP_LINES; offset++) begin
      if (w_take && (SpaceWidth'(offset) < w_alloc_count)) begin
        w_alloc_mask[head_q[SlotWidth-1:0]+SlotWidth'(offset)] = 1'b1;
      end
    end
    if (w_take && !w_burst.bad) begin
      if (w_burst.burst == AXI_BURST_INCR) begin
        if (w_new_line && w_started_q) begin
          w_ready_mask[w_slot_q] = 1'b1;
        end
        if (w_last) begin
          w_ready_mask[w_slot] = 1'b1;
        end
      end else if (w_last) begin
        for (int offset = 0; offset < IO_MAX_WRAP_LINES; offset++) begin
          if (IO_LINE_COUNT_WIDTH'(offset) < w_burst.lines) begin
            w_ready_mask[(w_started_q ? w_base_q : head_q[SlotWidth-1:0])
                         +SlotWidth'(offset)] = 1'b1;
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line slots
  // ---------------------------------------------------------------------------

  // A wrapping burst can take slots across the end of the ring, so a slot's place in
  // its burst is found at the slot width. At the line width the difference goes negative.
  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      w_slot_place[slot] = SlotWidth'(slot) - head_q[SlotWidth-1:0];
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (w_alloc_mask[slot]) begin
        slot_line_q[slot] <= w_burst.first_line
                           + LINE_ADDR_WIDTH'(w_slot_place[slot])
                           + ((w_burst.burst == AXI_BURST_INCR) ? LINE_ADDR_WIDTH'(w_index) : '0);
        slot_txn_q[slot] <= w_ptr_q[TableWidth-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_ready_q <= '0;
      slot_done_q  <= '0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_strb_q[slot] <= '0;
      end
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        logic [LineStrbWidth-1:0] strb;
        strb = slot_strb_q[slot];
        if (w_alloc_mask[slot]) begin
          strb = '0;
        end
        if (w_take && !w_burst.bad && (w_slot == SlotWidth'(slot))) begin
          strb[w_addr[LINE_OFFSET_WIDTH-1]*BE_WIDTH+:BE_WIDTH] =
              strb[w_addr[LINE_OFFSET_WIDTH-1]*BE_WIDTH+:BE_WIDTH] | w_strb;
        end
        slot_strb_q[slot]  <= strb;

        // A one-line burst gets its slot and completes it in the same beat
        slot_ready_q[slot] <= w_ready_mask[slot] || (slot_ready_q[slot] && !w_alloc_mask[slot]);
        if (w_alloc_mask[slot]) begin
          slot_done_q[slot] <= 1'b0;
        end else if ((done_valid && (done_index == SlotWidth'(slot)))
                     || (issue_skip && (issue_slot == SlotWidth'(slot)))) begin
          slot_done_q[slot] <= 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line issue
  // ---------------------------------------------------------------------------

  // Lines issue in slot order. A line waits while an older write with the same
  // AXI ID still has lines without an answer.
  assign issue_slot = issue_q[SlotWidth-1:0];
  assign issue_txn  = slot_txn_q[issue_slot];

  always_comb begin
    logic [TableWidth-1:0] issue_age;
    issue_age     = issue_txn - b_ptr_q[TableWidth-1:0];
    issue_blocked = 1'b0;
    for (int entry = 0; entry < TableDepth; entry++) begin
      logic [TableWidth-1:0] age;
      age = TableWidth'(entry) - b_ptr_q[TableWidth-1:0];
      if ((age < issue_age) && !table_complete[entry]
          && (table_id_q[entry] == table_id_q[issue_txn])) begin
        issue_blocked = 1'b1;
      end
    end
  end

  // A line without any strobe set is complete without a request
  assign issue_go = (issue_q != head_q) && slot_ready_q[issue_slot] && !issue_blocked;
  assign issue_skip = issue_go && (slot_strb_q[issue_slot] == '0);
  assign issue_send = issue_go && (slot_strb_q[issue_slot] != '0);
  assign issue_req.slot = issue_slot;
  assign issue_req.line = slot_line_q[issue_slot];
  assign issue_req.opcode = (&slot_strb_q[issue_slot]) ? OP_WR_UNIQUE_FULL : OP_WR_UNIQUE_PTL;
  assign resend_line = slot_line_q[resend_index];
  assign resend_opcode = (&slot_strb_q[resend_index]) ? OP_WR_UNIQUE_FULL : OP_WR_UNIQUE_PTL;

  // Slots free in order once answered
  assign tail_free = (tail_q != issue_q) && slot_done_q[tail_q[SlotWidth-1:0]];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
      tail_q  <= '0;
    end else begin
      if ((issue_send && issue_ready) || issue_skip) begin
        issue_q <= issue_q + 1'b1;
      end
      if (tail_free) begin
        tail_q <= tail_q + 1'b1;
      end
    end
  end

  // The line request leaves from a register, because the same-ID check over
  // the whole table ends too late for the port's request pool in the same cycle
  lhn_skid #(
      .WIDTH($bits(line_req_t))
  ) u_req_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (issue_send),
      .in_ready (issue_ready),
      .in_data  (issue_req),
      .out_valid(wr_req_valid),
      .out_ready(wr_req_ready),
      .out_data (issue_out)
  );

  assign wr_req_line   = issue_out.line;
  assign wr_req_opcode = issue_out.opcode;

  // Slot numbers leave at the port's width
  always_comb begin
    wr_req_slot                = '0;
    wr_req_slot[SlotWidth-1:0] = issue_out.slot;
  end

  // ---------------------------------------------------------------------------
  // Write data buffer
  // ---------------------------------------------------------------------------

  lhn_ram_1r1w #(
      .WIDTH     (DATA_WIDTH),
      .DEPTH     (RamDepth),
      .MASK_WIDTH(BE_WIDTH)
  ) u_data (
      .clk          (clk),
      .write_enable (w_take && !w_burst.bad),
      .write_mask   (w_strb),
      .write_address({w_slot, w_addr[LINE_OFFSET_WIDTH-1]}),
      .write_data   (io_hn_w.data),
      .read_enable  (send_issue),
      .read_address ({grant_head.slot, send_beat_q}),
      .read_data    (ram_read_data)
  );

  // ---------------------------------------------------------------------------
  // Data to the home
  // ---------------------------------------------------------------------------

  assign grant_in.slot = wrgo_slot[SlotWidth-1:0];
  assign grant_in.htid = wrgo_htid;

  lhn_fifo #(
      .WIDTH  ($bits(grant_t)),
      .DEPTH  (GrantDepth),
      .OUT_REG(1'b1)
  ) u_grant_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wrgo_valid),
      .in_ready (wrgo_ready),
      .in_data  (grant_in),
      .out_valid(grant_valid),
      .out_ready(send_issue && send_beat_q),
      .out_data (grant_out),
      .count    (),
      .full     (),
      .empty    ()
  );

  assign grant_head = grant_t'(grant_out);
  assign send_issue = grant_valid
                    && ((dat_fifo_count + DatCountWidth'(send_pipe_valid_q))
                        < DatCountWidth'(DatDepth));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_beat_q       <= 1'b0;
      send_pipe_valid_q <= 1'b0;
    end else begin
      send_pipe_valid_q <= send_issue;
      if (send_issue) begin
        send_beat_q <= !send_beat_q;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (send_issue) begin
      send_pipe_htid_q <= grant_head.htid;
      send_pipe_beat_q <= send_beat_q;
      send_pipe_be_q   <= slot_strb_q[grant_head.slot][send_beat_q*BE_WIDTH+:BE_WIDTH];
    end
  end

  always_comb begin
    dat_in          = '0;
    dat_in.opcode   = DAT_WRITE;
    dat_in.htid     = send_pipe_htid_q;
    dat_in.tgt_port = PORT_ID_WIDTH'(IO_PORT_ID);
    dat_in.beat     = send_pipe_beat_q;
    dat_in.be       = send_pipe_be_q;
    dat_in.data     = ram_read_data;
  end

  lhn_fifo #(
      .WIDTH  ($bits(lhn_dat_t)),
      .DEPTH  (DatDepth),
      .OUT_REG(1'b1)
  ) u_dat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_pipe_valid_q),
      .in_ready (),
      .in_data  (dat_in),
      .out_valid(dat_valid),
      .out_ready(dat_ready),
      .out_data (dat_fifo_out),
      .count    (dat_fifo_count),
      .full     (),
      .empty    ()
  );

  assign dat = lhn_dat_t'(dat_fifo_out);

  // ---------------------------------------------------------------------------
  // B channel
  // ---------------------------------------------------------------------------

  assign b_valid = (b_ptr_q != accept_ptr_q) && table_complete[b_ptr_q[TableWidth-1:0]];
  assign b_in.id = table_id_q[b_ptr_q[TableWidth-1:0]];
  assign b_in.resp = table_err_q[b_ptr_q[TableWidth-1:0]] ? AXI_RESP_SLVERR : AXI_RESP_OKAY;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_ptr_q <= '0;
    end else if (b_valid && b_ready) begin
      b_ptr_q <= b_ptr_q + 1'b1;
    end
  end

  lhn_skid #(
      .WIDTH($bits(lhn_axi_b_t))
  ) u_b_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (b_valid),
      .in_ready (b_ready),
      .in_data  (b_in),
      .out_valid(hn_io_b_valid),
      .out_ready(io_hn_b_ready),
      .out_data (b_out)
  );

  assign hn_io_b = lhn_axi_b_t'(b_out);
  assign b_done  = hn_io_b_valid && io_hn_b_ready;

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
