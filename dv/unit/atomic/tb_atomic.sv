// -----------------------------------------------------------------------------
// tb_atomic.sv
// Atomics ALU test against an operation model
// -----------------------------------------------------------------------------

module tb_atomic;
  import lhn_pkg::*;

  localparam int HalfPeriod = 5;
  localparam int OffsetWidth = $clog2(BE_WIDTH);
  localparam int OperandWidth = 2 * WORD_WIDTH;
  localparam int Ops = 10;
  localparam int EdgeKinds = 8;
  localparam int RandomRequests = 6000;
  localparam int StreamRequests = 400;
  localparam int ResetRequest = 2500;
  localparam int WatchdogCycles = 200000;
  localparam int Stages = 3;

  typedef struct {
    logic [ENTRY_WIDTH-1:0]  entry;
    lhn_atomic_op_e          op;
    lhn_atomic_size_e        size;
    logic [OffsetWidth-1:0]  offset;
    lhn_buf_beat_t           beat;
    logic [OperandWidth-1:0] operand;
  } request_t;

  typedef struct {
    request_t                  request;
    logic [DATA_WIDTH-1:0]     old_data;
    logic                      old_poison;
    logic [DATA_WIDTH-1:0]     new_data;
    logic [BE_WIDTH-1:0]       new_be;
    logic [WORDS_PER_BEAT-1:0] new_poison;
    bit                        cas_miss;
    longint                    accept_cycle;
    longint                    stalls_at_accept;
  } expect_t;

  // ---------------------------------------------------------------------------
  // Clock, reset and settings
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  int unsigned seed;
  int unsigned random_requests;
  logic [63:0] rng_q;

  function automatic logic [31:0] rand32();
    rng_q ^= rng_q << 13;
    rng_q ^= rng_q >> 7;
    rng_q ^= rng_q << 17;
    return rng_q[47:16];
  endfunction

  function automatic logic [63:0] rand64();
    return {rand32(), rand32()};
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : (rand32() % limit);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Device under test
  // ---------------------------------------------------------------------------

  logic                          req_valid;
  logic                          req_ready;
  request_t                      req;
  logic                          rsp_valid;
  logic                          rsp_ready;
  logic     [   ENTRY_WIDTH-1:0] rsp_entry;
  logic     [    DATA_WIDTH-1:0] rsp_old_data;
  logic                          rsp_old_poison;
  logic     [    DATA_WIDTH-1:0] rsp_new_data;
  logic     [      BE_WIDTH-1:0] rsp_new_be;
  logic     [WORDS_PER_BEAT-1:0] rsp_new_poison;

  lhn_atomic u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .trk_atomic_req_valid     (req_valid),
      .atomic_trk_req_ready     (req_ready),
      .trk_atomic_req_entry     (req.entry),
      .trk_atomic_req_op        (req.op),
      .trk_atomic_req_size      (req.size),
      .trk_atomic_req_offset    (req.offset),
      .trk_atomic_req_beat      (req.beat),
      .trk_atomic_req_operand   (req.operand),
      .atomic_trk_rsp_valid     (rsp_valid),
      .trk_atomic_rsp_ready     (rsp_ready),
      .atomic_trk_rsp_entry     (rsp_entry),
      .atomic_trk_rsp_old_data  (rsp_old_data),
      .atomic_trk_rsp_old_poison(rsp_old_poison),
      .atomic_trk_rsp_new_data  (rsp_new_data),
      .atomic_trk_rsp_new_be    (rsp_new_be),
      .atomic_trk_rsp_new_poison(rsp_new_poison)
  );

  // ---------------------------------------------------------------------------
  // Operation model
  // ---------------------------------------------------------------------------

  // New value of a 64-bit operation, from the operation table of the specification
  function automatic logic [63:0] apply64(input lhn_atomic_op_e op, input logic [63:0] old_value,
                                          input logic [63:0] operand, input logic [63:0] swap,
                                          output bit store);
    longint old_signed;
    longint operand_signed;
    longint unsigned old_unsigned;
    longint unsigned operand_unsigned;
    logic [63:0] value;
    bit equal;
    old_signed       = old_value;
    operand_signed   = operand;
    old_unsigned     = old_value;
    operand_unsigned = operand;
    equal            = (old_value == operand);
    store            = 1'b1;
    case (op)
      ATOMIC_ADD:  value = old_unsigned + operand_unsigned;
      ATOMIC_AND:  value = old_value & operand;
      ATOMIC_OR:   value = old_value | operand;
      ATOMIC_XOR:  value = old_value ^ operand;
      ATOMIC_SMAX: value = (old_signed > operand_signed) ? old_value : operand;
      ATOMIC_SMIN: value = (old_signed < operand_signed) ? old_value : operand;
      ATOMIC_UMAX: value = (old_unsigned > operand_unsigned) ? old_value : operand;
      ATOMIC_UMIN: value = (old_unsigned < operand_unsigned) ? old_value : operand;
      ATOMIC_SWAP: value = operand;
      ATOMIC_CAS: begin
        value = equal ? swap : old_value;
        store = equal;
      end
      default: begin
        value = old_value;
        store = 1'b0;
      end
    endcase
    return value;
  endfunction

  function automatic logic [31:0] apply32(input lhn_atomic_op_e op, input logic [31:0] old_value,
                                          input logic [31:0] operand, input logic [31:0] swap,
                                          output bit store);
    int old_signed;
    int operand_signed;
    int unsigned old_unsigned;
    int unsigned operand_unsigned;
    logic [31:0] value;
    bit equal;
    old_signed       = old_value;
    operand_signed   = operand;
    old_unsigned     = old_value;
    operand_unsigned = operand;
    equal            = (old_value == operand);
    store            = 1'b1;
    case (op)
      ATOMIC_ADD:  value = old_unsigned + operand_unsigned;
      ATOMIC_AND:  value = old_value & operand;
      ATOMIC_OR:   value = old_value | operand;
      ATOMIC_XOR:  value = old_value ^ operand;
      ATOMIC_SMAX: value = (old_signed > operand_signed) ? old_value : operand;
      ATOMIC_SMIN: value = (old_signed < operand_signed) ? old_value : operand;
      ATOMIC_UMAX: value = (old_unsigned > operand_unsigned) ? old_value : operand;
      ATOMIC_UMIN: value = (old_unsigned < operand_unsigned) ? old_value : operand;
      ATOMIC_SWAP: value = operand;
      ATOMIC_CAS: begin
        value = equal ? swap : old_value;
        store = equal;
      end
      default: begin
        value = old_value;
        store = 1'b0;
      end
    endcase
    return value;
  endfunction

  // Bytes are little endian, and the operand sits at its byte offset in the beat
  function automatic expect_t model(input request_t request);
    expect_t        result;
    int             size_bytes;
    logic    [ 1:0] word;
    logic    [63:0] old_value;
    logic    [63:0] new_value;
    bit             store;
    result.request    = request;
    result.old_data   = '0;
    result.new_be     = '0;
    result.new_poison = '0;
    result.cas_miss   = 1'b0;
    size_bytes        = (request.size == ATOMIC_SIZE_64) ? 8 : 4;
    word              = 2'(int'(request.offset) / 8);
    old_value         = '0;
    for (int index = 0; index < size_bytes; index++) begin
      old_value[index*8+:8] = request.beat.data[(int'(request.offset)+index)*8+:8];
    end

    if (request.size == ATOMIC_SIZE_64) begin
      new_value =
          apply64(request.op, old_value, request.operand[63:0], request.operand[127:64], store);
    end else begin
      new_value = {
        32'h0,
        apply32(request.op, old_value[31:0], request.operand[31:0], request.operand[63:32], store)
      };
    end

    result.old_data[63:0] = old_value;
    result.old_poison     = request.beat.poison[word];
    result.new_data       = request.beat.data;
    result.cas_miss       = (request.op == ATOMIC_CAS) && !store;
    // A poisoned word is written back even when a CAS fails
    if (store || request.beat.poison[word]) begin
      for (int index = 0; index < size_bytes; index++) begin
        result.new_data[(int'(request.offset)+index)*8+:8] = new_value[index*8+:8];
        result.new_be[int'(request.offset)+index]          = 1'b1;
      end
      result.new_poison[word] = request.beat.poison[word];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  // Edge values of one size: zero, all ones, one, the signed extremes and their neighbours
  function automatic logic [63:0] edge_value(input int kind, input bit wide);
    logic [63:0] value;
    logic [63:0] sign;
    sign = wide ? 64'h8000_0000_0000_0000 : 64'h8000_0000;
    case (kind)
      0: value = '0;
      1: value = wide ? '1 : 64'hFFFF_FFFF;
      2: value = 64'h1;
      3: value = sign - 1;
      4: value = sign;
      5: value = sign + 1;
      6: value = {32'h0, rand32()} & (wide ? 64'hFFFF : 64'hFF);
      default: value = rand64();
    endcase
    return wide ? value : {32'h0, value[31:0]};
  endfunction

  function automatic logic [63:0] pick_value(input bit wide);
    return edge_value(int'(below(EdgeKinds)), wide);
  endfunction

  // Operand and beat bits outside the target are random, to show that they are ignored
  function automatic request_t make_request(input lhn_atomic_op_e op, input lhn_atomic_size_e size,
                                            input int offset, input logic [63:0] old_value,
                                            input logic [63:0] operand, input logic [63:0] swap);
    request_t request;
    int       size_bytes;
    size_bytes          = (size == ATOMIC_SIZE_64) ? 8 : 4;
    request.entry       = ENTRY_WIDTH'(rand32());
    request.op          = op;
    request.size        = size;
    request.offset      = OffsetWidth'(offset);
    request.beat.data   = {rand64(), rand64(), rand64(), rand64()};
    request.beat.poison = '0;
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      request.beat.poison[word] = chance(25);
    end
    request.beat.valid   = {rand32()} | (chance(50) ? '1 : '0);
    request.beat.written = rand32();
    for (int index = 0; index < size_bytes; index++) begin
      request.beat.data[(offset+index)*8+:8] = old_value[index*8+:8];
      request.beat.valid[offset+index]       = 1'b1;
    end
    request.operand = {rand64(), rand64()};
    if (size == ATOMIC_SIZE_64) begin
      request.operand[63:0] = operand;
      if (op == ATOMIC_CAS) begin
        request.operand[127:64] = swap;
      end
    end else begin
      request.operand[31:0] = operand[31:0];
      if (op == ATOMIC_CAS) begin
        request.operand[63:32] = swap[31:0];
      end
    end
    return request;
  endfunction

  function automatic request_t random_request();
    lhn_atomic_op_e          op;
    lhn_atomic_size_e        size;
    int                      offset;
    logic             [63:0] old_value;
    logic             [63:0] operand;
    op        = lhn_atomic_op_e'(below(Ops));
    size      = chance(50) ? ATOMIC_SIZE_64 : ATOMIC_SIZE_32;
    offset    = (size == ATOMIC_SIZE_64) ? int'(below(4)) * 8 : int'(below(8)) * 4;
    old_value = pick_value(size == ATOMIC_SIZE_64);
    operand   = (op == ATOMIC_CAS && chance(40)) ? old_value : pick_value(size == ATOMIC_SIZE_64);
    return make_request(op, size, offset, old_value, operand, rand64());
  endfunction

  request_t stimulus[$];

  // Every op, size, aligned offset and pair of edge kinds, so CAS meets equal values too
  task automatic load_sweep();
    lhn_atomic_size_e size;
    int               offsets;
    for (int op = 0; op < Ops; op++) begin
      for (int wide = 0; wide < 2; wide++) begin
        size    = (wide != 0) ? ATOMIC_SIZE_64 : ATOMIC_SIZE_32;
        offsets = (wide != 0) ? 4 : 8;
        for (int slot = 0; slot < offsets; slot++) begin
          for (int old_kind = 0; old_kind < EdgeKinds; old_kind++) begin
            for (int operand_kind = 0; operand_kind < EdgeKinds; operand_kind++) begin
              stimulus.push_back(make_request(
                                 lhn_atomic_op_e'(op),
                                 size,
                                 slot * ((wide != 0) ? 8 : 4),
                                 edge_value(
                                     old_kind, wide != 0
                                 ),
                                 edge_value(
                                     operand_kind, wide != 0
                                 ),
                                 rand64()
                                 ));
            end
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Driver and checks
  // ---------------------------------------------------------------------------

  expect_t pending      [$];
  int      errors;
  int      checked;
  int      cas_failures;
  int      poisoned;
  int      poisoned_cas_misses;
  longint  cycle;
  longint  stall_cycles;
  bit      held;
  int      push_percent;
  int      pop_percent;

  task automatic fail(input string what);
    errors++;
    $error("atomic: %s", what);
  endtask

  function automatic string describe(input request_t request);
    return $sformatf(
        "entry %0d op %s size %0d offset %0d operand %h",
        request.entry,
        request.op.name(),
        (request.size == ATOMIC_SIZE_64) ? 64 : 32,
        request.offset,
        request.operand
    );
  endfunction

  task automatic check_result(input expect_t expected);
    string what;
    what = describe(expected.request);
    if (rsp_entry != expected.request.entry) fail($sformatf("%s: entry %0d", what, rsp_entry));
    if (rsp_old_data != expected.old_data) begin
      fail($sformatf(
           "%s: old value %h, expected %h", what, rsp_old_data[63:0], expected.old_data[63:0]));
    end
    if (rsp_old_poison != expected.old_poison) fail($sformatf("%s: old poison", what));
    if (rsp_new_be != expected.new_be) begin
      fail($sformatf("%s: byte enables %h, expected %h", what, rsp_new_be, expected.new_be));
    end
    if (rsp_new_data != expected.new_data) begin
      fail($sformatf("%s: new beat %h, expected %h", what, rsp_new_data, expected.new_data));
    end
    if (rsp_new_poison != expected.new_poison) begin
      fail($sformatf("%s: new poison %b, expected %b", what, rsp_new_poison, expected.new_poison));
    end
    if (expected.cas_miss) cas_failures++;
    if (expected.old_poison) poisoned++;
    if (expected.old_poison && expected.cas_miss) poisoned_cas_misses++;
    checked++;
  endtask

  // Drive at the falling edge and check just ahead of the rising edge
  task automatic step(input bit in_reset);
    expect_t expected;
    @(negedge clk);
    rst_n     = !in_reset;
    rsp_ready = chance(pop_percent);
    if (in_reset) begin
      held = 1'b0;
    end
    if (!held) begin
      req_valid = 1'b0;
      if (stimulus.size() != 0 && chance(push_percent)) begin
        req       = stimulus.pop_front();
        req_valid = 1'b1;
      end
    end
    #(HalfPeriod - 1);

    if (in_reset) begin
      pending.delete();
      if (rsp_valid !== 1'b0) fail("result valid in reset");
      return;
    end
    cycle++;

    if (req_ready !== ((pending.size() < Stages) || rsp_ready)) begin
      fail($sformatf(
           "ready %b with %0d in flight and result ready %b", req_ready, pending.size(), rsp_ready
           ));
    end
    if (rsp_valid === 1'b1) begin
      if (pending.size() == 0) begin
        fail("result with no request in flight");
      end else begin
        check_result(pending[0]);
        if (rsp_ready) begin
          expected = pending.pop_front();
          if (stall_cycles == expected.stalls_at_accept && cycle - expected.accept_cycle != longint'(Stages)) begin
            fail($sformatf(
                 "%s: left after %0d cycles without a stall",
                 describe(
                     expected.request
                 ),
                 cycle - expected.accept_cycle
                 ));
          end
        end else begin
          stall_cycles++;
        end
      end
    end else if (rsp_valid !== 1'b0) begin
      fail("result valid unknown");
    end

    held = req_valid && !req_ready;
    if (req_valid && req_ready) begin
      expected                  = model(req);
      expected.accept_cycle     = cycle;
      expected.stalls_at_accept = stall_cycles;
      pending.push_back(expected);
    end
  endtask

  task automatic run(input int push, input int pop);
    push_percent = push;
    pop_percent  = pop;
    while (stimulus.size() != 0 || held) step(1'b0);
  endtask

  task automatic drain();
    push_percent = 0;
    pop_percent  = 100;
    repeat (4) step(1'b0);
    if (pending.size() != 0) fail($sformatf("%0d results never left", pending.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    longint start_cycle;
    int     stream_cycles;
    int     start_checked;

    errors       = 0;
    checked      = 0;
    cas_failures = 0;
    poisoned     = 0;
    poisoned_cas_misses = 0;
    cycle        = 0;
    stall_cycles = 0;
    held         = 1'b0;
    req_valid    = 1'b0;
    rsp_ready    = 1'b0;
    req          = make_request(ATOMIC_ADD, ATOMIC_SIZE_32, 0, '0, '0, '0);
    rst_n        = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("requests=%d", random_requests)) random_requests = RandomRequests;
    rng_q = {32'h9E37_79B9, seed} ^ 64'hD1B5_4A32_D192_ED03;

    push_percent = 50;
    pop_percent = 50;
    repeat (3) step(1'b1);

    // Sweep, back to back with the result side stalling
    load_sweep();
    run(100, 70);
    drain();

    // Random traffic under changing pressure, with a reset in the middle
    for (int index = 0; index < int'(random_requests); index++) begin
      stimulus.push_back(random_request());
    end
    while (stimulus.size() != 0 || held) begin
      if (below(150) == 0) begin
        push_percent = int'(below(101));
        pop_percent  = 10 + int'(below(91));
      end
      if (stimulus.size() == int'(random_requests) - ResetRequest && !held) begin
        repeat (1 + below(3)) step(1'b1);
        // A request in the first cycle after reset
        push_percent = 100;
        step(1'b0);
      end
      step(1'b0);
    end
    drain();

    // Full rate: one result a cycle, three cycles after its request
    for (int index = 0; index < StreamRequests; index++) begin
      stimulus.push_back(random_request());
    end
    start_cycle   = cycle;
    start_checked = checked;
    run(100, 100);
    drain();
    stream_cycles = int'(cycle - start_cycle);
    if (checked - start_checked != StreamRequests || stream_cycles != StreamRequests + 4) begin
      fail($sformatf("stream of %0d took %0d cycles", StreamRequests, stream_cycles));
    end

    $display("atomic: %0d result checks, %0d failed CAS, %0d on poisoned words, %0d failed CAS on them",
             checked, cas_failures, poisoned, poisoned_cas_misses);
    if (poisoned_cas_misses == 0) fail("no failed CAS on a poisoned word was run");
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "atomic: %0d errors", errors);
    end
  end

endmodule
