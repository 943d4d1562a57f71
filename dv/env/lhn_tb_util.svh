// -----------------------------------------------------------------------------
// lhn_tb_util.svh
// Testbench log, random source and line helpers
// -----------------------------------------------------------------------------

typedef bit [511:0]                 lhn_line_t;
typedef bit [LINE_ADDR_WIDTH-1:0]   lhn_laddr_t;

typedef enum int {
  HV_I,
  HV_S,
  HV_O,
  HV_E,
  HV_M,
  HV_EM
} lhn_hview_e;

typedef enum int {
  ANS_NONE,
  ANS_DATA,
  ANS_COMP,
  ANS_COMP_FAIL,
  ANS_WR_GO,
  ANS_ERROR
} lhn_ans_e;

typedef enum int {
  DSRC_NONE,
  DSRC_HOME,
  DSRC_FWD,
  DSRC_OWNER,
  DSRC_OWNER_OR_HOME
} lhn_dsrc_e;

typedef enum int {
  SLC_ABSENT,
  SLC_CLEAN,
  SLC_DIRTY
} lhn_slc_e;

// Internal transactions use these requester numbers in the model
localparam int REQ_IO       = 16;
localparam int REQ_INTERNAL = -1;

// -----------------------------------------------------------------------------
// Cycle count
// -----------------------------------------------------------------------------

// Index of the clock edge at which the values sampled now are transferred
class lhn_clock;
  static longint now;
  static bit     active;
endclass

// -----------------------------------------------------------------------------
// Log
// -----------------------------------------------------------------------------

class lhn_log;
  static int    errors;
  static int    capture;
  static int    captured;
  static string last;
  static int    verbosity;

  // With capture set, a self-test counts the error it provoked instead of failing
  static function void error(string msg);
    if (capture > 0) begin
      captured++;
      last = msg;
      return;
    end
    errors++;
    $error("cycle %0d: %0s", lhn_clock::now, msg);

    // A run this far gone only burns time and memory on shared machines
    if (errors >= 200) $fatal(1, "stopped after %0d failed checks", errors);
  endfunction

  static function void info(int level, string msg);
    if (level <= verbosity) $display("cycle %0d: %0s", lhn_clock::now, msg);
  endfunction

  static function void start_capture();
    capture  = 1;
    captured = 0;
    last     = "";
  endfunction

  static function int stop_capture();
    capture = 0;
    return captured;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Random source
// -----------------------------------------------------------------------------

// A private xorshift stream per component keeps stimulus independent of
// thread scheduling, so both simulators draw the same values.
class lhn_rng;
  bit [63:0] state;

  function new(longint unsigned seed);
    state = 64'(seed) ^ 64'h9E37_79B9_7F4A_7C15;
    if (state == 0) state = 64'h1;
    void'(next());
  endfunction

  function bit [63:0] next();
    state ^= state >> 12;
    state ^= state << 25;
    state ^= state >> 27;
    return state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function int unsigned below(int unsigned n);
    bit [63:0] value;
    if (n == 0) return 0;
    value = next();
    return int'(64'(value[63:32]) % 64'(n));
  endfunction

  function int range(int low, int high);
    if (high <= low) return low;
    return low + int'(below(int'(high - low + 1)));
  endfunction

  function bit chance(int percent);
    return int'(below(100)) < percent;
  endfunction

  function lhn_line_t line();
    lhn_line_t value;
    for (int w = 0; w < WORDS_PER_LINE; w++) value[w*64+:64] = next();
    return value;
  endfunction

  // Index drawn from a weight table
  function int pick(int weights[]);
    int total;
    int draw;
    total = 0;
    foreach (weights[i]) total += weights[i];
    if (total <= 0) return -1;
    draw = int'(below(int'(total)));
    foreach (weights[i]) begin
      if (draw < weights[i]) return i;
      draw -= weights[i];
    end
    return -1;
  endfunction
endclass

// -----------------------------------------------------------------------------
// Line and beat helpers
// -----------------------------------------------------------------------------

