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

  localparam int Fold = lhn_ram_macro_pkg::rf_fold(WIDTH, DEPTH, lhn_ram_macro_pkg::RfWidth[MACRO]);
  localparam int FoldedWidth = WIDTH * Fold;
  localparam int FoldedDepth = (DEPTH + Fold - 1) / Fold;
  localparam int FoldedAddressWidth = (FoldedDepth > 1) ? $clog2(FoldedDepth) : 1;
  localparam int SlotWidth = (Fold > 1) ? $clog2(Fold) : 1;

  localparam int MacroDepth = lhn_ram_macro_pkg::RfDepth[MACRO];
  localparam int MacroWidth = lhn_ram_macro_pkg::RfWidth[MACRO];
  localparam int MacroAddressWidth = $clog2(MacroDepth);
  localparam int Rows = (FoldedDepth + MacroDepth - 1) / MacroDepth;
  localparam int Columns = (FoldedWidth + MacroWidth - 1) / MacroWidth;
  localparam int RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int RowSlots = 2 ** RowWidth;
  localparam int WideWidth = Columns * MacroWidth;

  logic [FoldedAddressWidth-1:0] folded_write_address;
  logic [FoldedAddressWidth-1:0] folded_read_address;
  logic [       FoldedWidth-1:0] folded_write_data;
  logic [       FoldedWidth-1:0] folded_write_mask;
  logic [       FoldedWidth-1:0] folded_read_data;
  logic [ MacroAddressWidth-1:0] macro_write_address;
  logic [ MacroAddressWidth-1:0] macro_read_address;
  logic [          RowWidth-1:0] write_row;
  logic [          RowWidth-1:0] read_row;
  logic [          RowWidth-1:0] read_row_q;
  logic [         WideWidth-1:0] write_data_wide;
  logic [         WideWidth-1:0] write_mask_wide;
  logic [         WideWidth-1:0] row_read_data        [RowSlots];
  logic [         WideWidth-1:0] read_data_wide;

  // ---------------------------------------------------------------------------
  // Word folding
  // ---------------------------------------------------------------------------

  // A narrow array keeps Fold words in one macro row. The low address bits pick
  // the slot, and the bit mask writes that slot alone.
  if (Fold > 1) begin : g_fold
    logic [SlotWidth-1:0] write_slot;
    logic [SlotWidth-1:0] read_slot;
    logic [SlotWidth-1:0] read_slot_q;

    assign write_slot           = write_address[SlotWidth-1:0];
    assign read_slot            = read_address[SlotWidth-1:0];
    assign folded_write_address = FoldedAddressWidth'(write_address >> SlotWidth);
    assign folded_read_address  = FoldedAddressWidth'(read_address >> SlotWidth);
    assign folded_write_data    = {Fold{write_data}};

    always_comb begin
      for (int slot = 0; slot < Fold; slot++) begin
        folded_write_mask[slot*WIDTH+:WIDTH] =
            (write_slot == SlotWidth'(slot)) ? write_bit_mask : '0;
      end
    end

    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_slot_q <= read_slot;
      end
    end

    assign read_data = folded_read_data[read_slot_q*WIDTH+:WIDTH];
  end else begin : g_no_fold
    assign folded_write_address = write_address;
    assign folded_read_address  = read_address;
    assign folded_write_data    = write_data;
    assign folded_write_mask    = write_bit_mask;
    assign read_data            = folded_read_data;
  end

  // ---------------------------------------------------------------------------
  // Address split
  // ---------------------------------------------------------------------------

  if (Rows > 1) begin : g_rows
    assign macro_write_address = folded_write_address[MacroAddressWidth-1:0];
    assign macro_read_address  = folded_read_address[MacroAddressWidth-1:0];
    assign write_row           = folded_write_address[FoldedAddressWidth-1:MacroAddressWidth];
    assign read_row            = folded_read_address[FoldedAddressWidth-1:MacroAddressWidth];
  end else begin : g_one_row
    assign macro_write_address = MacroAddressWidth'(folded_write_address);
    assign macro_read_address  = MacroAddressWidth'(folded_read_address);
    assign write_row           = '0;
    assign read_row            = '0;
  end

  assign write_data_wide = WideWidth'(folded_write_data);
  assign write_mask_wide = WideWidth'(folded_write_mask);

  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_row_q <= read_row;
    end
  end

  // Row numbers past the last macro row read zero, so that no read leaves the array
  for (genvar row_index = Rows; row_index < RowSlots; row_index++) begin : g_spare_row
    assign row_read_data[row_index] = '0;
  end

  assign read_data_wide   = row_read_data[read_row_q];
  assign folded_read_data = read_data_wide[FoldedWidth-1:0];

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
