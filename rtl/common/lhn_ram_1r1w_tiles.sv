// -----------------------------------------------------------------------------
// lhn_ram_1r1w_tiles.sv
// One-read one-write RAM built from tiled ASAP7 macros
// -----------------------------------------------------------------------------

module lhn_ram_1r1w_tiles #(
    parameter  int WIDTH        = 64,
    parameter  int DEPTH        = 128,
    parameter  int MACRO        = lhn_ram_macro_pkg::Rf128x64,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    write_enable,
    input  logic [       WIDTH-1:0] write_bit_mask,
    input  logic [AddressWidth-1:0] write_address,
    input  logic [       WIDTH-1:0] write_data,
    input  logic                    read_enable,
    input  logic [AddressWidth-1:0] read_address,
    output logic [       WIDTH-1:0] read_data
);

  localparam int MacroDepth = lhn_ram_macro_pkg::RfDepth[MACRO];
  localparam int MacroWidth = lhn_ram_macro_pkg::RfWidth[MACRO];
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int WideWidth = Columns * MacroWidth;

  logic [MacroAddressWidth-1:0] macro_write_address;
  logic [MacroAddressWidth-1:0] macro_read_address;
  logic [         RowWidth-1:0] write_row;
  logic [         RowWidth-1:0] read_row;
  logic [         RowWidth-1:0] read_row_q;
  logic [        WideWidth-1:0] write_data_wide;
  logic [        WideWidth-1:0] write_mask_wide;
  logic [        WideWidth-1:0] row_read_data       [Rows];
  logic [        WideWidth-1:0] read_data_wide;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------

  if (Rows > 1) begin : g_rows
    assign macro_write_address = write_address[MacroAddressWidth-1:0];
    assign macro_read_address  = read_address[MacroAddressWidth-1:0];
    assign write_row           = write_address[AddressWidth-1:MacroAddressWidth];
    assign read_row            = read_address[AddressWidth-1:MacroAddressWidth];
  end else begin : g_one_row
    assign macro_write_address = MacroAddressWidth'(write_address);
    assign macro_read_address  = MacroAddressWidth'(read_address);
    assign write_row           = '0;
    assign read_row            = '0;
  end

  assign write_data_wide = WideWidth'(write_data);
  assign write_mask_wide = WideWidth'(write_bit_mask);

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_row_q <= read_row;
    end
  end

  assign read_data_wide = row_read_data[read_row_q];
  assign read_data      = read_data_wide[WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------

  for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
    logic row_write_enable;
    logic row_read_enable;

    assign row_write_enable = write_enable && (write_row == RowWidth'(row_index));
    assign row_read_enable  = read_enable && (read_row == RowWidth'(row_index));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      logic [MacroWidth-1:0] macro_write_data;
      logic [MacroWidth-1:0] macro_write_mask;
      logic [MacroWidth-1:0] macro_read_data;

      assign macro_write_data = write_data_wide[column*MacroWidth+:MacroWidth];
      assign macro_write_mask = write_mask_wide[column*MacroWidth+:MacroWidth];
      assign row_read_data[row_index][column*MacroWidth+:MacroWidth] = macro_read_data;

      case (MACRO)
        lhn_ram_macro_pkg::Rf32x46: begin : g_32x46
          fakeregfile_32x46 u_macro (
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (macro_write_data),
              .wmask_in (macro_write_mask),
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(macro_read_data)
          );
        end
        lhn_ram_macro_pkg::Rf64x64: begin : g_64x64
          fakeregfile_64x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (macro_write_data),
              .wmask_in (macro_write_mask),
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(macro_read_data)
          );
        end
        default:
        begin : g_128x64
          fakeregfile_128x64 u_macro (
              .wclk     (clk),
              .wen_in   (row_write_enable),
              .waddr_in (macro_write_address),
              .wdata_in (macro_write_data),
              .wmask_in (macro_write_mask),
              .rclk     (clk),
              .ren_in   (row_read_enable),
              .raddr_in (macro_read_address),
              .rdata_out(macro_read_data)
          );
        end
      endcase
    end
  end

endmodule
