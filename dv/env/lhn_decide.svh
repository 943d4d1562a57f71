// -----------------------------------------------------------------------------
// lhn_decide.svh
// Line view and request outcome tables
// -----------------------------------------------------------------------------

// -----------------------------------------------------------------------------
// Line view
// -----------------------------------------------------------------------------

// What the SF records for a line, with the model's knowledge of each holder
class lhn_line_view;
  lhn_sf_state_e            sf;
  bit [NUM_REQ_PORTS-1:0]   pres;
  int                       owner;
  lhn_hview_e               hv[NUM_REQ_PORTS];
  lhn_slc_e                 slc;
  bit                       slc_sure;

  function new();
    sf       = SF_I;
    pres     = '0;
    owner    = 0;
    slc      = SLC_ABSENT;
    slc_sure = 1'b1;
    foreach (hv[p]) hv[p] = HV_I;
  endfunction

  function lhn_line_view copy();
    lhn_line_view other;
    other          = new();
    other.sf       = sf;
    other.pres     = pres;
    other.owner    = owner;
    other.slc      = slc;
    other.slc_sure = slc_sure;
    foreach (hv[p]) other.hv[p] = hv[p];
    return other;
  endfunction

  // Holder p leaves the line, by the eviction rules
  function void remove(int p);
    if (p < 0 || p >= NUM_REQ_PORTS || !pres[p]) return;
    pres[p] = 1'b0;
    hv[p]   = HV_I;
    if (pres == '0) begin
      sf = SF_I;
    end else if (sf == SF_O && owner == p) begin
      sf = SF_S;
    end else if (sf == SF_U) begin
      sf = SF_I;
    end
  endfunction

  // Every holder leaves
  function void clear();
    pres = '0;
    sf   = SF_I;
    foreach (hv[p]) hv[p] = HV_I;
  endfunction

  // Single holder p in E or M
  function void make_unique(int p, lhn_hview_e state);
    clear();
    sf      = SF_U;
    pres[p] = 1'b1;
    owner   = p;
    hv[p]   = state;
  endfunction

  function bit slc_present_sure();
    return slc_sure && slc != SLC_ABSENT;
  endfunction

  function bit slc_absent_sure();
    return slc_sure && slc == SLC_ABSENT;
  endfunction

  function string str();
    string text;
    text = $sformatf("%0s pres=%04h", sf.name(), pres);
    if (sf == SF_O || sf == SF_U) text = {text, $sformatf(" owner=%0d", owner)};
    text = {text, $sformatf(" slc=%0s%0s", slc.name(), slc_sure ? "" : "?")};
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Decision
// -----------------------------------------------------------------------------

// Expected outcome of one transaction on a line view
class lhn_decision;
  string                  row;
  bit [NUM_REQ_PORTS-1:0] snp_tgt;
  lhn_snp_opcode_e        snp_op[NUM_REQ_PORTS];
  bit [NUM_REQ_PORTS-1:0] snp_alt_ok;
  lhn_snp_opcode_e        snp_alt[NUM_REQ_PORTS];
  lhn_ans_e               ans;
  lhn_ans_e               ans_alt;
  bit                     ans_alt_ok;
  bit [7:0]               grant_ok;
  lhn_dsrc_e              dsrc;
  bit                     err;
  bit                     stale;

  function new();
    row        = "";
    snp_tgt    = '0;
    snp_alt_ok = '0;
    ans        = ANS_NONE;
    ans_alt    = ANS_NONE;
    ans_alt_ok = 1'b0;
    grant_ok   = '0;
    dsrc       = DSRC_NONE;
    err        = 1'b0;
    stale      = 1'b0;
    foreach (snp_op[p]) begin
      snp_op[p]  = SNP_INV;
      snp_alt[p] = SNP_INV;
    end
  endfunction

  function void snoop(int p, lhn_snp_opcode_e op);
    snp_tgt[p] = 1'b1;
    snp_op[p]  = op;
  endfunction

  function void snoop_all(bit [NUM_REQ_PORTS-1:0] targets, lhn_snp_opcode_e op);
    foreach (snp_op[p]) if (targets[p]) snoop(p, op);
  endfunction

  function void grant(lhn_cstate_e state);
    grant_ok[state] = 1'b1;
  endfunction

  function bit answer_ok(lhn_ans_e kind);
    return kind == ans || (ans_alt_ok && kind == ans_alt);
  endfunction

  function bit snoop_ok(int p, lhn_snp_opcode_e op);
    return snp_tgt[p] && (snp_op[p] == op || (snp_alt_ok[p] && snp_alt[p] == op));
  endfunction

  function string str();
    string text;
    text = $sformatf("row %0s answer %0s", row, ans.name());
    if (ans_alt_ok) text = {text, $sformatf(" or %0s", ans_alt.name())};
    if (grant_ok != 0) text = {text, $sformatf(" grant mask %05b", grant_ok[4:0])};
    foreach (snp_op[p]) begin
      if (snp_tgt[p]) text = {text, $sformatf(" %0s->%0d", snp_op[p].name(), p)};
    end
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Outcome tables
// -----------------------------------------------------------------------------

// Outcome of op from requester r (0 to 15, REQ_IO, or REQ_INTERNAL with the
// internal opcodes) on view v. The rows are those of the interface
// specification, section 8.
function automatic lhn_decision lhn_decide(lhn_line_view v, int r, lhn_opcode_e op);
  lhn_decision            d;
  bit                     is_core;
  bit                     holder;
  bit [NUM_REQ_PORTS-1:0] rbit;
  bit [NUM_REQ_PORTS-1:0] others;
  bit [NUM_REQ_PORTS-1:0] obit;
  bit                     is_owner;
  bit                     dirty_hit;
  bit                     dirty_maybe;

  d        = new();
  is_core  = r >= 0 && r < NUM_REQ_PORTS;
  holder   = is_core && v.pres[r];
  rbit     = is_core ? (NUM_REQ_PORTS'(1) << r) : '0;
  others   = v.pres & ~rbit;
  obit     = NUM_REQ_PORTS'(1) << v.owner;
  is_owner = is_core && (v.sf == SF_O || v.sf == SF_U) && v.owner == r;

  // SLC dirty copy read by RD_UNIQUE, which may have been evicted unseen
  dirty_hit   = v.slc == SLC_DIRTY && v.slc_sure;
  dirty_maybe = v.slc == SLC_DIRTY && !v.slc_sure;

  case (op)

    OP_RD_SHARED, OP_RD_UNIQUE: begin
      if (is_owner) begin
        d.row = "R10";
        d.err = 1'b1;
        d.ans = ANS_ERROR;
      end else if (op == OP_RD_SHARED && holder) begin
        // A recorded sharer asking again is a requester error, SF unchanged
        d.row = "R10S";
        d.err = 1'b1;
        d.ans = ANS_ERROR;
      end else if (op == OP_RD_SHARED) begin
        d.ans = ANS_DATA;
        case (v.sf)
          SF_I: begin
            d.row  = "R1";
            d.dsrc = DSRC_HOME;
            d.grant(CS_E);
          end
          SF_S: begin
            d.row  = "R2";
            d.dsrc = DSRC_HOME;
            d.grant(CS_S);
          end
          SF_O: begin
            d.row  = "R3";
            d.dsrc = DSRC_FWD;
            d.snoop(v.owner, SNP_FWD_SHARED);
            d.grant(CS_S);
          end
          default: begin
            d.row  = "R4";
            d.dsrc = DSRC_FWD;
            d.snoop(v.owner, SNP_FWD_SHARED);
            d.grant(CS_S);
          end
        endcase
      end else begin
        d.ans = ANS_DATA;
        case (v.sf)
          SF_I, SF_S: begin
            d.row  = (v.sf == SF_I) ? "R5" : "R6";
            d.dsrc = DSRC_HOME;
            d.snoop_all(others, SNP_INV);
            if (dirty_hit || dirty_maybe) d.grant(CS_M);
            if (!dirty_hit) d.grant(CS_E);
          end
          SF_O: begin
            d.grant(CS_M);
            if (others == obit) begin
              d.row  = "R7";
              d.dsrc = DSRC_FWD;
              d.snoop(v.owner, SNP_FWD_UNIQUE);
            end else begin
              d.row  = "R8";
              d.dsrc = DSRC_OWNER;
              d.snoop_all(others & ~obit, SNP_INV);
              d.snoop(v.owner, SNP_INV_DATA);
            end
          end
          default: begin
            d.row  = "R9";
            d.dsrc = DSRC_FWD;
            d.snoop(v.owner, SNP_FWD_UNIQUE);
            if (v.hv[v.owner] != HV_E) d.grant(CS_M);
            if (v.hv[v.owner] != HV_M) d.grant(CS_E);
          end
        endcase
      end
    end

    OP_UPGRADE: begin
      if (!holder) begin
        d.row = "U5";
        d.ans = ANS_COMP_FAIL;
      end else if (v.sf == SF_U) begin
        // UPGRADE is legal only from S or O, so the U holder gets ERROR
        d.row = "U4";
        d.err = 1'b1;
        d.ans = ANS_ERROR;
      end else begin
        d.ans = ANS_COMP;
        d.snoop_all(others, SNP_INV);
        case (v.sf)
          SF_S: begin
            d.row = "U1";
            d.grant(CS_E);
          end
          SF_O: begin
            d.row = (v.owner == r) ? "U2" : "U3";
            d.grant(CS_M);
          end
          default: ;
        endcase
      end
    end

    OP_WB_DIRTY, OP_WB_CLEAN, OP_EVICT: begin
      if (!holder) begin
        d.row   = "E5";
        d.ans   = ANS_COMP;
        d.stale = 1'b1;
      end else if ((v.sf == SF_O || v.sf == SF_U) && v.owner == r && op == OP_WB_DIRTY) begin
        d.row = "E1";
        d.ans = ANS_WR_GO;
      end else if (v.sf == SF_O && v.owner == r) begin
        // The owner holds dirty data, so a clean eviction from it is an error
        d.row = "E1E";
        d.err = 1'b1;
        d.ans = ANS_ERROR;
      end else if (v.sf == SF_U && op == OP_WB_CLEAN) begin
        if (v.slc_absent_sure()) begin
          d.row = "E2";
          d.ans = ANS_WR_GO;
        end else if (v.slc_present_sure()) begin
          d.row = "E3";
          d.ans = ANS_COMP;
        end else begin
          d.row        = "E2/E3";
          d.ans        = ANS_WR_GO;
          d.ans_alt    = ANS_COMP;
          d.ans_alt_ok = 1'b1;
        end
      end else if (v.sf == SF_U) begin
        d.row = "E4";
        d.ans = ANS_COMP;
      end else begin
        d.row = "E6";
        d.ans = ANS_COMP;
      end
    end

    OP_WR_UNIQUE_PTL, OP_ATOMIC: begin
      d.ans = ANS_WR_GO;
      case (v.sf)
        SF_I: begin
          d.row  = (op == OP_ATOMIC) ? "A1" : "W1";
          d.dsrc = DSRC_HOME;
        end
        SF_S: begin
          d.row  = (op == OP_ATOMIC) ? "A2" : "W2";
          d.dsrc = DSRC_HOME;
          d.snoop_all(v.pres, SNP_INV);
        end
        SF_O: begin
          d.row  = (op == OP_ATOMIC) ? "A3" : "W3";
          d.dsrc = DSRC_OWNER;
          d.snoop_all(v.pres & ~obit, SNP_INV);
          d.snoop(v.owner, SNP_INV_DATA);
        end
        default: begin
          d.row  = (op == OP_ATOMIC) ? "A4" : "W4";
          d.dsrc = DSRC_OWNER_OR_HOME;
          d.snoop(v.owner, SNP_INV_DATA);
        end
      endcase
    end

    OP_WR_UNIQUE_FULL: begin
      d.ans  = ANS_WR_GO;
      d.row  = (v.sf == SF_I) ? "W5" : "W6";
      d.snoop_all(v.pres, SNP_INV);
    end

    OP_READ_ONCE: begin
      d.ans = ANS_DATA;
      d.grant(CS_I);
      case (v.sf)
        SF_I, SF_S: begin
          d.row  = "O1";
          d.dsrc = DSRC_HOME;
        end
        SF_O: begin
          d.row  = "O2";
          d.dsrc = DSRC_OWNER;
          d.snoop(v.owner, SNP_ONCE);
        end
        default: begin
          d.row  = "O3";
          d.dsrc = DSRC_OWNER;
          d.snoop(v.owner, SNP_ONCE);
        end
      endcase
    end

    OP_BINV: begin
      d.ans = ANS_NONE;
      case (v.sf)
        SF_O: begin
          d.row  = "B2";
          d.dsrc = DSRC_OWNER;
          d.snoop_all(v.pres & ~obit, SNP_INV);
          d.snoop(v.owner, SNP_INV_DATA);
        end
        SF_U: begin
          d.row  = "B3";
          d.dsrc = DSRC_OWNER_OR_HOME;
          d.snoop(v.owner, SNP_INV_DATA);
        end
        default: begin
          d.row = "B1";
          d.snoop_all(v.pres, SNP_INV);
        end
      endcase
    end

    OP_CLEAN: begin
      d.ans = ANS_NONE;
      case (v.sf)
        SF_O: begin
          d.row  = "C2";
          d.dsrc = DSRC_OWNER;
          d.snoop(v.owner, SNP_CLEAN);
        end
        SF_U: begin
          d.row  = "C3";
          d.dsrc = DSRC_OWNER_OR_HOME;
          d.snoop(v.owner, SNP_CLEAN);
        end
        default: d.row = "C1";
      endcase
    end

    OP_CLEAN_INV: begin
      d.ans = ANS_NONE;
      case (v.sf)
        SF_O: begin
          d.row  = "I2";
          d.dsrc = DSRC_OWNER;
          d.snoop_all(v.pres & ~obit, SNP_INV);
          d.snoop(v.owner, SNP_INV_DATA);
        end
        SF_U: begin
          d.row  = "I3";
          d.dsrc = DSRC_OWNER_OR_HOME;
          d.snoop(v.owner, SNP_INV_DATA);
        end
        default: begin
          d.row = "I1";
          d.snoop_all(v.pres, SNP_INV);
        end
      endcase
    end

    default: begin
      d.row = "illegal";
      d.err = 1'b1;
      d.ans = ANS_ERROR;
    end
  endcase
  return d;
endfunction

// -----------------------------------------------------------------------------
// Snoop table
// -----------------------------------------------------------------------------

// Whether a snoop answer is legal from the holder's known state, and the
// state the holder is in afterwards. A replaced answer carries the state that
// the home put in place of one its snoop does not allow.
function automatic bit lhn_snoop_answer_ok(lhn_hview_e prior, lhn_snp_opcode_e op,
                                           lhn_rspi_t rsp, output lhn_hview_e after,
                                           input bit replaced = 1'b0);
  bit data;
  bit fwd;
  lhn_cstate_e ns;
  data  = rsp.data_to_home;
  fwd   = rsp.forwarded;
  ns    = rsp.new_state;
  after = prior;
  if (prior == HV_I) begin
    after = HV_I;
    return ns == CS_I && !data && !fwd;
  end
  case (op)
    SNP_FWD_SHARED: begin
      if (data || !fwd) return 1'b0;
      case (prior)
        HV_M: begin after = HV_O; return ns == CS_O; end
        HV_O: begin after = HV_O; return ns == CS_O; end
        HV_E: begin after = HV_S; return ns == CS_S; end
        HV_EM: begin
          after = (ns == CS_O) ? HV_O : HV_S;
          return ns == CS_O || ns == CS_S;
        end
        default: return 1'b0;
      endcase
    end
    SNP_FWD_UNIQUE: begin
      after = HV_I;
      return prior != HV_S && ns == CS_I && fwd && !data;
    end
    SNP_INV: begin
      after = HV_I;
      return ns == CS_I && !data && !fwd;
    end
    SNP_INV_DATA: begin
      after = HV_I;
      if (ns != CS_I || fwd) return 1'b0;
      case (prior)
        HV_M, HV_O: return data;
        HV_E, HV_S: return !data;
        default:    return 1'b1;
      endcase
    end
    SNP_ONCE: begin
      if (!data || fwd) return 1'b0;

      // Taken as O whatever the holder's state
      if (replaced && ns == CS_O) begin
        after = HV_O;
        return prior inside {HV_M, HV_O, HV_E, HV_EM};
      end
      case (prior)
        HV_M:  return ns == CS_M;
        HV_O:  return ns == CS_O;
        HV_E:  return ns == CS_E;
        HV_EM: begin
          after = (ns == CS_M) ? HV_M : HV_EM;
          return ns == CS_M || ns == CS_E;
        end
        default: return 1'b0;
      endcase
    end
    SNP_CLEAN: begin
      if (fwd) return 1'b0;

      // Taken as O, with the data flag of the holder's own state
      if (replaced && ns == CS_O) begin
        after = HV_O;
        case (prior)
          HV_M, HV_O: return data;
          HV_E:       return !data;
          HV_EM:      return 1'b1;
          default:    return 1'b0;
        endcase
      end
      case (prior)
        HV_M:  begin after = HV_EM; return ns == CS_E && data; end
        HV_O:  begin after = HV_S;  return ns == CS_S && data; end
        HV_E:  begin after = HV_EM; return ns == CS_E && !data; end
        HV_EM: begin after = HV_EM; return ns == CS_E; end
        default: return 1'b0;
      endcase
    end
    default: return 1'b0;
  endcase
endfunction

// Granted state the owner puts on forwarded beats
function automatic bit lhn_fwd_state_ok(lhn_hview_e prior, lhn_snp_opcode_e op, lhn_cstate_e state);
  if (op == SNP_FWD_SHARED) return state == CS_S;
  case (prior)
    HV_M, HV_O: return state == CS_M;
    HV_E:       return state == CS_E;
    default:    return state == CS_M || state == CS_E;
  endcase
endfunction
