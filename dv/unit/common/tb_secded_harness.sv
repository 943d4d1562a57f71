// -----------------------------------------------------------------------------
// tb_secded_harness.sv
// SECDED error sweep for one code width
// -----------------------------------------------------------------------------

module tb_secded_harness #(
    parameter int DATA_WIDTH   = 64,
    parameter int CHECK_WIDTH  = 8,
    parameter int WORDS        = 8,
    parameter int POISON_WORDS = 64,
    parameter int SEED_OFFSET  = 0
) (
    input  logic clk,
    input  int   seed,
    output logic done,
    output int   errors
);

  localparam int CodeWidth = DATA_WIDTH + CHECK_WIDTH;

  logic [ DATA_WIDTH-1:0] data;
  logic                   poison;
  logic [CHECK_WIDTH-1:0] check;
  logic [ DATA_WIDTH-1:0] stored_data;
  logic [CHECK_WIDTH-1:0] stored_check;
  logic [ DATA_WIDTH-1:0] corrected_data;
  logic [CHECK_WIDTH-1:0] syndrome;
  logic                   single_error;
  logic                   double_error;
  logic                   poisoned;
  int                     aliased_doubles;

  lhn_secded_enc #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_enc (
      .data  (data),
      .poison(poison),
      .check (check)
  );

  lhn_secded_dec #(
      .DATA_WIDTH(DATA_WIDTH)
  ) u_dec (
      .data          (stored_data),
      .check         (stored_check),
      .corrected_data(corrected_data),
      .syndrome      (syndrome),
      .single_error  (single_error),
      .double_error  (double_error),
      .poisoned      (poisoned)
  );

  function automatic logic [DATA_WIDTH-1:0] random_word();
    logic [DATA_WIDTH-1:0] word;
    word = '0;
    for (int index = 0; index < DATA_WIDTH; index += 32) begin
      word = (word << 32) | DATA_WIDTH'($urandom());
    end
    return word;
  endfunction

  // Store the codeword with the given bits flipped once the encoder has settled
  task automatic store(input logic [CodeWidth-1:0] flip);
    #1;
    {stored_check, stored_data} = {check, data} ^ flip;
    @(posedge clk);
  endtask

  task automatic fail(input string what);
    errors++;
    $error("width %0d data %h flip: %s (single %b double %b poisoned %b syndrome %h)", DATA_WIDTH,
           data, what, single_error, double_error, poisoned, syndrome);
  endtask

  initial begin
    done            = 1'b0;
    errors          = 0;
    aliased_doubles = 0;
    poison          = 1'b0;
    data            = '0;
    @(posedge clk);
    void'($urandom(seed + SEED_OFFSET));

    if ($bits(check) != CHECK_WIDTH) begin
      fail($sformatf("check width %0d", $bits(check)));
    end

    for (int word = 0; word < WORDS; word++) begin
      case (word)
        0:       data = '0;
        1:       data = '1;
        default: data = random_word();
      endcase

      // Clean word
      store('0);
      if ((corrected_data != data) || single_error || double_error || poisoned || (syndrome != '0)) begin
        fail("clean word");
      end

      // Every single-bit error
      for (int first = 0; first < CodeWidth; first++) begin
        store(CodeWidth'(1) << first);
        if ((corrected_data != data) || !single_error || double_error || poisoned) begin
          fail($sformatf("single error at bit %0d", first));
        end
      end

      // Every double-bit error
      for (int first = 0; first < CodeWidth; first++) begin
        for (int second = first + 1; second < CodeWidth; second++) begin
          store((CodeWidth'(1) << first) | (CodeWidth'(1) << second));
          if (single_error || !double_error) begin
            fail($sformatf("double error at bits %0d and %0d", first, second));
          end
          if (poisoned) begin
            aliased_doubles++;
          end
        end
      end
    end

    // Poisoned words
    poison = 1'b1;
    for (int word = 0; word < POISON_WORDS; word++) begin
      data = (word == 0) ? '0 : random_word();
      store('0);
      if (!poisoned || single_error || !double_error) begin
        fail("poisoned word");
      end
    end

    $display(
        "width %0d+%0d: %0d words, every single and double error, %0d poisoned words, %0d double errors read as poisoned",
        DATA_WIDTH, CHECK_WIDTH, WORDS, POISON_WORDS, aliased_doubles);
    done = 1'b1;
  end

endmodule
