// -----------------------------------------------------------------------------
// lhn_skid_chk.sv
// Bound assertions for lhn_skid
// -----------------------------------------------------------------------------

module lhn_skid_chk #(
    parameter int WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic       push;
  logic       pop;
  logic [1:0] model_count_q;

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

  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_no_push_when_full :
  assert property (model_count_q == 2'd2 |-> !in_ready)
  else $error("lhn_skid accepted a push while full");

  a_no_pop_when_empty :
  assert property (model_count_q == 2'd0 |-> !out_valid)
  else $error("lhn_skid offered data while empty");

  a_ready_when_not_full :
  assert property (model_count_q < 2'd2 |-> in_ready)
  else $error("lhn_skid dropped ready with a free entry");

  a_out_stable :
  assert property (out_valid && !out_ready |=> out_valid && $stable(out_data))
  else $error("lhn_skid output changed while stalled");

  a_count_bound :
  assert property (model_count_q <= 2'd2)
  else $error("lhn_skid holds more than two entries");

endmodule

bind lhn_skid lhn_skid_chk #(
    .WIDTH(WIDTH)
) u_lhn_skid_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data)
);
