// -----------------------------------------------------------------------------
// lhn_secded_dec.sv
// SECDED decoder with correction and optional poison bit
// -----------------------------------------------------------------------------

module lhn_secded_dec #(
    parameter int DATA_WIDTH  = 64,
    parameter bit POISON_BIT  = 1'b0,
    parameter int CHECK_WIDTH = lhn_secded_pkg::check_width(DATA_WIDTH + int'(POISON_BIT))
) (
    input  logic [ DATA_WIDTH-1:0] data,
    input  logic                   poison,
    input  logic [CHECK_WIDTH-1:0] check,
    output logic [ DATA_WIDTH-1:0] corrected_data,
    output logic [CHECK_WIDTH-1:0] syndrome,
    output logic                   single_error,
    output logic                   double_error,
    output logic                   poisoned
);

  localparam int CodeDataWidth = DATA_WIDTH + int'(POISON_BIT);

  localparam lhn_secded_pkg::column_table_t Columns = lhn_secded_pkg::columns(
      CodeDataWidth, CHECK_WIDTH
  );

  logic [  CHECK_WIDTH-1:0] expected_check;
  logic [CodeDataWidth-1:0] data_flip;
  logic                     check_match;
  logic                     syndrome_odd;

  lhn_secded_enc #(
      .DATA_WIDTH (DATA_WIDTH),
      .POISON_BIT (POISON_BIT),
      .CHECK_WIDTH(CHECK_WIDTH)
  ) u_enc (
      .data  (data),
      .poison(poison),
      .check (expected_check)
  );

  assign syndrome = check ^ expected_check;

  // Column match
  always_comb begin
    for (int index = 0; index < CodeDataWidth; index++) begin
      data_flip[index] = syndrome == Columns[index][CHECK_WIDTH-1:0];
    end
  end

  assign check_match = $onehot(syndrome);
  assign syndrome_odd = ^syndrome;

  // Flags
  assign single_error = syndrome_odd && ((|data_flip) || check_match);
  assign double_error = (|syndrome) && !single_error;

  assign corrected_data = data ^ data_flip[DATA_WIDTH-1:0];

  // Poison is corrected like any data bit. Under a double error it is the stored bit.
  if (POISON_BIT) begin : g_poison
    assign poisoned = poison ^ data_flip[DATA_WIDTH];
  end else begin : g_no_poison
    assign poisoned = 1'b0;
  end

endmodule