function automatic bit [63:0] lhn_mix64(bit [63:0] x);
  bit [63:0] z;
  z = x + 64'h9E37_79B9_7F4A_7C15;
  z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
  z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
  return z ^ (z >> 31);
endfunction

// Memory contents before any write
function automatic lhn_line_t lhn_mem_default(lhn_laddr_t line);
  lhn_line_t value;
  for (int w = 0; w < WORDS_PER_LINE; w++) begin
    value[w*64+:64] = lhn_mix64({19'h0, line, 3'(w)});
  end
  return value;
endfunction

function automatic bit [PA_WIDTH-1:0] lhn_addr_of(lhn_laddr_t line);
  return {line, 6'h00};
endfunction

function automatic int lhn_slice_of_line(lhn_laddr_t line);
  return int'(slice_of(lhn_addr_of(line)));
endfunction

function automatic bit [255:0] lhn_beat_of(lhn_line_t value, int beat);
  return value[beat*256+:256];
endfunction

// Bytes of data where be is set, base elsewhere
function automatic lhn_line_t lhn_merge(lhn_line_t base, lhn_line_t data, bit [63:0] be);
  lhn_line_t result;
  result = base;
  for (int b = 0; b < LINE_BYTES; b++) begin
    if (be[b]) result[b*8+:8] = data[b*8+:8];
  end
  return result;
endfunction

// Words with any byte enabled
function automatic bit [7:0] lhn_words_touched(bit [63:0] be);
  bit [7:0] words;
  for (int w = 0; w < WORDS_PER_LINE; w++) words[w] = |be[w*8+:8];
  return words;
endfunction

// Words with every byte enabled
function automatic bit [7:0] lhn_words_whole(bit [63:0] be);
  bit [7:0] words;
  for (int w = 0; w < WORDS_PER_LINE; w++) words[w] = &be[w*8+:8];
  return words;
endfunction

// Byte mask of a word mask
function automatic bit [63:0] lhn_word_bytes(bit [7:0] words);
  bit [63:0] bytes;
  for (int w = 0; w < WORDS_PER_LINE; w++) bytes[w*8+:8] = {8{words[w]}};
  return bytes;
endfunction

// Equal on the given bytes
function automatic bit lhn_same_bytes(lhn_line_t a, lhn_line_t b, bit [63:0] mask);
  for (int i = 0; i < LINE_BYTES; i++) begin
    if (mask[i] && a[i*8+:8] != b[i*8+:8]) return 1'b0;
  end
  return 1'b1;
endfunction

function automatic string lhn_line_str(lhn_line_t value);
  return $sformatf("%0h", value);
endfunction

function automatic string lhn_addr_str(lhn_laddr_t line);
  return $sformatf("0x%012h", lhn_addr_of(line));
endfunction

// Line address in a chosen slice whose low line bits are set; PA[19:18] absorbs
// the hash so that the rest of the address stays as given
function automatic lhn_laddr_t lhn_make_line(int slice, bit [13:0] low, bit [27:0] high);
  lhn_laddr_t line;
  bit [1:0]   fold;
  line        = {high, low};
  line[13:12] = 2'b00;
  fold        = slice_of(lhn_addr_of(line));
  line[13:12] = fold ^ 2'(slice);
  return line;
endfunction

// -----------------------------------------------------------------------------
// Atomics
// -----------------------------------------------------------------------------

// New value of an atomic on old, with the operand beat's data
function automatic bit [63:0] lhn_atomic_result(lhn_atomic_op_e op, lhn_atomic_size_e size,
                                                bit [63:0] old, bit [127:0] operand);
  bit [63:0] opd;
  bit [63:0] swap;
  bit [63:0] result;
  bit [63:0] mask;
  bit        less_signed;
  bit        less_unsigned;
  if (size == ATOMIC_SIZE_32) begin
    mask = 64'h0000_0000_FFFF_FFFF;
    opd  = {32'h0, operand[31:0]};
    swap = {32'h0, operand[63:32]};
    less_signed   = $signed(old[31:0]) < $signed(opd[31:0]);
    less_unsigned = old[31:0] < opd[31:0];
  end else begin
    mask = '1;
    opd  = operand[63:0];
    swap = operand[127:64];
    less_signed   = $signed(old) < $signed(opd);
    less_unsigned = old < opd;
  end
  old = old & mask;
  case (op)
    ATOMIC_ADD:  result = old + opd;
    ATOMIC_AND:  result = old & opd;
    ATOMIC_OR:   result = old | opd;
    ATOMIC_XOR:  result = old ^ opd;
    ATOMIC_SMAX: result = less_signed ? opd : old;
    ATOMIC_SMIN: result = less_signed ? old : opd;
    ATOMIC_UMAX: result = less_unsigned ? opd : old;
    ATOMIC_UMIN: result = less_unsigned ? old : opd;
    ATOMIC_SWAP: result = opd;
    ATOMIC_CAS:  result = (old == opd) ? swap : old;
    default:     result = old;
  endcase
  return result & mask;
endfunction

function automatic int lhn_atomic_bytes(lhn_atomic_size_e size);
  return (size == ATOMIC_SIZE_32) ? 4 : 8;
endfunction

// Old value of an atomic at byte address addr, right-aligned
function automatic bit [63:0] lhn_atomic_read(lhn_line_t value, bit [PA_WIDTH-1:0] addr,
                                              lhn_atomic_size_e size);
  int        offset;
  bit [63:0] old;
  offset = int'(addr[5:0]);
  old    = '0;
  for (int b = 0; b < lhn_atomic_bytes(size); b++) old[b*8+:8] = value[(offset+b)*8+:8];
  return old;
endfunction

function automatic lhn_line_t lhn_atomic_write(lhn_line_t value, bit [PA_WIDTH-1:0] addr,
                                               lhn_atomic_size_e size, bit [63:0] result);
  int offset;
  offset = int'(addr[5:0]);
  for (int b = 0; b < lhn_atomic_bytes(size); b++) value[(offset+b)*8+:8] = result[b*8+:8];
  return value;
endfunction

function automatic bit [63:0] lhn_atomic_bytes_mask(bit [PA_WIDTH-1:0] addr, lhn_atomic_size_e size);
  bit [63:0] mask;
  mask = '0;
  for (int b = 0; b < lhn_atomic_bytes(size); b++) mask[int'(addr[5:0])+b] = 1'b1;
  return mask;
endfunction

function automatic bit lhn_is_eviction(lhn_opcode_e op);
  return op == OP_WB_DIRTY || op == OP_WB_CLEAN || op == OP_EVICT;
endfunction

// -----------------------------------------------------------------------------
// Line trace
// -----------------------------------------------------------------------------

// With +trace_line=<byte address>[,<byte address>...] every message and
// reference value of those lines is printed, from the ports and the model
class lhn_trace;
  static bit lines[lhn_laddr_t];
  static bit loaded;

  static function void load();
    string text;
    string item;
    longint unsigned addr;
    loaded = 1'b1;
    if (!$value$plusargs("trace_line=%s", text)) return;
    item = "";
    for (int i = 0; i <= text.len(); i++) begin
      if (i == text.len() || text[i] == ",") begin
        if (item.len() > 2 && item.substr(0, 1) inside {"0x", "0X"}) item = item.substr(2, item.len() - 1);
        if (item.len() > 0 && $sscanf(item, "%h", addr) == 1) lines[lhn_laddr_t'(addr >> LINE_OFFSET_WIDTH)] = 1'b1;
        item = "";
      end else begin
        item = {item, string'(text[i])};
      end
    end
  endfunction

  static function bit on(lhn_laddr_t line);
    if (!loaded) load();
    return lines.exists(line);
  endfunction

  static function void note(lhn_laddr_t line, string msg);
    if (on(line)) $display("cycle %0d: trace %0s %0s", lhn_clock::now, lhn_addr_str(line), msg);
  endfunction
endclass
