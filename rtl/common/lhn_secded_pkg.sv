// -----------------------------------------------------------------------------
// lhn_secded_pkg.sv
// Hsiao SECDED code construction functions
// -----------------------------------------------------------------------------

package lhn_secded_pkg;

  localparam int MaxDataWidth = 128;
  localparam int MaxCheckWidth = 16;

  typedef logic [MaxDataWidth-1:0][MaxCheckWidth-1:0] column_table_t;

  // Odd-weight columns of weight three and up, 2^(r-1) - r of them
  function automatic int check_width(input int data_width);
    int width;
    width = 3;
    while ((2 ** (width - 1)) - width < data_width) begin
      width++;
    end
    return width;
  endfunction

  // Data columns by increasing weight, then increasing value
  function automatic column_table_t columns(input int data_width, input int width);
    column_table_t table_value;
    int            index;
    table_value = '0;
    index       = 0;
    for (int weight = 3; weight <= width; weight += 2) begin
      for (int value = 0; value < (2 ** width); value++) begin
        if ((index < data_width) && ($countones(value) == weight)) begin
          table_value[index] = MaxCheckWidth'(value);
          index++;
        end
      end
    end
    return table_value;
  endfunction

endpackage
