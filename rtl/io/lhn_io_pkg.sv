// -----------------------------------------------------------------------------
// lhn_io_pkg.sv
// I/O port burst descriptors and address arithmetic
// -----------------------------------------------------------------------------

package lhn_io_pkg;
  import lhn_pkg::*;

  // Line slots per direction, and the transaction ID bit that names the direction
  localparam int unsigned IO_SLOTS = 32;
  localparam int unsigned IO_SLOT_WIDTH = 5;
  localparam int unsigned IO_TXN_DIR_BIT = TXN_ID_WIDTH - 1;
  localparam int unsigned IO_TABLE_WIDTH = 6;
  localparam int unsigned IO_LINE_COUNT_WIDTH = 7;
  localparam int unsigned IO_PAGE_WIDTH = 12;
  localparam int unsigned IO_MAX_SIZE = 5;
  localparam int unsigned IO_MAX_WRAP_LINES = 8;

  // One accepted AXI transaction
  typedef struct packed {
    logic [AXI_ID_WIDTH-1:0]        id;
    logic [PA_WIDTH-1:0]            addr;
    logic [7:0]                     len;
    logic [2:0]                     size;
    lhn_axi_burst_e                 burst;
    logic                           bad;
    logic [LINE_ADDR_WIDTH-1:0]     first_line;
    logic [IO_LINE_COUNT_WIDTH-1:0] lines;
  } lhn_io_burst_t;

  // The fields of a read burst that the splitter uses
  typedef struct packed {
    logic                           bad;
    logic [LINE_ADDR_WIDTH-1:0]     first_line;
    logic [IO_LINE_COUNT_WIDTH-1:0] lines;
  } lhn_io_split_t;

  // ---------------------------------------------------------------------------
  // Burst checks and line ranges
  // ---------------------------------------------------------------------------

  // Bytes moved by the whole burst, (len + 1) << size, at most 8 KiB
  function automatic logic [IO_PAGE_WIDTH+1:0] burst_bytes(input logic [7:0] len,
                                                           input logic [2:0] size);
    return (IO_PAGE_WIDTH + 2)'({1'b0, len} + 9'd1) << size;
  endfunction

  // Page offset of the last byte of the burst, with the carry out of the page
  function automatic logic [IO_PAGE_WIDTH+1:0] burst_end(
      input logic [IO_PAGE_WIDTH-1:0] offset, input logic [7:0] len, input logic [2:0] size);
    logic [IO_PAGE_WIDTH-1:0] size_mask;
    size_mask = IO_PAGE_WIDTH'((1 << size) - 1);
    return {2'b00, offset & ~size_mask} + burst_bytes(len, size) - 1'b1;
  endfunction

  function automatic logic burst_bad(input logic [IO_PAGE_WIDTH-1:0] offset, input logic [7:0] len,
                                     input logic [2:0] size, input lhn_axi_burst_e burst);
    if (size > 3'(IO_MAX_SIZE)) begin
      return 1'b1;
    end
    case (burst)
      AXI_BURST_FIXED: return len > 8'd15;
      AXI_BURST_INCR: return (burst_end(offset, len, size) >> IO_PAGE_WIDTH) != '0;
      AXI_BURST_WRAP: begin
        return !(len inside {8'd1, 8'd3, 8'd7, 8'd15})
            || ((offset & IO_PAGE_WIDTH'((1 << size) - 1)) != '0);
      end
      default: return 1'b1;
    endcase
  endfunction

  function automatic lhn_io_burst_t burst_of(
      input logic [AXI_ID_WIDTH-1:0] id, input logic [PA_WIDTH-1:0] addr, input logic [7:0] len,
      input logic [2:0] size, input lhn_axi_burst_e burst_type);
    lhn_io_burst_t                     burst;
    logic          [IO_PAGE_WIDTH+1:0] total;
    logic          [IO_PAGE_WIDTH-1:0] end_offset;
    total            = burst_bytes(len, size);
    end_offset       = IO_PAGE_WIDTH'(burst_end(addr[IO_PAGE_WIDTH-1:0], len, size));
    burst.id         = id;
    burst.addr       = addr;
    burst.len        = len;
    burst.size       = size;
    burst.burst      = burst_type;
    burst.bad        = burst_bad(addr[IO_PAGE_WIDTH-1:0], len, size, burst_type);
    burst.first_line = addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    burst.lines      = 1;
    case (burst_type)
      AXI_BURST_INCR: begin
        burst.lines = IO_LINE_COUNT_WIDTH'(end_offset >> LINE_OFFSET_WIDTH)
                    - IO_LINE_COUNT_WIDTH'(addr[IO_PAGE_WIDTH-1:LINE_OFFSET_WIDTH]) + 1'b1;
      end
      AXI_BURST_WRAP: begin
        burst.first_line = addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]
                         & ~LINE_ADDR_WIDTH'(IO_PAGE_WIDTH'(total - 1'b1) >> LINE_OFFSET_WIDTH);
        if (total > (IO_PAGE_WIDTH + 2)'(LINE_BYTES)) begin
          burst.lines = IO_LINE_COUNT_WIDTH'(total >> LINE_OFFSET_WIDTH);
        end
      end
      default: begin
      end
    endcase
    if (burst.bad) begin
      burst.lines = '0;
    end
    return burst;
  endfunction

  // Address of the beat after the one at addr. Legal bursts stay inside one
  // 4 KiB page, so only the page offset is computed.
  function automatic logic [PA_WIDTH-1:0] next_beat_addr(
      input lhn_axi_burst_e burst, input logic [7:0] len, input logic [2:0] size,
      input logic [PA_WIDTH-1:0] addr);
    logic [IO_PAGE_WIDTH-1:0] step;
    logic [IO_PAGE_WIDTH-1:0] aligned;
    logic [IO_PAGE_WIDTH-1:0] incremented;
    logic [IO_PAGE_WIDTH-1:0] wrap_mask;
    step        = IO_PAGE_WIDTH'(1 << size);
    aligned     = addr[IO_PAGE_WIDTH-1:0] & ~(step - 1'b1);
    incremented = aligned + step;
    wrap_mask   = IO_PAGE_WIDTH'(burst_bytes(len, size) - 1'b1);
    case (burst)
      AXI_BURST_INCR: begin
        return {addr[PA_WIDTH-1:IO_PAGE_WIDTH], incremented};
      end
      AXI_BURST_WRAP: begin
        return {
          addr[PA_WIDTH-1:IO_PAGE_WIDTH],
          (addr[IO_PAGE_WIDTH-1:0] & ~wrap_mask) | (incremented & wrap_mask)
        };
      end
      default: begin
        return addr;
      end
    endcase
  endfunction

  // Byte lanes of the 32-byte data bus that a beat at addr may write
  function automatic logic [AXI_STRB_WIDTH-1:0] beat_lanes(input logic [2:0] size,
                                                           input logic [4:0] offset);
    logic [AXI_STRB_WIDTH-1:0] lanes;
    logic [               4:0] block;
    block = offset & ~5'((1 << size) - 1);
    lanes = AXI_STRB_WIDTH'((64'(1) << (1 << size)) - 1) << block;
    return lanes;
  endfunction

endpackage
