// -----------------------------------------------------------------------------
// lhn_io_desc_queue_chk.sv
// Bound assertions for lhn_io_desc_queue
// -----------------------------------------------------------------------------

module lhn_io_desc_queue_chk #(
    parameter  int WIDTH        = 8,
    parameter  int DEPTH        = 64,
    localparam int AddressWidth = $clog2(DEPTH),
    localparam int PointerWidth = AddressWidth + 1,
    localparam int StageWidth   = 2
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    in_valid,
    input logic [       WIDTH-1:0] in_data,
    input logic                    out_valid,
    input logic [       WIDTH-1:0] out_data,
    input logic                    out_ready,
    input logic [PointerWidth-1:0] write_ptr_q,
    input logic [PointerWidth-1:0] fetch_ptr_q,
    input logic                    fetch_pending_q,
    input logic                    stage_push,
    input logic [  StageWidth-1:0] stage_count
);

  // Reference copy of every entry held, in push order
  logic [       WIDTH-1:0] model_q   [DEPTH];
  logic [PointerWidth-1:0] pop_ptr_q;
  logic                    pop;

  assign pop = out_valid && out_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_ptr_q <= '0;
    end else if (pop) begin
      pop_ptr_q <= pop_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      model_q[write_ptr_q[AddressWidth-1:0]] <= in_data;
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_no_overflow :
  assert property (in_valid |-> (write_ptr_q - pop_ptr_q) < PointerWidth'(DEPTH))
  else $error("lhn_io_desc_queue pushed with %0d entries held", DEPTH);

  a_pointer_order :
  assert property ((write_ptr_q - fetch_ptr_q) <= (write_ptr_q - pop_ptr_q))
  else $error("lhn_io_desc_queue fetched past its last entry");

  // Every fetched entry is in the stage or on its way from the RAM
  a_stage_count :
  assert property (PointerWidth'(stage_count) + PointerWidth'(fetch_pending_q)
                   == (fetch_ptr_q - pop_ptr_q))
  else $error("lhn_io_desc_queue stage out of step with its pointers");

  a_stage_room :
  assert property (stage_push |-> stage_count < 2'd3)
  else $error("lhn_io_desc_queue pushed into a full stage");

  a_out_order :
  assert property (out_valid |-> out_data == model_q[pop_ptr_q[AddressWidth-1:0]])
  else $error("lhn_io_desc_queue offered an entry out of push order");

endmodule

bind lhn_io_desc_queue lhn_io_desc_queue_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_lhn_io_desc_queue_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .in_valid       (in_valid),
    .in_data        (in_data),
    .out_valid      (out_valid),
    .out_data       (out_data),
    .out_ready      (out_ready),
    .write_ptr_q    (write_ptr_q),
    .fetch_ptr_q    (fetch_ptr_q),
    .fetch_pending_q(fetch_pending_q),
    .stage_push     (stage_push),
    .stage_count    (stage_count)
);
