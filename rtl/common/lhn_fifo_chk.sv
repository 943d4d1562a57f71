// -----------------------------------------------------------------------------
// lhn_fifo_chk.sv
// Bound assertions for lhn_fifo
// -----------------------------------------------------------------------------

module lhn_fifo_chk #(
    parameter  int WIDTH      = 8,
    parameter  int DEPTH      = 2,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  in_valid,
    input logic                  in_ready,
    input logic [     WIDTH-1:0] in_data,
    input logic                  out_valid,
    input logic                  out_ready,
    input logic [     WIDTH-1:0] out_data,
    input logic [CountWidth-1:0] count,
    input logic                  full,
    input logic                  empty
);

  logic                  push;
  logic                  pop;
  logic [CountWidth-1:0] model_count_q;
  logic [     WIDTH-1:0] model_entry_q [DEPTH];
  logic [     WIDTH-1:0] model_entry_d [DEPTH];

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // Occupancy model
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_count_q <= '0;
    end else if (push != pop) begin
      model_count_q <= push ? model_count_q + 1'b1 : model_count_q - 1'b1;
    end
  end

  // Reference queue, head at entry 0
  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      model_entry_d[index] = model_entry_q[index];
    end
    if (pop) begin
      for (int index = 0; index < DEPTH - 1; index++) begin
        model_entry_d[index] = model_entry_q[index+1];
      end
    end
    if (push) begin
      model_entry_d[32'(model_count_q)-32'(pop)] = in_data;
    end
  end

  always_ff @(posedge clk) begin
    if (push || pop) begin
      for (int index = 0; index < DEPTH; index++) begin
        model_entry_q[index] <= model_entry_d[index];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  // The head must match the reference queue, so no entry is lost, repeated or reordered
  always @(posedge clk) begin
    if (rst_n) begin
      a_order :
      assert (!out_valid || out_data === model_entry_q[0])
      else $error("lhn_fifo head %h, expected %h", out_data, model_entry_q[0]);

      a_count_exact :
      assert (count == model_count_q)
      else $error("lhn_fifo count %0d, expected %0d", count, model_count_q);

      a_handshake :
      assert (in_ready == !full && out_valid == !empty)
      else $error("lhn_fifo handshake disagrees with its flags");
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_no_push_when_full :
  assert property (full |-> !in_ready)
  else $error("lhn_fifo accepted a push while full");

  a_no_pop_when_empty :
  assert property (empty |-> !out_valid)
  else $error("lhn_fifo offered data while empty");

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("lhn_fifo output changed while stalled");

  a_count_bound :
  assert property (32'(count) <= DEPTH)
  else $error("lhn_fifo count %0d exceeds depth %0d", count, DEPTH);

  a_count_model :
  assert property (count == model_count_q)
  else $error("lhn_fifo count %0d, expected %0d", count, model_count_q);

  a_flags :
  assert property ((full == (count == CountWidth'(DEPTH))) && (empty == (count == '0)))
  else $error("lhn_fifo flags disagree with count");

  a_order_sva :
  assert property (out_valid |-> out_data === model_entry_q[0])
  else $error("lhn_fifo head %h, expected %h", out_data, model_entry_q[0]);
`endif

endmodule

bind lhn_fifo lhn_fifo_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_lhn_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count),
    .full     (full),
    .empty    (empty)
);
