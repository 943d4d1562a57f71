// -----------------------------------------------------------------------------
// lhn_slc_data_code.sv
// Merge and encode of one data array bank's write
// -----------------------------------------------------------------------------

module lhn_slc_data_code
  import lhn_pkg::*;
(
    input  logic                       merge,
    input  logic [     DATA_WIDTH-1:0] data,
    input  logic [       BE_WIDTH-1:0] covered,
    input  logic [ WORDS_PER_BEAT-1:0] full,
    input  logic [ WORDS_PER_BEAT-1:0] partial,
    input  logic [ WORDS_PER_BEAT-1:0] poison,
    input  logic [     DATA_WIDTH-1:0] old_data,
    input  logic [ WORDS_PER_BEAT-1:0] old_bad,
    input  logic [ WORDS_PER_BEAT-1:0] inject_lane,
    input  logic                       inject_double,
    output logic [BEAT_CODE_WIDTH-1:0] code
);

  logic [WORDS_PER_BEAT-1:0][      WORD_WIDTH-1:0] words;
  logic [WORDS_PER_BEAT-1:0]                       word_poison;
  logic [WORDS_PER_BEAT-1:0][WORD_CHECK_WIDTH-1:0] check;
  logic [WORDS_PER_BEAT-1:0][ WORD_CODE_WIDTH-1:0] lane_code;

  // ---------------------------------------------------------------------------
  // Merge and poison
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int word = 0; word < WORDS_PER_BEAT; word++) begin
      logic [WORD_WIDTH-1:0] byte_mask;
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        byte_mask[byte_index*8+:8] = {8{covered[word*8+byte_index]}};
      end
      if (merge) begin
        words[word] = (old_data[word*WORD_WIDTH+:WORD_WIDTH] & ~byte_mask) |
                      (data[word*WORD_WIDTH+:WORD_WIDTH] & byte_mask);
      end else begin
        words[word] = data[word*WORD_WIDTH+:WORD_WIDTH];
      end

      // Poison clears only on a word written whole
      if (full[word]) begin
        word_poison[word] = poison[word];
      end else if (partial[word]) begin
        word_poison[word] = poison[word] || old_bad[word];
      end else begin
        word_poison[word] = old_bad[word];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Encode and injection
  // ---------------------------------------------------------------------------

  for (genvar word = 0; word < WORDS_PER_BEAT; word++) begin : g_encode
    lhn_secded_enc #(
        .DATA_WIDTH (WORD_WIDTH),
        .POISON_BIT (1'b1),
        .CHECK_WIDTH(WORD_CHECK_WIDTH)
    ) u_enc (
        .data  (words[word]),
        .poison(word_poison[word]),
        .check (check[word])
    );

    // Injection flips data bit 0, and bit 1 as well for a double error
    always_comb begin
      lane_code[word] = {check[word], word_poison[word], words[word]};
      if (inject_lane[word]) begin
        lane_code[word][0] = !lane_code[word][0];
        if (inject_double) begin
          lane_code[word][1] = !lane_code[word][1];
        end
      end
    end
  end

  assign code = lane_code;

endmodule
