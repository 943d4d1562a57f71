// -----------------------------------------------------------------------------
// lhn_io_read.sv
// I/O port read transactions, line slots and R channel
// -----------------------------------------------------------------------------

module lhn_io_read
  import lhn_pkg::*;
  import lhn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic init_done,

    // AXI4 read channels
    input  logic        io_hn_ar_valid,
    input  lhn_axi_ax_t io_hn_ar,
    output logic        hn_io_ar_ready,
    output logic        hn_io_r_valid,
    output lhn_axi_r_t  hn_io_r,
    input  logic        io_hn_r_ready,

    // Line requests
    output logic                       rd_req_valid,
    output logic [  IO_SLOT_WIDTH-1:0] rd_req_slot,
    output logic [LINE_ADDR_WIDTH-1:0] rd_req_line,
    input  logic                       rd_req_ready,
    input  logic [  IO_SLOT_WIDTH-1:0] resend_slot,
    output logic [LINE_ADDR_WIDTH-1:0] resend_line,

    // Responses from the home
    input logic                         dat_valid,
    input lhn_dat_t                     dat,
    input logic                         error_valid,
    input logic     [IO_SLOT_WIDTH-1:0] error_slot,

    // Illegal bursts
    output logic                bad_burst_valid,
    output logic [PA_WIDTH-1:0] bad_burst_addr
);

  localparam int TableDepth = IO_READS_MAX;
  localparam int PointerWidth = IO_TABLE_WIDTH + 1;
  localparam int RingWidth = IO_SLOT_WIDTH + 1;
  localparam int RamDepth = IO_SLOTS * BEATS_PER_LINE;
  localparam int OutDepth = 4;
  localparam int OutCountWidth = $clog2(OutDepth + 1);

  // Transaction table
  logic          [      IO_SLOT_WIDTH-1:0] table_base_q   [TableDepth];
  logic          [       PointerWidth-1:0] accept_ptr_q;
  logic          [       PointerWidth-1:0] split_ptr_q;
  logic          [       PointerWidth-1:0] r_ptr_q;
  logic                                    table_full;
  logic                                    ar_take;
  logic                                    r_done;
  logic          [       PointerWidth-1:0] reads_open_q;
  lhn_io_burst_t                           ar_burst;

  // Splitter
  lhn_io_split_t                           split_in;
  lhn_io_split_t                           split_burst;
  logic                                    split_valid;
  logic          [IO_LINE_COUNT_WIDTH-1:0] split_line_q;
  logic                                    split_alloc;
  logic                                    split_skip;
  logic                                    split_last;

  // Line slots
  logic          [          RingWidth-1:0] head_q;
  logic          [          RingWidth-1:0] issue_q;
  logic          [          RingWidth-1:0] tail_q;
  logic          [          RingWidth-1:0] used;
  logic          [    LINE_ADDR_WIDTH-1:0] slot_line_q    [  IO_SLOTS];
  logic          [     BEATS_PER_LINE-1:0] slot_beats_q   [  IO_SLOTS];
  logic          [           IO_SLOTS-1:0] slot_err_q;
  logic          [      IO_SLOT_WIDTH-1:0] dat_slot;

  // R engine
  lhn_io_burst_t                           r_burst;
  logic                                    r_valid;
  logic                                    r_started_q;
  logic          [           PA_WIDTH-1:0] r_addr_q;
  logic          [           PA_WIDTH-1:0] r_addr;
  logic          [                    7:0] r_beat_q;
  logic          [IO_LINE_COUNT_WIDTH-1:0] r_index;
  logic          [      IO_SLOT_WIDTH-1:0] r_slot;
  logic                                    r_allocated;
  logic                                    r_data_ready;
  logic                                    r_space;
  logic                                    r_issue;
  logic                                    r_last;
  logic          [           PA_WIDTH-1:0] r_next_addr;
  logic                                    r_line_done;
  logic          [          RingWidth-1:0] r_release;

  // R output
  logic                                    r_pipe_valid_q;
  logic          [       AXI_ID_WIDTH-1:0] r_pipe_id_q;
  lhn_axi_resp_e                           r_pipe_resp_q;
  logic                                    r_pipe_last_q;
  logic          [     AXI_STRB_WIDTH-1:0] r_pipe_lanes_q;
  logic          [     AXI_STRB_WIDTH-1:0] r_lanes;
  logic          [         DATA_WIDTH-1:0] ram_read_data;
  lhn_axi_r_t                              r_out;
  logic          [ $bits(lhn_axi_r_t)-1:0] r_fifo_out;
  logic          [      OutCountWidth-1:0] r_fifo_count;
  logic                                    unused_read;

  // Library cell outputs that the read path does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  // ---------------------------------------------------------------------------
  // Transaction table
  // ---------------------------------------------------------------------------

  // A read counts as outstanding until its last beat has been transferred
  assign table_full = reads_open_q == PointerWidth'(TableDepth);
  assign hn_io_ar_ready = init_done && !table_full;
  assign r_done = hn_io_r_valid && io_hn_r_ready && hn_io_r.last;
  assign ar_take = io_hn_ar_valid && hn_io_ar_ready;
  assign ar_burst = burst_of(
      io_hn_ar.id, io_hn_ar.addr, io_hn_ar.len, io_hn_ar.size, io_hn_ar.burst
  );
  assign bad_burst_valid = ar_take && ar_burst.bad;
  assign bad_burst_addr = io_hn_ar.addr;

  always_ff @(posedge clk) begin
    if (split_alloc && (split_line_q == '0)) begin
      table_base_q[split_ptr_q[IO_TABLE_WIDTH-1:0]] <= head_q[IO_SLOT_WIDTH-1:0];
    end
  end

  // ---------------------------------------------------------------------------
  // Splitter
  // ---------------------------------------------------------------------------

  // One line slot per cycle, in address order, for the oldest burst not yet split
  // The splitter and the R engine each take bursts in acceptance order, so
  // each has its own queue of descriptors. The splitter's holds only the
  // fields it reads, because a RAM column that is never read is removed by
  // synthesis and the netlist then lacks a macro of the RTL.
  assign split_in = '{bad: ar_burst.bad, first_line: ar_burst.first_line, lines: ar_burst.lines};

  lhn_io_desc_queue #(
      .WIDTH($bits(lhn_io_split_t)),
      .DEPTH(TableDepth)
  ) u_split_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_take),
      .in_data  (split_in),
      .out_valid(split_valid),
      .out_data (split_burst),
      .out_ready(split_last)
  );

  assign used        = head_q - tail_q;
  assign split_skip  = split_valid && split_burst.bad;
  assign split_alloc = split_valid && !split_burst.bad && (used != RingWidth'(IO_SLOTS));
  assign split_last  = split_skip || (split_alloc && (split_line_q == split_burst.lines - 1'b1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accept_ptr_q <= '0;
      reads_open_q <= '0;
      split_ptr_q  <= '0;
      split_line_q <= '0;
      head_q       <= '0;
    end else begin
      if (ar_take) begin
        accept_ptr_q <= accept_ptr_q + 1'b1;
      end
      if (ar_take != r_done) begin
        reads_open_q <= ar_take ? reads_open_q + 1'b1 : reads_open_q - 1'b1;
      end
      if (split_last) begin
        split_ptr_q  <= split_ptr_q + 1'b1;
        split_line_q <= '0;
      end else if (split_alloc) begin
        split_line_q <= split_line_q + 1'b1;
      end
      if (split_alloc) begin
        head_q <= head_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line slots
  // ---------------------------------------------------------------------------

  assign dat_slot = dat.txn_id[IO_SLOT_WIDTH-1:0];
  assign unused_read = ^{dat, io_hn_ar.lock, io_hn_ar.cache, io_hn_ar.prot, io_hn_ar.qos};

  always_ff @(posedge clk) begin
    if (split_alloc) begin
      slot_line_q[head_q[IO_SLOT_WIDTH-1:0]] <= split_burst.first_line
                                              + LINE_ADDR_WIDTH'(split_line_q);
    end
  end

  // A slot's flags clear when it is given out; every later update is for that use
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < IO_SLOTS; slot++) begin
        slot_beats_q[slot] <= '0;
      end
      slot_err_q <= '0;
    end else begin
      for (int slot = 0; slot < IO_SLOTS; slot++) begin
        if (split_alloc && (head_q[IO_SLOT_WIDTH-1:0] == IO_SLOT_WIDTH'(slot))) begin
          slot_beats_q[slot] <= '0;
          slot_err_q[slot]   <= 1'b0;
        end else begin
          if (dat_valid && (dat_slot == IO_SLOT_WIDTH'(slot))) begin
            slot_beats_q[slot][dat.beat] <= 1'b1;
            if (dat.resp_err || dat.poison) begin
              slot_err_q[slot] <= 1'b1;
            end
          end
          if (error_valid && (error_slot == IO_SLOT_WIDTH'(slot))) begin
            slot_beats_q[slot] <= '1;
            slot_err_q[slot]   <= 1'b1;
          end
        end
      end
    end
  end

  // Requests leave in slot order
  assign rd_req_valid = issue_q != head_q;
  assign rd_req_slot  = issue_q[IO_SLOT_WIDTH-1:0];
  assign rd_req_line  = slot_line_q[issue_q[IO_SLOT_WIDTH-1:0]];
  assign resend_line  = slot_line_q[resend_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_q <= '0;
    end else if (rd_req_valid && rd_req_ready) begin
      issue_q <= issue_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read data buffer
  // ---------------------------------------------------------------------------

  lhn_ram_1r1w #(
      .WIDTH     (DATA_WIDTH),
      .DEPTH     (RamDepth),
      .MASK_WIDTH(1)
  ) u_data (
      .clk          (clk),
      .write_enable (dat_valid),
      .write_mask   (1'b1),
      .write_address({dat_slot, dat.beat}),
      .write_data   (dat.data),
      .read_enable  (r_issue),
      .read_address ({r_slot, r_addr[LINE_OFFSET_WIDTH-1]}),
      .read_data    (ram_read_data)
  );

  // ---------------------------------------------------------------------------
  // R engine
  // ---------------------------------------------------------------------------

  // Beats go out in the order the transactions were accepted, which keeps AXI
  // order per ID. A slot frees once no later beat of its burst reads it.
  lhn_io_desc_queue #(
      .WIDTH($bits(lhn_io_burst_t)),
      .DEPTH(TableDepth)
  ) u_r_desc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_take),
      .in_data  (ar_burst),
      .out_valid(r_valid),
      .out_data (r_burst),
      .out_ready(r_issue && r_last)
  );

  assign r_addr = r_started_q ? r_addr_q : r_burst.addr;
  assign r_index = IO_LINE_COUNT_WIDTH'(r_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH] - r_burst.first_line);
  assign r_slot = table_base_q[r_ptr_q[IO_TABLE_WIDTH-1:0]] + IO_SLOT_WIDTH'(r_index);
  assign r_allocated = (split_ptr_q != r_ptr_q) || (r_index < split_line_q);
  // A beat waits for both beats of its line. The slot may be freed by this beat, and a
  // beat still to come would then land in the slot's next line. Poison on either beat
  // must also be known before any of the line's bytes leave.
  assign r_data_ready = r_burst.bad || (r_allocated && (&slot_beats_q[r_slot]));
  assign r_space = (r_fifo_count + OutCountWidth'(r_pipe_valid_q)) < OutCountWidth'(OutDepth);
  assign r_issue = r_valid && r_data_ready && r_space;
  assign r_last = r_beat_q == r_burst.len;
  assign r_next_addr = next_beat_addr(r_burst.burst, r_burst.len, r_burst.size, r_addr);

  // An unaligned first beat addresses its size block from its own byte on
  assign r_lanes = r_burst.bad ? '0 : beat_lanes(
      r_burst.size, r_addr[4:0]
  ) & ({AXI_STRB_WIDTH{1'b1}} << r_addr[4:0]);

  // Increasing bursts free each line as they leave it, the others at the end
  assign r_line_done = (r_burst.burst == AXI_BURST_INCR) && !r_last
                     && (r_next_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]
                         != r_addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]);

  always_comb begin
    r_release = '0;
    if (r_issue && !r_burst.bad) begin
      if (r_last) begin
        r_release = (r_burst.burst == AXI_BURST_INCR) ? RingWidth'(1) : RingWidth'(r_burst.lines);
      end else if (r_line_done) begin
        r_release = RingWidth'(1);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_ptr_q        <= '0;
      r_started_q    <= 1'b0;
      r_beat_q       <= '0;
      tail_q         <= '0;
      r_pipe_valid_q <= 1'b0;
    end else begin
      tail_q         <= tail_q + r_release;
      r_pipe_valid_q <= r_issue;
      if (r_issue) begin
        if (r_last) begin
          r_ptr_q     <= r_ptr_q + 1'b1;
          r_started_q <= 1'b0;
          r_beat_q    <= '0;
        end else begin
          r_started_q <= 1'b1;
          r_beat_q    <= r_beat_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (r_issue) begin
      r_addr_q       <= r_next_addr;
      r_pipe_id_q    <= r_burst.id;
      r_pipe_last_q  <= r_last;
      r_pipe_resp_q  <= (r_burst.bad || slot_err_q[r_slot]) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      r_pipe_lanes_q <= r_lanes;
    end
  end

  // ---------------------------------------------------------------------------
  // R output
  // ---------------------------------------------------------------------------

  assign r_out.id = r_pipe_id_q;
  // Byte lanes that the beat does not address read zero
  always_comb begin
    for (int lane = 0; lane < AXI_STRB_WIDTH; lane++) begin
      r_out.data[lane*8+:8] = r_pipe_lanes_q[lane] ? ram_read_data[lane*8+:8] : 8'h00;
    end
  end
  assign r_out.resp = r_pipe_resp_q;
  assign r_out.last = r_pipe_last_q;

  lhn_fifo #(
      .WIDTH  ($bits(lhn_axi_r_t)),
      .DEPTH  (OutDepth),
      .OUT_REG(1'b1)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (r_pipe_valid_q),
      .in_ready (),
      .in_data  (r_out),
      .out_valid(hn_io_r_valid),
      .out_ready(io_hn_r_ready),
      .out_data (r_fifo_out),
      .count    (r_fifo_count),
      .full     (),
      .empty    ()
  );

  assign hn_io_r = lhn_axi_r_t'(r_fifo_out);

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
