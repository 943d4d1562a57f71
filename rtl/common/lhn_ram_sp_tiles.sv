// -----------------------------------------------------------------------------
// lhn_ram_sp_tiles.sv
// Single-port RAM built from tiled ASAP7 macros
// -----------------------------------------------------------------------------

module lhn_ram_sp_tiles #(
    parameter  int WIDTH        = 64,
    parameter  int DEPTH        = 128,
    parameter  int MACRO        = lhn_ram_macro_pkg::Sp128x64,
    localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic                    clk,
    input  logic                    enable,
    input  logic                    write_enable,
    input  logic [AddressWidth-1:0] address,
    input  logic [       WIDTH-1:0] write_data,
    output logic [       WIDTH-1:0] read_data
);

  localparam int MacroDepth = lhn_ram_macro_pkg::SpDepth[MACRO];
  localparam int MacroWidth = lhn_ram_macro_pkg::SpWidth[MACRO];
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int WideWidth = Columns * MacroWidth;

  logic [MacroAddressWidth-1:0] macro_address;
  logic [         RowWidth-1:0] row;
  logic [         RowWidth-1:0] read_row_q;
  logic                         read_row_en;
  logic [        WideWidth-1:0] write_data_wide;
  logic [        WideWidth-1:0] row_read_data   [Rows];
  logic [        WideWidth-1:0] read_data_wide;

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------

  if (Rows > 1) begin : g_rows
    assign macro_address = address[MacroAddressWidth-1:0];
    assign row           = address[AddressWidth-1:MacroAddressWidth];
  end else begin : g_one_row
    assign macro_address = MacroAddressWidth'(address);
    assign row           = '0;
  end

  assign write_data_wide = WideWidth'(write_data);
  assign read_row_en     = enable && !write_enable;

  always_ff @(posedge clk) begin
    if (read_row_en) begin
      read_row_q <= row;
    end
  end

  assign read_data_wide = row_read_data[read_row_q];
  assign read_data      = read_data_wide[WIDTH-1:0];

  // ---------------------------------------------------------------------------
  // Macro array
  // ---------------------------------------------------------------------------

  for (genvar row_index = 0; row_index < Rows; row_index++) begin : g_row
    logic row_enable;

    assign row_enable = enable && (row == RowWidth'(row_index));

    for (genvar column = 0; column < Columns; column++) begin : g_column
      logic [MacroWidth-1:0] macro_write_data;
      logic [MacroWidth-1:0] macro_read_data;

      assign macro_write_data = write_data_wide[column*MacroWidth+:MacroWidth];
      assign row_read_data[row_index][column*MacroWidth+:MacroWidth] = macro_read_data;

      case (MACRO)
        lhn_ram_macro_pkg::Sp64x21: begin : g_64x21
          fakeram7_64x21 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
        lhn_ram_macro_pkg::Sp64x25: begin : g_64x25
          fakeram7_64x25 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
        lhn_ram_macro_pkg::Sp64x28: begin : g_64x28
          fakeram7_64x28 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
        lhn_ram_macro_pkg::Sp64x256: begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
        lhn_ram_macro_pkg::Sp128x64: begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
        lhn_ram_macro_pkg::Sp256x32: begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
        lhn_ram_macro_pkg::Sp256x34: begin : g_256x34
          fakeram7_256x34 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
        lhn_ram_macro_pkg::Sp256x256: begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
        default:
        begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (row_enable),
              .we_in  (write_enable),
              .addr_in(macro_address),
              .wd_in  (macro_write_data),
              .rd_out (macro_read_data)
          );
        end
      endcase
    end
  end

endmodule
