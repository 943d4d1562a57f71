// -----------------------------------------------------------------------------
// tb_secded_harness.sv
// SECDED error sweep for one code width
// -----------------------------------------------------------------------------

module tb_secded_harness #(
    parameter int DATA_WIDTH  = 64,
    parameter bit POISON_BIT  = 1'b0,
    parameter int CHECK_WIDTH = 8,
    parameter int WORDS       = 8,
    parameter int SEED_OFFSET = 0
) (
    input  logic clk,
    input  int   seed,
    output logic done,
    output int   errors
);

  localparam int CodeDataWidth = DATA_WIDTH + int'(POISON_BIT);
  localparam int CodeWidth = CodeDataWidth + CHECK_WIDTH;

  // ---------------------------------------------------------------------------
  // Reference code
  // ---------------------------------------------------------------------------

  // Columns of the shared reference code, code bit i as counted there
  logic [CHECK_WIDTH-1:0] column[CodeWidth];

  function automatic void build_columns();
    lhn_tb_secded_pkg::lhn_tb_hsiao code;
    code = new(CodeDataWidth, CHECK_WIDTH);
    foreach (column[index]) column[index] = CHECK_WIDTH'(code.column[index]);
  endfunction

  function automatic logic [CHECK_WIDTH-1:0] syndrome_of(input logic [CodeWidth-1:0] bits);
    logic [CHECK_WIDTH-1:0] value;
    value = '0;
    for (int index = 0; index < CodeWidth; index++) begin
      if (bits[index]) value ^= column[index];
    end
    return value;
  endfunction

  // Codeword as {check, poison, data}, or {check, data} without a poison bit
  function automatic logic [CodeWidth-1:0] codeword(input logic [DATA_WIDTH-1:0] data_value,
                                                    input logic poison_value);
    logic [CodeWidth-1:0] word;
    word = '0;
    word[DATA_WIDTH-1:0] = data_value;
    if (POISON_BIT) word[DATA_WIDTH] = poison_value;
    word[CodeWidth-1-:CHECK_WIDTH] = syndrome_of(word);
    return word;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder and decoder
  // ---------------------------------------------------------------------------

  logic [ DATA_WIDTH-1:0] data;
  logic                   poison;
  logic [CHECK_WIDTH-1:0] check;
  logic [  CodeWidth-1:0] stored;
  logic [ DATA_WIDTH-1:0] corrected_data;
  logic [CHECK_WIDTH-1:0] syndrome;
  logic                   single_error;
  logic                   double_error;
  logic                   poisoned;

  lhn_secded_enc #(
      .DATA_WIDTH(DATA_WIDTH),
      .POISON_BIT(POISON_BIT)
  ) u_enc (
      .data  (data),
      .poison(poison),
      .check (check)
  );

  lhn_secded_dec #(
      .DATA_WIDTH(DATA_WIDTH),
      .POISON_BIT(POISON_BIT)
  ) u_dec (
      .data          (stored[DATA_WIDTH-1:0]),
      .poison        (POISON_BIT ? stored[CodeDataWidth-1] : 1'b0),
      .check         (stored[CodeWidth-1-:CHECK_WIDTH]),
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

  task automatic fail(input string what);
    errors++;
    $error("width %0d data %h poison %b: %s (single %b double %b poisoned %b syndrome %h)",
           DATA_WIDTH, data, poison, what, single_error, double_error, poisoned, syndrome);
  endtask

  // Present the reference codeword with the given bits flipped to the decoder
  task automatic store(input logic [CodeWidth-1:0] flip);
    stored = codeword(data, poison) ^ flip;
    #1;
  endtask

  task automatic check_single(input int position);
    store(CodeWidth'(1) << position);
    if ((corrected_data != data) || (poisoned != poison) || !single_error || double_error ||
        (syndrome != column[position])) begin
      fail($sformatf("single error at bit %0d, syndrome expected %h", position, column[position]));
    end
  endtask

  task automatic check_double(input int first, input int second);
    logic [CHECK_WIDTH-1:0] expected;
    expected = column[first] ^ column[second];
    store((CodeWidth'(1) << first) | (CodeWidth'(1) << second));
    if (single_error || !double_error || (syndrome != expected)) begin
      fail($sformatf(
           "double error at bits %0d and %0d, syndrome expected %h", first, second, expected));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------

  initial begin
    done   = 1'b0;
    errors = 0;
    poison = 1'b0;
    data   = '0;
    stored = '0;
    build_columns();
    @(posedge clk);
    void'($urandom(seed + SEED_OFFSET));

    if ($bits(check) != CHECK_WIDTH) begin
      fail($sformatf("check width %0d", $bits(check)));
    end

    for (int kind = 0; kind < (POISON_BIT ? 2 : 1); kind++) begin
      for (int word = 0; word < WORDS; word++) begin
        poison = 1'(kind);
        case (word)
          0:       data = '0;
          1:       data = '1;
          default: data = random_word();
        endcase

        // Encoder against the reference
        store('0);
        if (check != codeword(data, poison) [CodeWidth-1-:CHECK_WIDTH]) begin
          fail($sformatf(
               "encoder check %h, reference %h",
               check,
               codeword(
                   data, poison
               ) [CodeWidth-1-:CHECK_WIDTH]
               ));
        end

        // Clean word
        if ((corrected_data != data) || (poisoned != poison) || single_error || double_error ||
            (syndrome != '0)) begin
          fail("clean word");
        end

        // Every single-bit error
        for (int position = 0; position < CodeWidth; position++) begin
          check_single(position);
        end

        // Every double-bit error
        for (int first = 0; first < CodeWidth; first++) begin
          for (int second = first + 1; second < CodeWidth; second++) begin
            check_double(first, second);
          end
        end
        @(posedge clk);
      end
    end

    $display("width %0d+%0d+%0d: %0d words of each kind, every single and double error",
             DATA_WIDTH, int'(POISON_BIT), CHECK_WIDTH, WORDS);
    done = 1'b1;
  end

endmodule
