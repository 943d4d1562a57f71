// -----------------------------------------------------------------------------
// lhn_atomic.sv
// Atomic ALU with old-value return
// -----------------------------------------------------------------------------

module lhn_atomic
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Requests from the tracker
    input  logic                                    trk_atomic_req_valid,
    output logic                                    atomic_trk_req_ready,
    input  logic             [     ENTRY_WIDTH-1:0] trk_atomic_req_entry,
    input  lhn_atomic_op_e                          trk_atomic_req_op,
    input  lhn_atomic_size_e                        trk_atomic_req_size,
    input  logic             [$clog2(BE_WIDTH)-1:0] trk_atomic_req_offset,
    input  lhn_buf_beat_t                           trk_atomic_req_beat,
    input  logic             [    2*WORD_WIDTH-1:0] trk_atomic_req_operand,

    // Results to the tracker
    output logic                      atomic_trk_rsp_valid,
    input  logic                      trk_atomic_rsp_ready,
    output logic [   ENTRY_WIDTH-1:0] atomic_trk_rsp_entry,
    output logic [    DATA_WIDTH-1:0] atomic_trk_rsp_old_data,
    output logic                      atomic_trk_rsp_old_poison,
    output logic [    DATA_WIDTH-1:0] atomic_trk_rsp_new_data,
    output logic [      BE_WIDTH-1:0] atomic_trk_rsp_new_be,
    output logic [WORDS_PER_BEAT-1:0] atomic_trk_rsp_new_poison
);

  // ---------------------------------------------------------------------------
  // Widths and stage records
  // ---------------------------------------------------------------------------

  localparam int unsigned OffsetWidth = $clog2(BE_WIDTH);
  localparam int unsigned WordBytes = WORD_WIDTH / 8;
  localparam int unsigned WordIndexWidth = $clog2(WORDS_PER_BEAT);
  localparam int unsigned HalfWidth = WORD_WIDTH / 2;
  localparam int unsigned HalfBytes = HalfWidth / 8;
  localparam int unsigned HalfIndexWidth = OffsetWidth - $clog2(HalfBytes);
  localparam int unsigned OperandWidth = 2 * WORD_WIDTH;

  // One bit above the word so that signed and unsigned orders share one comparator
  localparam int unsigned CompareWidth = WORD_WIDTH + 1;

  // The add and compare are cut into chunks, short enough for one ripple each
  localparam int unsigned ChunkWidth = 16;
  localparam int unsigned Chunks = WORD_WIDTH / ChunkWidth;
  localparam int unsigned TopChunkWidth = CompareWidth - (Chunks - 1) * ChunkWidth;

  typedef struct packed {
    logic [ENTRY_WIDTH-1:0]  entry;
    lhn_atomic_op_e          op;
    lhn_atomic_size_e        size;
    logic [BE_WIDTH-1:0]     bytes;
    logic                    poison;
    logic [CompareWidth-1:0] old_value;
    logic [CompareWidth-1:0] operand;
    logic [WORD_WIDTH-1:0]   swap;
    logic [DATA_WIDTH-1:0]   data;
  } align_t;

  // Chunk sums for either carry in, and the chunk order
  typedef struct packed {
    logic [ChunkWidth:0] sum_zero;
    logic [ChunkWidth:0] sum_one;
    logic                less;
    logic                equal;
  } chunk_t;

  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    logic [WORD_WIDTH-1:0]  old_value;
    logic                   old_poison;
    logic [WORD_WIDTH-1:0]  lane;
    logic                   store;
    logic [BE_WIDTH-1:0]    bytes;
    logic [DATA_WIDTH-1:0]  data;
  } result_t;

  logic                                       accept_p0;
  logic    [WordIndexWidth-1:0]               word_index_p0;
  logic    [HalfIndexWidth-1:0]               half_index_p0;
  logic    [    WORD_WIDTH-1:0]               word_p0;
  logic    [     HalfWidth-1:0]               half_p0;
  logic                                       signed_p0;
  logic                                       wide_p0;
  align_t                                     align_p0;
  logic                                       unused_request;

  logic                                       valid_p1;
  logic                                       advance_p1;
  align_t                                     align_p1;
  chunk_t  [        Chunks-1:0]               chunk_p1;

  logic                                       valid_p2;
  logic                                       advance_p2;
  align_t                                     align_p2;
  chunk_t  [        Chunks-1:0]               chunk_p2;
  // Split so that the simulator orders the carry chain chunk by chunk
  logic    [        Chunks-1:0]               carry_in_p2  /* verilator split_var */;
  logic    [        Chunks-1:0][ChunkWidth:0] chunk_sum_p2  /* verilator split_var */;
  logic                                       unused_carry;
  logic    [    WORD_WIDTH-1:0]               sum_p2;
  logic                                       less_p2;
  logic                                       equal_p2;
  logic                                       store_p2;
  logic    [    WORD_WIDTH-1:0]               value_p2;
  logic    [    WORD_WIDTH-1:0]               lane_p2;
  result_t                                    result_p2;

  logic                                       valid_p3;
  logic                                       advance_p3;
  result_t                                    result_p3;

  // ---------------------------------------------------------------------------
  // Handshake
  // ---------------------------------------------------------------------------

  assign advance_p3           = !valid_p3 || trk_atomic_rsp_ready;
  assign advance_p2           = !valid_p2 || advance_p3;
  assign advance_p1           = !valid_p1 || advance_p2;
  assign atomic_trk_req_ready = advance_p1;
  assign accept_p0            = trk_atomic_req_valid && advance_p1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_p1 <= 1'b0;
      valid_p2 <= 1'b0;
      valid_p3 <= 1'b0;
    end else begin
      if (advance_p1) begin
        valid_p1 <= trk_atomic_req_valid;
      end
      if (advance_p2) begin
        valid_p2 <= valid_p1;
      end
      if (advance_p3) begin
        valid_p3 <= valid_p2;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Operand alignment
  // ---------------------------------------------------------------------------

  assign word_index_p0 = trk_atomic_req_offset[OffsetWidth-1-:WordIndexWidth];
  assign half_index_p0 = trk_atomic_req_offset[OffsetWidth-1-:HalfIndexWidth];
  assign word_p0 = trk_atomic_req_beat.data[word_index_p0*WORD_WIDTH+:WORD_WIDTH];
  assign half_p0 = half_index_p0[0] ? word_p0[WORD_WIDTH-1:HalfWidth] : word_p0[HalfWidth-1:0];
  assign signed_p0 = (trk_atomic_req_op == ATOMIC_SMAX) || (trk_atomic_req_op == ATOMIC_SMIN);
  assign wide_p0 = (trk_atomic_req_size == ATOMIC_SIZE_64);

  // Both values are extended to CompareWidth, by sign for SMAX and SMIN and by zero otherwise
  always_comb begin
    align_p0        = '0;
    align_p0.entry  = trk_atomic_req_entry;
    align_p0.op     = trk_atomic_req_op;
    align_p0.size   = trk_atomic_req_size;
    align_p0.poison = trk_atomic_req_beat.poison[word_index_p0];
    align_p0.data   = trk_atomic_req_beat.data;

    if (wide_p0) begin
      align_p0.old_value = {signed_p0 && word_p0[WORD_WIDTH-1], word_p0};
      align_p0.operand = {
        signed_p0 && trk_atomic_req_operand[WORD_WIDTH-1], trk_atomic_req_operand[WORD_WIDTH-1:0]
      };
      align_p0.swap = trk_atomic_req_operand[OperandWidth-1:WORD_WIDTH];
    end else begin
      align_p0.old_value = {
        {(CompareWidth - HalfWidth) {signed_p0 && half_p0[HalfWidth-1]}}, half_p0
      };
      align_p0.operand = {
        {(CompareWidth - HalfWidth) {signed_p0 && trk_atomic_req_operand[HalfWidth-1]}},
        trk_atomic_req_operand[HalfWidth-1:0]
      };
      align_p0.swap = {{HalfWidth{1'b0}}, trk_atomic_req_operand[WORD_WIDTH-1:HalfWidth]};
    end

    for (int byte_index = 0; byte_index < BE_WIDTH; byte_index++) begin
      if (wide_p0) begin
        align_p0.bytes[byte_index] = (byte_index / WordBytes == int'(word_index_p0));
      end else begin
        align_p0.bytes[byte_index] = (byte_index / HalfBytes == int'(half_index_p0));
      end
    end
  end

  // The byte-valid masks are checked by the bound checker, and the low offset bits are zero
  assign unused_request = ^{
    trk_atomic_req_beat.valid,
    trk_atomic_req_beat.written,
    trk_atomic_req_offset[OffsetWidth-HalfIndexWidth-1:0]
  };

  always_ff @(posedge clk) begin
    if (accept_p0) begin
      align_p1 <= align_p0;
    end
  end

  // ---------------------------------------------------------------------------
  // Chunk add and compare
  // ---------------------------------------------------------------------------

  // The carries between chunks and the order merge wait for P2, so that the
  // register keeps synthesis from rebuilding the 64-bit add as one ripple chain
  for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_chunk
    localparam int unsigned Low = chunk * ChunkWidth;

    assign chunk_p1[chunk].sum_zero = {1'b0, align_p1.old_value[Low+:ChunkWidth]} +
                                      {1'b0, align_p1.operand[Low+:ChunkWidth]};
    assign chunk_p1[chunk].sum_one = {1'b0, align_p1.old_value[Low+:ChunkWidth]} +
                                     {1'b0, align_p1.operand[Low+:ChunkWidth]} + 1'b1;

    // The top chunk holds the extension bit and compares signed
    if (chunk == Chunks - 1) begin : g_top
      assign chunk_p1[chunk].less = $signed(
          align_p1.old_value[Low+:TopChunkWidth]
      ) < $signed(
          align_p1.operand[Low+:TopChunkWidth]
      );
      assign chunk_p1[chunk].equal = align_p1.old_value[Low+:TopChunkWidth] ==
                                     align_p1.operand[Low+:TopChunkWidth];
    end else begin : g_low
      assign chunk_p1[chunk].less = align_p1.old_value[Low+:ChunkWidth] <
                                    align_p1.operand[Low+:ChunkWidth];
      assign chunk_p1[chunk].equal = align_p1.old_value[Low+:ChunkWidth] ==
                                     align_p1.operand[Low+:ChunkWidth];
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p1 && advance_p2) begin
      align_p2 <= align_p1;
      chunk_p2 <= chunk_p1;
    end
  end

  // ---------------------------------------------------------------------------
  // Carry select and order merge
  // ---------------------------------------------------------------------------

  for (genvar chunk = 0; chunk < Chunks; chunk++) begin : g_select
    if (chunk == 0) begin : g_first
      assign carry_in_p2[chunk] = 1'b0;
    end else begin : g_next
      assign carry_in_p2[chunk] = chunk_sum_p2[chunk-1][ChunkWidth];
    end
    assign chunk_sum_p2[chunk] = carry_in_p2[chunk] ? chunk_p2[chunk].sum_one :
                                                      chunk_p2[chunk].sum_zero;
    assign sum_p2[chunk*ChunkWidth+:ChunkWidth] = chunk_sum_p2[chunk][ChunkWidth-1:0];
  end

  // The carry out of the word is dropped
  assign unused_carry = chunk_sum_p2[Chunks-1][ChunkWidth];

  always_comb begin
    less_p2  = 1'b0;
    equal_p2 = 1'b1;
    for (int chunk = 0; chunk < Chunks; chunk++) begin
      less_p2  = chunk_p2[chunk].less || (chunk_p2[chunk].equal && less_p2);
      equal_p2 = chunk_p2[chunk].equal && equal_p2;
    end
  end

  // ---------------------------------------------------------------------------
  // Operation and merge
  // ---------------------------------------------------------------------------

  always_comb begin
    store_p2 = 1'b1;
    case (align_p2.op)
      ATOMIC_ADD:  value_p2 = sum_p2;
      ATOMIC_AND:  value_p2 = align_p2.old_value[WORD_WIDTH-1:0] & align_p2.operand[WORD_WIDTH-1:0];
      ATOMIC_OR:   value_p2 = align_p2.old_value[WORD_WIDTH-1:0] | align_p2.operand[WORD_WIDTH-1:0];
      ATOMIC_XOR:  value_p2 = align_p2.old_value[WORD_WIDTH-1:0] ^ align_p2.operand[WORD_WIDTH-1:0];
      ATOMIC_SMAX, ATOMIC_UMAX: begin
        value_p2 = less_p2 ? align_p2.operand[WORD_WIDTH-1:0] : align_p2.old_value[WORD_WIDTH-1:0];
      end
      ATOMIC_SMIN, ATOMIC_UMIN: begin
        value_p2 = less_p2 ? align_p2.old_value[WORD_WIDTH-1:0] : align_p2.operand[WORD_WIDTH-1:0];
      end
      ATOMIC_SWAP: value_p2 = align_p2.operand[WORD_WIDTH-1:0];
      ATOMIC_CAS: begin
        value_p2 = equal_p2 ? align_p2.swap : align_p2.old_value[WORD_WIDTH-1:0];
        store_p2 = equal_p2;
      end
      default: begin
        value_p2 = align_p2.old_value[WORD_WIDTH-1:0];
        store_p2 = 1'b0;
      end
    endcase
  end

  // A 32-bit result is copied into both halves so that the byte mask alone places it
  assign lane_p2 = (align_p2.size == ATOMIC_SIZE_64) ? value_p2 : {2{value_p2[HalfWidth-1:0]}};

  always_comb begin
    result_p2            = '0;
    result_p2.entry      = align_p2.entry;
    result_p2.old_poison = align_p2.poison;
    result_p2.lane       = lane_p2;
    result_p2.store      = store_p2;
    result_p2.bytes      = align_p2.bytes;
    result_p2.data       = align_p2.data;

    if (align_p2.size == ATOMIC_SIZE_64) begin
      result_p2.old_value = align_p2.old_value[WORD_WIDTH-1:0];
    end else begin
      result_p2.old_value = {{HalfWidth{1'b0}}, align_p2.old_value[HalfWidth-1:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (valid_p2 && advance_p3) begin
      result_p3 <= result_p2;
    end
  end

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  // The merge into the beat follows the result register, off the arithmetic path.
  // A poisoned word is written even by a CAS that does not match, so that it keeps its poison.
  assign atomic_trk_rsp_valid      = valid_p3;
  assign atomic_trk_rsp_entry      = result_p3.entry;
  assign atomic_trk_rsp_old_data   = {{(DATA_WIDTH - WORD_WIDTH) {1'b0}}, result_p3.old_value};
  assign atomic_trk_rsp_old_poison = result_p3.old_poison;
  assign atomic_trk_rsp_new_be     = (result_p3.store || result_p3.old_poison) ? result_p3.bytes : '0;

  always_comb begin
    for (int byte_index = 0; byte_index < BE_WIDTH; byte_index++) begin
      atomic_trk_rsp_new_data[byte_index*8+:8] = result_p3.bytes[byte_index] ?
          result_p3.lane[(byte_index%WordBytes)*8+:8] : result_p3.data[byte_index*8+:8];
    end
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      atomic_trk_rsp_new_poison[word] = result_p3.old_poison &&
                                        |atomic_trk_rsp_new_be[word*WordBytes+:WordBytes];
    end
  end

endmodule
