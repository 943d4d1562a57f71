// -----------------------------------------------------------------------------
// lhn_mem_if_chk.sv
// Bound assertions for lhn_mem_if
// -----------------------------------------------------------------------------

module lhn_mem_if_chk
  import lhn_pkg::*;
#(
    localparam int unsigned TableIdWidth = $clog2(WRITE_TABLE_SIZE)
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  init_done,
    input logic                                  pipe_mem_rd_valid,
    input lhn_mem_rd_req_t                       pipe_mem_rd,
    input logic                                  mem_pipe_wbb_avail,
    input logic                                  pipe_mem_wbb_alloc_valid,
    input logic                                  trk_mem_wr_valid,
    input lhn_wbb_wr_t                           trk_mem_wr,
    input logic                                  mem_trk_wr_ready,
    input logic                                  mem_trk_wr_done_valid,
    input logic            [    ENTRY_WIDTH-1:0] mem_trk_wr_done_entry,
    input logic                                  mem_trk_rd_done_valid,
    input logic            [    ENTRY_WIDTH-1:0] mem_trk_rd_done_entry,
    input logic                                  mem_trk_buf_wr_valid,
    input lhn_buf_wr_t                           mem_trk_buf_wr,
    input logic                                  trk_mem_buf_wr_ready,
    input logic                                  mem_dout_valid,
    input lhn_dat_t                              mem_dout,
    input logic                                  dout_mem_ready,
    input logic                                  mem_maint_idle,
    input logic                                  slc_mem_aw_valid,
    input lhn_axi_ax_t                           slc_mem_aw,
    input logic                                  mem_slc_aw_ready,
    input logic                                  slc_mem_w_valid,
    input lhn_axi_w_t                            slc_mem_w,
    input logic                                  mem_slc_w_ready,
    input logic                                  mem_slc_b_valid,
    input lhn_axi_b_t                            mem_slc_b,
    input logic                                  slc_mem_b_ready,
    input logic                                  slc_mem_ar_valid,
    input lhn_axi_ax_t                           slc_mem_ar,
    input logic                                  mem_slc_ar_ready,
    input logic                                  mem_slc_r_valid,
    input lhn_axi_r_t                            mem_slc_r,
    input logic                                  slc_mem_r_ready,
    input logic                                  alloc_valid,
    input logic            [   TableIdWidth-1:0] alloc_id,
    input logic            [LINE_ADDR_WIDTH-1:0] alloc_line,
    input logic                                  table_any,
    input logic                                  port_push,
    input logic                                  out_full,
    input logic                                  rd_done_port,
    input logic                                  line_buf_done,
    input logic                                  hold_read,
    input logic            [     DATA_WIDTH-1:0] hold_data,
    input logic                                  line_active,
    input logic                                  line_last
);

  localparam int unsigned SeqWidth = 16;

  function automatic logic seq_older(input logic [SeqWidth-1:0] a, input logic [SeqWidth-1:0] b);
    logic [SeqWidth-1:0] diff;
    diff = a - b;
    return diff[SeqWidth-1];
  endfunction

  logic unused_payload;
  assign unused_payload = ^{mem_trk_buf_wr, trk_mem_buf_wr_ready, mem_dout, dout_mem_ready,
                            mem_slc_b.resp, mem_slc_r.data, mem_slc_r.resp, slc_mem_w.data,
                            slc_mem_w.strb, pipe_mem_rd, slc_mem_aw, slc_mem_ar, trk_mem_wr};

  logic aw_take;
  logic w_take;
  logic b_take;
  logic ar_take;
  logic r_take;
  logic trk_take;

  assign aw_take  = slc_mem_aw_valid && mem_slc_aw_ready;
  assign w_take   = slc_mem_w_valid && mem_slc_w_ready;
  assign b_take   = mem_slc_b_valid && slc_mem_b_ready;
  assign ar_take  = slc_mem_ar_valid && mem_slc_ar_ready;
  assign r_take   = mem_slc_r_valid && slc_mem_r_ready;
  assign trk_take = trk_mem_wr_valid && mem_trk_wr_ready;

  // ---------------------------------------------------------------------------
  // Shadow of pending writes and reads
  // ---------------------------------------------------------------------------

  logic [        SeqWidth-1:0]                      seq_q;
  logic [WRITE_TABLE_SIZE-1:0]                      write_live_q;
  logic [WRITE_TABLE_SIZE-1:0]                      write_sent_q;
  logic [WRITE_TABLE_SIZE-1:0][LINE_ADDR_WIDTH-1:0] write_line_q;
  logic [WRITE_TABLE_SIZE-1:0][       SeqWidth-1:0] write_seq_q;
  logic [     NUM_ENTRIES-1:0]                      read_live_q;
  logic [     NUM_ENTRIES-1:0]                      read_sent_q;
  logic [     NUM_ENTRIES-1:0]                      read_beat_q;
  logic [     NUM_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] read_line_q;
  logic [     NUM_ENTRIES-1:0][       SeqWidth-1:0] read_seq_q;
  logic                                             trk_open_q;
  logic [     ENTRY_WIDTH-1:0]                      trk_entry_q;
  logic [     NUM_ENTRIES-1:0]                      trk_done_due_q;
  logic                                             w_beat_q;
  logic [    TableIdWidth-1:0]                      aw_id;
  logic [    TableIdWidth-1:0]                      b_id;
  logic [     ENTRY_WIDTH-1:0]                      ar_entry;
  logic [     ENTRY_WIDTH-1:0]                      r_entry;
  logic                                             aw_older_pending;
  logic                                             ar_older_pending;
  logic                                             alloc_under_read;
  logic [                 7:0]                      writes_out;

  assign aw_id    = slc_mem_aw.id[TableIdWidth-1:0];
  assign b_id     = mem_slc_b.id[TableIdWidth-1:0];
  assign ar_entry = slc_mem_ar.id[ENTRY_WIDTH-1:0];
  assign r_entry  = mem_slc_r.id[ENTRY_WIDTH-1:0];

  // An older write of the same line still without its B
  always_comb begin
    aw_older_pending = 1'b0;
    ar_older_pending = 1'b0;
    alloc_under_read = 1'b0;
    writes_out       = '0;
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (read_live_q[entry] && (read_line_q[entry] == alloc_line)) begin
        alloc_under_read = 1'b1;
      end
    end
    for (int id = 0; id < WRITE_TABLE_SIZE; id++) begin
      if (write_live_q[id] && (TableIdWidth'(id) != aw_id) &&
          (write_line_q[id] == write_line_q[aw_id]) &&
          seq_older(
              write_seq_q[id], write_seq_q[aw_id]
          )) begin
        aw_older_pending = 1'b1;
      end
      if (write_live_q[id] && (write_line_q[id] == read_line_q[ar_entry]) && seq_older(
              write_seq_q[id], read_seq_q[ar_entry]
          )) begin
        ar_older_pending = 1'b1;
      end
      writes_out += 8'(write_sent_q[id]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q          <= '0;
      write_live_q   <= '0;
      write_sent_q   <= '0;
      write_line_q   <= '0;
      write_seq_q    <= '0;
      read_live_q    <= '0;
      read_sent_q    <= '0;
      read_beat_q    <= '0;
      read_line_q    <= '0;
      read_seq_q     <= '0;
      trk_open_q     <= 1'b0;
      trk_entry_q    <= '0;
      trk_done_due_q <= '0;
      w_beat_q       <= 1'b0;
    end else begin
      if (alloc_valid) begin
        seq_q                  <= seq_q + 1'b1;
        write_live_q[alloc_id] <= 1'b1;
        write_line_q[alloc_id] <= alloc_line;
        write_seq_q[alloc_id]  <= seq_q;
      end
      if (aw_take) begin
        write_sent_q[aw_id] <= 1'b1;
      end
      if (b_take) begin
        write_live_q[b_id] <= 1'b0;
        write_sent_q[b_id] <= 1'b0;
      end

      // A write allocated in the same cycle is older than the read
      if (pipe_mem_rd_valid) begin
        read_live_q[pipe_mem_rd.entry] <= 1'b1;
        read_line_q[pipe_mem_rd.entry] <= pipe_mem_rd.line_addr;
        read_seq_q[pipe_mem_rd.entry]  <= seq_q + SeqWidth'(alloc_valid);
      end
      if (ar_take) begin
        read_sent_q[ar_entry] <= 1'b1;
      end
      if (r_take) begin
        read_beat_q[r_entry] <= !mem_slc_r.last;
        if (mem_slc_r.last) begin
          read_sent_q[r_entry] <= 1'b0;
        end
      end
      if (mem_trk_rd_done_valid) begin
        read_live_q[mem_trk_rd_done_entry] <= 1'b0;
      end

      if (trk_take) begin
        trk_open_q  <= !trk_mem_wr.beat;
        trk_entry_q <= trk_mem_wr.entry;
      end
      if (trk_take && trk_mem_wr.beat) begin
        trk_done_due_q[trk_mem_wr.entry] <= 1'b1;
      end else if (mem_trk_wr_done_valid) begin
        trk_done_due_q[mem_trk_wr_done_entry] <= 1'b0;
      end
      if (w_take) begin
        w_beat_q <= !w_beat_q;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // AXI handshakes
  // ---------------------------------------------------------------------------

  a_aw_stable :
  assert property (slc_mem_aw_valid && !mem_slc_aw_ready |=> slc_mem_aw_valid && $stable(
      slc_mem_aw
  ))
  else $error("lhn_mem_if AW changed while stalled");

  a_w_stable :
  assert property (slc_mem_w_valid && !mem_slc_w_ready |=> slc_mem_w_valid && $stable(slc_mem_w))
  else $error("lhn_mem_if W changed while stalled");

  a_ar_stable :
  assert property (slc_mem_ar_valid && !mem_slc_ar_ready |=> slc_mem_ar_valid && $stable(
      slc_mem_ar
  ))
  else $error("lhn_mem_if AR changed while stalled");

  a_idle_before_init :
  assert property (!init_done |-> !slc_mem_aw_valid && !slc_mem_w_valid && !slc_mem_ar_valid)
  else $error("lhn_mem_if master active before initialization");

  a_aw_burst :
  assert property (slc_mem_aw_valid |-> (slc_mem_aw.len == 8'd1) && (slc_mem_aw.size == 3'd5) &&
                   (slc_mem_aw.burst == AXI_BURST_INCR) && (slc_mem_aw.addr[5:0] == '0))
  else $error("lhn_mem_if AW is not one line");

  a_ar_burst :
  assert property (slc_mem_ar_valid |-> (slc_mem_ar.len == 8'd1) && (slc_mem_ar.size == 3'd5) &&
                   (slc_mem_ar.burst == AXI_BURST_INCR) && (slc_mem_ar.addr[5:0] == '0))
  else $error("lhn_mem_if AR is not one line");

  a_w_last :
  assert property (slc_mem_w_valid |-> slc_mem_w.last == w_beat_q)
  else $error("lhn_mem_if WLAST not on the second beat");

  // ---------------------------------------------------------------------------
  // IDs and outstanding limits
  // ---------------------------------------------------------------------------

  a_ar_id_free :
  assert property (ar_take |-> read_live_q[ar_entry] && !read_sent_q[ar_entry] &&
                   (slc_mem_ar.id < AXI_ID_WIDTH'(MEM_READS_MAX)))
  else $error("lhn_mem_if AR with ID %0d already outstanding", slc_mem_ar.id);

  a_ar_line :
  assert property (slc_mem_ar_valid |->
                   slc_mem_ar.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH] == read_line_q[ar_entry])
  else $error("lhn_mem_if AR address is not the line of entry %0d", ar_entry);

  a_r_id_known :
  assert property (r_take |-> read_sent_q[r_entry] && (mem_slc_r.id < AXI_ID_WIDTH'(MEM_READS_MAX)))
  else $error("lhn_mem_if R beat for ID %0d not outstanding", mem_slc_r.id);

  a_r_last :
  assert property (r_take |-> mem_slc_r.last == read_beat_q[r_entry])
  else $error("lhn_mem_if R burst of ID %0d is not two beats", mem_slc_r.id);

  a_aw_id_free :
  assert property (aw_take |-> write_live_q[aw_id] && !write_sent_q[aw_id] &&
                   (slc_mem_aw.id < AXI_ID_WIDTH'(WRITE_TABLE_SIZE)))
  else $error("lhn_mem_if AW with ID %0d not ready to go", slc_mem_aw.id);

  a_aw_line :
  assert property (slc_mem_aw_valid |->
                   slc_mem_aw.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH] == write_line_q[aw_id])
  else $error("lhn_mem_if AW address is not the line of write %0d", aw_id);

  a_b_id_known :
  assert property (b_take |-> write_sent_q[b_id] && (mem_slc_b.id < AXI_ID_WIDTH'(WRITE_TABLE_SIZE)))
  else $error("lhn_mem_if B for ID %0d not outstanding", mem_slc_b.id);

  a_writes_outstanding :
  assert property (writes_out <= 8'(MEM_WRITES_MAX))
  else $error("lhn_mem_if %0d writes outstanding", writes_out);

  // ---------------------------------------------------------------------------
  // Ordering on one line
  // ---------------------------------------------------------------------------

  a_write_after_older_b :
  assert property (slc_mem_aw_valid |-> !aw_older_pending)
  else $error("lhn_mem_if write of line %h issued before an older write's B", write_line_q[aw_id]);

  a_read_after_write_b :
  assert property (slc_mem_ar_valid |-> !ar_older_pending)
  else
    $error(
        "lhn_mem_if read of line %h issued while a same-line write is pending",
        read_line_q[ar_entry]
    );

  // Reads are not ordered ahead of later writes here, because the tracker holds the line
  // for the whole read
  a_no_write_under_read :
  assert property (alloc_valid |-> !alloc_under_read)
  else $error("lhn_mem_if write of line %h allocated while a read of it is pending", alloc_line);

  // ---------------------------------------------------------------------------
  // Slice side
  // ---------------------------------------------------------------------------

  a_read_entry_free :
  assert property (pipe_mem_rd_valid |-> !read_live_q[pipe_mem_rd.entry])
  else $error("lhn_mem_if second read for entry %0d", pipe_mem_rd.entry);

  a_rd_done_once :
  assert property (mem_trk_rd_done_valid |-> read_live_q[mem_trk_rd_done_entry])
  else $error("lhn_mem_if read done for idle entry %0d", mem_trk_rd_done_entry);

  a_alloc_room :
  assert property (pipe_mem_wbb_alloc_valid |-> mem_pipe_wbb_avail && table_any)
  else $error("lhn_mem_if victim allocation without a free slot");

  a_trk_beat_order :
  assert property (trk_take |->
                   (trk_mem_wr.beat == trk_open_q) && (!trk_open_q || (trk_mem_wr.entry == trk_entry_q)))
  else $error("lhn_mem_if tracker write beats out of order");

  a_trk_stable :
  assert property (trk_mem_wr_valid && !mem_trk_wr_ready |=> trk_mem_wr_valid && $stable(
      trk_mem_wr
  ))
  else $error("lhn_mem_if tracker write changed while stalled");

  a_wr_done_once :
  assert property (mem_trk_wr_done_valid |-> trk_done_due_q[mem_trk_wr_done_entry])
  else $error("lhn_mem_if write done for entry %0d without its line", mem_trk_wr_done_entry);

  a_buf_stable :
  assert property (mem_trk_buf_wr_valid && !trk_mem_buf_wr_ready |=>
                   mem_trk_buf_wr_valid && $stable(
      mem_trk_buf_wr
  ))
  else $error("lhn_mem_if buffer beat changed while stalled");

  a_dout_stable :
  assert property (mem_dout_valid && !dout_mem_ready |=> mem_dout_valid && $stable(mem_dout))
  else $error("lhn_mem_if requester beat changed while stalled");

  a_port_room :
  assert property (port_push |-> !out_full)
  else $error("lhn_mem_if requester beat found the output FIFO full");

  a_done_sources :
  assert property (!(rd_done_port && line_buf_done))
  else $error("lhn_mem_if requester and buffer reads done in one cycle");

  // Beat 0 of a line is taken from the hold RAM's output for as long as the
  // line buffer stalls it, so no other line may read the RAM until this line ends
  a_hold_read_free :
  assert property (hold_read |-> !line_active || line_last)
  else $error("lhn_mem_if hold RAM read while a line is still in the output stage");

  a_hold_data_stable :
  assert property (line_active && !line_last |=> $stable(hold_data))
  else $error("lhn_mem_if hold RAM output changed under a waiting line");

  a_maint_idle :
  assert property (mem_maint_idle |-> write_live_q == '0)
  else $error("lhn_mem_if reports idle with writes pending");

endmodule

bind lhn_mem_if lhn_mem_if_chk u_lhn_mem_if_chk (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .init_done               (init_done),
    .pipe_mem_rd_valid       (pipe_mem_rd_valid),
    .pipe_mem_rd             (pipe_mem_rd),
    .mem_pipe_wbb_avail      (mem_pipe_wbb_avail),
    .pipe_mem_wbb_alloc_valid(pipe_mem_wbb_alloc_valid),
    .trk_mem_wr_valid        (trk_mem_wr_valid),
    .trk_mem_wr              (trk_mem_wr),
    .mem_trk_wr_ready        (mem_trk_wr_ready),
    .mem_trk_wr_done_valid   (mem_trk_wr_done_valid),
    .mem_trk_wr_done_entry   (mem_trk_wr_done_entry),
    .mem_trk_rd_done_valid   (mem_trk_rd_done_valid),
    .mem_trk_rd_done_entry   (mem_trk_rd_done_entry),
    .mem_trk_buf_wr_valid    (mem_trk_buf_wr_valid),
    .mem_trk_buf_wr          (mem_trk_buf_wr),
    .trk_mem_buf_wr_ready    (trk_mem_buf_wr_ready),
    .mem_dout_valid          (mem_dout_valid),
    .mem_dout                (mem_dout),
    .dout_mem_ready          (dout_mem_ready),
    .mem_maint_idle          (mem_maint_idle),
    .slc_mem_aw_valid        (slc_mem_aw_valid),
    .slc_mem_aw              (slc_mem_aw),
    .mem_slc_aw_ready        (mem_slc_aw_ready),
    .slc_mem_w_valid         (slc_mem_w_valid),
    .slc_mem_w               (slc_mem_w),
    .mem_slc_w_ready         (mem_slc_w_ready),
    .mem_slc_b_valid         (mem_slc_b_valid),
    .mem_slc_b               (mem_slc_b),
    .slc_mem_b_ready         (slc_mem_b_ready),
    .slc_mem_ar_valid        (slc_mem_ar_valid),
    .slc_mem_ar              (slc_mem_ar),
    .mem_slc_ar_ready        (mem_slc_ar_ready),
    .mem_slc_r_valid         (mem_slc_r_valid),
    .mem_slc_r               (mem_slc_r),
    .slc_mem_r_ready         (slc_mem_r_ready),
    .alloc_valid             (u_wr.alloc_valid),
    .alloc_id                (u_wr.alloc_id),
    .alloc_line              (u_wr.alloc_line),
    .table_any               (u_wr.table_any),
    .port_push               (u_rd.port_push),
    .out_full                (u_rd.out_full),
    .rd_done_port            (u_rd.rd_done_port),
    .line_buf_done           (u_rd.line_buf_done),
    .hold_read               (u_rd.hold_read),
    .hold_data               (u_rd.hold_data),
    .line_active             (u_rd.line_active),
    .line_last               (u_rd.line_last)
);
