// -----------------------------------------------------------------------------
// lhn_ram_1r1w.sv
// One-read one-write RAM wrapper with one-cycle read
// -----------------------------------------------------------------------------

module lhn_ram_1r1w #(
    parameter  int WIDTH        = 32,
    parameter  int DEPTH        = 64,
    parameter  int MASK_WIDTH   = 1,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    write_enable,
    input  logic [  MASK_WIDTH-1:0] write_mask,
    input  logic [AddressWidth-1:0] write_address,
    input  logic [       WIDTH-1:0] write_data,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       WIDTH-1:0] read_data
);

  localparam int LaneWidth = WIDTH / MASK_WIDTH;

  if ((LaneWidth * MASK_WIDTH) != WIDTH) begin : g_mask_check
    $error("WIDTH %0d is not a multiple of MASK_WIDTH %0d", WIDTH, MASK_WIDTH);
  end

`ifdef LHN_ASAP7_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  // Arrays of this size or less stay in flops
  localparam int FlopLimitBits = 4096;
  localparam bit UseMacros = MacroBuild && ((WIDTH * DEPTH) > FlopLimitBits);

  if (UseMacros) begin : g_macro
`ifdef LHN_ASAP7_MACROS
    logic [WIDTH-1:0] write_bit_mask;

    always_comb begin
      for (int lane = 0; lane < MASK_WIDTH; lane++) begin
        write_bit_mask[lane*LaneWidth+:LaneWidth] = {LaneWidth{write_mask[lane]}};
      end
    end

    lhn_ram_1r1w_tiles #(
        .WIDTH(WIDTH),
        .DEPTH(DEPTH),
        .MACRO(lhn_ram_macro_pkg::select_1r1w(WIDTH, DEPTH))
    ) u_tiles (
        .clk           (clk),
        .write_enable  (write_enable),
        .write_bit_mask(write_bit_mask),
        .write_address (write_address),
        .write_data    (write_data),
        .read_enable   (read_enable),
        .read_address  (read_address),
        .read_data     (read_data)
    );
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] memory_q   [DEPTH];
    logic [WIDTH-1:0] read_data_q;

    // A read of the address being written returns the old word
    always_ff @(posedge clk) begin
      if (write_enable) begin
        for (int lane = 0; lane < MASK_WIDTH; lane++) begin
          if (write_mask[lane]) begin
            memory_q[write_address][lane*LaneWidth+:LaneWidth] <= write_data[lane*LaneWidth+:LaneWidth];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data_q <= memory_q[read_address];
      end
    end

    assign read_data = read_data_q;
  end

endmodule
