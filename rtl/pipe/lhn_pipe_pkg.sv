// -----------------------------------------------------------------------------
// lhn_pipe_pkg.sv
// Pipeline table rows, stage records and pseudo-LRU
// -----------------------------------------------------------------------------

package lhn_pipe_pkg;

  import lhn_pkg::*;

  // ---------------------------------------------------------------------------
  // Bank geometry
  // ---------------------------------------------------------------------------

  localparam int unsigned SF_INDEX_WIDTH = SF_SET_WIDTH - BANK_WIDTH;
  localparam int unsigned SLC_INDEX_WIDTH = SLC_SET_WIDTH - BANK_WIDTH;
  localparam int unsigned SF_BANK_SETS = SF_SETS / NUM_BANKS;
  localparam int unsigned SLC_BANK_SETS = SLC_SETS / NUM_BANKS;
  localparam int unsigned SYNDROME_WIDTH = SF_CHECK_WIDTH;
  localparam int unsigned LFSR_WIDTH = 16;

  // Stages that the set-hazard list covers (P1 to P3)
  localparam int unsigned HAZARD_STAGES = 3;

  // ---------------------------------------------------------------------------
  // Table rows
  // ---------------------------------------------------------------------------

  typedef enum logic [2:0] {
    GRANT_I,
    GRANT_S,
    GRANT_E,
    GRANT_M,
    GRANT_BY_SLC
  } lhn_grant_plan_e;

  typedef enum logic [2:0] {
    SNOOP_NONE,
    SNOOP_OWNER,
    SNOOP_INV_OTHERS,
    SNOOP_INV_ALL,
    SNOOP_INV_DATA_OTHERS,
    SNOOP_INV_DATA_ALL
  } lhn_snoop_plan_e;

  typedef enum logic [1:0] {
    DATA_NONE,
    DATA_BASE,
    DATA_SNOOP,
    DATA_FWD
  } lhn_data_plan_e;

  typedef enum logic [3:0] {
    SF_KEEP,
    SF_ALLOCATE,
    SF_ADD,
    SF_UNIQUE,
    SF_REMOVE,
    SF_INVALIDATE,
    SF_DEMOTE_OWNER,
    SF_FWD_SHARED_DONE,
    SF_FOLLOW_HOLDER
  } lhn_sf_plan_e;

  typedef enum logic [3:0] {
    SLC_NONE,
    SLC_READ,
    SLC_TAKE,
    SLC_FILL_DIRTY,
    SLC_FILL_CLEAN,
    SLC_WRITEBACK,
    SLC_WRITEBACK_INV,
    SLC_INVALIDATE,
    SLC_HOLD
  } lhn_slc_plan_e;

  typedef enum logic [1:0] {
    COMPLETE_NO,
    COMPLETE_YES,
    COMPLETE_IF_MEMORY
  } lhn_complete_plan_e;

  typedef struct packed {
    logic               protocol_err;
    lhn_resp_e          resp;
    lhn_grant_plan_e    grant;
    lhn_snoop_plan_e    snoop;
    lhn_snp_opcode_e    snoop_opcode;
    lhn_data_plan_e     data;
    lhn_sf_plan_e       sf;
    lhn_slc_plan_e      slc;
    logic               mem_write;
    logic               wait_ack;
    lhn_complete_plan_e complete;
  } lhn_pipe_row_t;

  localparam lhn_pipe_row_t ROW_NONE = '{
      protocol_err: 1'b0,
      resp        : RESP_NONE,
      grant       : GRANT_I,
      snoop       : SNOOP_NONE,
      snoop_opcode: SNP_INV,
      data        : DATA_NONE,
      sf          : SF_KEEP,
      slc         : SLC_NONE,
      mem_write   : 1'b0,
      wait_ack    : 1'b0,
      complete    : COMPLETE_NO
  };

  // ---------------------------------------------------------------------------
  // Stage records
  // ---------------------------------------------------------------------------

  // One array's view of a set after correction. Valid, hit and dirty come from the
  // corrected entries, and users mask out the uncorrectable ways.
  typedef struct packed {
    logic [SF_WAYS-1:0]                     valid;
    logic [SF_WAYS-1:0]                     hit;
    logic [SF_WAYS-1:0]                     corrected;
    logic [SF_WAYS-1:0]                     uncorrectable;
    logic [SF_WAYS-1:0][SYNDROME_WIDTH-1:0] syndrome;
  } lhn_pipe_ecc_view_t;

  // Decided work of one pass, issued in P4 unless the pass replays
  typedef struct packed {
    logic                       sf_write;
    logic                       sf_allocate;
    logic [SF_WAY_WIDTH-1:0]    sf_way;
    lhn_sf_entry_t              sf_entry;
    logic                       tag_write;
    logic                       tag_allocate;
    logic [SLC_WAY_WIDTH-1:0]   tag_way;
    lhn_slc_tag_t               tag_entry;
    logic                       plru_write;
    logic [PLRU_WIDTH-1:0]      plru;
    logic                       snoop;
    lhn_snp_opcode_e            snoop_opcode;
    logic [NUM_REQ_PORTS-1:0]   snoop_targets;
    logic [NUM_REQ_PORTS-1:0]   snoop_inv_targets;
    logic                       da_read;
    lhn_data_dest_e             da_dest;
    logic [SLC_WAY_WIDTH-1:0]   da_way;
    logic                       mem_read;
    lhn_data_dest_e             mem_dest;
    logic                       wbb_alloc;
    logic [LINE_ADDR_WIDTH-1:0] wbb_line;
    logic                       binv;
    logic [SF_WAY_WIDTH-1:0]    binv_way;
    logic [LINE_ADDR_WIDTH-1:0] binv_line;
  } lhn_pipe_action_t;

  // ECC errors of one array and class in one pass, reported in P4. The way
  // and syndrome are those of the lowest way in error.
  typedef struct packed {
    logic                       valid;
    logic [RAS_EXTRA_WIDTH-1:0] extra;
    logic [SF_WAY_WIDTH-1:0]    way;
    logic [SYNDROME_WIDTH-1:0]  syndrome;
  } lhn_pipe_ecc_event_t;

  // ---------------------------------------------------------------------------
  // Pseudo-LRU tree
  // ---------------------------------------------------------------------------

  // Node n has children 2n+1 (left) and 2n+2 (right), and way w is leaf
  // SLC_WAYS-1+w. A node bit of 1 points the victim search to the right.

  function automatic logic [PLRU_WIDTH-1:0] plru_touch(input logic [PLRU_WIDTH-1:0] tree,
                                                       input logic [SLC_WAY_WIDTH-1:0] way);
    logic        [PLRU_WIDTH-1:0] result;
    int unsigned                  node;
    result = tree;
    node   = 0;
    for (int level = 0; level < SLC_WAY_WIDTH; level++) begin
      result[node] = !way[SLC_WAY_WIDTH-1-level];
      node         = 2 * node + 1 + 32'(way[SLC_WAY_WIDTH-1-level]);
    end
    return result;
  endfunction

  // Victim among the ways set in mask, which must not be empty
  function automatic logic [SLC_WAY_WIDTH-1:0] plru_victim(input logic [PLRU_WIDTH-1:0] tree,
                                                           input logic [SLC_WAYS-1:0] mask);
    logic        [   2*SLC_WAYS-2:0] any;
    logic        [SLC_WAY_WIDTH-1:0] way;
    logic                            right;
    int unsigned                     node;
    any = '0;
    for (int leaf = 0; leaf < SLC_WAYS; leaf++) begin
      any[SLC_WAYS-1+leaf] = mask[leaf];
    end
    for (int inner = SLC_WAYS - 2; inner >= 0; inner--) begin
      any[inner] = any[2*inner+1] || any[2*inner+2];
    end
    way  = '0;
    node = 0;
    for (int level = 0; level < SLC_WAY_WIDTH; level++) begin
      right                      = tree[node] ? any[2*node+2] : !any[2*node+1];
      way[SLC_WAY_WIDTH-1-level] = right;
      node                       = 2 * node + 1 + 32'(right);
    end
    return way;
  endfunction

  // ---------------------------------------------------------------------------
  // Way selection
  // ---------------------------------------------------------------------------

  function automatic logic [SF_WAY_WIDTH-1:0] first_way(input logic [SF_WAYS-1:0] mask);
    logic [SF_WAY_WIDTH-1:0] way;
    way = '0;
    for (int index = SF_WAYS - 1; index >= 0; index--) begin
      if (mask[index]) begin
        way = SF_WAY_WIDTH'(index);
      end
    end
    return way;
  endfunction

  // Ways in error of one class, counted and the lowest one named
  function automatic lhn_pipe_ecc_event_t ecc_event(
      input logic [SF_WAYS-1:0] error, input logic [SF_WAYS-1:0][SYNDROME_WIDTH-1:0] syndrome);
    lhn_pipe_ecc_event_t                  summary;
    logic                [SF_WAY_WIDTH:0] count;
    count = '0;
    for (int way = 0; way < SF_WAYS; way++) begin
      count = count + (SF_WAY_WIDTH + 1)'(error[way]);
    end
    summary.valid    = |error;
    summary.extra    = RAS_EXTRA_WIDTH'(count - 1'b1);
    summary.way      = first_way(error);
    summary.syndrome = syndrome[summary.way];
    return summary;
  endfunction

  // Lowest set bit, from a prefix OR rather than a carry chain
  function automatic logic [SF_WAYS-1:0] lowest_way(input logic [SF_WAYS-1:0] mask);
    logic [SF_WAYS-1:0] below;
    below = '0;
    for (int way = 1; way < SF_WAYS; way++) begin
      below[way] = below[way-1] || mask[way-1];
    end
    return mask & ~below;
  endfunction

  // SF victim candidates, the valid unlocked ways
  function automatic logic [SF_WAYS-1:0] sf_victim_ways(input logic [SF_WAYS-1:0] valid,
                                                        input logic [SF_WAYS-1:0] uncorrectable,
                                                        input logic [SF_WAYS-1:0] lock);
    return valid & ~uncorrectable & ~lock;
  endfunction

  // A lookup needs an SF victim when it misses the SF and no way is free.
  // RD_SHARED and RD_UNIQUE are the only requests that allocate an SF way.
  function automatic logic sf_victim_needed(
      input lhn_pass_kind_e kind, input lhn_opcode_e opcode, input logic recorded,
      input logic [SF_WAYS-1:0] hit, input logic [SF_WAYS-1:0] valid,
      input logic [SF_WAYS-1:0] uncorrectable, input logic [SF_WAYS-1:0] lock);
    return (kind == PASS_LOOKUP) && ((opcode == OP_RD_SHARED) || (opcode == OP_RD_UNIQUE)) &&
        !recorded && !(|(hit & ~uncorrectable)) && (|sf_victim_ways(valid, uncorrectable, lock)) &&
        !(|(~valid & ~uncorrectable & ~lock));
  endfunction

  // The first candidate at or above the pseudo-random start, else the first of
  // all, is the way that a rotation to the start would pick, without the two
  // shifters
  function automatic logic [SF_WAYS-1:0] sf_victim_pick(input logic [SF_WAYS-1:0] ways,
                                                        input logic [SF_WAY_WIDTH-1:0] start);
    logic [SF_WAYS-1:0] from_start;
    logic [SF_WAYS-1:0] upper;
    from_start = ~((SF_WAYS'(1) << start) - 1'b1);
    upper      = ways & from_start;
    return (upper != '0) ? lowest_way(upper) : lowest_way(ways);
  endfunction

  // ---------------------------------------------------------------------------
  // Port helpers
  // ---------------------------------------------------------------------------

  // Presence bit of a port, none for the I/O port
  function automatic logic [NUM_REQ_PORTS-1:0] port_bit(input logic [PORT_ID_WIDTH-1:0] port);
    logic [NUM_REQ_PORTS-1:0] bits;
    bits = '0;
    if (32'(port) < NUM_REQ_PORTS) begin
      bits[port[REQ_ID_WIDTH-1:0]] = 1'b1;
    end
    return bits;
  endfunction

  function automatic logic [NUM_REQ_PORTS-1:0] owner_bit(input logic [REQ_ID_WIDTH-1:0] owner);
    return NUM_REQ_PORTS'(1) << owner;
  endfunction

endpackage
