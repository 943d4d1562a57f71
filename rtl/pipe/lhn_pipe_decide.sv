// -----------------------------------------------------------------------------
// lhn_pipe_decide.sv
// P3 decision: table row, ways, victims and actions
// -----------------------------------------------------------------------------

module lhn_pipe_decide
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    // The transaction ID and buffer state are not needed to decide, and the
    // correction flags and syndromes go to the pipeline's ECC records
    /* verilator lint_off UNUSEDSIGNAL */
    input  lhn_pass_t                                pass_p3,
    input  lhn_pipe_ecc_view_t                       sf_view_p3,
    input  lhn_pipe_ecc_view_t                       tag_view_p3,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lhn_sf_entry_t      [        SF_WAYS-1:0] sf_entry_p3,
    input  lhn_slc_tag_t       [       SLC_WAYS-1:0] tag_entry_p3,
    input  logic               [       SLC_WAYS-1:0] tag_dirty_p3,
    input  lhn_lock_mask_t                           lock_p3,
    input  logic               [     PLRU_WIDTH-1:0] plru_p3,
    input  logic               [   SF_WAY_WIDTH-1:0] victim_way_p3,
    input  logic               [LINE_ADDR_WIDTH-1:0] victim_line_p3,
    input  logic                                     victim_p3,
    input  lhn_sf_state_e                            lookup_state_p3,
    output lhn_pipe_action_t                         action_p3,
    output lhn_pass_result_t                         result_p3
);

  // ---------------------------------------------------------------------------
  // Lookup of the pass's line
  // ---------------------------------------------------------------------------

  logic          [NUM_REQ_PORTS-1:0] requester_bit;
  logic          [      SF_WAYS-1:0] sf_hit_vector;
  logic                              sf_hit;
  logic          [ SF_WAY_WIDTH-1:0] sf_hit_way;
  lhn_sf_entry_t                     sf_current;
  lhn_sf_state_e                     sf_state;
  logic          [NUM_REQ_PORTS-1:0] presence;
  logic          [NUM_REQ_PORTS-1:0] owner_mask;
  logic                              requester_holder;
  logic                              requester_owner;
  logic                              owner_sole_other;
  logic          [     SLC_WAYS-1:0] slc_hit_vector;
  logic                              slc_hit;
  logic          [SLC_WAY_WIDTH-1:0] slc_hit_way;
  logic                              slc_hit_dirty;
  lhn_pipe_row_t                     row;

  assign requester_bit = port_bit(pass_p3.src_port);

  assign sf_hit_vector = sf_view_p3.hit & ~sf_view_p3.uncorrectable;
  assign sf_hit = |sf_hit_vector;
  assign sf_hit_way = first_way(sf_hit_vector);
  assign sf_current = sf_entry_p3[sf_hit_way];
  assign sf_state = sf_hit ? sf_current.state : SF_I;
  assign presence = sf_hit ? sf_current.presence : '0;
  assign owner_mask = owner_bit(sf_current.owner);

  assign requester_holder = |(presence & requester_bit);
  assign requester_owner  = ((sf_state == SF_O) || (sf_state == SF_U)) &&
                            |(owner_mask & requester_bit);
  assign owner_sole_other = (presence & ~requester_bit) == owner_mask;

  assign slc_hit_vector = tag_view_p3.hit & ~tag_view_p3.uncorrectable;
  assign slc_hit = |slc_hit_vector;
  assign slc_hit_way = first_way(slc_hit_vector);
  assign slc_hit_dirty = tag_dirty_p3[slc_hit_way];

  lhn_pipe_table u_table (
      .kind            (pass_p3.kind),
      .opcode          (pass_p3.opcode),
      .sf_state        (sf_state),
      .lookup_sf_state (lookup_state_p3),
      .requester_holder(requester_holder),
      .requester_owner (requester_owner),
      .owner_sole_other(owner_sole_other),
      .mem_err         (pass_p3.mem_err),
      .snoop           (pass_p3.snoop),
      .row             (row)
  );

  // ---------------------------------------------------------------------------
  // Free ways and victims
  // ---------------------------------------------------------------------------

  logic [        SF_WAYS-1:0] sf_free_mask;
  logic                       sf_free;
  logic [   SF_WAY_WIDTH-1:0] sf_free_way;
  logic [       SLC_WAYS-1:0] slc_free_mask;
  logic [       SLC_WAYS-1:0] slc_unlocked;
  logic                       slc_has_way;
  logic [  SLC_WAY_WIDTH-1:0] slc_plru_way;
  logic [  SLC_WAY_WIDTH-1:0] slc_victim_way;
  logic                       slc_victim_dirty;
  logic [LINE_ADDR_WIDTH-1:0] slc_victim_line;

  // A way found uncorrectable is invalidated in this pass and taken from the
  // next pass on, so a pass that replays never writes it with a new entry
  assign sf_free_mask     = ~sf_view_p3.valid & ~sf_view_p3.uncorrectable & ~lock_p3.sf_lock;
  assign sf_free          = |sf_free_mask;
  assign sf_free_way      = first_way(sf_free_mask);

  // First invalid unlocked way, otherwise the pseudo-LRU choice among unlocked ways
  assign slc_free_mask    = ~tag_view_p3.valid & ~tag_view_p3.uncorrectable & ~lock_p3.slc_lock;
  assign slc_unlocked     = ~lock_p3.slc_lock & ~tag_view_p3.uncorrectable;
  assign slc_has_way      = |slc_unlocked;
  assign slc_plru_way     = plru_victim(plru_p3, slc_unlocked);
  assign slc_victim_way   = (|slc_free_mask) ? first_way(slc_free_mask) : slc_plru_way;
  assign slc_victim_dirty = tag_dirty_p3[slc_victim_way];
  assign slc_victim_line  = {tag_entry_p3[slc_victim_way].tag, slc_set_of(pass_p3.line_addr)};

  // ---------------------------------------------------------------------------
  // Snoop filter update
  // ---------------------------------------------------------------------------

  lhn_sf_entry_t sf_unique;
  lhn_sf_entry_t sf_next;
  logic          sf_write;
  logic          sf_allocate;
  logic          sf_wait;
  logic          sf_victim;

  always_comb begin
    sf_unique          = '0;
    sf_unique.state    = SF_U;
    sf_unique.presence = requester_bit;
    sf_unique.owner    = pass_p3.src_port[REQ_ID_WIDTH-1:0];
    sf_unique.tag      = sf_tag_of(pass_p3.line_addr);
  end

  always_comb begin
    sf_next     = sf_current;
    sf_write    = 1'b0;
    sf_allocate = 1'b0;
    sf_wait     = 1'b0;
    sf_victim   = 1'b0;
    case (row.sf)
      SF_KEEP: begin
      end
      SF_ALLOCATE: begin
        if (sf_free) begin
          sf_next     = sf_unique;
          sf_write    = 1'b1;
          sf_allocate = 1'b1;
        end else if (victim_p3) begin
          sf_victim = 1'b1;
        end else begin
          // Wait for the reserved way's back-invalidation, or for any way of the set to unlock
          sf_wait = 1'b1;
        end
      end
      SF_ADD: begin
        sf_next.presence = sf_current.presence | requester_bit;
        sf_write         = sf_hit;
      end
      SF_UNIQUE: begin
        sf_next  = sf_unique;
        sf_write = sf_hit;
      end
      SF_REMOVE: begin
        sf_next.presence = sf_current.presence & ~requester_bit;
        if (sf_next.presence == '0) begin
          sf_next = '0;
        end else if ((sf_current.state != SF_S) && |(owner_mask & requester_bit)) begin
          sf_next.state = SF_S;
          sf_next.owner = '0;
        end
        sf_write = sf_hit;
      end
      SF_INVALIDATE: begin
        sf_next  = '0;
        sf_write = sf_hit;
      end
      SF_DEMOTE_OWNER: begin
        sf_next.state = SF_S;
        sf_next.owner = '0;
        sf_write      = sf_hit;
      end
      SF_FWD_SHARED_DONE: begin
        // The holder reports O when it had the line in M or O
        sf_next.presence = sf_current.presence | requester_bit;
        if (pass_p3.snoop.owner_state == CS_O) begin
          sf_next.state = SF_O;
        end else begin
          sf_next.state = SF_S;
          sf_next.owner = '0;
        end
        sf_write = sf_hit;
      end
      SF_FOLLOW_HOLDER: begin
        case (pass_p3.snoop.owner_state)
          CS_I: begin
            sf_next.presence = sf_current.presence & ~owner_mask;
            sf_next.state    = SF_S;
            sf_next.owner    = '0;
            if (sf_next.presence == '0) begin
              sf_next = '0;
            end
          end
          CS_S: begin
            sf_next.state = SF_S;
            sf_next.owner = '0;
          end
          CS_O: begin
            sf_next.state = SF_O;
          end
          CS_E, CS_M: begin
            if (sf_current.presence == owner_mask) begin
              sf_next.state = SF_U;
            end
          end
          default: begin
          end
        endcase
        sf_write = sf_hit;
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Snoops and data
  // ---------------------------------------------------------------------------

  logic                                snoop;
  lhn_snp_opcode_e                     snoop_opcode;
  logic            [NUM_REQ_PORTS-1:0] snoop_targets;
  logic            [NUM_REQ_PORTS-1:0] snoop_inv_targets;
  logic                                to_buffer;

  always_comb begin
    snoop_opcode      = SNP_INV;
    snoop_targets     = '0;
    snoop_inv_targets = '0;
    case (row.snoop)
      SNOOP_OWNER: begin
        snoop_opcode  = row.snoop_opcode;
        snoop_targets = owner_mask;
      end
      SNOOP_INV_OTHERS: begin
        snoop_targets = presence & ~requester_bit;
      end
      SNOOP_INV_ALL: begin
        snoop_targets = presence;
      end
      SNOOP_INV_DATA_OTHERS: begin
        snoop_opcode      = SNP_INV_DATA;
        snoop_targets     = owner_mask;
        snoop_inv_targets = presence & ~owner_mask & ~requester_bit;
      end
      SNOOP_INV_DATA_ALL: begin
        snoop_opcode      = SNP_INV_DATA;
        snoop_targets     = owner_mask;
        snoop_inv_targets = presence & ~owner_mask;
      end
      default: begin
      end
    endcase
  end

  assign snoop = |{snoop_targets, snoop_inv_targets};

  // Read data goes straight to the requester unless snoops must be answered
  // first or the data is a write's base
  assign to_buffer = (row.resp != RESP_DATA) || snoop;

  // ---------------------------------------------------------------------------
  // SLC update and actions
  // ---------------------------------------------------------------------------

  lhn_slc_tag_t                         tag_next;
  logic                                 tag_write;
  logic                                 tag_allocate;
  logic           [  SLC_WAY_WIDTH-1:0] tag_way;
  logic                                 plru_write;
  logic           [  SLC_WAY_WIDTH-1:0] plru_way;
  logic                                 slc_used;
  logic           [  SLC_WAY_WIDTH-1:0] slc_used_way;
  logic                                 slc_fill;
  logic                                 mem_write;
  logic                                 da_read;
  lhn_data_dest_e                       da_dest;
  logic           [  SLC_WAY_WIDTH-1:0] da_way;
  logic                                 mem_read;
  logic                                 wbb_alloc;
  logic           [LINE_ADDR_WIDTH-1:0] wbb_line;
  lhn_resp_e                            resp;
  lhn_data_src_e                        data_src;
  lhn_slc_tag_t                         tag_line;

  always_comb begin
    tag_line       = '0;
    tag_line.valid = 1'b1;
    tag_line.tag   = slc_tag_of(pass_p3.line_addr);
  end

  always_comb begin
    tag_next     = tag_entry_p3[slc_hit_way];
    tag_write    = 1'b0;
    tag_allocate = 1'b0;
    tag_way      = slc_hit_way;
    plru_write   = 1'b0;
    plru_way     = slc_hit_way;
    slc_used     = 1'b0;
    slc_used_way = slc_hit_way;
    slc_fill     = 1'b0;
    mem_write    = row.mem_write;
    da_read      = 1'b0;
    da_dest      = DEST_WBB;
    da_way       = slc_hit_way;
    mem_read     = 1'b0;
    wbb_alloc    = 1'b0;
    wbb_line     = pass_p3.line_addr;
    resp         = row.resp;
    data_src     = SRC_NONE;

    case (row.slc)
      SLC_NONE: begin
      end
      SLC_READ: begin
        slc_used   = slc_hit;
        plru_write = slc_hit;
      end
      SLC_TAKE: begin
        slc_used  = slc_hit;
        tag_next  = '0;
        tag_write = slc_hit;
      end
      SLC_FILL_DIRTY, SLC_FILL_CLEAN: begin
        if (slc_hit) begin
          // E3 answers COMP and leaves the hit way alone
          if (row.slc == SLC_FILL_DIRTY) begin
            tag_next       = tag_line;
            tag_next.dirty = 1'b1;
            tag_write      = 1'b1;
            plru_write     = 1'b1;
            slc_used       = 1'b1;
            slc_fill       = 1'b1;
          end else begin
            resp = RESP_COMP;
          end
        end else if (slc_has_way) begin
          // The victim leaves in this pass, and a dirty one is read into its write-back slot
          tag_next       = tag_line;
          tag_next.dirty = (row.slc == SLC_FILL_DIRTY);
          tag_write      = 1'b1;
          tag_allocate   = 1'b1;
          tag_way        = slc_victim_way;
          plru_write     = 1'b1;
          plru_way       = slc_victim_way;
          slc_used       = 1'b1;
          slc_used_way   = slc_victim_way;
          slc_fill       = 1'b1;
          if (slc_victim_dirty) begin
            wbb_alloc = 1'b1;
            wbb_line  = slc_victim_line;
            da_read   = 1'b1;
            da_way    = slc_victim_way;
          end
        end else if (row.slc == SLC_FILL_DIRTY) begin
          // Every way is locked, so the line bypasses the SLC
          mem_write = 1'b1;
        end else begin
          resp = RESP_COMP;
        end
      end
      SLC_WRITEBACK, SLC_WRITEBACK_INV: begin
        slc_used = slc_hit;
        if (row.slc == SLC_WRITEBACK_INV) begin
          tag_next  = '0;
          tag_write = slc_hit;
        end else begin
          tag_next.dirty = 1'b0;
          tag_write      = slc_hit && slc_hit_dirty;
        end
        if (slc_hit && slc_hit_dirty) begin
          wbb_alloc = 1'b1;
          da_read   = 1'b1;
        end
      end
      SLC_INVALIDATE: begin
        slc_used  = slc_hit;
        tag_next  = '0;
        tag_write = slc_hit;
      end
      SLC_HOLD: begin
        // The completion pass works on the hit way, so the lookup locks it now
        slc_used = slc_hit;
      end
      default: begin
      end
    endcase

    case (row.data)
      DATA_BASE: begin
        if (slc_hit) begin
          da_read  = 1'b1;
          da_dest  = to_buffer ? DEST_BUF : DEST_PORT;
          da_way   = slc_hit_way;
          slc_used = 1'b1;
          data_src = SRC_SLC;
        end else begin
          mem_read = 1'b1;
          data_src = SRC_MEM;
        end
      end
      DATA_SNOOP: begin
        data_src = SRC_SNOOP;
      end
      DATA_FWD: begin
        data_src = SRC_FWD;
      end
      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Replay, action record and result
  // ---------------------------------------------------------------------------

  logic replay;

  assign replay = sf_wait || sf_victim;

  always_comb begin
    action_p3                   = '0;
    action_p3.sf_write          = sf_write && !replay;
    action_p3.sf_allocate       = sf_allocate && !replay;
    action_p3.sf_way            = sf_allocate ? sf_free_way : sf_hit_way;
    action_p3.sf_entry          = sf_next;
    action_p3.tag_write         = tag_write && !replay;
    action_p3.tag_allocate      = tag_allocate && !replay;
    action_p3.tag_way           = tag_way;
    action_p3.tag_entry         = tag_next;
    action_p3.plru_write        = plru_write && !replay;
    action_p3.plru              = plru_touch(plru_p3, plru_way);
    action_p3.snoop             = snoop && !replay;
    action_p3.snoop_opcode      = snoop_opcode;
    action_p3.snoop_targets     = snoop_targets;
    action_p3.snoop_inv_targets = snoop_inv_targets;
    action_p3.da_read           = da_read && !replay;
    action_p3.da_dest           = da_dest;
    action_p3.da_way            = da_way;
    action_p3.mem_read          = mem_read && !replay;
    action_p3.mem_dest          = to_buffer ? DEST_BUF : DEST_PORT;
    action_p3.wbb_alloc         = wbb_alloc && !replay;
    action_p3.wbb_line          = wbb_line;
    action_p3.binv              = sf_victim;
    action_p3.binv_way          = victim_way_p3;
    action_p3.binv_line         = victim_line_p3;
  end

  always_comb begin
    result_p3             = '0;
    result_p3.kind        = pass_p3.kind;
    result_p3.entry       = pass_p3.entry;
    result_p3.slc_hit     = slc_hit;
    result_p3.slc_dirty   = slc_hit && slc_hit_dirty;
    result_p3.sf_state    = sf_state;
    result_p3.sf_presence = presence;
    result_p3.sf_owner    = sf_hit ? sf_current.owner : '0;
    if (replay) begin
      // A replay keeps the ways the entry has recorded so far
      result_p3.replay        = 1'b1;
      result_p3.wake          = WAKE_SF_WAY;
      result_p3.sf_way_valid  = pass_p3.sf_way_valid;
      result_p3.sf_way        = pass_p3.sf_way;
      result_p3.slc_way_valid = pass_p3.slc_way_valid;
      result_p3.slc_way       = pass_p3.slc_way;
    end else begin
      result_p3.sf_way_valid  = sf_hit || sf_allocate;
      result_p3.sf_way        = sf_allocate ? sf_free_way : sf_hit_way;
      result_p3.slc_way_valid = slc_used;
      result_p3.slc_way       = slc_used_way;
      result_p3.snoop_sent    = snoop;
      result_p3.data_src      = data_src;
      case (row.grant)
        GRANT_S:      result_p3.grant = CS_S;
        GRANT_E:      result_p3.grant = CS_E;
        GRANT_M:      result_p3.grant = CS_M;
        GRANT_BY_SLC: result_p3.grant = (slc_hit && slc_hit_dirty) ? CS_M : CS_E;
        default:      result_p3.grant = CS_I;
      endcase
      result_p3.resp = resp;
      result_p3.wait_ack = row.wait_ack;
      result_p3.slc_fill = slc_fill;
      result_p3.mem_write = mem_write;
      result_p3.need_complete = (row.complete == COMPLETE_YES) ||
                                ((row.complete == COMPLETE_IF_MEMORY) && mem_read);
      result_p3.protocol_err = row.protocol_err;
    end
  end

endmodule
