// -----------------------------------------------------------------------------
// lhn_io_write_cover.sv
// Full, partial and empty lines of I/O writes
// -----------------------------------------------------------------------------

module lhn_io_write_cover
  import lhn_pkg::*;
#(
    parameter int unsigned LINE_STRB_WIDTH = 64
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       issue_send,
    input logic                       issue_ready,
    input logic                       issue_skip,
    input logic [LINE_STRB_WIDTH-1:0] issue_strb
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_io_line_full: cover property (issue_send && issue_ready && (&issue_strb));
  c_io_line_partial: cover property (issue_send && issue_ready && !(&issue_strb));
  c_io_line_empty: cover property (issue_skip);

endmodule

bind lhn_io_write lhn_io_write_cover #(
    .LINE_STRB_WIDTH(LineStrbWidth)
) u_lhn_io_write_cover (
    .clk        (clk),
    .rst_n      (rst_n),
    .issue_send (issue_send),
    .issue_ready(issue_ready),
    .issue_skip (issue_skip),
    .issue_strb (slot_strb_q[issue_slot])
);
