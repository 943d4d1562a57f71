// -----------------------------------------------------------------------------
// tb_pipe_ref_pkg.sv
// Reference outcome table and requester snoop model
// -----------------------------------------------------------------------------

package tb_pipe_ref_pkg;

  import lhn_pkg::*;

  // ---------------------------------------------------------------------------
  // Rows of the request outcome tables
  // ---------------------------------------------------------------------------

  typedef enum int {
    ROW_R1,
    ROW_R2,
    ROW_R3,
    ROW_R4,
    ROW_R5,
    ROW_R6,
    ROW_R7,
    ROW_R8,
    ROW_R9,
    ROW_R10,
    ROW_U1,
    ROW_U2,
    ROW_U3,
    ROW_U4,
    ROW_U5,
    ROW_E1,
    ROW_E2,
    ROW_E3,
    ROW_E4,
    ROW_E5,
    ROW_E6,
    ROW_E7,
    ROW_W1,
    ROW_W2,
    ROW_W3,
    ROW_W4,
    ROW_W5,
    ROW_W6,
    ROW_A1,
    ROW_A2,
    ROW_A3,
    ROW_A4,
    ROW_O1,
    ROW_O2,
    ROW_O3,
    ROW_B0,
    ROW_B1,
    ROW_B2,
    ROW_B3,
    ROW_C1,
    ROW_C2,
    ROW_C3,
    ROW_I1,
    ROW_I2,
    ROW_I3,
    ROW_COUNT
  } row_e;

  // Failure cases counted beside the rows
  typedef enum int {
    FAIL_MEM_READ,
    FAIL_FWD_NO_DATA,
    FAIL_COUNT
  } fail_e;

  typedef enum int {
    DATA_NONE,
    DATA_HOME,
    DATA_SNOOP,
    DATA_FORWARD
  } data_e;

  typedef enum int {
    SLC_KEEP,
    SLC_READ_HIT,
    SLC_TAKE_HIT,
    SLC_WRITE_DIRTY,
    SLC_WRITE_CLEAN,
    SLC_CLEAN_DIRTY,
    SLC_FLUSH,
    SLC_LOCK_HIT
  } slc_use_e;

  // SF state of one line: I, S(P), O(o, P) or U(u)
  typedef struct {
    lhn_sf_state_e state;
    logic [15:0]   holders;
    int            owner;
  } sf_t;

  // What the home does at the lookup of a request
  typedef struct {
    row_e            row;
    bit              error;
    lhn_resp_e       resp;
    bit              grant_known;
    lhn_cstate_e     grant;
    bit              snoop;
    lhn_snp_opcode_e snoop_opcode;
    logic [15:0]     targets;
    logic [15:0]     inv_targets;
    data_e           data;
    bit              via_buffer;
    bit              wait_ack;
    bit              complete;
    bit              complete_if_memory;
    slc_use_e        slc;
  } expect_t;

  function automatic logic [15:0] bit_of(int port);
    return (port < 16) ? (16'(1) << port) : 16'(0);
  endfunction

  // ---------------------------------------------------------------------------
  // Row of a request
  // ---------------------------------------------------------------------------

  function automatic row_e classify(lhn_opcode_e opcode, int requester, sf_t sf, bit slc_valid);
    bit holder;
    bit from_owner;
    holder = (requester < 16) && sf.holders[requester];
    from_owner = (requester < 16) && ((sf.state == SF_O) || (sf.state == SF_U)) &&
                 (sf.owner == requester);
    case (opcode)
      OP_RD_SHARED: begin
        if (holder) return ROW_R10;
        case (sf.state)
          SF_I: return ROW_R1;
          SF_S: return ROW_R2;
          SF_O: return ROW_R3;
          default: return ROW_R4;
        endcase
      end
      OP_RD_UNIQUE: begin
        if (from_owner) return ROW_R10;
        case (sf.state)
          SF_I: return ROW_R5;
          SF_S: return ROW_R6;
          SF_O: return ((sf.holders & ~bit_of(requester)) == bit_of(sf.owner)) ? ROW_R7 : ROW_R8;
          default: return ROW_R9;
        endcase
      end
      OP_UPGRADE: begin
        if (!holder) return ROW_U5;
        case (sf.state)
          SF_S: return ROW_U1;
          SF_O: return (sf.owner == requester) ? ROW_U2 : ROW_U3;
          default: return ROW_U4;
        endcase
      end
      OP_WB_DIRTY, OP_WB_CLEAN, OP_EVICT: begin
        if (!holder) return ROW_E5;
        if ((sf.state == SF_O) && (sf.owner == requester)) begin
          return (opcode == OP_WB_DIRTY) ? ROW_E1 : ROW_E7;
        end
        if (sf.state != SF_U) return ROW_E6;
        if (opcode == OP_WB_DIRTY) return ROW_E1;
        if (opcode == OP_WB_CLEAN) return slc_valid ? ROW_E3 : ROW_E2;
        return ROW_E4;
      end
      OP_WR_UNIQUE_PTL: begin
        case (sf.state)
          SF_I: return ROW_W1;
          SF_S: return ROW_W2;
          SF_O: return ROW_W3;
          default: return ROW_W4;
        endcase
      end
      OP_WR_UNIQUE_FULL: return (sf.state == SF_I) ? ROW_W5 : ROW_W6;
      OP_ATOMIC: begin
        case (sf.state)
          SF_I: return ROW_A1;
          SF_S: return ROW_A2;
          SF_O: return ROW_A3;
          default: return ROW_A4;
        endcase
      end
      OP_READ_ONCE: begin
        case (sf.state)
          SF_O: return ROW_O2;
          SF_U: return ROW_O3;
          default: return ROW_O1;
        endcase
      end
      OP_BINV: begin
        case (sf.state)
          SF_I: return ROW_B0;
          SF_S: return ROW_B1;
          SF_O: return ROW_B2;
          default: return ROW_B3;
        endcase
      end
      OP_CLEAN: begin
        case (sf.state)
          SF_O: return ROW_C2;
          SF_U: return ROW_C3;
          default: return ROW_C1;
        endcase
      end
      default: begin
        case (sf.state)
          SF_O: return ROW_I2;
          SF_U: return ROW_I3;
          default: return ROW_I1;
        endcase
      end
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Expected lookup outcome of a row
  // ---------------------------------------------------------------------------

  function automatic expect_t expect_row(row_e row, int requester, sf_t sf, bit slc_valid,
                                         bit slc_dirty);
    expect_t        e;
    logic    [15:0] me;
    logic    [15:0] own;
    me                   = bit_of(requester);
    own                  = bit_of(sf.owner);
    e.row                = row;
    e.error              = 0;
    e.resp               = RESP_NONE;
    e.grant_known        = 0;
    e.grant              = CS_I;
    e.snoop              = 0;
    e.snoop_opcode       = SNP_INV;
    e.targets            = '0;
    e.inv_targets        = '0;
    e.data               = DATA_NONE;
    e.via_buffer         = 0;
    e.wait_ack           = 0;
    e.complete           = 0;
    e.complete_if_memory = 0;
    e.slc                = SLC_KEEP;
    case (row)
      ROW_R1, ROW_R2: begin
        e.resp = RESP_DATA;
        e.grant_known = 1;
        e.grant = (row == ROW_R1) ? CS_E : CS_S;
        e.data = DATA_HOME;
        e.wait_ack = 1;
        e.complete_if_memory = 1;
        e.slc = SLC_READ_HIT;
      end
      ROW_R3, ROW_R4: begin
        e.resp = RESP_DATA;
        e.grant_known = 1;
        e.grant = CS_S;
        e.snoop = 1;
        e.snoop_opcode = SNP_FWD_SHARED;
        e.targets = own;
        e.data = DATA_FORWARD;
        e.wait_ack = 1;
        e.complete = 1;
      end
      ROW_R5: begin
        e.resp = RESP_DATA;
        e.grant_known = 1;
        e.grant = (slc_valid && slc_dirty) ? CS_M : CS_E;
        e.data = DATA_HOME;
        e.wait_ack = 1;
        e.complete_if_memory = 1;
        e.slc = SLC_TAKE_HIT;
      end
      ROW_R6: begin
        e.resp = RESP_DATA;
        e.grant_known = 1;
        e.grant = (slc_valid && slc_dirty) ? CS_M : CS_E;
        e.targets = sf.holders & ~me;
        e.snoop = (e.targets != 0);
        e.snoop_opcode = SNP_INV;
        e.data = DATA_HOME;
        e.via_buffer = e.snoop;
        e.wait_ack = 1;
        e.complete_if_memory = 1;
        e.slc = SLC_TAKE_HIT;
      end
      ROW_R7: begin
        e.resp = RESP_DATA;
        e.grant_known = 1;
        e.grant = CS_M;
        e.snoop = 1;
        e.snoop_opcode = SNP_FWD_UNIQUE;
        e.targets = own;
        e.data = DATA_FORWARD;
        e.wait_ack = 1;
        e.complete = 1;
      end
      ROW_R8: begin
        e.resp = RESP_DATA;
        e.grant_known = 1;
        e.grant = CS_M;
        e.snoop = 1;
        e.snoop_opcode = SNP_INV_DATA;
        e.targets = own;
        e.inv_targets = sf.holders & ~own & ~me;
        e.data = DATA_SNOOP;
        e.wait_ack = 1;
      end
      ROW_R9: begin
        e.resp = RESP_DATA;
        e.snoop = 1;
        e.snoop_opcode = SNP_FWD_UNIQUE;
        e.targets = own;
        e.data = DATA_FORWARD;
        e.wait_ack = 1;
        e.complete = 1;
      end
      ROW_R10, ROW_U4, ROW_E7: begin
        e.error = 1;
        e.resp  = RESP_ERROR;
      end
      ROW_U1, ROW_U2, ROW_U3: begin
        e.resp = RESP_COMP;
        e.grant_known = 1;
        e.grant = (row == ROW_U1) ? CS_E : CS_M;
        e.targets = sf.holders & ~me;
        e.snoop = (e.targets != 0);
        e.snoop_opcode = SNP_INV;
        e.wait_ack = 1;
      end
      ROW_U5: begin
        e.resp = RESP_COMP_FAIL;
        e.wait_ack = 1;
      end
      ROW_E1: begin
        e.resp = RESP_WR_GO;
        e.slc  = SLC_WRITE_DIRTY;
      end
      ROW_E2: begin
        e.resp = RESP_WR_GO;
        e.slc  = SLC_WRITE_CLEAN;
      end
      ROW_E3, ROW_E4, ROW_E5, ROW_E6: begin
        e.resp = RESP_COMP;
      end
      ROW_W1, ROW_A1: begin
        e.resp = RESP_WR_GO;
        e.data = DATA_HOME;
        e.via_buffer = 1;
        e.slc = SLC_WRITE_DIRTY;
      end
      // Every row that snoops holders out of the line frees its SF way in the
      // completion pass, after every answer
      ROW_W2: begin
        e.resp = RESP_WR_GO;
        e.snoop = 1;
        e.snoop_opcode = SNP_INV;
        e.targets = sf.holders;
        e.data = DATA_HOME;
        e.via_buffer = 1;
        e.complete = 1;
        e.slc = SLC_WRITE_DIRTY;
      end
      ROW_A2: begin
        // The result is written in the last round, so the SLC way is taken by the completion
        e.resp = RESP_WR_GO;
        e.snoop = 1;
        e.snoop_opcode = SNP_INV;
        e.targets = sf.holders;
        e.data = DATA_HOME;
        e.via_buffer = 1;
        e.complete = 1;
        e.slc = SLC_LOCK_HIT;
      end
      ROW_W3: begin
        e.resp = RESP_WR_GO;
        e.snoop = 1;
        e.snoop_opcode = SNP_INV_DATA;
        e.targets = own;
        e.inv_targets = sf.holders & ~own;
        e.data = DATA_SNOOP;
        e.complete = 1;
        e.slc = SLC_WRITE_DIRTY;
      end
      ROW_W4: begin
        // u may answer without data, so the completion pass reads the base then and takes
        // the SLC way
        e.resp = RESP_WR_GO;
        e.snoop = 1;
        e.snoop_opcode = SNP_INV_DATA;
        e.targets = own;
        e.data = DATA_SNOOP;
        e.complete = 1;
        e.slc = SLC_LOCK_HIT;
      end
      ROW_A3, ROW_A4: begin
        // The completion pass reads the base if the owner had none and takes the SLC way
        e.resp = RESP_WR_GO;
        e.snoop = 1;
        e.snoop_opcode = SNP_INV_DATA;
        e.targets = own;
        e.inv_targets = sf.holders & ~own;
        e.data = DATA_SNOOP;
        e.complete = 1;
        e.slc = SLC_LOCK_HIT;
      end
      ROW_W5: begin
        e.resp = RESP_WR_GO;
        e.slc  = SLC_WRITE_DIRTY;
      end
      ROW_W6: begin
        e.resp = RESP_WR_GO;
        e.snoop = 1;
        e.snoop_opcode = SNP_INV;
        e.targets = sf.holders;
        e.complete = 1;
        e.slc = SLC_WRITE_DIRTY;
      end
      ROW_O1: begin
        e.resp = RESP_DATA;
        e.grant_known = 1;
        e.grant = CS_I;
        e.data = DATA_HOME;
        e.slc = SLC_READ_HIT;
      end
      ROW_O2, ROW_O3: begin
        e.resp = RESP_DATA;
        e.grant_known = 1;
        e.grant = CS_I;
        e.snoop = 1;
        e.snoop_opcode = SNP_ONCE;
        e.targets = own;
        e.data = DATA_SNOOP;
        e.complete = 1;
      end
      ROW_B0: begin
      end
      ROW_B1: begin
        e.snoop = 1;
        e.snoop_opcode = SNP_INV;
        e.targets = sf.holders;
        e.complete = 1;
      end
      ROW_B2, ROW_B3, ROW_I2, ROW_I3: begin
        e.snoop = 1;
        e.snoop_opcode = SNP_INV_DATA;
        e.targets = own;
        e.inv_targets = sf.holders & ~own;
        e.data = DATA_SNOOP;
        e.complete = 1;
        e.slc = SLC_LOCK_HIT;
      end
      ROW_C1: begin
        e.slc = SLC_CLEAN_DIRTY;
      end
      ROW_C2, ROW_C3: begin
        e.snoop = 1;
        e.snoop_opcode = SNP_CLEAN;
        e.targets = own;
        e.data = DATA_SNOOP;
        e.complete = 1;
        e.slc = SLC_LOCK_HIT;
      end
      ROW_I1: begin
        // With holders the SLC copy is flushed by the completion, after the INVs
        e.targets = sf.holders;
        e.snoop = (e.targets != 0);
        e.snoop_opcode = SNP_INV;
        e.complete = e.snoop;
        e.slc = e.snoop ? SLC_LOCK_HIT : SLC_FLUSH;
      end
      default: begin
      end
    endcase
    return e;
  endfunction

  // ---------------------------------------------------------------------------
  // SF after a row
  // ---------------------------------------------------------------------------

  function automatic sf_t sf_unique(int holder);
    sf_t sf;
    sf.state   = SF_U;
    sf.holders = bit_of(holder);
    sf.owner   = holder;
    return sf;
  endfunction

  function automatic sf_t sf_empty();
    sf_t sf;
    sf.state   = SF_I;
    sf.holders = '0;
    sf.owner   = 0;
    return sf;
  endfunction

  // "R removed": S with no holder becomes I, O whose owner leaves becomes S, U becomes I
  function automatic sf_t sf_remove(sf_t sf, int port);
    sf_t next;
    next         = sf;
    next.holders = sf.holders & ~bit_of(port);
    if (next.holders == 0) return sf_empty();
    if ((sf.state != SF_S) && (sf.owner == port)) begin
      next.state = SF_S;
      next.owner = 0;
    end
    return next;
  endfunction

  // A snooped holder that answered without data: its SF state follows its reported state
  function automatic sf_t sf_follow(sf_t sf, lhn_cstate_e reported);
    sf_t next;
    next = sf;
    case (reported)
      CS_I: begin
        next.holders = sf.holders & ~bit_of(sf.owner);
        next.state   = SF_S;
        next.owner   = 0;
        if (next.holders == 0) return sf_empty();
      end
      CS_S: begin
        next.state = SF_S;
        next.owner = 0;
      end
      CS_O: next.state = SF_O;
      default: begin
        if (sf.holders == bit_of(sf.owner)) next.state = SF_U;
      end
    endcase
    return next;
  endfunction

  // ---------------------------------------------------------------------------
  // Requester side of a snoop
  // ---------------------------------------------------------------------------

  typedef struct {
    lhn_cstate_e next;
    bit          data_home;
    bit          forwarded;
    bit          dirty;
  } snoop_answer_t;

  function automatic snoop_answer_t answer(lhn_snp_opcode_e opcode, lhn_cstate_e state);
    snoop_answer_t a;
    a.next      = state;
    a.data_home = 0;
    a.forwarded = 0;
    a.dirty     = (state == CS_M) || (state == CS_O);
    case (opcode)
      SNP_FWD_SHARED: begin
        a.forwarded = 1;
        a.next      = (state == CS_E) ? CS_S : CS_O;
      end
      SNP_FWD_UNIQUE: begin
        a.forwarded = 1;
        a.next      = CS_I;
      end
      SNP_INV: begin
        a.next  = CS_I;
        a.dirty = 0;
      end
      SNP_INV_DATA: begin
        a.data_home = a.dirty;
        a.next      = CS_I;
      end
      SNP_ONCE: begin
        a.data_home = 1;
      end
      default: begin
        a.data_home = a.dirty;
        a.next      = (state == CS_M) ? CS_E : (state == CS_O) ? CS_S : state;
      end
    endcase
    return a;
  endfunction

  // ---------------------------------------------------------------------------
  // Hsiao columns, built here apart from the design's library
  // ---------------------------------------------------------------------------

  // Column of data bit index: the index-th 7-bit value of odd weight three or more,
  // by weight and then by value
  function automatic logic [6:0] code_column(int index);
    int found;
    found = 0;
    for (int weight = 3; weight <= 7; weight += 2) begin
      for (int value = 0; value < 128; value++) begin
        if ($countones(value) == weight) begin
          if (found == index) return 7'(value);
          found++;
        end
      end
    end
    return '0;
  endfunction

endpackage
