// -----------------------------------------------------------------------------
// lhn_ram_sp.sv
// Single-port RAM wrapper with one-cycle read
// -----------------------------------------------------------------------------

module lhn_ram_sp #(
    parameter  int WIDTH        = 32,
    parameter  int DEPTH        = 64,
    parameter  int MASK_WIDTH   = 1,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    write_enable,
    input  logic [  MASK_WIDTH-1:0] write_mask,
    input  logic [AddressWidth-1:0] address,
    input  logic [       WIDTH-1:0] write_data,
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
    localparam int Macro = lhn_ram_macro_pkg::select_sp(LaneWidth, DEPTH);

    // Each write lane has its own macros, which have no write mask
    for (genvar lane = 0; lane < MASK_WIDTH; lane++) begin : g_lane
      logic lane_enable;

      assign lane_enable = enable && (!write_enable || write_mask[lane]);

      lhn_ram_sp_tiles #(
          .WIDTH(LaneWidth),
          .DEPTH(DEPTH),
          .MACRO(Macro)
      ) u_tiles (
          .clk         (clk),
          .enable      (lane_enable),
          .write_enable(write_enable),
          .address     (address),
          .write_data  (write_data[lane*LaneWidth+:LaneWidth]),
          .read_data   (read_data[lane*LaneWidth+:LaneWidth])
      );
    end
`endif
  end else begin : g_flop
    logic [WIDTH-1:0] memory_q    [DEPTH];
    logic [WIDTH-1:0] read_data_q;
    logic             write_en;
    logic             read_en;

    assign write_en = enable && write_enable;
    assign read_en  = enable && !write_enable;

    always_ff @(posedge clk) begin
      if (write_en) begin
        for (int lane = 0; lane < MASK_WIDTH; lane++) begin
          if (write_mask[lane]) begin
            memory_q[address][lane*LaneWidth+:LaneWidth] <= write_data[lane*LaneWidth+:LaneWidth];
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data_q <= memory_q[address];
      end
    end

    assign read_data = read_data_q;
  end

endmodule
