// -----------------------------------------------------------------------------
// lhn_secded_dec.sv
// SECDED decoder with correction and poison detection
// -----------------------------------------------------------------------------

module lhn_secded_dec #(
    parameter int DATA_WIDTH  = 64,
    parameter int CHECK_WIDTH = lhn_secded_pkg::check_width(DATA_WIDTH)
) (
    input  logic [ DATA_WIDTH-1:0] data,
    input  logic [CHECK_WIDTH-1:0] check,
    output logic [ DATA_WIDTH-1:0] corrected_data,
    output logic [CHECK_WIDTH-1:0] syndrome,
    output logic                   single_error,
    output logic                   double_error,
    output logic                   poisoned
);

  localparam lhn_secded_pkg::column_table_t Columns = lhn_secded_pkg::columns(
      DATA_WIDTH, CHECK_WIDTH
  );

  logic [CHECK_WIDTH-1:0] expected_check;
  logic [ DATA_WIDTH-1:0] data_flip;
  logic                   check_match;
  logic                   syndrome_odd;

  // All ones must stay outside the column set for poison to decode as uncorrectable
  if (Columns[DATA_WIDTH-1][CHECK_WIDTH-1:0] == {CHECK_WIDTH{1'b1}}) begin : g_poison_check
    $error("DATA_WIDTH %0d uses the all-ones column", DATA_WIDTH);
  end

  lhn_secded_enc #(
      .DATA_WIDTH (DATA_WIDTH),
      .CHECK_WIDTH(CHECK_WIDTH)
  ) u_enc (
      .data  (data),
      .poison(1'b0),
      .check (expected_check)
  );

  assign syndrome = check ^ expected_check;

  // Column match
  always_comb begin
    for (int index = 0; index < DATA_WIDTH; index++) begin
      data_flip[index] = syndrome == Columns[index][CHECK_WIDTH-1:0];
    end
  end

  assign check_match    = $onehot(syndrome);
  assign syndrome_odd   = ^syndrome;

  // Flags
  assign single_error   = syndrome_odd && ((|data_flip) || check_match);
  assign double_error   = (|syndrome) && !single_error;
  assign corrected_data = data ^ data_flip;

  // Inverted check bits give an all-ones syndrome, which matches no column, so a poisoned word is never correctable.
  assign poisoned = &syndrome;

endmodule
