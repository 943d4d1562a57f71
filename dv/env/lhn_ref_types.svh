// -----------------------------------------------------------------------------
// lhn_ref_types.svh
// Records kept by the reference home
// -----------------------------------------------------------------------------

typedef class lhn_ref_act;

typedef enum int {
  AK_CORE,
  AK_IO_READ,
  AK_IO_WRITE,
  AK_BINV,
  AK_MAINT,
  AK_UNKNOWN
} lhn_act_kind_e;

// -----------------------------------------------------------------------------
// Line value
// -----------------------------------------------------------------------------

// One legal value of a line at home, with the I/O writes it already holds.
// A vanish word is poisoned only in a clean SLC copy, so it reads clean from
// memory once that copy is dropped.
class lhn_ref_value;
  lhn_line_t data;
  bit [7:0]  poison;
  bit [7:0]  unknown;
  bit [7:0]  vanish;
  int        applied[$];

  function new(lhn_line_t value = '0);
    data      = value;
    poison    = '0;
    unknown   = '0;
    vanish    = '0;
  endfunction

  function lhn_ref_value copy();
    lhn_ref_value other;
    other         = new(data);
    other.poison  = poison;
    other.unknown = unknown;
    other.vanish  = vanish;
    other.applied = applied;
    return other;
  endfunction

  function bit has(int serial);
    foreach (applied[i]) if (applied[i] == serial) return 1'b1;
    return 1'b0;
  endfunction

  function bit same(lhn_ref_value other);
    if (data != other.data || poison != other.poison || unknown != other.unknown || vanish != other.vanish) begin
      return 1'b0;
    end
    if (applied.size() != other.applied.size()) return 1'b0;
    foreach (applied[i]) if (!other.has(applied[i])) return 1'b0;
    return 1'b1;
  endfunction

  // Two beats as a requester sees them: beat poison is the OR of its words
  function bit matches_line(lhn_line_t seen, bit [1:0] beat_poison);
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      if (unknown[b*4+:4] == 0 && beat_poison[b] != |poison[b*4+:4]) return 1'b0;
      for (int w = b * 4; w < b * 4 + 4; w++) begin
        if (!poison[w] && !unknown[w] && !beat_poison[b] && seen[w*64+:64] != data[w*64+:64]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // A clean private copy may carry poison that home no longer holds, read
  // from an injected word of an SLC copy dropped since
  function bit matches_copy(lhn_line_t seen, bit [1:0] beat_poison);
    for (int b = 0; b < BEATS_PER_LINE; b++) begin
      if (unknown[b*4+:4] == 0 && !beat_poison[b] && |poison[b*4+:4]) return 1'b0;
      for (int w = b * 4; w < b * 4 + 4; w++) begin
        if (!poison[w] && !unknown[w] && !beat_poison[b] && seen[w*64+:64] != data[w*64+:64]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Selected bytes, for I/O reads and memory writes
  function bit matches_bytes(lhn_line_t seen, bit [63:0] mask);
    bit [63:0] check;
    check = mask & ~lhn_word_bytes(poison | unknown);
    return lhn_same_bytes(seen, data, check);
  endfunction

  function string str();
    return $sformatf("%0s poison=%02h unknown=%02h", lhn_line_str(data), poison, unknown);
  endfunction
endclass

// -----------------------------------------------------------------------------
// Requests
// -----------------------------------------------------------------------------

// One request of a requester port, from acceptance to its end
class lhn_ref_txn;
  int          serial;
  int          port;
  lhn_req_t    req;
  lhn_opcode_e op;
  lhn_laddr_t  line;
  longint      stamp;
  longint      first_stamp;
  bit          was_retried;
  bit          waiting_grant;
  bit          resent;
  int          retries;
  int          htid;

  // Answers seen
  bit          answered;
  lhn_ans_e    ans;
  longint      answer_cycle;
  longint      first_beat_cycle;
  int          beats;
  bit [1:0]    beat_seen;
  lhn_line_t   rdata;
  bit [1:0]    rpoison;
  bit [1:0]    rerr;
  lhn_cstate_e rstate;
  bit          rfwd;
  bit          wrgo;
  int          wbeats;
  lhn_line_t   wdata;
  bit [63:0]   wbe;
  bit [1:0]    wpoison;
  bit [127:0]  operand;
  bit          ack;
  bit          final_seen;
  bit          final_err;
  lhn_rspo_opcode_e final_op;
  bit [255:0]  old_data;
  bit [31:0]   old_be;
  bit          old_poison;
  bit          old_err;
  bit          ended;
  longint      end_cycle;

  // Serialization
  bit          committed;
  lhn_ref_act  act;
  lhn_decision dec;
  bit          parked;
  lhn_ref_txn  overtaken_by[$];

  // An eviction taken as served by another transaction before any answer of
  // its own, and the holder's view just before it
  bit          served_unseen;
  bit          hv_saved;
  lhn_hview_e  hv_before;
  lhn_sf_state_e sf_before;

  // Expectations fixed at commit for answers that come later
  bit          expect_write_err;
  bit          expect_old;
  bit [63:0]   exp_olds[$];
  bit          exp_old_any;
  bit          exp_old_poison;
  bit          exp_old_err;
  bit          base_pending;

  function new(int txn_serial, int req_port, lhn_req_t request, longint accept_cycle);
    serial      = txn_serial;
    port        = req_port;
    req         = request;
    op          = request.opcode;
    line        = request.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    stamp       = accept_cycle;
    first_stamp = accept_cycle;
    htid        = -1;
    ans         = ANS_NONE;
  endfunction

  function bit is_eviction();
    return lhn_is_eviction(op);
  endfunction

  // Stamp order of the interface specification: older stamp, then lower port
  function bit older_than(lhn_ref_txn other);
    if (stamp != other.stamp) return stamp < other.stamp;
    return port < other.port;
  endfunction

  function string str();
    return $sformatf("#%0d %0s port %0d txn %0d line %0s accepted %0d%0s", serial, op.name(),
                     port, req.txn_id, lhn_addr_str(line), stamp, was_retried ? " (retried)" : "");
  endfunction
endclass

// -----------------------------------------------------------------------------
// I/O line operations
// -----------------------------------------------------------------------------

class lhn_io_wop;
  int         serial;
  int         burst;
  int         axi_id;
  lhn_laddr_t line;
  bit [63:0]  be;
  lhn_line_t  data;
  longint     start;
  bit         ended;
  bit         end_deferred;
  int         preds[$];

  // Cycle in which every value of the line came to hold the write, -1 while
  // it may still land
  longint     settled = -1;

  function lhn_ref_value apply(lhn_ref_value base);
    lhn_ref_value result;
    bit [7:0]     whole;
    result        = base.copy();
    whole         = lhn_words_whole(be);
    result.data   = lhn_merge(base.data, data, be);
    result.poison = base.poison & ~whole;
    result.unknown = base.unknown & ~whole;
    result.vanish = '0;
    result.applied.push_back(serial);
    return result;
  endfunction

  function bit full();
    return be == '1;
  endfunction
endclass

class lhn_io_rop;
  int           serial;
  int           burst;
  lhn_laddr_t   line;
  longint       start;
  bit           ended;
  bit           once_failed;
  lhn_ref_value once_values[$];

  // I/O writes of the line open at any time during the read, and the bytes
  // returned so far, which must all come from one value of the line
  lhn_io_wop    wops[$];
  lhn_line_t    seen_data;
  bit [63:0]    seen_mask;

  // Set at the first beat checked when a dirty copy held the line from
  // before the read began, with the owner's values still possible
  bit           owner_seen;
  bit           owned;
  lhn_ref_value owner_values[$];
endclass

// -----------------------------------------------------------------------------
// Snoops and transactions at home
// -----------------------------------------------------------------------------

// One snoop delivered to one port, with its answer and data
// Protocol error causes that the reference detects
localparam int PERR_BAD_SNP_STATE = 'h0E;
localparam int PERR_OWNER_NO_DATA = 'h0F;

// One snoop answer error, as the capture is to name it
class lhn_snp_error;
  int         port;
  int         cause;
  lhn_laddr_t line;
  int         opcode;
  longint     cycle;

  function lhn_snp_error copy();
    lhn_snp_error other;
    other        = new();
    other.port   = port;
    other.cause  = cause;
    other.line   = line;
    other.opcode = opcode;
    other.cycle  = cycle;
    return other;
  endfunction
endclass

class lhn_ref_snoop;
  lhn_laddr_t  line;
  int          port;
  int          htid;
  lhn_snp_t    msg;
  lhn_ref_act  act;
  longint      cycle;
  bit          resp_seen;
  lhn_rspi_t   rsp;
  bit          replaced;
  int          data_beats;
  lhn_line_t   data;
  bit [1:0]    poison;
  int          fwd_beats;
  lhn_line_t   fwd_data;
  bit [1:0]    fwd_poison;
  lhn_cstate_e fwd_state;
  longint      fwd_first_cycle;
  longint      done_cycle;

  function bit done();
    if (!resp_seen) return 1'b0;
    if (rsp.data_to_home && data_beats < BEATS_PER_LINE) return 1'b0;
    if (rsp.forwarded && fwd_beats < BEATS_PER_LINE) return 1'b0;
    return 1'b1;
  endfunction
endclass

// One candidate order: the floating evictions assumed served first
class lhn_ref_world;
  lhn_ref_txn   applied[$];
  lhn_decision  applied_dec[$];
  lhn_line_view view;
  lhn_decision  dec;
  int           wop_index;
  int           disorder;
endclass

// One transaction at the line's home, in the line's serialization order
class lhn_ref_act;
  int             serial;
  lhn_laddr_t     line;
  int             htid;
  lhn_act_kind_e  kind;
  lhn_opcode_e    op;
  int             req;
  lhn_ref_txn     txn;
  lhn_io_rop      rop;
  lhn_io_wop      wop_choices[$];
  longint         start;
  lhn_ref_snoop   snoops[NUM_REQ_PORTS];
  bit [NUM_REQ_PORTS-1:0] snp_seen;
  lhn_ref_world   worlds[$];
  bit             worlds_built;
  bit             closed;
  bit             failed;

  function string str();
    string text;
    text = $sformatf("act #%0d %0s htid %02h line %0s", serial, kind.name(), htid, lhn_addr_str(line));
    if (txn != null) text = {text, " for ", txn.str()};
    foreach (snoops[p]) begin
      if (snoops[p] != null) begin
        text = {text, $sformatf(" | %0s->%0d", snoops[p].msg.opcode.name(), p)};
        if (snoops[p].resp_seen) begin
          text = {text, $sformatf(" answered %0s d%0d f%0d", snoops[p].rsp.new_state.name(),
                                  snoops[p].rsp.data_to_home, snoops[p].rsp.forwarded)};
        end
      end
    end
    return text;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Data injections
// -----------------------------------------------------------------------------

// An injection can reach a line only through a write of the line into the
// SLC after the arming. The reference home takes such a write when the last
// data beat or the base read from memory has arrived, which can come some
// cycles before the data array write.
localparam longint INJ_WRITE_SLACK = 500;

function automatic bit inj_reaches(longint armed, longint slc_written, longint read_cycle);
  return armed < read_cycle && slc_written >= armed - INJ_WRITE_SLACK;
endfunction

// One double-bit data injection armed in one slice, and the line whose read
// first showed its poison
class lhn_inj_token;
  int         slice;
  longint     armed;
  bit         bound;
  lhn_laddr_t line;
  int         beat;
  longint     seen;
endclass

// -----------------------------------------------------------------------------
// Line record
// -----------------------------------------------------------------------------

class lhn_ref_line;
  lhn_laddr_t   line;
  lhn_line_view view;
  lhn_ref_value home[$];
  lhn_ref_value past[$];
  longint       past_cycle[$];

  // Whether an open I/O write could land unseen while each past value was
  // current, and the same for the last value noted
  bit           past_float[$];
  bit           float_noted;
  lhn_ref_value written[$];
  lhn_ref_txn   pending[$];
  lhn_ref_act   act;
  lhn_io_wop    io_float[$];
  lhn_io_wop    io_end_deferred[$];
  lhn_io_rop    io_reads[$];
  longint       mem_err_cycle[$];
  int           mem_err_htid[$];

  // Holders whose copies the SF lost to an uncorrectable entry
  bit [NUM_REQ_PORTS-1:0] untracked;

  // A read of the line showed the poison of a double-bit data injection,
  // and the last transaction that wrote the line into the SLC ended here
  bit           injected;
  longint       slc_written;

  function new(lhn_laddr_t line_addr, lhn_line_t data);
    lhn_ref_value initial_value;
    line          = line_addr;
    view          = new();
    initial_value = new(data);
    home.push_back(initial_value);
    past.push_back(initial_value.copy());
    past_cycle.push_back(0);
    past_float.push_back(1'b1);
    float_noted   = 1'b1;
    written.push_back(initial_value.copy());
    slc_written   = -1;
  endfunction
endclass
