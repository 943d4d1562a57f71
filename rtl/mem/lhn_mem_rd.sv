// -----------------------------------------------------------------------------
// lhn_mem_rd.sv
// Memory read table, hazard wait and read data steering
// -----------------------------------------------------------------------------

module lhn_mem_rd
  import lhn_pkg::*;
#(
    localparam int unsigned TableIdWidth = $clog2(WRITE_TABLE_SIZE)
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,
    input logic                      init_done,

    // Line reads from the pipeline, one per tracker entry
    input logic            pipe_mem_rd_valid,
    input lhn_mem_rd_req_t pipe_mem_rd,

    // Pending writes
    input logic [WRITE_TABLE_SIZE-1:0]                      wr_rd_tail,
    input logic [WRITE_TABLE_SIZE-1:0][LINE_ADDR_WIDTH-1:0] wr_rd_line,
    input logic                                             wr_rd_alloc_valid,
    input logic [    TableIdWidth-1:0]                      wr_rd_alloc_id,
    input logic [ LINE_ADDR_WIDTH-1:0]                      wr_rd_alloc_line,
    input logic                                             wr_rd_free_valid,
    input logic [    TableIdWidth-1:0]                      wr_rd_free_id,

    // Read data into line buffers
    output logic                          mem_trk_buf_wr_valid,
    output lhn_buf_wr_t                   mem_trk_buf_wr,
    input  logic                          trk_mem_buf_wr_ready,
    output logic                          mem_trk_rd_done_valid,
    output logic        [ENTRY_WIDTH-1:0] mem_trk_rd_done_entry,
    output logic                          mem_trk_rd_done_err,

    // Read data to requesters
    output logic     mem_dout_valid,
    output lhn_dat_t mem_dout,
    input  logic     dout_mem_ready,

    // AXI4 read channels
    output logic        slc_mem_ar_valid,
    output lhn_axi_ax_t slc_mem_ar,
    input  logic        mem_slc_ar_ready,
    input  logic        mem_slc_r_valid,
    input  lhn_axi_r_t  mem_slc_r,
    output logic        slc_mem_r_ready,

    // Failed reads
    output logic           [ENTRY_WIDTH-1:0] mem_trk_evt_entry,
    input  lhn_ras_event_t                   trk_mem_evt_fill,
    output logic           rd_evt_valid,
    output lhn_ras_event_t rd_evt,
    input  logic           rd_evt_ready
);

  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned RWidth = $bits(lhn_axi_r_t);
  localparam int unsigned DatWidth = $bits(lhn_dat_t);

  typedef enum logic [1:0] {
    LINE_IDLE  = 2'd0,
    LINE_BEAT0 = 2'd1,
    LINE_BEAT1 = 2'd2
  } line_state_e;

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

  // ---------------------------------------------------------------------------
  // Read table
  // ---------------------------------------------------------------------------

  logic           [     NUM_ENTRIES-1:0]                      read_valid_q;
  logic           [     NUM_ENTRIES-1:0]                      read_sent_q;
  logic           [     NUM_ENTRIES-1:0]                      read_wait_q;
  logic           [     NUM_ENTRIES-1:0]                      read_beat_q;
  logic           [     NUM_ENTRIES-1:0][                1:0] read_resp_q;
  logic           [     NUM_ENTRIES-1:0][   TableIdWidth-1:0] read_dep_q;
  logic           [     NUM_ENTRIES-1:0][LINE_ADDR_WIDTH-1:0] read_line_q;
  lhn_data_dest_e                                             read_dest_q       [NUM_ENTRIES];
  lhn_port_dest_t                                             read_port_q       [NUM_ENTRIES];

  // Hazard check on acceptance
  logic           [WRITE_TABLE_SIZE-1:0]                      hazard_hit;
  logic                                                       hazard_same_cycle;
  logic                                                       hazard_wait;
  logic           [    TableIdWidth-1:0]                      hazard_dep;

  always_comb begin
    for (int id = 0; id < WRITE_TABLE_SIZE; id++) begin
      hazard_hit[id] = wr_rd_tail[id] && (wr_rd_line[id] == pipe_mem_rd.line_addr);
    end
  end

  // A write allocated in the same cycle counts as older than the read
  assign hazard_same_cycle = wr_rd_alloc_valid && (wr_rd_alloc_line == pipe_mem_rd.line_addr);
  assign hazard_wait       = hazard_same_cycle || (hazard_hit != '0);
  assign hazard_dep        = hazard_same_cycle ? wr_rd_alloc_id : first_table(hazard_hit);

  // ---------------------------------------------------------------------------
  // Address issue
  // ---------------------------------------------------------------------------

  logic        [NUM_ENTRIES-1:0] ar_candidate;
  logic        [NUM_ENTRIES-1:0] ar_grant;
  logic                          ar_grant_valid;
  logic        [ENTRY_WIDTH-1:0] ar_pick;
  logic                          ar_load;
  logic                          ar_valid_q;
  lhn_axi_ax_t                   ar_q;

  assign ar_candidate = read_valid_q & ~read_sent_q & ~read_wait_q;

  lhn_rr_arb #(
      .N(NUM_ENTRIES)
  ) u_ar_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (ar_candidate),
      .accept     (ar_load),
      .grant      (ar_grant),
      .grant_valid(ar_grant_valid),
      .grant_index(ar_pick)
  );

  assign ar_load = ar_grant_valid && init_done && (!ar_valid_q || mem_slc_ar_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
    end else if (ar_load || mem_slc_ar_ready) begin
      ar_valid_q <= ar_load;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      ar_q.id    <= AXI_ID_WIDTH'(ar_pick);
      ar_q.addr  <= {read_line_q[ar_pick], LINE_OFFSET_WIDTH'(0)};
      ar_q.len   <= 8'(BEATS_PER_LINE - 1);
      ar_q.size  <= 3'($clog2(DATA_WIDTH / 8));
      ar_q.burst <= AXI_BURST_INCR;
      ar_q.lock  <= 1'b0;
      ar_q.cache <= 4'b0011;
      ar_q.prot  <= 3'b000;
      ar_q.qos   <= 4'h0;
    end
  end

  assign slc_mem_ar_valid = ar_valid_q;
  assign slc_mem_ar       = ar_q;

  // ---------------------------------------------------------------------------
  // Read data input
  // ---------------------------------------------------------------------------

  logic                         r_valid;
  logic                         r_pop;
  logic       [     RWidth-1:0] r_data;
  lhn_axi_r_t                   r_head;
  logic       [ENTRY_WIDTH-1:0] r_entry;
  logic                         r_known;
  logic                         r_beat;
  logic                         r_err;
  logic                         r_first_err;
  logic                         r_line_err;
  logic       [            1:0] r_line_resp;
  logic                         r_to_buf;
  logic                         r_to_port;
  logic                         r_last_pop;
  logic                         r_event;
  logic                         port_room;
  logic                         buf_room;
  logic                         evt_room;
  logic                         r_skid_ready;

  // RREADY stays low through reset and initialization, when no read can be outstanding
  assign slc_mem_r_ready = r_skid_ready && init_done;

  lhn_skid #(
      .WIDTH(RWidth)
  ) u_r_skid (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (mem_slc_r_valid && init_done),
      .in_ready (r_skid_ready),
      .in_data  (mem_slc_r),
      .out_valid(r_valid),
      .out_ready(r_pop),
      .out_data (r_data)
  );

  // A line fails when either beat fails, and its event carries the first failed response
  assign r_head      = lhn_axi_r_t'(r_data);
  assign r_entry     = r_head.id[ENTRY_WIDTH-1:0];
  assign r_known     = read_valid_q[r_entry] && read_sent_q[r_entry];
  assign r_beat      = read_beat_q[r_entry];
  assign r_err       = r_head.resp inside {AXI_RESP_SLVERR, AXI_RESP_DECERR};
  assign r_first_err = r_beat && (read_resp_q[r_entry] inside {AXI_RESP_SLVERR, AXI_RESP_DECERR});
  assign r_line_err  = r_err || r_first_err;
  assign r_line_resp = r_first_err ? read_resp_q[r_entry] : r_head.resp;
  assign r_to_buf    = r_valid && r_known && (read_dest_q[r_entry] == DEST_BUF);
  assign r_to_port   = r_valid && r_known && (read_dest_q[r_entry] != DEST_BUF);
  assign r_event     = r_beat && r_line_err;

  // Beat 0 only waits in the hold RAM, and beat 1 needs the line output free.
  // Beats for an unknown ID are dropped, and the checker flags them.
  always_comb begin
    if (!r_valid) begin
      r_pop = 1'b0;
    end else if (!r_known || !r_beat) begin
      r_pop = 1'b1;
    end else begin
      r_pop = (r_to_buf ? buf_room : port_room) && (!r_event || evt_room);
    end
  end

  assign r_last_pop = r_pop && r_known && r_beat;

  // ---------------------------------------------------------------------------
  // Line output
  // ---------------------------------------------------------------------------

  // Beat 0 waits in the hold RAM for beat 1, so that both beats carry the outcome of the
  // whole line, to the requester and into the line buffer alike
  logic                            hold_write;
  logic                            hold_read;
  logic           [DATA_WIDTH-1:0] hold_data;
  line_state_e                     line_state_q;
  logic                            line_to_buf_q;
  logic                            line_err_q;
  logic           [ENTRY_WIDTH-1:0] line_entry_q;
  lhn_port_dest_t                  line_port_q;
  logic           [DATA_WIDTH-1:0] line_beat1_q;
  logic                            line_active;
  logic                            line_emit;
  logic                            line_last;
  logic                            line_buf_done;
  logic           [DATA_WIDTH-1:0] line_data;
  logic                            port_push;
  lhn_dat_t                        port_beat;
  logic                            out_ready;
  logic           [ OutCountW-1:0] out_count;
  logic                            out_full;
  logic                            out_empty;
  logic           [  DatWidth-1:0] out_data;

  assign hold_write = r_pop && r_known && !r_beat;
  assign hold_read  = r_last_pop;

  lhn_ram_1r1w #(
      .WIDTH(DATA_WIDTH),
      .DEPTH(NUM_ENTRIES)
  ) u_hold_ram (
      .clk          (clk),
      .write_enable (hold_write),
      .write_mask   (1'b1),
      .write_address(r_entry),
      .write_data   (r_head.data),
      .read_enable  (hold_read),
      .read_address (r_entry),
      .read_data    (hold_data)
  );

  // The requester FIFO never stalls a line, while the line buffer can
  assign line_active   = line_state_q != LINE_IDLE;
  assign line_emit     = line_active && (!line_to_buf_q || trk_mem_buf_wr_ready);
  assign line_last     = (line_state_q == LINE_BEAT1) && line_emit;
  assign line_buf_done = line_last && line_to_buf_q;
  assign line_data     = (line_state_q == LINE_BEAT1) ? line_beat1_q : hold_data;

  // A requester line is not taken while a buffer line ends, so the two read-done sources
  // never meet. Both requester beats are pushed on the next two cycles, so their room is
  // taken up front.
  assign buf_room  = !line_active || line_last;
  assign port_room = (!line_active || ((line_state_q == LINE_BEAT1) && !line_to_buf_q)) &&
                     ((32'(out_count) + 32'((line_state_q == LINE_BEAT1) && !line_to_buf_q) + 32'd2)
                      <= OutDepth);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      line_state_q  <= LINE_IDLE;
      line_to_buf_q <= 1'b0;
      line_err_q    <= 1'b0;
    end else if (hold_read) begin
      line_state_q  <= LINE_BEAT0;
      line_to_buf_q <= r_to_buf;
      line_err_q    <= r_line_err;
    end else if (line_emit) begin
      line_state_q <= (line_state_q == LINE_BEAT0) ? LINE_BEAT1 : LINE_IDLE;
    end
  end

  always_ff @(posedge clk) begin
    if (hold_read) begin
      line_entry_q <= r_entry;
      line_port_q  <= read_port_q[r_entry];
      line_beat1_q <= r_head.data;
    end
  end

  // A failed read poisons every word of the line in the buffer
  assign mem_trk_buf_wr_valid  = line_active && line_to_buf_q;
  assign mem_trk_buf_wr.entry  = line_entry_q;
  assign mem_trk_buf_wr.beat   = line_state_q == LINE_BEAT1;
  assign mem_trk_buf_wr.mode   = BUF_FILL;
  assign mem_trk_buf_wr.be     = '1;
  assign mem_trk_buf_wr.poison = {WORDS_PER_BEAT{line_err_q}};
  assign mem_trk_buf_wr.data   = line_data;

  // A failed read grants I, with poison and the response error on both beats
  assign port_push          = line_active && !line_to_buf_q;
  assign port_beat.opcode   = DAT_READ;
  assign port_beat.htid     = line_port_q.htid;
  assign port_beat.tgt_port = line_port_q.tgt_port;
  assign port_beat.txn_id   = line_port_q.txn_id;
  assign port_beat.state    = line_err_q ? CS_I : line_port_q.state;
  assign port_beat.beat     = line_state_q == LINE_BEAT1;
  assign port_beat.poison   = line_err_q;
  assign port_beat.resp_err = line_err_q;
  assign port_beat.be       = '1;
  assign port_beat.data     = line_data;

  lhn_fifo #(
      .WIDTH(DatWidth),
      .DEPTH(OutDepth)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (port_push),
      .in_ready (out_ready),
      .in_data  (port_beat),
      .out_valid(mem_dout_valid),
      .out_ready(dout_mem_ready),
      .out_data (out_data),
      .count    (out_count),
      .full     (out_full),
      .empty    (out_empty)
  );

  assign mem_dout = lhn_dat_t'(out_data);

  // ---------------------------------------------------------------------------
  // Read done
  // ---------------------------------------------------------------------------

  // A requester read is done when beat 1 is taken, a buffer read once beat 1 is written
  logic                   rd_done_q;
  logic [ENTRY_WIDTH-1:0] rd_done_entry_q;
  logic                   rd_done_err_q;
  logic                   rd_done_port;

  assign rd_done_port = r_last_pop && r_to_port;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= rd_done_port || line_buf_done;
    end
  end

  always_ff @(posedge clk) begin
    if (line_buf_done) begin
      rd_done_entry_q <= line_entry_q;
      rd_done_err_q   <= line_err_q;
    end else if (rd_done_port) begin
      rd_done_entry_q <= r_entry;
      rd_done_err_q   <= r_line_err;
    end
  end

  assign mem_trk_rd_done_valid = rd_done_q;
  assign mem_trk_rd_done_entry = rd_done_entry_q;
  assign mem_trk_rd_done_err   = rd_done_err_q;

  // ---------------------------------------------------------------------------
  // Read table update
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid_q <= '0;
      read_sent_q  <= '0;
      read_wait_q  <= '0;
      read_beat_q  <= '0;
      read_resp_q  <= '0;
      read_dep_q   <= '0;
    end else begin
      for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
        if (pipe_mem_rd_valid && (pipe_mem_rd.entry == ENTRY_WIDTH'(entry))) begin
          read_valid_q[entry] <= 1'b1;
          read_sent_q[entry]  <= 1'b0;
          read_wait_q[entry]  <= hazard_wait;
          read_dep_q[entry]   <= hazard_dep;
          read_beat_q[entry]  <= 1'b0;
          read_resp_q[entry]  <= AXI_RESP_OKAY;
        end else begin
          if (ar_load && (ar_pick == ENTRY_WIDTH'(entry))) begin
            read_sent_q[entry] <= 1'b1;
          end
          if (wr_rd_free_valid && (read_dep_q[entry] == wr_rd_free_id)) begin
            read_wait_q[entry] <= 1'b0;
          end
          if (r_pop && r_known && (r_entry == ENTRY_WIDTH'(entry))) begin
            read_beat_q[entry] <= 1'b1;
            read_resp_q[entry] <= r_head.resp;
            if (r_beat) begin
              read_valid_q[entry] <= 1'b0;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (pipe_mem_rd_valid && (pipe_mem_rd.entry == ENTRY_WIDTH'(entry))) begin
        read_line_q[entry] <= pipe_mem_rd.line_addr;
        read_dest_q[entry] <= pipe_mem_rd.dest;
        read_port_q[entry] <= pipe_mem_rd.port;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Events
  // ---------------------------------------------------------------------------

  lhn_ras_event_t                              evt_in;
  logic                                        evt_push;
  logic           [$bits(lhn_ras_event_t)-1:0] evt_out;
  logic           [                       1:0] evt_count;
  logic                                        evt_full;
  logic                                        evt_empty;

  assign evt_push = r_last_pop && r_line_err;

  always_comb begin
    evt_in           = '0;
    evt_in.valid     = 1'b1;
    evt_in.err_class = ERR_MEM_READ;
    evt_in.syndrome  = 8'(r_line_resp);
    evt_in.addr      = {read_line_q[r_entry], LINE_OFFSET_WIDTH'(0)};
    evt_in.slice     = strap_slice_id;
    evt_in.port      = trk_mem_evt_fill.port;
    evt_in.opcode    = trk_mem_evt_fill.opcode;
  end

  // The entry is still waiting for this read, so its request is looked up now
  logic unused_fill_fields;
  assign mem_trk_evt_entry  = r_entry;
  assign unused_fill_fields = ^{trk_mem_evt_fill.valid, trk_mem_evt_fill.err_class,
                                trk_mem_evt_fill.syndrome, trk_mem_evt_fill.addr,
                                trk_mem_evt_fill.slice, trk_mem_evt_fill.set, trk_mem_evt_fill.way,
                                trk_mem_evt_fill.extra};

  lhn_fifo #(
      .WIDTH($bits(lhn_ras_event_t)),
      .DEPTH(2)
  ) u_evt_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (evt_push),
      .in_ready (evt_room),
      .in_data  (evt_in),
      .out_valid(rd_evt_valid),
      .out_ready(rd_evt_ready),
      .out_data (evt_out),
      .count    (evt_count),
      .full     (evt_full),
      .empty    (evt_empty)
  );

  assign rd_evt = lhn_ras_event_t'(evt_out);

  logic unused_status;
  assign unused_status = ^{ar_grant, out_ready, out_full, out_empty, evt_count, evt_full, evt_empty,
                           r_head.last, r_head.id};

endmodule
