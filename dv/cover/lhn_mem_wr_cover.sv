// -----------------------------------------------------------------------------
// lhn_mem_wr_cover.sv
// Write table of the memory write path
// -----------------------------------------------------------------------------

module lhn_mem_wr_cover
#(
    parameter int unsigned TABLE_SIZE = 32
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [TABLE_SIZE-1:0] table_valid_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_write_table_full: cover property (&table_valid_q);

  // Count for directed tests
  always @(posedge clk) begin
    if (rst_n && (&table_valid_q)) lhn_cover_count_pkg::add_write_table_full();
  end

endmodule

bind lhn_mem_wr lhn_mem_wr_cover #(
    .TABLE_SIZE(WRITE_TABLE_SIZE)
) u_lhn_mem_wr_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .table_valid_q(table_valid_q)
);
