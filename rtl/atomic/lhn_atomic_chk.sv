// -----------------------------------------------------------------------------
// lhn_atomic_chk.sv
// Bound assertions for lhn_atomic
// -----------------------------------------------------------------------------

module lhn_atomic_chk
  import lhn_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    input logic                                    trk_atomic_req_valid,
    input logic                                    atomic_trk_req_ready,
    input logic             [     ENTRY_WIDTH-1:0] trk_atomic_req_entry,
    input lhn_atomic_op_e                          trk_atomic_req_op,
    input lhn_atomic_size_e                        trk_atomic_req_size,
    input logic             [$clog2(BE_WIDTH)-1:0] trk_atomic_req_offset,
    input lhn_buf_beat_t                           trk_atomic_req_beat,
    input logic             [    2*WORD_WIDTH-1:0] trk_atomic_req_operand,
    input logic                                    atomic_trk_rsp_valid,
    input logic                                    trk_atomic_rsp_ready,
    input logic             [     ENTRY_WIDTH-1:0] atomic_trk_rsp_entry,
    input logic             [      DATA_WIDTH-1:0] atomic_trk_rsp_old_data,
    input logic                                    atomic_trk_rsp_old_poison,
    input logic             [      DATA_WIDTH-1:0] atomic_trk_rsp_new_data,
    input logic             [        BE_WIDTH-1:0] atomic_trk_rsp_new_be,
    input logic             [  WORDS_PER_BEAT-1:0] atomic_trk_rsp_new_poison
);

  localparam int unsigned WordBytes = WORD_WIDTH / 8;
  localparam int unsigned HalfWidth = WORD_WIDTH / 2;
  localparam int unsigned HalfBytes = HalfWidth / 8;
  localparam int unsigned Depth = 4;
  localparam int unsigned PointerWidth = $clog2(Depth);
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned Stages = 3;

  typedef struct packed {
    logic [ENTRY_WIDTH-1:0] entry;
    logic [BE_WIDTH-1:0]    bytes;
    logic                   wide;
    logic                   cas;
  } flight_t;

  logic                         push;
  logic                         pop;
  logic    [      BE_WIDTH-1:0] req_bytes;
  logic    [WORDS_PER_BEAT-1:0] rsp_words;
  flight_t                      req_flight;
  flight_t                      head;
  flight_t                      flight_q        [Depth];
  logic    [  PointerWidth-1:0] write_pointer_q;
  logic    [  PointerWidth-1:0] read_pointer_q;
  logic    [    CountWidth-1:0] count_q;
  logic                         unused_inputs;

  assign push = trk_atomic_req_valid && atomic_trk_req_ready;
  assign pop  = atomic_trk_rsp_valid && trk_atomic_rsp_ready;

  // ---------------------------------------------------------------------------
  // Expected byte lanes
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int byte_index = 0; byte_index < BE_WIDTH; byte_index++) begin
      if (trk_atomic_req_size == ATOMIC_SIZE_64) begin
        req_bytes[byte_index] = (byte_index / WordBytes == int'(trk_atomic_req_offset) / WordBytes);
      end else begin
        req_bytes[byte_index] = (byte_index / HalfBytes == int'(trk_atomic_req_offset) / HalfBytes);
      end
    end
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      rsp_words[word] = |atomic_trk_rsp_new_be[word*WordBytes+:WordBytes];
    end
  end

  assign req_flight.entry = trk_atomic_req_entry;
  assign req_flight.bytes = req_bytes;
  assign req_flight.wide  = (trk_atomic_req_size == ATOMIC_SIZE_64);
  assign req_flight.cas   = (trk_atomic_req_op == ATOMIC_CAS);

  // ---------------------------------------------------------------------------
  // Requests in flight
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= read_pointer_q + 1'b1;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      flight_q[write_pointer_q] <= req_flight;
    end
  end

  assign head = flight_q[read_pointer_q];

  // The operand and the old value are checked by the testbench
  assign unused_inputs = ^{
    trk_atomic_req_operand,
    atomic_trk_rsp_old_poison,
    atomic_trk_rsp_new_data,
    trk_atomic_req_beat.written,
    trk_atomic_req_beat.data
  };

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Requests
  // ---------------------------------------------------------------------------

  a_control_known :
  assert property (!$isunknown({trk_atomic_req_valid, atomic_trk_req_ready, atomic_trk_rsp_valid}))
  else $error("lhn_atomic handshake is unknown");

  a_req_known :
  assert property (trk_atomic_req_valid |-> !$isunknown(
      {trk_atomic_req_entry, trk_atomic_req_op, trk_atomic_req_size, trk_atomic_req_offset}
  ))
  else $error("lhn_atomic request fields are unknown");

  a_size_onehot :
  assert property (trk_atomic_req_valid |-> $onehot(
      {trk_atomic_req_size == ATOMIC_SIZE_32, trk_atomic_req_size == ATOMIC_SIZE_64}
  ))
  else $error("lhn_atomic size is not exactly one of 32 or 64 bits");

  a_op_legal :
  assert property (trk_atomic_req_valid |-> (4'(trk_atomic_req_op) <= 4'(ATOMIC_CAS)))
  else $error("lhn_atomic op %0h is illegal", trk_atomic_req_op);

  a_offset_aligned :
  assert property (trk_atomic_req_valid && (trk_atomic_req_size == ATOMIC_SIZE_64) |->
                   (int'(trk_atomic_req_offset) % WordBytes == 0))
  else $error("lhn_atomic 64-bit offset %0d is not aligned", trk_atomic_req_offset);

  a_offset_aligned_32 :
  assert property (trk_atomic_req_valid && (trk_atomic_req_size == ATOMIC_SIZE_32) |->
                   (int'(trk_atomic_req_offset) % HalfBytes == 0))
  else $error("lhn_atomic 32-bit offset %0d is not aligned", trk_atomic_req_offset);

  a_target_filled :
  assert property (trk_atomic_req_valid |-> ((trk_atomic_req_beat.valid & req_bytes) == req_bytes))
  else $error("lhn_atomic target bytes are not yet valid in the line buffer");

  a_req_stable :
  assert property (trk_atomic_req_valid && !atomic_trk_req_ready |=>
                   trk_atomic_req_valid && $stable(
      trk_atomic_req_entry
  ) && $stable(
      trk_atomic_req_op
  ) && $stable(
      trk_atomic_req_size
  ) && $stable(
      trk_atomic_req_offset
  ) && $stable(
      trk_atomic_req_beat
  ) && $stable(
      trk_atomic_req_operand
  ))
  else $error("lhn_atomic request changed while stalled");

  // ---------------------------------------------------------------------------
  // Pipeline
  // ---------------------------------------------------------------------------

  a_count_bound :
  assert property (count_q <= CountWidth'(Stages))
  else $error("lhn_atomic holds more than %0d requests", Stages);

  a_ready :
  assert property (atomic_trk_req_ready == ((count_q < CountWidth'(Stages)) || trk_atomic_rsp_ready))
  else $error("lhn_atomic ready does not follow its three-stage occupancy");

  a_latency :
  assert property (push ##1 (!atomic_trk_rsp_valid || trk_atomic_rsp_ready)
                   ##1 (!atomic_trk_rsp_valid || trk_atomic_rsp_ready) |=>
                   atomic_trk_rsp_valid && (atomic_trk_rsp_entry == $past(
      trk_atomic_req_entry, 3
  )))
  else $error("lhn_atomic result did not leave three cycles after its request");

  a_rsp_has_request :
  assert property (atomic_trk_rsp_valid |-> (count_q != '0) && (atomic_trk_rsp_entry == head.entry))
  else $error("lhn_atomic result entry %0d matches no request in order", atomic_trk_rsp_entry);

  a_rsp_stable :
  assert property (atomic_trk_rsp_valid && !trk_atomic_rsp_ready |=>
                   atomic_trk_rsp_valid && $stable(
      atomic_trk_rsp_entry
  ) && $stable(
      atomic_trk_rsp_old_data
  ) && $stable(
      atomic_trk_rsp_old_poison
  ) && $stable(
      atomic_trk_rsp_new_data
  ) && $stable(
      atomic_trk_rsp_new_be
  ) && $stable(
      atomic_trk_rsp_new_poison
  ))
  else $error("lhn_atomic result changed while stalled");

  // ---------------------------------------------------------------------------
  // Results
  // ---------------------------------------------------------------------------

  a_mask_within_operand :
  assert property (atomic_trk_rsp_valid |-> ((atomic_trk_rsp_new_be & ~head.bytes) == '0))
  else $error("lhn_atomic byte mask %h leaves the operand bytes", atomic_trk_rsp_new_be);

  a_mask_whole :
  assert property (atomic_trk_rsp_valid |->
                   (atomic_trk_rsp_new_be == head.bytes) ||
                   (head.cas && !atomic_trk_rsp_old_poison && (atomic_trk_rsp_new_be == '0)))
  else
    $error(
        "lhn_atomic byte mask %h is neither the operand nor a failed CAS on a clean word",
        atomic_trk_rsp_new_be
    );

  a_poison_within_mask :
  assert property (atomic_trk_rsp_valid |-> ((atomic_trk_rsp_new_poison & ~rsp_words) == '0))
  else $error("lhn_atomic poisons a word it does not write");

  a_old_value_aligned :
  assert property (atomic_trk_rsp_valid |->
                   ((atomic_trk_rsp_old_data >> (head.wide ? WORD_WIDTH : HalfWidth)) == '0))
  else $error("lhn_atomic old value has bits above its size");

  // ---------------------------------------------------------------------------
  // Coverage
  // ---------------------------------------------------------------------------

  c_back_to_back :
  cover property (push ##1 push ##1 push);

  c_stall_full :
  cover property (trk_atomic_req_valid && !atomic_trk_req_ready);

  c_cas_fail :
  cover property (atomic_trk_rsp_valid && head.cas && (atomic_trk_rsp_new_be == '0));

endmodule

bind lhn_atomic lhn_atomic_chk u_lhn_atomic_chk (
    .clk                      (clk),
    .rst_n                    (rst_n),
    .trk_atomic_req_valid     (trk_atomic_req_valid),
    .atomic_trk_req_ready     (atomic_trk_req_ready),
    .trk_atomic_req_entry     (trk_atomic_req_entry),
    .trk_atomic_req_op        (trk_atomic_req_op),
    .trk_atomic_req_size      (trk_atomic_req_size),
    .trk_atomic_req_offset    (trk_atomic_req_offset),
    .trk_atomic_req_beat      (trk_atomic_req_beat),
    .trk_atomic_req_operand   (trk_atomic_req_operand),
    .atomic_trk_rsp_valid     (atomic_trk_rsp_valid),
    .trk_atomic_rsp_ready     (trk_atomic_rsp_ready),
    .atomic_trk_rsp_entry     (atomic_trk_rsp_entry),
    .atomic_trk_rsp_old_data  (atomic_trk_rsp_old_data),
    .atomic_trk_rsp_old_poison(atomic_trk_rsp_old_poison),
    .atomic_trk_rsp_new_data  (atomic_trk_rsp_new_data),
    .atomic_trk_rsp_new_be    (atomic_trk_rsp_new_be),
    .atomic_trk_rsp_new_poison(atomic_trk_rsp_new_poison)
);
