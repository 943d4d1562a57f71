// -----------------------------------------------------------------------------
// lhn_slc_data.sv
// Banked SLC data array with SECDED and masked writes
// -----------------------------------------------------------------------------

module lhn_slc_data
  import lhn_pkg::*;
(
    input logic                                clk,
    input logic                                rst_n,
    input logic           [SLICE_ID_WIDTH-1:0] strap_slice_id,
    input lhn_slice_cfg_t                      cfg_da_cfg,

    // Line reads from the pipeline
    input  logic                        pipe_da_req_valid,
    input  lhn_da_req_t                 pipe_da_req,
    output logic        [NUM_BANKS-1:0] da_pipe_space,
    output logic        [NUM_BANKS-1:0] da_trk_space_freed,

    // Line writes from the tracker, one beat at a time
    input  logic                         trk_da_wr_valid,
    input  lhn_da_wr_t                   trk_da_wr,
    output logic                         da_trk_wr_ready,
    output logic                         da_trk_wr_done_valid,
    output logic       [ENTRY_WIDTH-1:0] da_trk_wr_done_entry,

    // Read beats into a line buffer
    output logic                          da_trk_buf_wr_valid,
    output lhn_buf_wr_t                   da_trk_buf_wr,
    output logic                          da_trk_rd_done_valid,
    output logic        [ENTRY_WIDTH-1:0] da_trk_rd_done_entry,

    // Read beats into a write-back buffer slot
    output logic          da_mem_wbb_valid,
    output lhn_wbb_fill_t da_mem_wbb,

    // Read beats to a requester
    output logic     da_dout_valid,
    output lhn_dat_t da_dout,
    input  logic     dout_da_ready,

    // ECC events and error injection status
    output logic           [ENTRY_WIDTH-1:0] da_trk_evt_entry,
    input  lhn_ras_event_t                   trk_da_evt_fill,
    output lhn_ras_event_t                   da_cfg_corr_event,
    output lhn_ras_event_t                   da_cfg_uncorr_event,
    output logic                             da_cfg_inj_done
);

  // ---------------------------------------------------------------------------
  // Geometry and queue sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned RowWidth = SLC_SET_WIDTH - BANK_WIDTH + SLC_WAY_WIDTH + 1;
  localparam int unsigned BankRows = 1 << RowWidth;
  localparam int unsigned ReadDepth = 4;
  localparam int unsigned WriteDepth = 2;
  localparam int unsigned OutDepth = 6;
  localparam int unsigned OrderWidth = 4;
  localparam int unsigned ReadCountW = $clog2(ReadDepth + 1);
  localparam int unsigned WriteCountW = $clog2(WriteDepth + 1);
  localparam int unsigned OutCountW = $clog2(OutDepth + 1);
  localparam int unsigned WordIndexW = $clog2(WORDS_PER_BEAT);
  localparam int unsigned PoisonOffset = WORD_WIDTH;
  localparam int unsigned CheckOffset = WORD_WIDTH + WORD_POISON_WIDTH;

  // The pipeline tests a bank's space in the cycle it presents the request, so a bank with one
  // free line advertises space. Registering da_pipe_space would need a second line of margin.
  localparam int unsigned SpaceLimit = ReadDepth - 1;

  typedef struct packed {
    lhn_da_req_t           req;
    logic [OrderWidth-1:0] order;
  } read_slot_t;

  typedef struct packed {
    logic [SLC_SET_WIDTH-1:0]  set;
    logic [SLC_WAY_WIDTH-1:0]  way;
    logic [ENTRY_WIDTH-1:0]    entry;
    logic                      beat;
    logic [WORDS_PER_BEAT-1:0] full;
    logic [WORDS_PER_BEAT-1:0] partial;
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [BE_WIDTH-1:0]       covered;
    logic [DATA_WIDTH-1:0]     data;
    logic [OrderWidth-1:0]     order;
  } write_slot_t;

  typedef struct packed {
    logic                      rmw;
    logic [BANK_WIDTH-1:0]     bank;
    lhn_data_dest_e            dest;
    logic [ENTRY_WIDTH-1:0]    entry;
    logic [WBB_SLOT_WIDTH-1:0] wbb_slot;
    lhn_port_dest_t            port;
    logic [SLC_SET_WIDTH-1:0]  set;
    logic [SLC_WAY_WIDTH-1:0]  way;
    logic                      beat;
  } read_op_t;

  typedef enum logic [1:0] {
    D_BUF = 2'd0,
    D_WBB = 2'd1,
    D_RMW = 2'd2
  } d_kind_e;

  localparam int unsigned ReadSlotWidth = $bits(read_slot_t);
  localparam int unsigned WriteSlotWidth = $bits(write_slot_t);

  function automatic logic order_older(input logic [OrderWidth-1:0] a,
                                       input logic [OrderWidth-1:0] b);
    logic [OrderWidth-1:0] diff;
    diff = a - b;
    return diff[OrderWidth-1];
  endfunction

  // The bank bits of the set select the macro, the rest with way and beat select the row
  function automatic logic [RowWidth-1:0] row_of(
      input logic [SLC_SET_WIDTH-BANK_WIDTH-1:0] set_in_bank, input logic [SLC_WAY_WIDTH-1:0] way,
      input logic beat);
    return {set_in_bank, way, beat};
  endfunction

  // ---------------------------------------------------------------------------
  // Write beat classification
  // ---------------------------------------------------------------------------

  logic [    BANK_WIDTH-1:0] write_in_bank;
  logic [WORDS_PER_BEAT-1:0] write_in_full;
  logic [WORDS_PER_BEAT-1:0] write_in_any;
  logic [      BE_WIDTH-1:0] write_in_cover;
  logic [     NUM_BANKS-1:0] write_in_full_bank;

  // Bytes neither valid nor written keep the array's value
  assign write_in_cover = trk_da_wr.data.valid | trk_da_wr.data.written;
  assign write_in_bank  = trk_da_wr.set[BANK_WIDTH-1:0];

  always_comb begin
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      write_in_full[word] = &write_in_cover[word*8+:8];
      write_in_any[word]  = |write_in_cover[word*8+:8];
    end
  end

  assign da_trk_wr_ready = !write_in_full_bank[write_in_bank];

  // ---------------------------------------------------------------------------
  // Bank queues, stage registers and macros
  // ---------------------------------------------------------------------------

  read_slot_t                                              read_head       [NUM_BANKS];
  write_slot_t                                             write_head      [NUM_BANKS];
  logic        [      NUM_BANKS-1:0]                       read_valid;
  logic        [      NUM_BANKS-1:0]                       write_valid;
  logic        [      NUM_BANKS-1:0]                       read_pop;
  logic        [      NUM_BANKS-1:0]                       write_pop;
  logic        [      NUM_BANKS-1:0]                       read_push;
  logic        [      NUM_BANKS-1:0]                       read_full;
  logic        [      NUM_BANKS-1:0]                       bank_has_space;
  logic        [      NUM_BANKS-1:0]                       bank_space_next;
  logic        [      NUM_BANKS-1:0]                       bank_idle;
  logic        [      NUM_BANKS-1:0]                       head_is_read;
  logic        [      NUM_BANKS-1:0]                       read_want;
  logic        [      NUM_BANKS-1:0]                       rmw_want;
  logic        [      NUM_BANKS-1:0]                       write_want;
  logic        [      NUM_BANKS-1:0]                       direct_start;
  logic        [      NUM_BANKS-1:0]                       rmw_busy_q;
  logic        [      NUM_BANKS-1:0]                       read_beat_q;
  logic        [      NUM_BANKS-1:0]                       inject_hit;
  logic        [      NUM_BANKS-1:0]                       stage_enable_q;
  logic        [      NUM_BANKS-1:0]                       stage_write_q;
  logic        [      NUM_BANKS-1:0]                       read_pending_q;
  logic        [BEAT_CODE_WIDTH-1:0]                       read_data_q     [NUM_BANKS];
  logic        [ WORDS_PER_BEAT-1:0][WORD_CHECK_WIDTH-1:0] read_syndrome   [NUM_BANKS];
  logic        [       RowWidth-1:0]                       request_row;
  logic                                                    port_credit;
  logic                                                    direct_ok;
  logic        [      NUM_BANKS-1:0]                       read_ask_q;
  logic        [      NUM_BANKS-1:0]                       port_ask_q;
  logic        [      NUM_BANKS-1:0]                       write_ask_q;
  logic        [      NUM_BANKS-1:0]                       read_grant_q;
  logic        [      NUM_BANKS-1:0]                       write_pop_q;

  logic                                                    read_go;
  logic        [     BANK_WIDTH-1:0]                       read_bank;
  logic        [      NUM_BANKS-1:0]                       read_grant;
  logic                                                    write_go;
  logic        [     BANK_WIDTH-1:0]                       write_bank;
  logic                                                    rmw_back;
  logic        [     BANK_WIDTH-1:0]                       d_bank_q;
  logic        [     DATA_WIDTH-1:0]                       d_data_q;
  logic        [ WORDS_PER_BEAT-1:0]                       d_bad_q;
  logic                                                    inject_ready;

  assign request_row = row_of(pipe_da_req.set[SLC_SET_WIDTH-1:BANK_WIDTH], pipe_da_req.way, 1'b0);

  // A request may start its first beat in its arrival cycle only where no queued read takes the
  // slot, and a requester beat also needs its place in the output FIFO
  assign direct_ok   = !read_go && ((pipe_da_req.dest != DEST_PORT) || port_credit);

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic        [     OrderWidth-1:0] order_q;
    logic        [     OrderWidth-1:0] read_order;
    logic        [     OrderWidth-1:0] write_order;
    logic                              write_push;
    logic                              write_ready;
    logic                              read_ready;
    logic        [  ReadSlotWidth-1:0] read_out;
    logic        [ WriteSlotWidth-1:0] write_out;
    logic        [     ReadCountW-1:0] read_count;
    logic        [    WriteCountW-1:0] write_count;
    logic                              read_empty;
    logic                              write_empty;
    read_slot_t                        read_in;
    write_slot_t                       write_in;
    logic        [       RowWidth-1:0] head_row;
    logic                              merge;
    logic        [ WORDS_PER_BEAT-1:0] write_lanes;
    logic        [ WORDS_PER_BEAT-1:0] inject_lane;
    logic        [BEAT_CODE_WIDTH-1:0] write_code;
    logic                              stage_read;
    logic                              stage_load;
    logic        [       RowWidth-1:0] stage_row_d;
    logic        [       RowWidth-1:0] stage_row_q;
    logic        [ WORDS_PER_BEAT-1:0] stage_mask_q;
    logic        [BEAT_CODE_WIDTH-1:0] stage_code_q;
    logic        [BEAT_CODE_WIDTH-1:0] ram_read_data;

    assign read_push[bank] = pipe_da_req_valid &&
                             (pipe_da_req.set[BANK_WIDTH-1:0] == BANK_WIDTH'(bank));
    assign write_push = trk_da_wr_valid && da_trk_wr_ready && (write_in_bank == BANK_WIDTH'(bank));

    // Arrival order, a read first when both arrive together
    assign read_order = order_q;
    assign write_order = order_q + OrderWidth'(read_push[bank]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        order_q <= '0;
      end else if (read_push[bank] || write_push) begin
        order_q <= order_q + OrderWidth'(read_push[bank]) + OrderWidth'(write_push);
      end
    end

    assign read_in.req   = pipe_da_req;
    assign read_in.order = read_order;

    // Both queues give their heads from output registers
    lhn_fifo #(
        .WIDTH  (ReadSlotWidth),
        .DEPTH  (ReadDepth),
        .OUT_REG(1'b1)
    ) u_read_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (read_push[bank]),
        .in_ready (read_ready),
        .in_data  (read_in),
        .out_valid(read_valid[bank]),
        .out_ready(read_pop[bank]),
        .out_data (read_out),
        .count    (read_count),
        .full     (read_full[bank]),
        .empty    (read_empty)
    );

    assign write_in.set     = trk_da_wr.set;
    assign write_in.way     = trk_da_wr.way;
    assign write_in.entry   = trk_da_wr.entry;
    assign write_in.beat    = trk_da_wr.beat;
    assign write_in.full    = write_in_full;
    assign write_in.partial = write_in_any & ~write_in_full;
    assign write_in.poison  = trk_da_wr.data.poison;
    assign write_in.covered = write_in_cover;
    assign write_in.data    = trk_da_wr.data.data;
    assign write_in.order   = write_order;

    lhn_fifo #(
        .WIDTH  (WriteSlotWidth),
        .DEPTH  (WriteDepth),
        .OUT_REG(1'b1)
    ) u_write_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (write_push),
        .in_ready (write_ready),
        .in_data  (write_in),
        .out_valid(write_valid[bank]),
        .out_ready(write_pop[bank]),
        .out_data (write_out),
        .count    (write_count),
        .full     (write_in_full_bank[bank]),
        .empty    (write_empty)
    );

    logic unused_fifo_status;
    assign unused_fifo_status = ^{read_ready, read_empty, write_ready, write_count, write_empty};

    assign read_head[bank] = read_slot_t'(read_out);
    assign write_head[bank] = write_slot_t'(write_out);
    assign bank_has_space[bank] = read_count <= ReadCountW'(SpaceLimit);
    assign bank_space_next[bank] = (read_count + ReadCountW'(read_push[bank]) -
                                    ReadCountW'(read_pop[bank])) <= ReadCountW'(SpaceLimit);
    assign bank_idle[bank] = !read_valid[bank] && !write_valid[bank];

    // Head of the bank in arrival order
    assign head_is_read[bank] = read_valid[bank] && (!write_valid[bank] || order_older(
        read_head[bank].order, write_head[bank].order
    ));

    assign read_want[bank] = head_is_read[bank];
    assign rmw_want[bank]   = !head_is_read[bank] && write_valid[bank] &&
                              (write_head[bank].partial != '0) && !rmw_busy_q[bank];
    assign write_want[bank] = !head_is_read[bank] && write_valid[bank] &&
                              (write_head[bank].partial == '0);

    // The slots are asked for from registers, so that a grant crosses the array once each way
    // between registers. The ask of a bank granted in the previous cycle is stale and is masked
    // at the arbiter. Without such a grant the head is the one that asked, as a push can only
    // add a younger access or fill an empty queue.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_ask_q[bank]  <= 1'b0;
        port_ask_q[bank]  <= 1'b0;
        write_ask_q[bank] <= 1'b0;
      end else begin
        read_ask_q[bank]  <= read_want[bank] || rmw_want[bank];
        port_ask_q[bank]  <= read_want[bank] && (read_head[bank].req.dest == DEST_PORT);
        write_ask_q[bank] <= write_want[bank];
      end
    end

    assign direct_start[bank] = read_push[bank] && bank_idle[bank] && direct_ok;

    assign head_row = head_is_read[bank] ? row_of(
        read_head[bank].req.set[SLC_SET_WIDTH-1:BANK_WIDTH],
        read_head[bank].req.way,
        read_beat_q[bank]
    ) : row_of(
        write_head[bank].set[SLC_SET_WIDTH-1:BANK_WIDTH],
        write_head[bank].way,
        write_head[bank].beat
    );

    // Line progress and read-modify-write hold
    assign read_pop[bank] = read_grant[bank] && head_is_read[bank] && read_beat_q[bank];
    assign write_pop[bank] = write_go && (write_bank == BANK_WIDTH'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_beat_q[bank] <= 1'b0;
        rmw_busy_q[bank]  <= 1'b0;
      end else begin
        if (read_grant[bank] && head_is_read[bank]) begin
          read_beat_q[bank] <= !read_beat_q[bank];
        end else if (direct_start[bank]) begin
          read_beat_q[bank] <= 1'b1;
        end
        if (read_grant[bank] && !head_is_read[bank]) begin
          rmw_busy_q[bank] <= 1'b1;
        end else if (write_pop[bank]) begin
          rmw_busy_q[bank] <= 1'b0;
        end
      end
    end

    // Write code word, merged with the corrected beat of the bank's own read
    assign merge            = rmw_back && (d_bank_q == BANK_WIDTH'(bank));
    assign write_lanes      = merge ? '1 : write_head[bank].full;

    // Only the lowest written lane is corrupted
    assign inject_hit[bank] = inject_ready && write_pop[bank] && (write_lanes != '0);
    assign inject_lane      = inject_ready ? (write_lanes & (~write_lanes + 1'b1)) : '0;

    lhn_slc_data_code u_code (
        .merge        (merge),
        .data         (write_head[bank].data),
        .covered      (write_head[bank].covered),
        .full         (write_head[bank].full),
        .partial      (write_head[bank].partial),
        .poison       (write_head[bank].poison),
        .old_data     (d_data_q),
        .old_bad      (d_bad_q),
        .inject_lane  (inject_lane),
        .inject_double(cfg_da_cfg.inj_double),
        .code         (write_code)
    );

    // Stage register. Its data come from the bank's own head, or from the pipeline's request in
    // an idle bank, and the write code is taken whenever a write waits, so only the enables wait
    // on the slots. A write takes its slot only at the head, whose row is then the write's.
    assign stage_read  = read_grant[bank] || direct_start[bank];
    assign stage_load  = stage_read || write_pop[bank];
    assign stage_row_d = bank_idle[bank] ? request_row : head_row;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        stage_enable_q[bank] <= 1'b0;
        stage_write_q[bank]  <= 1'b0;
        read_pending_q[bank] <= 1'b0;
      end else begin
        stage_enable_q[bank] <= stage_load;
        stage_write_q[bank]  <= write_pop[bank];
        read_pending_q[bank] <= stage_enable_q[bank] && !stage_write_q[bank];
      end
    end

    always_ff @(posedge clk) begin
      if (stage_load) begin
        stage_row_q <= stage_row_d;
      end
      if (write_valid[bank]) begin
        stage_mask_q <= write_lanes;
        stage_code_q <= write_code;
      end
    end

    // Macros
    lhn_ram_sp #(
        .WIDTH     (BEAT_CODE_WIDTH),
        .DEPTH     (BankRows),
        .MASK_WIDTH(WORDS_PER_BEAT)
    ) u_ram (
        .clk         (clk),
        .enable      (stage_enable_q[bank]),
        .write_enable(stage_write_q[bank]),
        .write_mask  (stage_mask_q),
        .address     (stage_row_q),
        .write_data  (stage_code_q),
        .read_data   (ram_read_data)
    );

    // Read data register
    always_ff @(posedge clk) begin
      if (read_pending_q[bank]) begin
        read_data_q[bank] <= ram_read_data;
      end
    end

    // Syndromes are formed in the bank, so only the correction is left for the shared stage
    for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_check
      logic [WORD_CHECK_WIDTH-1:0] expected_check;

      lhn_secded_enc #(
          .DATA_WIDTH (WORD_WIDTH),
          .POISON_BIT (1'b1),
          .CHECK_WIDTH(WORD_CHECK_WIDTH)
      ) u_enc (
          .data  (read_data_q[bank][word*WORD_CODE_WIDTH+:WORD_WIDTH]),
          .poison(read_data_q[bank][word*WORD_CODE_WIDTH+PoisonOffset]),
          .check (expected_check)
      );

      assign read_syndrome[bank][word] = expected_check ^
          read_data_q[bank][word*WORD_CODE_WIDTH+CheckOffset+:WORD_CHECK_WIDTH];
    end
  end

  assign da_pipe_space = bank_has_space;

  // Space freed, set in the cycle a bank's space returns
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      da_trk_space_freed <= '0;
    end else begin
      da_trk_space_freed <= bank_space_next & ~bank_has_space;
    end
  end

  // ---------------------------------------------------------------------------
  // Read and write slots
  // ---------------------------------------------------------------------------

  logic [ NUM_BANKS-1:0] write_grant;
  logic                  write_grant_valid;
  logic [BANK_WIDTH-1:0] write_grant_index;
  logic [ NUM_BANKS-1:0] read_request;
  logic [ NUM_BANKS-1:0] write_request;

  // A read to a requester is started only when its beat has a place in the output FIFO
  assign read_request  = read_ask_q & ~read_grant_q & ~(port_ask_q &{NUM_BANKS{!port_credit}});
  assign write_request = rmw_back ? '0 : (write_ask_q & ~write_pop_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_grant_q <= '0;
      write_pop_q  <= '0;
    end else begin
      read_grant_q <= read_grant;
      write_pop_q  <= write_pop;
    end
  end

  lhn_rr_arb #(
      .N(NUM_BANKS)
  ) u_read_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (read_request),
      .accept     (1'b1),
      .grant      (read_grant),
      .grant_valid(read_go),
      .grant_index(read_bank)
  );

  // A read-modify-write takes the write slot four cycles after its read, ahead of direct writes
  lhn_rr_arb #(
      .N(NUM_BANKS)
  ) u_write_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (write_request),
      .accept     (1'b1),
      .grant      (write_grant),
      .grant_valid(write_grant_valid),
      .grant_index(write_grant_index)
  );

  assign write_go   = rmw_back || write_grant_valid;
  assign write_bank = rmw_back ? d_bank_q : write_grant_index;

  // ---------------------------------------------------------------------------
  // Read stages: macro, read data register, correction
  // ---------------------------------------------------------------------------

  logic                                                 read_start;
  read_op_t                                             read_op;
  logic                                                 m_valid_q;
  logic                                                 r_valid_q;
  logic                                                 c_valid_q;
  read_op_t                                             m_op_q;
  read_op_t                                             r_op_q;
  read_op_t                                             c_op_q;
  logic     [BEAT_CODE_WIDTH-1:0]                       c_code;
  logic     [ WORDS_PER_BEAT-1:0][      WORD_WIDTH-1:0] c_data;
  logic     [ WORDS_PER_BEAT-1:0]                       c_single;
  logic     [ WORDS_PER_BEAT-1:0]                       c_double;
  logic     [ WORDS_PER_BEAT-1:0]                       c_poisoned;
  logic     [ WORDS_PER_BEAT-1:0]                       c_bad;
  logic     [ WORDS_PER_BEAT-1:0][WORD_CHECK_WIDTH-1:0] c_syndrome;
  logic                                                 c_to_port;

  assign read_start = read_go || (direct_start != '0);

  // A merge read carries its write's entry, line and beat, so its ECC record names the write
  always_comb begin
    read_op.rmw      = !head_is_read[read_bank];
    read_op.bank     = read_bank;
    read_op.dest     = read_head[read_bank].req.dest;
    read_op.entry    = read_head[read_bank].req.entry;
    read_op.wbb_slot = read_head[read_bank].req.wbb_slot;
    read_op.port     = read_head[read_bank].req.port;
    read_op.set      = read_head[read_bank].req.set;
    read_op.way      = read_head[read_bank].req.way;
    read_op.beat     = read_beat_q[read_bank];
    if (read_op.rmw) begin
      read_op.entry = write_head[read_bank].entry;
      read_op.set   = write_head[read_bank].set;
      read_op.way   = write_head[read_bank].way;
      read_op.beat  = write_head[read_bank].beat;
    end
    if (!read_go) begin
      read_op.rmw      = 1'b0;
      read_op.bank     = pipe_da_req.set[BANK_WIDTH-1:0];
      read_op.dest     = pipe_da_req.dest;
      read_op.entry    = pipe_da_req.entry;
      read_op.wbb_slot = pipe_da_req.wbb_slot;
      read_op.port     = pipe_da_req.port;
      read_op.set      = pipe_da_req.set;
      read_op.way      = pipe_da_req.way;
      read_op.beat     = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
    end else begin
      m_valid_q <= read_start;
      r_valid_q <= m_valid_q;
      c_valid_q <= r_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (read_start) begin
      m_op_q <= read_op;
    end
    if (m_valid_q) begin
      r_op_q <= m_op_q;
    end
    if (r_valid_q) begin
      c_op_q <= r_op_q;
    end
  end

  // One-hot bank select, registered beside the op, to keep the select's fanout off the decode
  logic [NUM_BANKS-1:0] c_select_q;

  always_ff @(posedge clk) begin
    if (r_valid_q) begin
      c_select_q <= NUM_BANKS'(1) << r_op_q.bank;
    end
  end

  always_comb begin
    c_code     = '0;
    c_syndrome = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      c_code = c_code | (read_data_q[bank] & {BEAT_CODE_WIDTH{c_select_q[bank]}});
      c_syndrome = c_syndrome |
          (read_syndrome[bank] & {(WORDS_PER_BEAT * WORD_CHECK_WIDTH){c_select_q[bank]}});
    end
  end

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_decode
    lhn_slc_data_fix #(
        .DATA_WIDTH (WORD_WIDTH),
        .CHECK_WIDTH(WORD_CHECK_WIDTH)
    ) u_fix (
        .data          (c_code[word*WORD_CODE_WIDTH+:WORD_WIDTH]),
        .poison        (c_code[word*WORD_CODE_WIDTH+PoisonOffset]),
        .syndrome      (c_syndrome[word]),
        .corrected_data(c_data[word]),
        .single_error  (c_single[word]),
        .double_error  (c_double[word]),
        .poisoned      (c_poisoned[word])
    );
  end

  // A double error is returned poisoned. Stored poison is not an error and raises no event.
  assign c_bad     = c_double | c_poisoned;
  assign c_to_port = c_valid_q && !c_op_q.rmw && (c_op_q.dest == DEST_PORT);

  // ---------------------------------------------------------------------------
  // Output FIFO to the requester
  // ---------------------------------------------------------------------------

  lhn_dat_t                        port_beat;
  logic                            out_ready;
  logic     [       OutCountW-1:0] out_count;
  logic                            out_full;
  logic                            out_empty;
  logic     [$bits(lhn_dat_t)-1:0] out_data;

  assign port_beat.opcode   = DAT_READ;
  assign port_beat.htid     = c_op_q.port.htid;
  assign port_beat.tgt_port = c_op_q.port.tgt_port;
  assign port_beat.txn_id   = c_op_q.port.txn_id;
  assign port_beat.state    = c_op_q.port.state;
  assign port_beat.beat     = c_op_q.beat;
  assign port_beat.poison   = |c_bad;
  assign port_beat.resp_err = 1'b0;
  assign port_beat.be       = '1;
  assign port_beat.data     = c_data;

  // The head leaves from a register, as the port is timed with only part of the period
  lhn_fifo #(
      .WIDTH  ($bits(lhn_dat_t)),
      .DEPTH  (OutDepth),
      .OUT_REG(1'b1)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (c_to_port),
      .in_ready (out_ready),
      .in_data  (port_beat),
      .out_valid(da_dout_valid),
      .out_ready(dout_da_ready),
      .out_data (out_data),
      .count    (out_count),
      .full     (out_full),
      .empty    (out_empty)
  );

  assign da_dout = lhn_dat_t'(out_data);

  // Beats already started toward the FIFO hold their places. The count of places taken is kept
  // in a register, so the credit of the next start comes from flops alone.
  logic                 port_start;
  logic                 port_leave;
  logic [OutCountW-1:0] port_used_q;

  assign port_start  = read_start && !read_op.rmw && (read_op.dest == DEST_PORT);
  assign port_leave  = da_dout_valid && dout_da_ready;
  assign port_credit = 32'(port_used_q) < OutDepth;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_used_q <= '0;
    end else if (port_start != port_leave) begin
      port_used_q <= port_start ? port_used_q + 1'b1 : port_used_q - 1'b1;
    end
  end

  logic unused_out_status;
  assign unused_out_status = ^{out_ready, out_full, out_empty, out_count, read_full};

  // ---------------------------------------------------------------------------
  // Delivery: buffer, write-back buffer and merge data
  // ---------------------------------------------------------------------------

  logic                         d_valid_q;
  d_kind_e                      d_kind_q;
  d_kind_e                      d_kind_d;
  logic    [   ENTRY_WIDTH-1:0] d_entry_q;
  logic    [WBB_SLOT_WIDTH-1:0] d_slot_q;
  logic                         d_beat_q;
  logic                         d_load;

  assign d_load   = c_valid_q && !c_to_port;
  assign d_kind_d = c_op_q.rmw ? D_RMW : ((c_op_q.dest == DEST_WBB) ? D_WBB : D_BUF);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      d_valid_q <= 1'b0;
    end else begin
      d_valid_q <= d_load;
    end
  end

  always_ff @(posedge clk) begin
    if (d_load) begin
      d_kind_q  <= d_kind_d;
      d_bank_q  <= c_op_q.bank;
      d_entry_q <= c_op_q.entry;
      d_slot_q  <= c_op_q.wbb_slot;
      d_beat_q  <= c_op_q.beat;
      d_data_q  <= c_data;
      d_bad_q   <= c_bad;
    end
  end

  assign da_trk_buf_wr_valid  = d_valid_q && (d_kind_q == D_BUF);
  assign da_trk_buf_wr.entry  = d_entry_q;
  assign da_trk_buf_wr.beat   = d_beat_q;
  assign da_trk_buf_wr.mode   = BUF_FILL;
  assign da_trk_buf_wr.be     = '1;
  assign da_trk_buf_wr.poison = d_bad_q;
  assign da_trk_buf_wr.data   = d_data_q;

  assign da_mem_wbb_valid     = d_valid_q && (d_kind_q == D_WBB);
  assign da_mem_wbb.slot      = d_slot_q;
  assign da_mem_wbb.beat      = d_beat_q;
  assign da_mem_wbb.poison    = d_bad_q;
  assign da_mem_wbb.data      = d_data_q;

  assign rmw_back             = d_valid_q && (d_kind_q == D_RMW);

  // Buffer read done, the cycle after the line's last beat
  logic                   rd_done_q;
  logic [ENTRY_WIDTH-1:0] rd_done_entry_q;
  logic                   rd_done_d;

  assign rd_done_d = da_trk_buf_wr_valid && d_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done_q <= 1'b0;
    end else begin
      rd_done_q <= rd_done_d;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_done_d) begin
      rd_done_entry_q <= d_entry_q;
    end
  end

  assign da_trk_rd_done_valid = rd_done_q;
  assign da_trk_rd_done_entry = rd_done_entry_q;

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------

  logic inject_now;
  logic inject_request;
  logic inject_used_q;
  logic inject_done_q;

  assign inject_request = cfg_da_cfg.inj_arm && (cfg_da_cfg.inj_array == INJ_DATA);
  assign inject_now     = inject_hit != '0;

  // Ready whenever PENDING is set for this array, so the array and DOUBLE are those INJ_CTRL
  // holds in the cycle the code word is written. A made injection is not made again in the
  // cycles before its done clears PENDING. A new arming (inj_load) opens the next one even
  // where PENDING stays set, and a cancel or an arming of another array or slice drops PENDING.
  assign inject_ready   = inject_request && (!inject_used_q || cfg_da_cfg.inj_load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inject_used_q <= 1'b0;
      inject_done_q <= 1'b0;
    end else begin
      inject_used_q <= inject_request && ((inject_used_q && !cfg_da_cfg.inj_load) || inject_now);
      inject_done_q <= inject_now;
    end
  end

  assign da_cfg_inj_done = inject_done_q;

  // ---------------------------------------------------------------------------
  // Write done
  // ---------------------------------------------------------------------------

  write_slot_t                   write_sel;
  logic                          wr_done_q;
  logic        [ENTRY_WIDTH-1:0] wr_done_entry_q;
  logic                          wr_done_d;

  // Reported in the cycle of the macro write, so no later read can pass it
  assign write_sel = write_head[write_bank];
  assign wr_done_d = write_go && write_sel.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_q <= 1'b0;
    end else begin
      wr_done_q <= wr_done_d;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_done_d) begin
      wr_done_entry_q <= write_sel.entry;
    end
  end

  assign da_trk_wr_done_valid = wr_done_q;
  assign da_trk_wr_done_entry = wr_done_entry_q;

  // ---------------------------------------------------------------------------
  // ECC events
  // ---------------------------------------------------------------------------

  logic                                                      e_valid_q;
  logic           [WORDS_PER_BEAT-1:0]                       e_single_q;
  logic           [WORDS_PER_BEAT-1:0]                       e_double_q;
  logic           [WORDS_PER_BEAT-1:0][WORD_CHECK_WIDTH-1:0] e_syndrome_q;
  logic           [ SLC_SET_WIDTH-1:0]                       e_set_q;
  logic           [ SLC_WAY_WIDTH-1:0]                       e_way_q;
  logic           [   ENTRY_WIDTH-1:0]                       e_entry_q;
  logic                                                      e_load;
  logic                                                      corr_valid_q;
  logic                                                      uncorr_valid_q;
  lhn_ras_event_t                                            corr_d;
  lhn_ras_event_t                                            uncorr_d;
  lhn_ras_event_t                                            corr_q;
  lhn_ras_event_t                                            uncorr_q;

  // Every word in error counts, and each class names its lowest word
  function automatic lhn_ras_event_t word_record(
      input logic [WORDS_PER_BEAT-1:0] error,
      input logic [WORDS_PER_BEAT-1:0][WORD_CHECK_WIDTH-1:0] syndrome,
      input lhn_err_class_e err_class);
    lhn_ras_event_t                  record;
    logic           [WordIndexW-1:0] word;
    logic           [  WordIndexW:0] count;
    word  = '0;
    count = '0;
    for (int index = WORDS_PER_BEAT - 1; index >= 0; index--) begin
      if (error[index]) begin
        word = WordIndexW'(index);
      end
      count = count + (WordIndexW + 1)'(error[index]);
    end
    record           = '0;
    record.valid     = |error;
    record.err_class = err_class;
    record.syndrome  = syndrome[word];
    record.extra     = RAS_EXTRA_WIDTH'(count - 1'b1);
    return record;
  endfunction

  // The records are built the cycle after correction, from its flags and syndromes. The entry
  // that caused the read is still live then, as it waits for the read's last beat.
  assign e_load = c_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      e_valid_q <= 1'b0;
    end else begin
      e_valid_q <= e_load;
    end
  end

  always_ff @(posedge clk) begin
    if (e_load) begin
      e_single_q   <= c_single;
      e_double_q   <= c_double;
      e_syndrome_q <= c_syndrome;
      e_set_q      <= c_op_q.set;
      e_way_q      <= c_op_q.way;
      e_entry_q    <= c_op_q.entry;
    end
  end

  // Address, port and opcode are those of the entry that caused the read
  always_comb begin
    corr_d          = word_record(e_single_q, e_syndrome_q, ERR_DATA_CORR);
    corr_d.addr     = trk_da_evt_fill.addr;
    corr_d.slice    = strap_slice_id;
    corr_d.set      = SF_SET_WIDTH'(e_set_q);
    corr_d.way      = e_way_q;
    corr_d.port     = trk_da_evt_fill.port;
    corr_d.opcode   = trk_da_evt_fill.opcode;

    uncorr_d        = word_record(e_double_q, e_syndrome_q, ERR_DATA_UNCORR);
    uncorr_d.addr   = trk_da_evt_fill.addr;
    uncorr_d.slice  = strap_slice_id;
    uncorr_d.set    = SF_SET_WIDTH'(e_set_q);
    uncorr_d.way    = e_way_q;
    uncorr_d.port   = trk_da_evt_fill.port;
    uncorr_d.opcode = trk_da_evt_fill.opcode;
  end

  logic unused_fill_fields;
  assign da_trk_evt_entry = e_entry_q;
  assign unused_fill_fields = ^{trk_da_evt_fill.valid, trk_da_evt_fill.err_class,
                                trk_da_evt_fill.syndrome, trk_da_evt_fill.slice,
                                trk_da_evt_fill.set, trk_da_evt_fill.way,
                                trk_da_evt_fill.extra};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_valid_q   <= 1'b0;
      uncorr_valid_q <= 1'b0;
    end else begin
      corr_valid_q   <= e_valid_q && corr_d.valid;
      uncorr_valid_q <= e_valid_q && uncorr_d.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (e_valid_q && corr_d.valid) begin
      corr_q <= corr_d;
    end
    if (e_valid_q && uncorr_d.valid) begin
      uncorr_q <= uncorr_d;
    end
  end

  always_comb begin
    da_cfg_corr_event         = corr_q;
    da_cfg_corr_event.valid   = corr_valid_q;
    da_cfg_uncorr_event       = uncorr_q;
    da_cfg_uncorr_event.valid = uncorr_valid_q;
  end

  logic unused_request_fields;
  assign unused_request_fields = ^{cfg_da_cfg, pipe_da_req.op, write_grant, write_sel};

endmodule
