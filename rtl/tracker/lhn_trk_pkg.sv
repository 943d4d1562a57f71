// -----------------------------------------------------------------------------
// lhn_trk_pkg.sv
// Tracker entry phases, records and pool helpers
// -----------------------------------------------------------------------------

package lhn_trk_pkg;

  import lhn_pkg::*;

  localparam int unsigned NUM_CLASSES = 2;
  localparam int unsigned RETRY_ID_WIDTH = PORT_ID_WIDTH + TXN_ID_WIDTH;
  localparam int unsigned BUF_ADDR_WIDTH = ENTRY_WIDTH + 1;
  localparam int unsigned BUF_WORDS = NUM_ENTRIES * BEATS_PER_LINE;
  localparam int unsigned OPERAND_WIDTH = 128;
  localparam int unsigned OPERAND_BE = OPERAND_WIDTH / 8;
  localparam int unsigned BEAT_COUNT_WIDTH = 2;

  // Retry grants
  localparam int unsigned RESERVE_DEPTH = 16;
  localparam int unsigned RETRY_BUCKETS = 256;
  localparam int unsigned BUCKET_TABLES = 2;

  // ---------------------------------------------------------------------------
  // Entry phases
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    PHASE_FREE     = 4'd0,
    PHASE_RESERVED = 4'd1,
    PHASE_PARKED   = 4'd2,
    PHASE_LOOKUP   = 4'd3,
    PHASE_PASS     = 4'd4,
    PHASE_REPLAY   = 4'd5,
    PHASE_WORK     = 4'd6,
    PHASE_COMPLETE = 4'd7,
    PHASE_RELEASE  = 4'd8
  } lhn_trk_phase_e;

  // ---------------------------------------------------------------------------
  // Records
  // ---------------------------------------------------------------------------

  // A request as an entry holds it
  typedef struct packed {
    lhn_opcode_e                  opcode;
    lhn_atomic_op_e               atomic_op;
    lhn_atomic_size_e             atomic_size;
    logic [LINE_ADDR_WIDTH-1:0]   line_addr;
    logic [LINE_OFFSET_WIDTH-1:0] offset;
    logic [PORT_ID_WIDTH-1:0]     src_port;
    logic [TXN_ID_WIDTH-1:0]      txn_id;
  } lhn_trk_req_t;

  // Retried requester, as kept in a retry FIFO
  typedef struct packed {
    logic [PORT_ID_WIDTH-1:0] port;
    logic [TXN_ID_WIDTH-1:0]  txn_id;
  } lhn_trk_retry_id_t;

  // What one entry shows the rest of the tracker
  typedef struct packed {
    lhn_trk_phase_e           phase;
    logic                     complete_pass;
    logic                     head;
    logic                     succ_valid;
    logic [ENTRY_WIDTH-1:0]   succ;
    logic                     looked_up;
    lhn_trk_req_t             req;
    lhn_retry_class_e         retry_class;
    logic                     sf_way_valid;
    logic [SF_WAY_WIDTH-1:0]  sf_way;
    logic                     slc_way_valid;
    logic [SLC_WAY_WIDTH-1:0] slc_way;
    lhn_cstate_e              grant;
    lhn_snp_result_t          snoop;
    logic                     buf_dirty;
    logic                     mem_err;
    logic                     expect_write;
    logic                     expect_snoop;
    logic                     rsp_req;
    lhn_rspo_opcode_e         rsp_opcode;
    logic                     dout_req;
    logic                     da_wr_req;
    logic                     mem_wr_req;
    logic                     ack_wait;
    logic                     atomic_req;
    logic                     old_poison;
  } lhn_trk_view_t;

  // A message queued for RSP out outside the entries
  typedef struct packed {
    lhn_rspo_opcode_e         opcode;
    logic [PORT_ID_WIDTH-1:0] port;
    logic [TXN_ID_WIDTH-1:0]  txn_id;
    lhn_retry_class_e         retry_class;
  } lhn_trk_notice_t;

  // ---------------------------------------------------------------------------
  // Pools
  // ---------------------------------------------------------------------------

  function automatic logic is_eviction(input lhn_opcode_e opcode);
    return (opcode == OP_WB_DIRTY) || (opcode == OP_WB_CLEAN) || (opcode == OP_EVICT);
  endfunction

  function automatic lhn_retry_class_e class_of(input lhn_opcode_e opcode);
    return is_eviction(opcode) ? CLASS_EVICT : CLASS_GENERAL;
  endfunction

  function automatic logic [NUM_ENTRIES-1:0] pool_mask(input int unsigned first,
                                                       input int unsigned count);
    logic [NUM_ENTRIES-1:0] mask;
    for (int unsigned index = 0; index < NUM_ENTRIES; index++) begin
      mask[index] = (index >= first) && (index < first + count);
    end
    return mask;
  endfunction

  localparam logic [NUM_ENTRIES-1:0] GENERAL_POOL = pool_mask(GENERAL_FIRST, GENERAL_ENTRIES);
  localparam logic [NUM_ENTRIES-1:0] EVICT_POOL = pool_mask(EVICT_FIRST, EVICT_ENTRIES);
  localparam logic [NUM_ENTRIES-1:0] BINV_POOL = pool_mask(BINV_FIRST, BINV_ENTRIES);

  // Lowest set bit as a one-hot vector
  function automatic logic [NUM_ENTRIES-1:0] lowest(input logic [NUM_ENTRIES-1:0] vector);
    return vector & (~vector + 1'b1);
  endfunction

  // Highest set bit as a one-hot vector
  function automatic logic [NUM_ENTRIES-1:0] highest(input logic [NUM_ENTRIES-1:0] vector);
    logic [NUM_ENTRIES-1:0] result;
    logic                   seen;
    result = '0;
    seen   = 1'b0;
    for (int index = NUM_ENTRIES - 1; index >= 0; index--) begin
      result[index] = vector[index] && !seen;
      seen          = seen || vector[index];
    end
    return result;
  endfunction

  function automatic logic [ENTRY_WIDTH-1:0] encode(input logic [NUM_ENTRIES-1:0] onehot);
    logic [ENTRY_WIDTH-1:0] index_bits;
    index_bits = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (onehot[index]) begin
        index_bits = index_bits | ENTRY_WIDTH'(index);
      end
    end
    return index_bits;
  endfunction

  function automatic logic [NUM_ENTRIES-1:0] decode(input logic [ENTRY_WIDTH-1:0] index);
    return NUM_ENTRIES'(1) << index;
  endfunction

  // ---------------------------------------------------------------------------
  // Retried lines
  // ---------------------------------------------------------------------------

  // Buckets of a retried line in the two tables, XOR folds of the line above
  // the slice bits into width bits. Table 0 takes every width-th bit into a
  // bucket bit, table 1 a run of adjacent bits. The slice hash fixes bits 1:0
  // given the others, so a fold over them would reach only a quarter of the
  // buckets in a slice.
  function automatic logic [LINE_ADDR_WIDTH-1:0] retry_bucket(
      input logic [LINE_ADDR_WIDTH-1:0] line, input int unsigned width,
      input int unsigned table_index);
    logic        [LINE_ADDR_WIDTH-1:0] bucket;
    int unsigned                       run;
    run    = (LINE_ADDR_WIDTH - SLICE_ID_WIDTH + width - 1) / width;
    bucket = '0;
    for (int unsigned bit_index = SLICE_ID_WIDTH; bit_index < LINE_ADDR_WIDTH; bit_index++) begin
      if (table_index == 0) begin
        bucket[(bit_index-SLICE_ID_WIDTH)%width] ^= line[bit_index];
      end else begin
        bucket[(bit_index-SLICE_ID_WIDTH)/run] ^= line[bit_index];
      end
    end
    return bucket;
  endfunction

endpackage
