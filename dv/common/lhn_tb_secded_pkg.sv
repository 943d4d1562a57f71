// -----------------------------------------------------------------------------
// lhn_tb_secded_pkg.sv
// Reference Hsiao SECDED codes of the testbenches
// -----------------------------------------------------------------------------

// The package is named for its use and holds one class of another name
// verilator lint_off DECLFILENAME

package lhn_tb_secded_pkg;

  localparam int unsigned TbCheckMax = 8;
  localparam int unsigned TbCodeMax  = 128;

  typedef bit [TbCheckMax-1:0] lhn_tb_column_t;
  typedef bit [TbCodeMax-1:0]  lhn_tb_code_word_t;

  // Code bit i, counted from data bit 0 with a poison bit after the data and
  // the check bits last, has column[i]. Data bits take the odd columns of
  // weight three or more, by weight and then by value, and check bit j takes
  // the column 1 << j.
  class lhn_tb_hsiao;
    int unsigned    data_bits;
    int unsigned    check_bits;
    lhn_tb_column_t column[];

    function new(int unsigned code_data_bits, int unsigned code_check_bits);
      int unsigned index;
      data_bits  = code_data_bits;
      check_bits = code_check_bits;
      column     = new[data_bits + check_bits];

      // Data columns
      index = 0;
      for (int unsigned weight = 3; weight <= check_bits; weight += 2) begin
        for (int unsigned value = 0; value < (1 << check_bits); value++) begin
          if ($countones(value) == weight && index < data_bits) begin
            column[index] = lhn_tb_column_t'(value);
            index++;
          end
        end
      end
      if (index != data_bits || data_bits + check_bits > TbCodeMax || check_bits > TbCheckMax) begin
        $fatal(1, "no Hsiao code of %0d data bits with %0d check bits", data_bits, check_bits);
      end

      // Check columns
      for (int unsigned bit_index = 0; bit_index < check_bits; bit_index++) begin
        column[data_bits+bit_index] = lhn_tb_column_t'(1) << bit_index;
      end
    endfunction

    function int unsigned width();
      return data_bits + check_bits;
    endfunction

    // XOR of the columns of the set bits
    function lhn_tb_column_t syndrome(lhn_tb_code_word_t bits);
      lhn_tb_column_t value;
      value = '0;
      for (int unsigned index = 0; index < width(); index++) begin
        if (bits[index]) value ^= column[index];
      end
      return value;
    endfunction

    // Stored code word {check, data}, the data holding the poison bit if any
    function lhn_tb_code_word_t encode(lhn_tb_code_word_t data);
      lhn_tb_code_word_t word;
      lhn_tb_column_t    check;
      word = '0;
      for (int unsigned index = 0; index < data_bits; index++) word[index] = data[index];
      check = syndrome(word);
      for (int unsigned index = 0; index < check_bits; index++) word[data_bits+index] = check[index];
      return word;
    endfunction

    // Syndrome of exactly one flipped bit of a code word
    function bit single_syndrome(lhn_tb_column_t value);
      foreach (column[index]) if (column[index] == value) return 1'b1;
      return 1'b0;
    endfunction

    // Syndrome of exactly two flipped bits of a code word
    function bit double_syndrome(lhn_tb_column_t value);
      for (int unsigned first = 0; first < width(); first++) begin
        for (int unsigned second = first + 1; second < width(); second++) begin
          if ((column[first] ^ column[second]) == value) return 1'b1;
        end
      end
      return 1'b0;
    endfunction
  endclass

endpackage

// verilator lint_on DECLFILENAME
