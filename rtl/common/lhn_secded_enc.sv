// -----------------------------------------------------------------------------
// lhn_secded_enc.sv
// SECDED check bit encoder with optional poison bit
// -----------------------------------------------------------------------------

module lhn_secded_enc #(
    parameter int DATA_WIDTH  = 64,
    parameter bit POISON_BIT  = 1'b0,
    parameter int CHECK_WIDTH = lhn_secded_pkg::check_width(DATA_WIDTH + int'(POISON_BIT))
) (
    input  logic [ DATA_WIDTH-1:0] data,
    input  logic                   poison,
    output logic [CHECK_WIDTH-1:0] check
);

  // The poison bit, when present, is the code's top data bit
  localparam int CodeDataWidth = DATA_WIDTH + int'(POISON_BIT);

  localparam lhn_secded_pkg::column_table_t Columns = lhn_secded_pkg::columns(
      CodeDataWidth, CHECK_WIDTH
  );

  logic [CodeDataWidth-1:0] code_data;

  if (CodeDataWidth > lhn_secded_pkg::MaxDataWidth) begin : g_width_check
    $error("DATA_WIDTH %0d is wider than the code table", DATA_WIDTH);
  end

  if (CHECK_WIDTH != lhn_secded_pkg::check_width(CodeDataWidth)) begin : g_check_width_check
    $error("CHECK_WIDTH %0d does not fit %0d data bits", CHECK_WIDTH, CodeDataWidth);
  end

  if (POISON_BIT) begin : g_poison
    assign code_data = {poison, data};
  end else begin : g_no_poison
    logic unused_poison;

    assign code_data     = data;
    assign unused_poison = poison;
  end

  always_comb begin
    check = '0;
    for (int index = 0; index < CodeDataWidth; index++) begin
      check ^= Columns[index][CHECK_WIDTH-1:0] & {CHECK_WIDTH{code_data[index]}};
    end
  end

endmodule
