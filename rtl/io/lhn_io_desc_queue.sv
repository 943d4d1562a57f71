// -----------------------------------------------------------------------------
// lhn_io_desc_queue.sv
// Burst descriptor queue in a RAM with fetch-ahead stage
// -----------------------------------------------------------------------------

module lhn_io_desc_queue #(
    parameter  int WIDTH        = 8,
    parameter  int DEPTH        = 64,
    localparam int AddressWidth = $clog2(DEPTH),
    localparam int PointerWidth = AddressWidth + 1,
    localparam int StageDepth   = 3,
    localparam int StageWidth   = $clog2(StageDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Entry, which the caller only pushes with fewer than DEPTH entries held
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,

    // Oldest entry
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    input  logic             out_ready
);

  // Library cell outputs that the queue does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  logic [PointerWidth-1:0] write_ptr_q;
  logic [PointerWidth-1:0] fetch_ptr_q;
  logic                    bypass;
  logic                    fetch;
  logic                    fetch_pending_q;
  logic [       WIDTH-1:0] ram_read_data;
  logic                    stage_push;
  logic [       WIDTH-1:0] stage_in;
  logic [  StageWidth-1:0] stage_count;

  // ---------------------------------------------------------------------------
  // RAM
  // ---------------------------------------------------------------------------

  // An entry pushed while the RAM holds none waiting goes straight to the
  // stage, so the consumer sees it in the next cycle as it would a flop. Three
  // stage entries let one fetch issue every cycle, since the fetch decision
  // counts the fetch in flight and not the pop of the same cycle.
  assign bypass = in_valid && (fetch_ptr_q == write_ptr_q) && !fetch_pending_q
                && (stage_count < StageWidth'(StageDepth));
  assign fetch = (fetch_ptr_q != write_ptr_q)
               && ((stage_count + StageWidth'(fetch_pending_q)) < StageWidth'(StageDepth));

  lhn_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .clk          (clk),
      .write_enable (in_valid && !bypass),
      .write_mask   (1'b1),
      .write_address(write_ptr_q[AddressWidth-1:0]),
      .write_data   (in_data),
      .read_enable  (fetch),
      .read_address (fetch_ptr_q[AddressWidth-1:0]),
      .read_data    (ram_read_data)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q     <= '0;
      fetch_ptr_q     <= '0;
      fetch_pending_q <= 1'b0;
    end else begin
      if (in_valid) begin
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (bypass || fetch) begin
        fetch_ptr_q <= fetch_ptr_q + 1'b1;
      end
      fetch_pending_q <= fetch;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage
  // ---------------------------------------------------------------------------

  assign stage_push = bypass || fetch_pending_q;
  assign stage_in   = fetch_pending_q ? ram_read_data : in_data;

  // The head is a register of its own, so the consumer's first logic starts at a flop
  lhn_fifo #(
      .WIDTH  (WIDTH),
      .DEPTH  (StageDepth),
      .OUT_REG(1'b1)
  ) u_stage (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_push),
      .in_ready (),
      .in_data  (stage_in),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (stage_count),
      .full     (),
      .empty    ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
