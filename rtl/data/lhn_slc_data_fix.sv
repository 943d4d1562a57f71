// -----------------------------------------------------------------------------
// lhn_slc_data_fix.sv
// SECDED correction of one word from its syndrome
// -----------------------------------------------------------------------------

module lhn_slc_data_fix #(
    parameter int DATA_WIDTH  = 64,
    parameter int CHECK_WIDTH = 8
) (
    input  logic [ DATA_WIDTH-1:0] data,
    input  logic                   poison,
    input  logic [CHECK_WIDTH-1:0] syndrome,
    output logic [ DATA_WIDTH-1:0] corrected_data,
    output logic                   single_error,
    output logic                   double_error,
    output logic                   poisoned
);

  // The poison bit is code data bit DATA_WIDTH
  localparam int CodeDataWidth = DATA_WIDTH + 1;

  localparam lhn_secded_pkg::column_table_t Columns = lhn_secded_pkg::columns(
      CodeDataWidth, CHECK_WIDTH
  );

  logic [CodeDataWidth-1:0] data_flip;
  logic                     check_match;
  logic                     syndrome_odd;

  always_comb begin
    for (int index = 0; index < CodeDataWidth; index++) begin
      data_flip[index] = syndrome == Columns[index][CHECK_WIDTH-1:0];
    end
  end

  assign check_match    = $onehot(syndrome);
  assign syndrome_odd   = ^syndrome;

  assign single_error   = syndrome_odd && ((|data_flip) || check_match);
  assign double_error   = (|syndrome) && !single_error;

  assign corrected_data = data ^ data_flip[DATA_WIDTH-1:0];
  assign poisoned       = poison ^ data_flip[DATA_WIDTH];

endmodule
