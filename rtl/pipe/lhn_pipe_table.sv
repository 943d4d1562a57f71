// -----------------------------------------------------------------------------
// lhn_pipe_table.sv
// Decision and completion tables of the slice pipeline
// -----------------------------------------------------------------------------

module lhn_pipe_table
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input  lhn_pass_kind_e  kind,
    input  lhn_opcode_e     opcode,
    input  lhn_sf_state_e   sf_state,
    input  lhn_sf_state_e   lookup_sf_state,
    input  logic            requester_holder,
    input  logic            requester_owner,
    input  logic            owner_sole_other,
    input  logic            mem_err,
    // The holder's reported state and vector are used outside the table
    /* verilator lint_off UNUSEDSIGNAL */
    input  lhn_snp_result_t snoop,
    /* verilator lint_on UNUSEDSIGNAL */
    output lhn_pipe_row_t   row
);

  lhn_pipe_row_t lookup_row;
  lhn_pipe_row_t complete_row;

  // ---------------------------------------------------------------------------
  // Decision table
  // ---------------------------------------------------------------------------

  // A row that snoops holders out of the line leaves its SF way valid, and its
  // completion pass frees the way after every answer. A claiming lookup would
  // otherwise take the way while holders still have the line.

  always_comb begin
    lookup_row = ROW_NONE;
    case (opcode)

      // Shared read
      OP_RD_SHARED: begin
        lookup_row.wait_ack = 1'b1;
        lookup_row.resp     = RESP_DATA;
        if (requester_holder) begin
          // R10, a shared read from any holder
          lookup_row.protocol_err = 1'b1;
          lookup_row.resp         = RESP_ERROR;
          lookup_row.wait_ack     = 1'b0;
        end else begin
          case (sf_state)
            SF_I: begin
              // R1
              lookup_row.grant    = GRANT_E;
              lookup_row.data     = DATA_BASE;
              lookup_row.sf       = SF_ALLOCATE;
              lookup_row.slc      = SLC_READ;
              lookup_row.complete = COMPLETE_IF_MEMORY;
            end
            SF_S: begin
              // R2
              lookup_row.grant    = GRANT_S;
              lookup_row.data     = DATA_BASE;
              lookup_row.sf       = SF_ADD;
              lookup_row.slc      = SLC_READ;
              lookup_row.complete = COMPLETE_IF_MEMORY;
            end
            SF_O, SF_U: begin
              // R3, R4
              lookup_row.grant        = GRANT_S;
              lookup_row.snoop        = SNOOP_OWNER;
              lookup_row.snoop_opcode = SNP_FWD_SHARED;
              lookup_row.data         = DATA_FWD;
              lookup_row.complete     = COMPLETE_YES;
            end
          endcase
        end
      end

      // Unique read
      OP_RD_UNIQUE: begin
        lookup_row.wait_ack = 1'b1;
        lookup_row.resp     = RESP_DATA;
        if (requester_owner) begin
          // R10
          lookup_row.protocol_err = 1'b1;
          lookup_row.resp         = RESP_ERROR;
          lookup_row.wait_ack     = 1'b0;
        end else begin
          case (sf_state)
            SF_I: begin
              // R5
              lookup_row.grant    = GRANT_BY_SLC;
              lookup_row.data     = DATA_BASE;
              lookup_row.sf       = SF_ALLOCATE;
              lookup_row.slc      = SLC_TAKE;
              lookup_row.complete = COMPLETE_IF_MEMORY;
            end
            SF_S: begin
              // R6
              lookup_row.grant    = GRANT_BY_SLC;
              lookup_row.snoop    = SNOOP_INV_OTHERS;
              lookup_row.data     = DATA_BASE;
              lookup_row.sf       = SF_UNIQUE;
              lookup_row.slc      = SLC_TAKE;
              lookup_row.complete = COMPLETE_IF_MEMORY;
            end
            SF_O: begin
              if (owner_sole_other) begin
                // R7
                lookup_row.grant        = GRANT_M;
                lookup_row.snoop        = SNOOP_OWNER;
                lookup_row.snoop_opcode = SNP_FWD_UNIQUE;
                lookup_row.data         = DATA_FWD;
                lookup_row.complete     = COMPLETE_YES;
              end else begin
                // R8
                lookup_row.grant = GRANT_M;
                lookup_row.snoop = SNOOP_INV_DATA_OTHERS;
                lookup_row.data  = DATA_SNOOP;
                lookup_row.sf    = SF_UNIQUE;
              end
            end
            SF_U: begin
              // R9, the owner chooses E or M
              lookup_row.grant        = GRANT_E;
              lookup_row.snoop        = SNOOP_OWNER;
              lookup_row.snoop_opcode = SNP_FWD_UNIQUE;
              lookup_row.data         = DATA_FWD;
              lookup_row.complete     = COMPLETE_YES;
            end
          endcase
        end
      end

      // Upgrade
      OP_UPGRADE: begin
        lookup_row.wait_ack = 1'b1;
        if (!requester_holder) begin
          // U5
          lookup_row.resp = RESP_COMP_FAIL;
        end else begin
          lookup_row.resp = RESP_COMP;
          case (sf_state)
            SF_S: begin
              // U1
              lookup_row.grant = GRANT_E;
              lookup_row.snoop = SNOOP_INV_OTHERS;
              lookup_row.sf    = SF_UNIQUE;
            end
            SF_O: begin
              // U2, U3
              lookup_row.grant = GRANT_M;
              lookup_row.snoop = SNOOP_INV_OTHERS;
              lookup_row.sf    = SF_UNIQUE;
            end
            SF_U: begin
              // U4, a protocol error
              lookup_row.protocol_err = 1'b1;
              lookup_row.resp         = RESP_ERROR;
              lookup_row.wait_ack     = 1'b0;
            end
            SF_I: begin
              // U5
              lookup_row.resp = RESP_COMP_FAIL;
            end
          endcase
        end
      end

      // Evictions
      OP_WB_DIRTY, OP_WB_CLEAN, OP_EVICT: begin
        lookup_row.sf = SF_REMOVE;
        if (!requester_holder) begin
          // E5
          lookup_row.resp = RESP_COMP;
          lookup_row.sf   = SF_KEEP;
        end else if (sf_state == SF_U) begin
          case (opcode)
            OP_WB_DIRTY: begin
              // E1
              lookup_row.resp = RESP_WR_GO;
              lookup_row.slc  = SLC_FILL_DIRTY;
            end
            OP_WB_CLEAN: begin
              // E2, E3 on an SLC hit
              lookup_row.resp = RESP_WR_GO;
              lookup_row.slc  = SLC_FILL_CLEAN;
            end
            default: begin
              // E4
              lookup_row.resp = RESP_COMP;
            end
          endcase
        end else if (requester_owner && (opcode == OP_WB_DIRTY)) begin
          // E1
          lookup_row.resp = RESP_WR_GO;
          lookup_row.slc  = SLC_FILL_DIRTY;
        end else if (requester_owner) begin
          // E7, a clean eviction from the owner is a protocol error and keeps the owner
          lookup_row.protocol_err = 1'b1;
          lookup_row.resp         = RESP_ERROR;
          lookup_row.sf           = SF_KEEP;
        end else begin
          // E6
          lookup_row.resp = RESP_COMP;
        end
      end

      // Partial writes
      OP_WR_UNIQUE_PTL: begin
        lookup_row.resp = RESP_WR_GO;
        lookup_row.slc  = SLC_FILL_DIRTY;
        case (sf_state)
          SF_I: begin
            // W1
            lookup_row.data = DATA_BASE;
          end
          SF_S: begin
            // W2
            lookup_row.snoop    = SNOOP_INV_ALL;
            lookup_row.data     = DATA_BASE;
            lookup_row.complete = COMPLETE_YES;
          end
          SF_O: begin
            // W3, an O owner always returns its dirty data
            lookup_row.snoop    = SNOOP_INV_DATA_ALL;
            lookup_row.data     = DATA_SNOOP;
            lookup_row.complete = COMPLETE_YES;
          end
          SF_U: begin
            // W4: u may answer without data, so the SLC way and any base read wait for
            // the completion pass, as in A4
            lookup_row.snoop    = SNOOP_INV_DATA_ALL;
            lookup_row.data     = DATA_SNOOP;
            lookup_row.slc      = SLC_HOLD;
            lookup_row.complete = COMPLETE_YES;
          end
        endcase
      end

      // Atomics
      OP_ATOMIC: begin
        lookup_row.resp = RESP_WR_GO;
        case (sf_state)
          SF_I: begin
            // A1
            lookup_row.data = DATA_BASE;
            lookup_row.slc  = SLC_FILL_DIRTY;
          end
          SF_S: begin
            // A2: the result is written in the last round, so the SLC way waits for the
            // completion pass
            lookup_row.snoop    = SNOOP_INV_ALL;
            lookup_row.data     = DATA_BASE;
            lookup_row.slc      = SLC_HOLD;
            lookup_row.complete = COMPLETE_YES;
          end
          default: begin
            // A3, A4: the owner's answer decides the base, so the SLC way and any base
            // read wait for the completion pass
            lookup_row.snoop    = SNOOP_INV_DATA_ALL;
            lookup_row.data     = DATA_SNOOP;
            lookup_row.slc      = SLC_HOLD;
            lookup_row.complete = COMPLETE_YES;
          end
        endcase
      end

      // Full-line write
      OP_WR_UNIQUE_FULL: begin
        lookup_row.resp = RESP_WR_GO;
        lookup_row.slc  = SLC_FILL_DIRTY;
        if (sf_state == SF_I) begin
          // W5
        end else begin
          // W6
          lookup_row.snoop    = SNOOP_INV_ALL;
          lookup_row.complete = COMPLETE_YES;
        end
      end

      // Coherent read without caching
      OP_READ_ONCE: begin
        lookup_row.resp  = RESP_DATA;
        lookup_row.grant = GRANT_I;
        if ((sf_state == SF_O) || (sf_state == SF_U)) begin
          // O2, O3
          lookup_row.snoop        = SNOOP_OWNER;
          lookup_row.snoop_opcode = SNP_ONCE;
          lookup_row.data         = DATA_SNOOP;
          lookup_row.complete     = COMPLETE_YES;
        end else begin
          // O1
          lookup_row.data = DATA_BASE;
          lookup_row.slc  = SLC_READ;
        end
      end

      // Back-invalidation
      OP_BINV: begin
        case (sf_state)
          SF_S: begin
            // B1
            lookup_row.snoop    = SNOOP_INV_ALL;
            lookup_row.complete = COMPLETE_YES;
          end
          SF_O, SF_U: begin
            // B2, B3
            lookup_row.snoop    = SNOOP_INV_DATA_ALL;
            lookup_row.data     = DATA_SNOOP;
            lookup_row.slc      = SLC_HOLD;
            lookup_row.complete = COMPLETE_YES;
          end
          default: begin
            // B0
          end
        endcase
      end

      // Maintenance clean
      OP_CLEAN: begin
        case (sf_state)
          SF_O: begin
            // C2
            lookup_row.snoop        = SNOOP_OWNER;
            lookup_row.snoop_opcode = SNP_CLEAN;
            lookup_row.data         = DATA_SNOOP;
            lookup_row.sf           = SF_DEMOTE_OWNER;
            lookup_row.slc          = SLC_HOLD;
            lookup_row.complete     = COMPLETE_YES;
          end
          SF_U: begin
            // C3
            lookup_row.snoop        = SNOOP_OWNER;
            lookup_row.snoop_opcode = SNP_CLEAN;
            lookup_row.data         = DATA_SNOOP;
            lookup_row.slc          = SLC_HOLD;
            lookup_row.complete     = COMPLETE_YES;
          end
          default: begin
            // C1
            lookup_row.slc = SLC_WRITEBACK;
          end
        endcase
      end

      // Maintenance clean and invalidate
      OP_CLEAN_INV: begin
        case (sf_state)
          SF_O, SF_U: begin
            // I2, I3
            lookup_row.snoop    = SNOOP_INV_DATA_ALL;
            lookup_row.data     = DATA_SNOOP;
            lookup_row.slc      = SLC_HOLD;
            lookup_row.complete = COMPLETE_YES;
          end
          SF_S: begin
            // I1 (S)
            lookup_row.snoop    = SNOOP_INV_ALL;
            lookup_row.slc      = SLC_HOLD;
            lookup_row.complete = COMPLETE_YES;
          end
          default: begin
            // I1 (I)
            lookup_row.slc = SLC_WRITEBACK_INV;
          end
        endcase
      end

      default: begin
      end
    endcase
  end

  // ---------------------------------------------------------------------------
  // Completion table
  // ---------------------------------------------------------------------------

  always_comb begin
    complete_row = ROW_NONE;
    case (opcode)

      // Shared read
      OP_RD_SHARED: begin
        if (mem_err) begin
          // Memory error
          complete_row.sf = SF_REMOVE;
        end else if (snoop.protocol_err) begin
          // Failed forward
          complete_row.sf = SF_FOLLOW_HOLDER;
        end else if (snoop.forwarded) begin
          // R3, R4
          complete_row.sf = SF_FWD_SHARED_DONE;
        end
      end

      // Unique read
      OP_RD_UNIQUE: begin
        if (mem_err) begin
          // Memory error
          complete_row.sf = SF_REMOVE;
        end else if (snoop.protocol_err) begin
          // Failed forward
          complete_row.sf = SF_FOLLOW_HOLDER;
        end else if (snoop.forwarded) begin
          // R7, R9
          complete_row.sf = SF_UNIQUE;
        end
      end

      // Coherent read without caching. The snoop engine flags only forwards, so a
      // ONCE answered without data is known by its missing data.
      OP_READ_ONCE: begin
        if (snoop.protocol_err || !snoop.any_data) begin
          // Failed forward
          complete_row.sf = SF_FOLLOW_HOLDER;
        end else begin
          // O2, O3
        end
      end

      // Partial writes and atomics follow the state that their lookup found,
      // because an SF way lost to an uncorrectable error since then reads as I
      OP_WR_UNIQUE_PTL: begin
        complete_row.sf = SF_INVALIDATE;
        case (lookup_sf_state)
          SF_S, SF_O: begin
            // W2, W3
          end
          default: begin
            // W4: owner data, else the SLC copy or memory, then the write
            complete_row.slc = SLC_FILL_DIRTY;
            if (!snoop.any_data) begin
              complete_row.data = DATA_BASE;
            end
          end
        endcase
      end

      // Atomics
      OP_ATOMIC: begin
        complete_row.sf  = SF_INVALIDATE;
        complete_row.slc = SLC_FILL_DIRTY;
        case (lookup_sf_state)
          SF_S: begin
            // A2
          end
          default: begin
            // A3, A4
            if (!snoop.any_data) begin
              complete_row.data = DATA_BASE;
            end
          end
        endcase
      end

      // Full-line write
      OP_WR_UNIQUE_FULL: begin
        // W6
        complete_row.sf = SF_INVALIDATE;
      end

      // Back-invalidation
      OP_BINV: begin
        // B1, B2, B3
        complete_row.sf = SF_INVALIDATE;
        if (snoop.any_data) begin
          complete_row.slc = SLC_FILL_DIRTY;
        end
      end

      // Maintenance clean
      OP_CLEAN: begin
        // C2, C3
        if (snoop.any_data) begin
          complete_row.mem_write = 1'b1;
          complete_row.slc       = SLC_INVALIDATE;
        end else begin
          complete_row.slc = SLC_WRITEBACK;
        end
      end

      // Maintenance clean and invalidate
      OP_CLEAN_INV: begin
        // I1 (S), I2, I3
        complete_row.sf = SF_INVALIDATE;
        if (snoop.any_data) begin
          complete_row.mem_write = 1'b1;
          complete_row.slc       = SLC_INVALIDATE;
        end else begin
          complete_row.slc = SLC_WRITEBACK_INV;
        end
      end

      default: begin
      end
    endcase
  end

  // Walk passes take no table row
  always_comb begin
    case (kind)
      PASS_LOOKUP:   row = lookup_row;
      PASS_COMPLETE: row = complete_row;
      default:       row = ROW_NONE;
    endcase
  end

endmodule
