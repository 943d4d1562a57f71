// -----------------------------------------------------------------------------
// lhn_trk_drain.sv
// Line buffer reads to the data array, memory and DAT out
// -----------------------------------------------------------------------------

module lhn_trk_drain
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic [SLICE_ID_WIDTH-1:0] strap_slice_id,

    // Entry state and service strobes
    input  lhn_trk_view_t [NUM_ENTRIES-1:0] entry_view,
    output logic          [NUM_ENTRIES-1:0] da_wr_take,
    output logic          [NUM_ENTRIES-1:0] mem_wr_take,
    output logic          [NUM_ENTRIES-1:0] dout_take,
    output logic          [NUM_ENTRIES-1:0] dout_done,
    output logic          [NUM_ENTRIES-1:0] atomic_take,

    // Buffer read port
    output logic                              read_valid,
    output logic          [  ENTRY_WIDTH-1:0] read_entry,
    output logic                              read_beat,
    output logic                              read_line,
    output logic                              read_operand,
    input  lhn_buf_beat_t                     read_data,
    input  logic          [OPERAND_WIDTH-1:0] read_operand_data,
    input  logic                              read_operand_poison,
    input  logic                              write_busy,
    input  logic          [  ENTRY_WIDTH-1:0] write_busy_entry,

    // Line writes into the SLC
    output logic       trk_da_wr_valid,
    output lhn_da_wr_t trk_da_wr,
    input  logic       da_trk_wr_ready,

    // Line writes to memory
    output logic        trk_mem_wr_valid,
    output lhn_wbb_wr_t trk_mem_wr,
    input  logic        mem_trk_wr_ready,

    // Beats to the requester
    output logic     trk_dout_valid,
    output lhn_dat_t trk_dout,
    input  logic     dout_trk_ready,

    // Atomic requests, sent only with room in the atomics unit
    output logic                                    trk_atomic_req_valid,
    output logic             [     ENTRY_WIDTH-1:0] trk_atomic_req_entry,
    output lhn_atomic_op_e                          trk_atomic_req_op,
    output lhn_atomic_size_e                        trk_atomic_req_size,
    output logic             [$clog2(BE_WIDTH)-1:0] trk_atomic_req_offset,
    output lhn_buf_beat_t                           trk_atomic_req_beat,
    output logic             [    2*WORD_WIDTH-1:0] trk_atomic_req_operand,
    input  logic                                    atomic_done
);

  localparam int unsigned ReaderCount = 4;
  localparam int unsigned ReaderDa = 0;
  localparam int unsigned ReaderMem = 1;
  localparam int unsigned ReaderDout = 2;
  localparam int unsigned ReaderAtomic = 3;
  localparam int unsigned OutDepth = 2;
  localparam int unsigned AtomicStages = 3;
  localparam int unsigned AtomicCountWidth = $clog2(AtomicStages + 1);
  localparam int unsigned OutCountWidth = $clog2(OutDepth + 1);
  localparam int unsigned ReaderIndexWidth = $clog2(ReaderCount);

  // What a job needs beyond the buffer contents
  typedef struct packed {
    logic [ENTRY_WIDTH-1:0]       entry;
    logic                         single;
    logic [LINE_ADDR_WIDTH-1:0]   line_addr;
    logic [SLC_WAY_WIDTH-1:0]     slc_way;
    logic [PORT_ID_WIDTH-1:0]     port;
    logic [TXN_ID_WIDTH-1:0]      txn_id;
    lhn_cstate_e                  state;
    logic                         error;
    logic                         poison;
    lhn_atomic_op_e               atomic_op;
    lhn_atomic_size_e             atomic_size;
    logic [LINE_OFFSET_WIDTH-1:0] offset;
  } job_t;

  logic        [     ReaderCount-1:0]                    job_valid_q;
  logic        [     ReaderCount-1:0]                    job_beat_q;
  job_t        [     ReaderCount-1:0]                    job_q;
  logic        [     ReaderCount-1:0]                    job_load;
  job_t        [     ReaderCount-1:0]                    job_new;
  logic        [     ReaderCount-1:0][  NUM_ENTRIES-1:0] job_request;
  logic        [     ReaderCount-1:0][  NUM_ENTRIES-1:0] job_grant;
  logic        [     ReaderCount-1:0]                    job_grant_valid;
  logic        [     ReaderCount-1:0][  ENTRY_WIDTH-1:0] job_grant_index;

  logic        [     ReaderCount-1:0]                    inflight_q;
  logic        [     ReaderCount-1:0][OutCountWidth-1:0] out_count;
  logic        [     ReaderCount-1:0]                    out_push;
  logic        [     ReaderCount-1:0]                    out_in_ready;
  logic        [     ReaderCount-1:0]                    out_full;
  logic        [     ReaderCount-1:0]                    out_empty;
  logic        [     ReaderCount-1:0]                    read_request;
  logic        [     ReaderCount-1:0]                    read_grant;
  logic                                                  read_grant_valid;
  logic        [ReaderIndexWidth-1:0]                    read_grant_index;
  logic        [     ReaderCount-1:0]                    last_beat;
  logic        [     ReaderCount-1:0]                    room;
  logic        [AtomicCountWidth-1:0]                    atomic_count_q;

  job_t                                                  read_job;
  logic                                                  read_job_beat;
  logic                                                  read_atomic;
  logic                                                  r1_valid_q;
  logic        [ReaderIndexWidth-1:0]                    r1_reader_q;
  logic                                                  r1_beat_q;
  job_t                                                  r1_job_q;

  lhn_da_wr_t                                            da_item;
  lhn_wbb_wr_t                                           mem_item;
  lhn_dat_t                                              dout_item;
  logic                                                  unused_out_state;
  logic        [     ENTRY_WIDTH-1:0]                    dout_entry;

  // ---------------------------------------------------------------------------
  // Jobs
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      job_request[ReaderDa][index] = entry_view[index].da_wr_req;
      job_request[ReaderMem][index] = entry_view[index].mem_wr_req;
      job_request[ReaderDout][index] = entry_view[index].dout_req;
      job_request[ReaderAtomic][index] = entry_view[index].atomic_req;
    end
  end

  for (genvar reader = 0; reader < ReaderCount; reader++) begin : g_reader
    lhn_trk_view_t pick;

    lhn_rr_arb #(
        .N(NUM_ENTRIES)
    ) u_job_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .request    (job_request[reader]),
        .accept     (job_load[reader]),
        .grant      (job_grant[reader]),
        .grant_valid(job_grant_valid[reader]),
        .grant_index(job_grant_index[reader])
    );

    assign job_load[reader] = !job_valid_q[reader] && job_grant_valid[reader];

    always_comb begin
      pick = '0;
      for (int index = 0; index < NUM_ENTRIES; index++) begin
        if (job_grant[reader][index]) begin
          pick = pick | entry_view[index];
        end
      end
      job_new[reader] = '0;
      job_new[reader].entry = job_grant_index[reader];
      job_new[reader].single = (reader == ReaderAtomic) ||
                               ((reader == ReaderDout) && (pick.req.opcode == OP_ATOMIC));
      job_new[reader].line_addr = pick.req.line_addr;
      job_new[reader].slc_way = pick.slc_way;
      job_new[reader].port = pick.req.src_port;
      job_new[reader].txn_id = pick.req.txn_id;
      job_new[reader].state = pick.mem_err ? CS_I : pick.grant;
      job_new[reader].error = pick.mem_err;
      job_new[reader].poison = pick.mem_err || pick.old_poison;
      job_new[reader].atomic_op = pick.req.atomic_op;
      job_new[reader].atomic_size = pick.req.atomic_size;
      job_new[reader].offset = pick.req.offset;
    end

    assign last_beat[reader] = job_q[reader].single || job_beat_q[reader];

    // A read is issued only when its beat is sure of a place in the output queue
    assign read_request[reader] = job_valid_q[reader] && room[reader] &&
                                  !(write_busy && (write_busy_entry == job_q[reader].entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        job_valid_q[reader] <= 1'b0;
        job_beat_q[reader]  <= 1'b0;
        inflight_q[reader]  <= 1'b0;
      end else begin
        inflight_q[reader] <= read_grant[reader];
        if (job_load[reader]) begin
          job_valid_q[reader] <= 1'b1;
          job_beat_q[reader]  <= 1'b0;
        end else if (read_grant[reader]) begin
          job_valid_q[reader] <= !last_beat[reader];
          job_beat_q[reader]  <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (job_load[reader]) begin
        job_q[reader] <= job_new[reader];
      end
    end
  end

  assign da_wr_take  = job_load[ReaderDa] ? job_grant[ReaderDa] : '0;
  assign mem_wr_take = job_load[ReaderMem] ? job_grant[ReaderMem] : '0;
  assign dout_take   = job_load[ReaderDout] ? job_grant[ReaderDout] : '0;
  assign atomic_take = job_load[ReaderAtomic] ? job_grant[ReaderAtomic] : '0;

  always_comb begin
    for (int reader = 0; reader < ReaderCount; reader++) begin
      if (reader == ReaderAtomic) begin
        room[reader] = atomic_count_q < AtomicCountWidth'(AtomicStages);
      end else begin
        room[reader] = (32'(out_count[reader]) + 32'(inflight_q[reader])) < OutDepth;
      end
    end
  end

  // Atomic reads in flight, from the buffer read until the result leaves the atomics unit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      atomic_count_q <= '0;
    end else if (read_grant[ReaderAtomic] != atomic_done) begin
      atomic_count_q <= read_grant[ReaderAtomic] ? atomic_count_q + 1'b1 : atomic_count_q - 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  lhn_rr_arb #(
      .N(ReaderCount)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_request),
      .accept     (read_grant_valid),
      .grant      (read_grant),
      .grant_valid(read_grant_valid),
      .grant_index(read_grant_index)
  );

  // The granted job, selected by the one-hot grant
  always_comb begin
    read_job      = '0;
    read_job_beat = 1'b0;
    for (int reader = 0; reader < ReaderCount; reader++) begin
      if (read_grant[reader]) begin
        read_job      = read_job | job_q[reader];
        read_job_beat = read_job_beat | job_beat_q[reader];
      end
    end
  end

  // An atomic reads the beat that holds its word together with its operand
  assign read_atomic  = read_grant[ReaderAtomic];
  assign read_valid   = read_grant_valid;
  assign read_entry   = read_job.entry;
  assign read_beat    = read_atomic ? read_job.offset[LINE_OFFSET_WIDTH-1] : read_job_beat;
  assign read_line    = !read_job.single || read_atomic;
  assign read_operand = read_job.single;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r1_valid_q <= 1'b0;
    end else begin
      r1_valid_q <= read_grant_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (read_grant_valid) begin
      r1_reader_q <= read_grant_index;
      r1_beat_q   <= read_job_beat;
      r1_job_q    <= read_job;
    end
  end

  // ---------------------------------------------------------------------------
  // Output beats
  // ---------------------------------------------------------------------------

  always_comb begin
    da_item            = '0;
    da_item.set        = slc_set_of(r1_job_q.line_addr);
    da_item.way        = r1_job_q.slc_way;
    da_item.entry      = r1_job_q.entry;
    da_item.beat       = r1_beat_q;
    da_item.data       = read_data;

    mem_item           = '0;
    mem_item.line_addr = r1_job_q.line_addr;
    mem_item.entry     = r1_job_q.entry;
    mem_item.beat      = r1_beat_q;
    mem_item.poison    = read_data.poison;
    mem_item.data      = read_data.data;

    dout_item          = '0;
    dout_item.opcode   = DAT_READ;
    dout_item.htid     = htid_of(strap_slice_id, r1_job_q.entry);
    dout_item.tgt_port = r1_job_q.port;
    dout_item.txn_id   = r1_job_q.txn_id;
    dout_item.state    = r1_job_q.error ? CS_I : r1_job_q.state;
    dout_item.beat     = r1_beat_q;
    dout_item.resp_err = r1_job_q.error;
    dout_item.be       = '1;
    if (r1_job_q.single) begin
      dout_item.be = (r1_job_q.atomic_size == ATOMIC_SIZE_64) ? BE_WIDTH'(8'hFF) : BE_WIDTH'(4'hF);
      dout_item.poison = r1_job_q.poison;
      dout_item.data = DATA_WIDTH'(read_operand_data);
    end else begin
      dout_item.poison = (|read_data.poison) || r1_job_q.error;
      dout_item.data   = read_data.data;
    end
  end

  always_comb begin
    for (int reader = 0; reader < ReaderCount; reader++) begin
      out_push[reader] = r1_valid_q && (r1_reader_q == ReaderIndexWidth'(reader));
    end
  end

  // ---------------------------------------------------------------------------
  // Atomic requests
  // ---------------------------------------------------------------------------

  assign trk_atomic_req_valid  = out_push[ReaderAtomic];
  assign trk_atomic_req_entry  = r1_job_q.entry;
  assign trk_atomic_req_op     = r1_job_q.atomic_op;
  assign trk_atomic_req_size   = r1_job_q.atomic_size;
  assign trk_atomic_req_offset = r1_job_q.offset[$clog2(BE_WIDTH)-1:0];

  // A failed memory read or a poisoned operand poisons the target word
  always_comb begin
    trk_atomic_req_beat        = read_data;
    trk_atomic_req_beat.poison = read_data.poison |
                                 {WORDS_PER_BEAT{r1_job_q.error || read_operand_poison}};
  end
  assign trk_atomic_req_operand = read_operand_data[2*WORD_WIDTH-1:0];

  lhn_fifo #(
      .WIDTH  ($bits(lhn_da_wr_t)),
      .DEPTH  (OutDepth),
      .OUT_REG(1'b0)
  ) u_da_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push[ReaderDa]),
      .in_ready (out_in_ready[ReaderDa]),
      .in_data  (da_item),
      .out_valid(trk_da_wr_valid),
      .out_ready(da_trk_wr_ready),
      .out_data (trk_da_wr),
      .count    (out_count[ReaderDa]),
      .full     (out_full[ReaderDa]),
      .empty    (out_empty[ReaderDa])
  );

  lhn_fifo #(
      .WIDTH  ($bits(lhn_wbb_wr_t)),
      .DEPTH  (OutDepth),
      .OUT_REG(1'b0)
  ) u_mem_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push[ReaderMem]),
      .in_ready (out_in_ready[ReaderMem]),
      .in_data  (mem_item),
      .out_valid(trk_mem_wr_valid),
      .out_ready(mem_trk_wr_ready),
      .out_data (trk_mem_wr),
      .count    (out_count[ReaderMem]),
      .full     (out_full[ReaderMem]),
      .empty    (out_empty[ReaderMem])
  );

  lhn_fifo #(
      .WIDTH  ($bits(lhn_dat_t)),
      .DEPTH  (OutDepth),
      .OUT_REG(1'b0)
  ) u_dout_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (out_push[ReaderDout]),
      .in_ready (out_in_ready[ReaderDout]),
      .in_data  (dout_item),
      .out_valid(trk_dout_valid),
      .out_ready(dout_trk_ready),
      .out_data (trk_dout),
      .count    (out_count[ReaderDout]),
      .full     (out_full[ReaderDout]),
      .empty    (out_empty[ReaderDout])
  );

  // The atomics unit has no output queue here
  assign out_in_ready[ReaderAtomic] = 1'b1;
  assign out_count[ReaderAtomic] = '0;
  assign out_full[ReaderAtomic] = 1'b0;
  assign out_empty[ReaderAtomic] = 1'b1;

  // The read credit guarantees room, so the queues' ready and flags are not consulted
  assign unused_out_state = ^{out_in_ready, out_full, out_empty, inflight_q[ReaderAtomic]};

  // The entry's requester transfer ends when its last beat leaves, beat 0 for an atomic
  assign dout_entry = trk_dout.htid[ENTRY_WIDTH-1:0];

  always_comb begin
    dout_done = '0;
    if (trk_dout_valid && dout_trk_ready &&
        (trk_dout.beat || (entry_view[dout_entry].req.opcode == OP_ATOMIC))) begin
      dout_done[dout_entry] = 1'b1;
    end
  end

endmodule
