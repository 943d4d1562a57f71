// -----------------------------------------------------------------------------
// lhn_trk_buf.sv
// Entry line buffers and operand registers in RAM
// -----------------------------------------------------------------------------

module lhn_trk_buf
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Write and snoop data from the fabric
    input  logic          fab_trk_dat_valid,
    input  lhn_dati_msg_t fab_trk_dat,
    output logic          trk_fab_dat_ready,

    // Memory fills, which can wait
    input  logic        mem_trk_buf_wr_valid,
    input  lhn_buf_wr_t mem_trk_buf_wr,
    output logic        trk_mem_buf_wr_ready,

    // Data array fills, which cannot
    input logic        da_trk_buf_wr_valid,
    input lhn_buf_wr_t da_trk_buf_wr,

    // Atomic results, which can wait
    input  logic                      atomic_trk_rsp_valid,
    output logic                      trk_atomic_rsp_ready,
    input  logic [   ENTRY_WIDTH-1:0] atomic_trk_rsp_entry,
    input  logic [    WORD_WIDTH-1:0] atomic_trk_rsp_old_value,
    input  logic                      atomic_trk_rsp_old_poison,
    input  logic [    DATA_WIDTH-1:0] atomic_trk_rsp_new_data,
    input  logic [      BE_WIDTH-1:0] atomic_trk_rsp_new_be,
    input  logic [WORDS_PER_BEAT-1:0] atomic_trk_rsp_new_poison,

    // Entry state
    input logic [NUM_ENTRIES-1:0] expect_write,
    input logic [NUM_ENTRIES-1:0] expect_snoop,
    input logic [NUM_ENTRIES-1:0] atomic_entry,
    input logic [NUM_ENTRIES-1:0] atomic_beat,
    input logic [NUM_ENTRIES-1:0] clear_en,

    // Beats committed to the buffer or operand register
    output logic                            beat_valid,
    output logic          [ENTRY_WIDTH-1:0] beat_entry,
    output lhn_buf_mode_e                   beat_mode,
    output logic                            beat_operand,
    output logic                            beat_atomic,
    output logic                            beat_old_poison,

    // Read port, data the next cycle
    input  logic                              read_valid,
    input  logic          [  ENTRY_WIDTH-1:0] read_entry,
    input  logic                              read_beat,
    input  logic                              read_line,
    input  logic                              read_operand,
    output lhn_buf_beat_t                     read_data,
    output logic          [OPERAND_WIDTH-1:0] read_operand_data,
    output logic                              read_operand_poison,

    // Entry being written this cycle
    output logic                   write_busy,
    output logic [ENTRY_WIDTH-1:0] write_busy_entry
);

  localparam int unsigned OperandWordWidth = 1 + OPERAND_WIDTH + OPERAND_BE;

  typedef struct packed {
    logic [BE_WIDTH-1:0]       valid;
    logic [BE_WIDTH-1:0]       written;
    logic [WORDS_PER_BEAT-1:0] poison;
  } mask_t;

  typedef struct packed {
    logic [ENTRY_WIDTH-1:0]    entry;
    logic                      beat;
    lhn_buf_mode_e             mode;
    logic                      owner;
    logic                      operand;
    logic                      atomic;
    logic                      old_poison;
    logic [WORD_WIDTH-1:0]     old_value;
    logic [BE_WIDTH-1:0]       be;
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [DATA_WIDTH-1:0]     data;
  } write_t;

  localparam int unsigned MaskWidth = $bits(mask_t);

  logic                          da_take;
  logic                          atomic_take;
  write_t                        atomic_write;
  logic   [   OPERAND_WIDTH-1:0] operand_data;
  logic                          operand_poison;
  logic                          dat_take;
  logic                          mem_take;
  logic                          prefer_mem_q;
  logic                          dat_is_write;
  logic   [     ENTRY_WIDTH-1:0] dat_entry;
  write_t                        dat_write;
  logic                          dat_keep;
  logic                          w0_keep;
  logic                          unused_dat_source;
  write_t                        w0;
  logic                          w0_valid;
  logic   [  BUF_ADDR_WIDTH-1:0] w0_address;

  logic                          w1_valid_q;
  write_t                        w1_q;
  logic                          w1_touched_q;
  logic   [  BUF_ADDR_WIDTH-1:0] w1_address;
  mask_t                         w1_ram_mask;
  mask_t                         old_mask;
  mask_t                         new_mask;
  logic   [        BE_WIDTH-1:0] byte_enable;
  logic                          buffer_write;
  logic                          operand_write;

  logic                          forward_valid_q;
  logic   [  BUF_ADDR_WIDTH-1:0] forward_address_q;
  mask_t                         forward_mask_q;

  logic   [       BUF_WORDS-1:0] touched_q;
  logic   [       BUF_WORDS-1:0] touched_d;
  logic                          read_touched_q;
  logic   [  BUF_ADDR_WIDTH-1:0] read_address;
  mask_t                         read_mask;
  logic   [      DATA_WIDTH-1:0] read_line_data;
  logic   [OperandWordWidth-1:0] operand_word;
  logic   [      OPERAND_BE-1:0] unused_operand_be;

  // ---------------------------------------------------------------------------
  // Writer selection
  // ---------------------------------------------------------------------------

  // Data array fills always win and atomic results come next, at most one per atomic.
  // DAT in and memory fills alternate when they meet.
  assign da_take = da_trk_buf_wr_valid;
  assign atomic_take = atomic_trk_rsp_valid && !da_take;
  assign dat_take = fab_trk_dat_valid && !da_take && !atomic_trk_rsp_valid &&
                    (!mem_trk_buf_wr_valid || !prefer_mem_q);
  assign mem_take = mem_trk_buf_wr_valid && !da_take && !atomic_trk_rsp_valid &&
                    (!fab_trk_dat_valid || prefer_mem_q);

  assign trk_atomic_rsp_ready = !da_take;
  assign trk_fab_dat_ready = !da_take && !atomic_trk_rsp_valid &&
                             (!mem_trk_buf_wr_valid || !prefer_mem_q);
  assign trk_mem_buf_wr_ready = !da_take && !atomic_trk_rsp_valid &&
                                (!fab_trk_dat_valid || prefer_mem_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prefer_mem_q <= 1'b0;
    end else if (fab_trk_dat_valid && mem_trk_buf_wr_valid && !da_take && !atomic_trk_rsp_valid) begin
      prefer_mem_q <= !prefer_mem_q;
    end
  end

  // The result beat overwrites the operand bytes, and the old value replaces the operand
  always_comb begin
    atomic_write            = '0;
    atomic_write.entry      = atomic_trk_rsp_entry;
    atomic_write.beat       = atomic_beat[atomic_trk_rsp_entry];
    atomic_write.mode       = BUF_WRITE;
    atomic_write.atomic     = 1'b1;
    atomic_write.old_poison = atomic_trk_rsp_old_poison;
    atomic_write.old_value  = atomic_trk_rsp_old_value;
    atomic_write.be         = atomic_trk_rsp_new_be;
    atomic_write.poison     = atomic_trk_rsp_new_poison;
    atomic_write.data       = atomic_trk_rsp_new_data;
  end

  // Beats for an entry that expects none are taken and dropped
  assign dat_is_write = (fab_trk_dat.dat.opcode == DAT_WRITE);
  assign dat_entry    = fab_trk_dat.dat.htid[ENTRY_WIDTH-1:0];

  always_comb begin
    dat_write         = '0;
    dat_write.entry   = dat_entry;
    dat_write.beat    = fab_trk_dat.dat.beat;
    dat_write.mode    = dat_is_write ? BUF_WRITE : BUF_FILL;
    dat_write.owner   = !dat_is_write;
    dat_write.operand = dat_is_write && atomic_entry[dat_entry];
    dat_write.be      = dat_is_write ? fab_trk_dat.dat.be : '1;
    dat_write.data    = fab_trk_dat.dat.data;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      dat_write.poison[word] = fab_trk_dat.dat.poison &&
                               (dat_write.operand || |dat_write.be[word*8+:8]);
    end
  end

  assign dat_keep          = dat_is_write ? expect_write[dat_entry] : expect_snoop[dat_entry];
  assign unused_dat_source = ^fab_trk_dat.src_port;

  function automatic write_t fill_to_write(input lhn_buf_wr_t fill);
    write_t item;
    item        = '0;
    item.entry  = fill.entry;
    item.beat   = fill.beat;
    item.mode   = fill.mode;
    item.be     = fill.be;
    item.poison = fill.poison;
    item.data   = fill.data;
    return item;
  endfunction

  always_comb begin
    if (da_take) begin
      w0 = fill_to_write(da_trk_buf_wr);
    end else if (atomic_take) begin
      w0 = atomic_write;
    end else if (mem_take) begin
      w0 = fill_to_write(mem_trk_buf_wr);
    end else begin
      w0 = dat_write;
    end
  end

  assign w0_valid   = da_take || atomic_take || dat_take || mem_take;
  assign w0_keep    = da_take || atomic_take || mem_take || dat_keep;
  assign w0_address = {w0.entry, w0.beat};

  // ---------------------------------------------------------------------------
  // Merge stage
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w1_valid_q   <= 1'b0;
      w1_touched_q <= 1'b0;
    end else begin
      w1_valid_q   <= w0_valid && w0_keep;
      w1_touched_q <= touched_q[w0_address];
    end
  end

  always_ff @(posedge clk) begin
    if (w0_valid) begin
      w1_q <= w0;
    end
  end

  assign w1_address = {w1_q.entry, w1_q.beat};

  // The previous cycle's write is not yet visible in the RAM read, so it is forwarded
  always_comb begin
    if (forward_valid_q && (forward_address_q == w1_address)) begin
      old_mask = forward_mask_q;
    end else if (w1_touched_q) begin
      old_mask = w1_ram_mask;
    end else begin
      old_mask = '0;
    end
  end

  // A write always lands. Owner data fills every byte not written, so it replaces SLC or
  // memory data whichever came first; SLC and memory data fill only bytes still empty.
  always_comb begin
    new_mask = old_mask;
    if (w1_q.mode == BUF_WRITE) begin
      byte_enable      = w1_q.be;
      new_mask.valid   = old_mask.valid | w1_q.be;
      new_mask.written = old_mask.written | w1_q.be;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        if (&w1_q.be[word*8+:8]) begin
          new_mask.poison[word] = w1_q.poison[word];
        end else if (|w1_q.be[word*8+:8]) begin
          new_mask.poison[word] = old_mask.poison[word] || w1_q.poison[word];
        end
      end
    end else begin
      if (w1_q.owner) begin
        byte_enable = w1_q.be & ~old_mask.written;
      end else begin
        byte_enable = w1_q.be & ~(old_mask.valid | old_mask.written);
      end
      new_mask.valid = old_mask.valid | byte_enable;
      for (int word = 0; word < WORDS_PER_BEAT; word++) begin
        if (w1_q.owner && (&byte_enable[word*8+:8])) begin
          new_mask.poison[word] = w1_q.poison[word];
        end else if (|byte_enable[word*8+:8]) begin
          new_mask.poison[word] = old_mask.poison[word] || w1_q.poison[word];
        end
      end
    end
  end

  assign buffer_write  = w1_valid_q && !w1_q.operand;
  assign operand_write = w1_valid_q && (w1_q.operand || w1_q.atomic);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forward_valid_q <= 1'b0;
    end else begin
      forward_valid_q <= buffer_write && !clear_en[w1_q.entry];
    end
  end

  always_ff @(posedge clk) begin
    if (buffer_write) begin
      forward_address_q <= w1_address;
      forward_mask_q    <= new_mask;
    end
  end

  // An entry's masks are cleared when it is taken, without touching the RAM
  always_comb begin
    touched_d = touched_q;
    if (buffer_write) begin
      touched_d[w1_address] = 1'b1;
    end
    for (int entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (clear_en[entry]) begin
        touched_d[2*entry]   = 1'b0;
        touched_d[2*entry+1] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      touched_q <= '0;
    end else begin
      touched_q <= touched_d;
    end
  end

  assign beat_valid       = w1_valid_q;
  assign beat_entry       = w1_q.entry;
  assign beat_mode        = w1_q.mode;
  assign beat_operand     = w1_q.operand;
  assign beat_atomic      = w1_q.atomic;
  assign beat_old_poison  = w1_q.old_poison;
  assign write_busy       = w1_valid_q;
  assign write_busy_entry = w1_q.entry;

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  // Masks are kept twice, one copy for the merge read and one for the output paths
  lhn_ram_1r1w #(
      .WIDTH     (MaskWidth),
      .DEPTH     (BUF_WORDS),
      .MASK_WIDTH(1)
  ) u_merge_mask_ram (
      .clk          (clk),
      .write_enable (buffer_write),
      .write_mask   (1'b1),
      .write_address(w1_address),
      .write_data   (new_mask),
      .read_enable  (w0_valid),
      .read_address (w0_address),
      .read_data    (w1_ram_mask)
  );

  lhn_ram_1r1w #(
      .WIDTH     (MaskWidth),
      .DEPTH     (BUF_WORDS),
      .MASK_WIDTH(1)
  ) u_read_mask_ram (
      .clk          (clk),
      .write_enable (buffer_write),
      .write_mask   (1'b1),
      .write_address(w1_address),
      .write_data   (new_mask),
      .read_enable  (read_valid && read_line),
      .read_address (read_address),
      .read_data    (read_mask)
  );

  lhn_ram_1r1w #(
      .WIDTH     (DATA_WIDTH),
      .DEPTH     (BUF_WORDS),
      .MASK_WIDTH(BE_WIDTH)
  ) u_data_ram (
      .clk          (clk),
      .write_enable (buffer_write),
      .write_mask   (byte_enable),
      .write_address(w1_address),
      .write_data   (w1_q.data),
      .read_enable  (read_valid && read_line),
      .read_address (read_address),
      .read_data    (read_line_data)
  );

  // An operand's poison ignores its byte enables, and the old value keeps its own poison
  assign operand_data = w1_q.atomic ? OPERAND_WIDTH'(w1_q.old_value) : w1_q.data[OPERAND_WIDTH-1:0];
  assign operand_poison = w1_q.atomic ? w1_q.old_poison : |w1_q.poison;

  lhn_ram_1r1w #(
      .WIDTH     (OperandWordWidth),
      .DEPTH     (NUM_ENTRIES),
      .MASK_WIDTH(1)
  ) u_operand_ram (
      .clk          (clk),
      .write_enable (operand_write),
      .write_mask   (1'b1),
      .write_address(w1_q.entry),
      .write_data   ({operand_poison, w1_q.be[OPERAND_BE-1:0], operand_data}),
      .read_enable  (read_valid && read_operand),
      .read_address (read_entry),
      .read_data    (operand_word)
  );

  // ---------------------------------------------------------------------------
  // Read port
  // ---------------------------------------------------------------------------

  assign read_address = {read_entry, read_beat};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_touched_q <= 1'b0;
    end else if (read_valid) begin
      read_touched_q <= touched_q[read_address];
    end
  end

  always_comb begin
    read_data      = '0;
    read_data.data = read_line_data;
    if (read_touched_q) begin
      read_data.valid   = read_mask.valid;
      read_data.written = read_mask.written;
      read_data.poison  = read_mask.poison;
    end
  end

  // The operand byte enables are stored for the atomics unit and not read back here
  assign read_operand_data   = operand_word[OPERAND_WIDTH-1:0];
  assign read_operand_poison = operand_word[OperandWordWidth-1];
  assign unused_operand_be   = operand_word[OperandWordWidth-2:OPERAND_WIDTH];

endmodule
