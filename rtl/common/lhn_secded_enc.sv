// -----------------------------------------------------------------------------
// lhn_secded_enc.sv
// SECDED check bit encoder with poison pattern
// -----------------------------------------------------------------------------

module lhn_secded_enc #(
    parameter int DATA_WIDTH  = 64,
    parameter int CHECK_WIDTH = lhn_secded_pkg::check_width(DATA_WIDTH)
) (
    input  logic [ DATA_WIDTH-1:0] data,
    input  logic                   poison,
    output logic [CHECK_WIDTH-1:0] check
);

  localparam lhn_secded_pkg::column_table_t Columns = lhn_secded_pkg::columns(
      DATA_WIDTH, CHECK_WIDTH
  );

  logic [CHECK_WIDTH-1:0] parity;

  if (DATA_WIDTH > lhn_secded_pkg::MaxDataWidth) begin : g_width_check
    $error("DATA_WIDTH %0d is wider than the code table", DATA_WIDTH);
  end

  if (CHECK_WIDTH != lhn_secded_pkg::check_width(DATA_WIDTH)) begin : g_check_width_check
    $error("CHECK_WIDTH %0d does not fit DATA_WIDTH %0d", CHECK_WIDTH, DATA_WIDTH);
  end

  always_comb begin
    parity = '0;
    for (int index = 0; index < DATA_WIDTH; index++) begin
      parity ^= Columns[index][CHECK_WIDTH-1:0] & {CHECK_WIDTH{data[index]}};
    end
  end

  // Poisoned words store the inverted check bits
  assign check = poison ? ~parity : parity;

endmodule
