// -----------------------------------------------------------------------------
// lhn_pkg.sv
// Shared parameters, message structs and encodings
// -----------------------------------------------------------------------------

package lhn_pkg;

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------

  localparam int unsigned NUM_REQ_PORTS     = 16;
  localparam int unsigned NUM_PORTS         = 17;
  localparam int unsigned IO_PORT_ID        = 16;
  localparam int unsigned NUM_SLICES        = 4;

  localparam int unsigned PORT_ID_WIDTH     = 5;
  localparam int unsigned REQ_ID_WIDTH      = 4;
  localparam int unsigned SLICE_ID_WIDTH    = 2;
  localparam int unsigned PA_WIDTH          = 48;
  localparam int unsigned LINE_OFFSET_WIDTH = 6;
  localparam int unsigned LINE_ADDR_WIDTH   = PA_WIDTH - LINE_OFFSET_WIDTH;
  localparam int unsigned TXN_ID_WIDTH      = 6;
  localparam int unsigned NUM_TXN_IDS       = 1 << TXN_ID_WIDTH;

  localparam int unsigned DATA_WIDTH        = 256;
  localparam int unsigned BE_WIDTH          = DATA_WIDTH / 8;
  localparam int unsigned BEATS_PER_LINE    = 2;
  localparam int unsigned LINE_BYTES        = 64;
  localparam int unsigned WORD_WIDTH        = 64;
  localparam int unsigned WORDS_PER_BEAT    = DATA_WIDTH / WORD_WIDTH;
  localparam int unsigned WORDS_PER_LINE    = WORDS_PER_BEAT * BEATS_PER_LINE;

  // Acceptance stamp, compared modulo 2^STAMP_WIDTH
  localparam int unsigned STAMP_WIDTH       = 16;

  // ---------------------------------------------------------------------------
  // Tracker
  // ---------------------------------------------------------------------------

  localparam int unsigned NUM_ENTRIES       = 64;
  localparam int unsigned ENTRY_WIDTH       = 6;
  localparam int unsigned HTID_WIDTH        = SLICE_ID_WIDTH + ENTRY_WIDTH;
  localparam int unsigned GENERAL_ENTRIES   = 50;
  localparam int unsigned EVICT_ENTRIES     = 8;
  localparam int unsigned BINV_ENTRIES      = 4;
  localparam int unsigned MAINT_ENTRIES     = 2;
  localparam int unsigned RETRY_FIFO_DEPTH  = NUM_PORTS * NUM_TXN_IDS;

  // Entry index ranges of the pools
  localparam int unsigned GENERAL_FIRST     = 0;
  localparam int unsigned EVICT_FIRST       = GENERAL_FIRST + GENERAL_ENTRIES;
  localparam int unsigned BINV_FIRST        = EVICT_FIRST + EVICT_ENTRIES;
  localparam int unsigned MAINT_FIRST       = BINV_FIRST + BINV_ENTRIES;

  // ---------------------------------------------------------------------------
  // Link credits and queue depths
  // ---------------------------------------------------------------------------

  localparam int unsigned REQ_CREDITS       = 4;
  localparam int unsigned RSPI_CREDITS      = 4;
  localparam int unsigned DATI_CREDITS      = 4;
  localparam int unsigned SNP_EGRESS_DEPTH  = 2;
  localparam int unsigned RSPO_EGRESS_DEPTH = 2;
  localparam int unsigned DATO_EGRESS_DEPTH = 4;
  localparam int unsigned CREDIT_WIDTH      = 3;

  // ---------------------------------------------------------------------------
  // Snoop filter and SLC geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned NUM_BANKS         = 4;
  localparam int unsigned BANK_WIDTH        = 2;

  localparam int unsigned SF_SETS           = 2048;
  localparam int unsigned SF_WAYS           = 16;
  localparam int unsigned SF_SET_WIDTH      = 11;
  localparam int unsigned SF_WAY_WIDTH      = 4;
  localparam int unsigned SF_TAG_WIDTH      = PA_WIDTH - LINE_OFFSET_WIDTH - SF_SET_WIDTH;
  localparam int unsigned SF_DATA_WIDTH     = 53;
  localparam int unsigned SF_CHECK_WIDTH    = 7;
  localparam int unsigned SF_CODE_WIDTH     = SF_DATA_WIDTH + SF_CHECK_WIDTH;

  localparam int unsigned SLC_SETS          = 1024;
  localparam int unsigned SLC_WAYS          = 16;
  localparam int unsigned SLC_SET_WIDTH     = 10;
  localparam int unsigned SLC_WAY_WIDTH     = 4;
  localparam int unsigned SLC_TAG_WIDTH     = PA_WIDTH - LINE_OFFSET_WIDTH - SLC_SET_WIDTH;
  localparam int unsigned TAG_DATA_WIDTH    = 34;
  localparam int unsigned TAG_CHECK_WIDTH   = 7;
  localparam int unsigned TAG_CODE_WIDTH    = TAG_DATA_WIDTH + TAG_CHECK_WIDTH;
  localparam int unsigned PLRU_WIDTH        = SLC_WAYS - 1;

  localparam int unsigned WORD_POISON_WIDTH = 1;
  localparam int unsigned WORD_CHECK_WIDTH  = 8;
  localparam int unsigned WORD_CODE_WIDTH   = WORD_WIDTH + WORD_POISON_WIDTH + WORD_CHECK_WIDTH;
  localparam int unsigned BEAT_CODE_WIDTH   = WORDS_PER_BEAT * WORD_CODE_WIDTH;

  // ---------------------------------------------------------------------------
  // Memory interface
  // ---------------------------------------------------------------------------

  localparam int unsigned WBB_LINES         = 16;
  localparam int unsigned WBB_SLOT_WIDTH    = 4;
  localparam int unsigned WRITE_TABLE_SIZE  = 32;
  localparam int unsigned MEM_READS_MAX     = 64;
  localparam int unsigned MEM_WRITES_MAX    = 32;

  // ---------------------------------------------------------------------------
  // AXI4
  // ---------------------------------------------------------------------------

  localparam int unsigned AXI_ID_WIDTH      = 8;
  localparam int unsigned AXI_ADDR_WIDTH    = PA_WIDTH;
  localparam int unsigned AXI_DATA_WIDTH    = DATA_WIDTH;
  localparam int unsigned AXI_STRB_WIDTH    = AXI_DATA_WIDTH / 8;
  localparam int unsigned IO_READS_MAX      = 64;
  localparam int unsigned IO_WRITES_MAX     = 64;
  localparam int unsigned IO_LINES_MAX      = 64;

  typedef enum logic [1:0] {
    AXI_BURST_FIXED = 2'b00,
    AXI_BURST_INCR  = 2'b01,
    AXI_BURST_WRAP  = 2'b10
  } lhn_axi_burst_e;

  typedef enum logic [1:0] {
    AXI_RESP_OKAY   = 2'b00,
    AXI_RESP_EXOKAY = 2'b01,
    AXI_RESP_SLVERR = 2'b10,
    AXI_RESP_DECERR = 2'b11
  } lhn_axi_resp_e;

  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0]   id;
    logic [AXI_ADDR_WIDTH-1:0] addr;
    logic [7:0]                len;
    logic [2:0]                size;
    lhn_axi_burst_e            burst;
    logic                      lock;
    logic [3:0]                cache;
    logic [2:0]                prot;
    logic [3:0]                qos;
  } lhn_axi_ax_t;

  typedef struct packed {
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [AXI_STRB_WIDTH-1:0] strb;
    logic                      last;
  } lhn_axi_w_t;

  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0] id;
    lhn_axi_resp_e           resp;
  } lhn_axi_b_t;

  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0]   id;
    logic [AXI_DATA_WIDTH-1:0] data;
    lhn_axi_resp_e             resp;
    logic                      last;
  } lhn_axi_r_t;

  // ---------------------------------------------------------------------------
  // Coherence encodings
  // ---------------------------------------------------------------------------

  // Request opcodes. Codes 4'hA and above are never legal on a port.
  typedef enum logic [3:0] {
    OP_RD_SHARED      = 4'h0,
    OP_RD_UNIQUE      = 4'h1,
    OP_UPGRADE        = 4'h2,
    OP_WB_DIRTY       = 4'h3,
    OP_WB_CLEAN       = 4'h4,
    OP_EVICT          = 4'h5,
    OP_WR_UNIQUE_PTL  = 4'h6,
    OP_WR_UNIQUE_FULL = 4'h7,
    OP_ATOMIC         = 4'h8,
    OP_READ_ONCE      = 4'h9,
    OP_BINV           = 4'hC,
    OP_CLEAN          = 4'hD,
    OP_CLEAN_INV      = 4'hE
  } lhn_opcode_e;

  typedef enum logic [3:0] {
    ATOMIC_ADD  = 4'h0,
    ATOMIC_AND  = 4'h1,
    ATOMIC_OR   = 4'h2,
    ATOMIC_XOR  = 4'h3,
    ATOMIC_SMAX = 4'h4,
    ATOMIC_SMIN = 4'h5,
    ATOMIC_UMAX = 4'h6,
    ATOMIC_UMIN = 4'h7,
    ATOMIC_SWAP = 4'h8,
    ATOMIC_CAS  = 4'h9
  } lhn_atomic_op_e;

  typedef enum logic {
    ATOMIC_SIZE_32 = 1'b0,
    ATOMIC_SIZE_64 = 1'b1
  } lhn_atomic_size_e;

  // Requester cache line states
  typedef enum logic [2:0] {
    CS_I = 3'd0,
    CS_S = 3'd1,
    CS_E = 3'd2,
    CS_M = 3'd3,
    CS_O = 3'd4
  } lhn_cstate_e;

  // Snoop filter entry states; SF_I marks an invalid way
  typedef enum logic [1:0] {
    SF_I = 2'd0,
    SF_S = 2'd1,
    SF_O = 2'd2,
    SF_U = 2'd3
  } lhn_sf_state_e;

  typedef enum logic [2:0] {
    SNP_FWD_SHARED = 3'd0,
    SNP_FWD_UNIQUE = 3'd1,
    SNP_INV        = 3'd2,
    SNP_INV_DATA   = 3'd3,
    SNP_ONCE       = 3'd4,
    SNP_CLEAN      = 3'd5
  } lhn_snp_opcode_e;

  typedef enum logic [2:0] {
    RSPO_COMP      = 3'd0,
    RSPO_COMP_FAIL = 3'd1,
    RSPO_WR_GO     = 3'd2,
    RSPO_RETRY     = 3'd3,
    RSPO_CRD_GRANT = 3'd4,
    RSPO_ERROR     = 3'd5
  } lhn_rspo_opcode_e;

  typedef enum logic {
    RSPI_SNP_RESP = 1'b0,
    RSPI_COMP_ACK = 1'b1
  } lhn_rspi_opcode_e;

  typedef enum logic [1:0] {
    DAT_WRITE = 2'd0,
    DAT_SNOOP = 2'd1,
    DAT_FWD   = 2'd2,
    DAT_READ  = 2'd3
  } lhn_dat_opcode_e;

  typedef enum logic {
    CLASS_GENERAL = 1'b0,
    CLASS_EVICT   = 1'b1
  } lhn_retry_class_e;

  // ---------------------------------------------------------------------------
  // Link messages
  // ---------------------------------------------------------------------------

  typedef struct packed {
    logic [PA_WIDTH-1:0]     addr;
    lhn_opcode_e             opcode;
    lhn_atomic_op_e          atomic_op;
    lhn_atomic_size_e        atomic_size;
    logic [TXN_ID_WIDTH-1:0] txn_id;
    logic                    resend;
  } lhn_req_t;

  typedef struct packed {
    lhn_rspi_opcode_e      opcode;
    logic [HTID_WIDTH-1:0] htid;
    lhn_cstate_e           new_state;
    logic                  data_to_home;
    logic                  forwarded;
  } lhn_rspi_t;

  typedef struct packed {
    lhn_dat_opcode_e          opcode;
    logic [HTID_WIDTH-1:0]    htid;
    logic [PORT_ID_WIDTH-1:0] tgt_port;
    logic [TXN_ID_WIDTH-1:0]  txn_id;
    lhn_cstate_e              state;
    logic                     beat;
    logic                     poison;
    logic                     resp_err;
    logic [BE_WIDTH-1:0]      be;
    logic [DATA_WIDTH-1:0]    data;
  } lhn_dat_t;

  typedef struct packed {
    lhn_snp_opcode_e            opcode;
    logic [LINE_ADDR_WIDTH-1:0] line_addr;
    logic [HTID_WIDTH-1:0]      htid;
    logic [PORT_ID_WIDTH-1:0]   fwd_port;
    logic [TXN_ID_WIDTH-1:0]    fwd_txn_id;
  } lhn_snp_t;

  typedef struct packed {
    lhn_rspo_opcode_e          opcode;
    logic [TXN_ID_WIDTH-1:0]   txn_id;
    logic [HTID_WIDTH-1:0]     htid;
    lhn_cstate_e               state;
    logic [SLICE_ID_WIDTH-1:0] slice;
    lhn_retry_class_e          retry_class;
  } lhn_rspo_t;

  // ---------------------------------------------------------------------------
  // Fabric messages
  // ---------------------------------------------------------------------------

  typedef struct packed {
    lhn_req_t                 req;
    logic [PORT_ID_WIDTH-1:0] src_port;
    logic [STAMP_WIDTH-1:0]   stamp;
  } lhn_req_msg_t;

  typedef struct packed {
    lhn_rspi_t                rsp;
    logic [PORT_ID_WIDTH-1:0] src_port;
  } lhn_rspi_msg_t;

  typedef struct packed {
    lhn_dat_t                 dat;
    logic [PORT_ID_WIDTH-1:0] src_port;
  } lhn_dati_msg_t;

  typedef struct packed {
    lhn_snp_t                  snp;
    logic [NUM_REQ_PORTS-1:0] targets;
  } lhn_snp_msg_t;

  typedef struct packed {
    lhn_rspo_t                rsp;
    logic [PORT_ID_WIDTH-1:0] tgt_port;
  } lhn_rspo_msg_t;

  // DAT out carries its target port in lhn_dat_t.tgt_port

  // ---------------------------------------------------------------------------
  // Array entries
  // ---------------------------------------------------------------------------

  typedef struct packed {
    lhn_sf_state_e              state;
    logic [NUM_REQ_PORTS-1:0]   presence;
    logic [REQ_ID_WIDTH-1:0]    owner;
    logic [SF_TAG_WIDTH-1:0]    tag;
  } lhn_sf_entry_t;

  typedef struct packed {
    logic                       valid;
    logic                       dirty;
    logic [SLC_TAG_WIDTH-1:0]   tag;
  } lhn_slc_tag_t;

  // ---------------------------------------------------------------------------
  // Slice-internal interfaces
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    PASS_LOOKUP   = 2'd0,
    PASS_COMPLETE = 2'd1,
    PASS_WALK     = 2'd2
  } lhn_pass_kind_e;

  // Where the line's data comes from after a lookup
  typedef enum logic [2:0] {
    SRC_NONE  = 3'd0,
    SRC_SLC   = 3'd1,
    SRC_MEM   = 3'd2,
    SRC_SNOOP = 3'd3,
    SRC_FWD   = 3'd4
  } lhn_data_src_e;

  // Where a data array or memory read delivers its beats
  typedef enum logic [1:0] {
    DEST_PORT = 2'd0,
    DEST_BUF  = 2'd1,
    DEST_WBB  = 2'd2
  } lhn_data_dest_e;

  // Events that release a replayed lookup
  typedef enum logic [2:0] {
    WAKE_NONE      = 3'd0,
    WAKE_SF_WAY    = 3'd1,
    WAKE_BINV_FREE = 3'd2,
    WAKE_WBB_FREE  = 3'd3,
    WAKE_DA_SPACE  = 3'd4,
    WAKE_SLC_WAY   = 3'd5
  } lhn_wake_e;

  // What the tracker tells the requester once the entry's work is done
  typedef enum logic [2:0] {
    RESP_NONE      = 3'd0,
    RESP_DATA      = 3'd1,
    RESP_COMP      = 3'd2,
    RESP_COMP_FAIL = 3'd3,
    RESP_WR_GO     = 3'd4,
    RESP_ERROR     = 3'd5
  } lhn_resp_e;

  // Aggregated snoop outcome of one entry
  typedef struct packed {
    logic                     any_data;
    logic                     forwarded;
    logic                     dirty;
    logic                     protocol_err;
    lhn_cstate_e              owner_state;
    logic [NUM_REQ_PORTS-1:0] holders_left;
  } lhn_snp_result_t;

  // Tracker to pipeline, one pass per cycle
  typedef struct packed {
    lhn_pass_kind_e             kind;
    logic [ENTRY_WIDTH-1:0]     entry;
    lhn_opcode_e                opcode;
    logic [LINE_ADDR_WIDTH-1:0] line_addr;
    logic [PORT_ID_WIDTH-1:0]   src_port;
    logic [TXN_ID_WIDTH-1:0]    txn_id;
    logic                       sf_way_valid;
    logic [SF_WAY_WIDTH-1:0]    sf_way;
    logic                       slc_way_valid;
    logic [SLC_WAY_WIDTH-1:0]   slc_way;
    lhn_snp_result_t            snoop;
    logic                       buf_dirty;
    logic                       mem_err;
  } lhn_pass_t;

  // Pipeline to tracker, at the end of the pass
  typedef struct packed {
    lhn_pass_kind_e             kind;
    logic [ENTRY_WIDTH-1:0]     entry;
    logic                       replay;
    lhn_wake_e                  wake;
    logic                       sf_way_valid;
    logic [SF_WAY_WIDTH-1:0]    sf_way;
    logic                       slc_way_valid;
    logic [SLC_WAY_WIDTH-1:0]   slc_way;
    logic                       slc_hit;
    logic                       slc_dirty;
    lhn_sf_state_e              sf_state;
    logic [NUM_REQ_PORTS-1:0]   sf_presence;
    logic [REQ_ID_WIDTH-1:0]    sf_owner;
    logic                       snoop_sent;
    lhn_data_src_e              data_src;
    lhn_cstate_e                grant;
    lhn_resp_e                  resp;
    logic                       wait_ack;
    logic                       slc_fill;
    logic                       mem_write;
    logic                       need_complete;
    logic                       protocol_err;
  } lhn_pass_result_t;

  // Pipeline to snoop engine. owner_dirty marks a line recorded O, whose
  // owner must answer INV_DATA and CLEAN with data.
  typedef struct packed {
    logic [ENTRY_WIDTH-1:0]     entry;
    lhn_opcode_e                req_opcode;
    logic                       owner_dirty;
    lhn_snp_opcode_e            opcode;
    logic [NUM_REQ_PORTS-1:0]   targets;
    logic [NUM_REQ_PORTS-1:0]   inv_targets;
    logic [LINE_ADDR_WIDTH-1:0] line_addr;
    logic [PORT_ID_WIDTH-1:0]   fwd_port;
    logic [TXN_ID_WIDTH-1:0]    fwd_txn_id;
  } lhn_snp_req_t;

  // Beats bound for a requester port
  typedef struct packed {
    logic [PORT_ID_WIDTH-1:0] tgt_port;
    logic [TXN_ID_WIDTH-1:0]  txn_id;
    logic [HTID_WIDTH-1:0]    htid;
    lhn_cstate_e              state;
  } lhn_port_dest_t;

  // Pipeline or tracker to data array
  typedef enum logic [1:0] {
    DA_READ        = 2'd0,
    DA_WRITE_LINE  = 2'd1,
    DA_WRITE_MASK  = 2'd2
  } lhn_da_op_e;

  typedef struct packed {
    lhn_da_op_e                 op;
    lhn_data_dest_e             dest;
    logic [SLC_SET_WIDTH-1:0]   set;
    logic [SLC_WAY_WIDTH-1:0]   way;
    logic [ENTRY_WIDTH-1:0]     entry;
    logic [WBB_SLOT_WIDTH-1:0]  wbb_slot;
    lhn_port_dest_t             port;
  } lhn_da_req_t;

  // Pipeline to memory interface
  typedef struct packed {
    logic [ENTRY_WIDTH-1:0]     entry;
    logic [LINE_ADDR_WIDTH-1:0] line_addr;
    lhn_data_dest_e             dest;
    lhn_port_dest_t             port;
  } lhn_mem_rd_req_t;

  // One beat into an entry's line buffer
  typedef enum logic {
    BUF_WRITE = 1'b0,
    BUF_FILL  = 1'b1
  } lhn_buf_mode_e;

  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    logic                   beat;
    lhn_buf_mode_e          mode;
    logic [BE_WIDTH-1:0]    be;
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [DATA_WIDTH-1:0]  data;
  } lhn_buf_wr_t;

  // One beat read out of an entry's line buffer
  typedef struct packed {
    logic [BE_WIDTH-1:0]       valid;
    logic [BE_WIDTH-1:0]       written;
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [DATA_WIDTH-1:0]     data;
  } lhn_buf_beat_t;

  // One beat from an entry's line buffer into the SLC. Bytes neither valid
  // nor written keep the SLC's old value, by read-modify-write.
  typedef struct packed {
    logic [SLC_SET_WIDTH-1:0] set;
    logic [SLC_WAY_WIDTH-1:0] way;
    logic [ENTRY_WIDTH-1:0]   entry;
    logic                     beat;
    lhn_buf_beat_t            data;
  } lhn_da_wr_t;

  // One beat from an entry's line buffer to memory, through the write-back buffer
  typedef struct packed {
    logic [LINE_ADDR_WIDTH-1:0] line_addr;
    logic [ENTRY_WIDTH-1:0]     entry;
    logic                       beat;
    logic [WORDS_PER_BEAT-1:0]  poison;
    logic [DATA_WIDTH-1:0]      data;
  } lhn_wbb_wr_t;

  // One beat of a dirty SLC victim into its write-back buffer slot
  typedef struct packed {
    logic [WBB_SLOT_WIDTH-1:0] slot;
    logic                      beat;
    logic [WORDS_PER_BEAT-1:0] poison;
    logic [DATA_WIDTH-1:0]     data;
  } lhn_wbb_fill_t;

  // Passes in flight that the tracker must not issue behind
  localparam int unsigned PIPE_BUSY_SLOTS = 4;

  typedef struct packed {
    logic [NUM_BANKS-1:0]                          bank_block;
    logic [PIPE_BUSY_SLOTS-1:0]                    set_valid;
    logic [PIPE_BUSY_SLOTS-1:0][SLC_SET_WIDTH-1:0] set;
  } lhn_pipe_busy_t;

  // Way locks of one set, from the live entries' recorded ways
  typedef struct packed {
    logic [SF_WAYS-1:0]  sf_lock;
    logic [SLC_WAYS-1:0] slc_lock;
  } lhn_lock_mask_t;

  // One set read by a maintenance walk pass, after correction. Ways found
  // uncorrectable are not valid.
  typedef struct packed {
    logic [LINE_ADDR_WIDTH-1:0]  line_addr;
    logic [SF_WAYS-1:0]          sf_valid;
    lhn_sf_entry_t [SF_WAYS-1:0] sf_entry;
    logic [SLC_WAYS-1:0]         slc_valid;
    lhn_slc_tag_t [SLC_WAYS-1:0] slc_tag;
  } lhn_walk_set_t;

  // Back-invalidation entry request from the pipeline
  typedef struct packed {
    logic [LINE_ADDR_WIDTH-1:0] line_addr;
    logic [SF_WAY_WIDTH-1:0]    sf_way;
    logic                       claim;
  } lhn_binv_req_t;

  // ---------------------------------------------------------------------------
  // RAS events
  // ---------------------------------------------------------------------------

  typedef enum logic [3:0] {
    ERR_SF_CORR     = 4'd0,
    ERR_SF_UNCORR   = 4'd1,
    ERR_TAG_CORR    = 4'd2,
    ERR_TAG_UNCORR  = 4'd3,
    ERR_DATA_CORR   = 4'd4,
    ERR_DATA_UNCORR = 4'd5,
    ERR_MEM_READ    = 4'd6,
    ERR_MEM_WRITE   = 4'd7,
    ERR_POISON_WR   = 4'd8,
    ERR_PROTOCOL    = 4'd9
  } lhn_err_class_e;

  localparam int unsigned NUM_ERR_CLASSES = 10;

  // A record stands for 1 + extra events of its class, of which it carries
  // the first. One read of a 16-way set can find 16 ways in error.
  localparam int unsigned RAS_EXTRA_WIDTH = 4;

  typedef struct packed {
    logic                       valid;
    lhn_err_class_e             err_class;
    logic [7:0]                 syndrome;
    logic [PA_WIDTH-1:0]        addr;
    logic [SLICE_ID_WIDTH-1:0]  slice;
    logic [SF_SET_WIDTH-1:0]    set;
    logic [SF_WAY_WIDTH-1:0]    way;
    logic [PORT_ID_WIDTH-1:0]   port;
    lhn_opcode_e                opcode;
    logic [RAS_EXTRA_WIDTH-1:0] extra;
  } lhn_ras_event_t;

  // Event sources inside one slice, one record each per cycle. The ECC sources
  // run corrected then uncorrectable per array, and the tracker's protocol
  // sources are consecutive, from SLICE_EVT_PROTO on.
  typedef enum logic [3:0] {
    SLICE_EVT_SF_CORR      = 4'd0,
    SLICE_EVT_SF_UNCORR    = 4'd1,
    SLICE_EVT_TAG_CORR     = 4'd2,
    SLICE_EVT_TAG_UNCORR   = 4'd3,
    SLICE_EVT_DATA_CORR    = 4'd4,
    SLICE_EVT_DATA_UNCORR  = 4'd5,
    SLICE_EVT_MEM          = 4'd6,
    SLICE_EVT_PROTO        = 4'd7,
    SLICE_EVT_PROTO_SNOOP  = 4'd8,
    SLICE_EVT_PROTO_ACK    = 4'd9,
    SLICE_EVT_PROTO_RESEND = 4'd10,
    SLICE_EVT_SNOOP        = 4'd11
  } lhn_slice_evt_src_e;

  localparam int unsigned SLICE_EVT_SOURCES = 12;
  localparam int unsigned TRK_EVT_SOURCES = 4;

  // Protocol error causes, carried in the syndrome field
  localparam logic [7:0] CAUSE_BAD_OPCODE      = 8'h01;
  localparam logic [7:0] CAUSE_READ_ONCE_PORT  = 8'h02;
  localparam logic [7:0] CAUSE_BAD_ATOMIC_OP   = 8'h03;
  localparam logic [7:0] CAUSE_ATOMIC_ALIGN    = 8'h04;
  localparam logic [7:0] CAUSE_TXN_ID_REUSE    = 8'h05;
  localparam logic [7:0] CAUSE_RESEND_NO_RETRY = 8'h06;
  localparam logic [7:0] CAUSE_DAT_UNEXPECTED  = 8'h07;
  localparam logic [7:0] CAUSE_ACK_UNEXPECTED  = 8'h08;
  localparam logic [7:0] CAUSE_READ_FROM_OWNER = 8'h09;
  localparam logic [7:0] CAUSE_FWD_NO_DATA     = 8'h0A;
  localparam logic [7:0] CAUSE_SNP_RESP_UNEXP  = 8'h0B;
  localparam logic [7:0] CAUSE_IO_BAD_BURST    = 8'h0C;
  localparam logic [7:0] CAUSE_BAD_STATE       = 8'h0D;
  localparam logic [7:0] CAUSE_BAD_SNP_STATE   = 8'h0E;
  localparam logic [7:0] CAUSE_OWNER_NO_DATA   = 8'h0F;

  // ---------------------------------------------------------------------------
  // Configuration to slices
  // ---------------------------------------------------------------------------

  typedef enum logic [1:0] {
    INJ_SF   = 2'd0,
    INJ_TAG  = 2'd1,
    INJ_DATA = 2'd2
  } lhn_inj_array_e;

  typedef enum logic [1:0] {
    MAINT_CLEAN     = 2'd0,
    MAINT_CLEAN_INV = 2'd1,
    MAINT_FLUSH     = 2'd2
  } lhn_maint_op_e;

  typedef struct packed {
    logic                       inj_arm;
    lhn_inj_array_e             inj_array;
    logic                       inj_double;
    logic                       inj_load;
    logic                       maint_start;
    lhn_maint_op_e              maint_op;
    logic [LINE_ADDR_WIDTH-1:0] maint_base;
    logic [LINE_ADDR_WIDTH-1:0] maint_limit;
  } lhn_slice_cfg_t;

  typedef struct packed {
    logic                     init_done;
    logic                     inj_done;
    logic                     maint_busy;
    logic                     maint_done;
    logic [SLC_SET_WIDTH:0]   maint_walked;
  } lhn_slice_status_t;

  // ---------------------------------------------------------------------------
  // APB register map (byte offsets)
  // ---------------------------------------------------------------------------

  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID            = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_BUILD         = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CTRL          = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_INIT_STATUS   = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_STATUS    = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_ENABLE    = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_STATUS    = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_INJ_CTRL      = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MAINT_CTRL    = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MAINT_STATUS  = 12'h034;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MAINT_BASE_LO = 12'h038;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MAINT_BASE_HI = 12'h03C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MAINT_LIM_LO  = 12'h040;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MAINT_LIM_HI  = 12'h044;
  // Error counters, one per class, 32-bit saturating, write clears
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERR_COUNT     = 12'h080;
  // Protocol error counters, one per port, 32-bit saturating, write clears
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PROTO_COUNT   = 12'h100;
  // First-error capture, one block of REG_CAPTURE_STRIDE bytes per class
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CAPTURE       = 12'h200;
  localparam int unsigned               REG_CAPTURE_STRIDE = 16;
  localparam logic [3:0]                REG_CAPTURE_ADDR_LO = 4'h0;
  localparam logic [3:0]                REG_CAPTURE_ADDR_HI = 4'h4;
  localparam logic [3:0]                REG_CAPTURE_LOC     = 4'h8;
  localparam logic [3:0]                REG_CAPTURE_INFO    = 4'hC;

  localparam logic [31:0] LHN_ID_VALUE = 32'h4C48_4E01;

  // ---------------------------------------------------------------------------
  // Address mapping
  // ---------------------------------------------------------------------------

  function automatic logic [SLICE_ID_WIDTH-1:0] slice_of(input logic [PA_WIDTH-1:0] pa);
    logic [SLICE_ID_WIDTH-1:0] slice;
    slice = '0;
    for (int k = 0; k < (PA_WIDTH - LINE_OFFSET_WIDTH) / 2; k++) begin
      slice ^= pa[LINE_OFFSET_WIDTH + 2 * k +: 2];
    end
    return slice;
  endfunction

  function automatic logic [SF_SET_WIDTH-1:0] sf_set_of(input logic [LINE_ADDR_WIDTH-1:0] line);
    return line[SF_SET_WIDTH-1:0];
  endfunction

  function automatic logic [SF_TAG_WIDTH-1:0] sf_tag_of(input logic [LINE_ADDR_WIDTH-1:0] line);
    return line[LINE_ADDR_WIDTH-1:SF_SET_WIDTH];
  endfunction

  function automatic logic [SLC_SET_WIDTH-1:0] slc_set_of(input logic [LINE_ADDR_WIDTH-1:0] line);
    return line[SLC_SET_WIDTH-1:0];
  endfunction

  function automatic logic [SLC_TAG_WIDTH-1:0] slc_tag_of(input logic [LINE_ADDR_WIDTH-1:0] line);
    return line[LINE_ADDR_WIDTH-1:SLC_SET_WIDTH];
  endfunction

  function automatic logic [BANK_WIDTH-1:0] bank_of(input logic [LINE_ADDR_WIDTH-1:0] line);
    return line[BANK_WIDTH-1:0];
  endfunction

  function automatic logic [HTID_WIDTH-1:0] htid_of(input logic [SLICE_ID_WIDTH-1:0] slice,
                                                    input logic [ENTRY_WIDTH-1:0] entry);
    return {slice, entry};
  endfunction

  // Stamp a is older than stamp b, modulo 2^STAMP_WIDTH
  function automatic logic stamp_older(input logic [STAMP_WIDTH-1:0] a,
                                       input logic [STAMP_WIDTH-1:0] b);
    logic [STAMP_WIDTH-1:0] diff;
    diff = a - b;
    return diff[STAMP_WIDTH-1];
  endfunction

endpackage
