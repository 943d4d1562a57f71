// -----------------------------------------------------------------------------
// lhn_pipe_decode.sv
// SECDED correction, tag compare and SF victim candidate
// -----------------------------------------------------------------------------

module lhn_pipe_decode
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input  logic                [        SF_WAYS-1:0][ SF_CODE_WIDTH-1:0] sf_code_p2,
    input  logic                [       SLC_WAYS-1:0][TAG_CODE_WIDTH-1:0] tag_code_p2,
    input  logic                [LINE_ADDR_WIDTH-1:0]                     line_addr_p2,
    input  logic                [        SF_WAYS-1:0]                     sf_lock_p2,
    input  logic                [   SF_WAY_WIDTH-1:0]                     random_way_p2,
    output lhn_sf_entry_t       [        SF_WAYS-1:0]                     sf_entry_p2,
    output lhn_pipe_ecc_view_t                                            sf_view_p2,
    output lhn_slc_tag_t        [       SLC_WAYS-1:0]                     tag_entry_p2,
    output lhn_pipe_ecc_view_t                                            tag_view_p2,
    output logic                [       SLC_WAYS-1:0]                     tag_dirty_p2,
    output lhn_pipe_candidate_t                                           candidate_p2
);

  logic [ SF_TAG_WIDTH-1:0] sf_tag;
  logic [SLC_TAG_WIDTH-1:0] slc_tag;
  logic [      SF_WAYS-1:0] candidate_mask;
  logic [      SF_WAYS-1:0] candidate_onehot;
  logic [ SF_WAY_WIDTH-1:0] candidate_way;

  // Lowest set bit, from a prefix OR rather than a carry chain
  function automatic logic [SF_WAYS-1:0] lowest_way(input logic [SF_WAYS-1:0] mask);
    logic [SF_WAYS-1:0] below;
    below = '0;
    for (int way = 1; way < SF_WAYS; way++) begin
      below[way] = below[way-1] || mask[way-1];
    end
    return mask & ~below;
  endfunction

  assign sf_tag  = sf_tag_of(line_addr_p2);
  assign slc_tag = slc_tag_of(line_addr_p2);

  // ---------------------------------------------------------------------------
  // Snoop filter ways
  // ---------------------------------------------------------------------------

  for (genvar way = 0; way < SF_WAYS; way++) begin : g_sf_way
    logic [SF_DATA_WIDTH-1:0] corrected;
    logic                     single_error;
    logic                     double_error;
    logic                     poisoned;

    lhn_secded_dec #(
        .DATA_WIDTH (SF_DATA_WIDTH),
        .CHECK_WIDTH(SF_CHECK_WIDTH)
    ) u_dec (
        .data          (sf_code_p2[way][SF_DATA_WIDTH-1:0]),
        .poison        (1'b0),
        .check         (sf_code_p2[way][SF_CODE_WIDTH-1:SF_DATA_WIDTH]),
        .corrected_data(corrected),
        .syndrome      (sf_view_p2.syndrome[way]),
        .single_error  (single_error),
        .double_error  (double_error),
        .poisoned      (poisoned)
    );

    // Entries are never stored poisoned, so an all-ones syndrome is a plain double error
    assign sf_entry_p2[way] = corrected;
    assign sf_view_p2.corrected[way] = single_error;
    assign sf_view_p2.uncorrectable[way] = double_error || poisoned;
    assign sf_view_p2.valid[way] = sf_entry_p2[way].state != SF_I;
    assign sf_view_p2.hit[way] = sf_view_p2.valid[way] && (sf_entry_p2[way].tag == sf_tag);
  end

  // ---------------------------------------------------------------------------
  // SLC tag ways
  // ---------------------------------------------------------------------------

  for (genvar way = 0; way < SLC_WAYS; way++) begin : g_tag_way
    logic [TAG_DATA_WIDTH-1:0] corrected;
    logic                      single_error;
    logic                      double_error;
    logic                      poisoned;

    lhn_secded_dec #(
        .DATA_WIDTH (TAG_DATA_WIDTH),
        .CHECK_WIDTH(TAG_CHECK_WIDTH)
    ) u_dec (
        .data          (tag_code_p2[way][TAG_DATA_WIDTH-1:0]),
        .poison        (1'b0),
        .check         (tag_code_p2[way][TAG_CODE_WIDTH-1:TAG_DATA_WIDTH]),
        .corrected_data(corrected),
        .syndrome      (tag_view_p2.syndrome[way]),
        .single_error  (single_error),
        .double_error  (double_error),
        .poisoned      (poisoned)
    );

    assign tag_entry_p2[way] = corrected;
    assign tag_view_p2.corrected[way] = single_error;
    assign tag_view_p2.uncorrectable[way] = double_error || poisoned;
    assign tag_view_p2.valid[way] = tag_entry_p2[way].valid;
    assign tag_view_p2.hit[way] = tag_view_p2.valid[way] && (tag_entry_p2[way].tag == slc_tag);
    assign tag_dirty_p2[way] = tag_view_p2.valid[way] && tag_entry_p2[way].dirty;
  end

  // ---------------------------------------------------------------------------
  // SF victim candidate
  // ---------------------------------------------------------------------------

  // A valid unlocked way from a pseudo-random start. Its line is registered
  // here and goes to the tracker's address CAM in P3 when P3 needs a victim.
  // The choice stays one-hot, because it sits at the end of the P2 path. The
  // first candidate at or above the start, else the first of all, is the way
  // that a rotation to the start would pick, without the two shifters on the
  // corrected state.
  always_comb begin
    logic [SF_WAYS-1:0] from_start;
    logic [SF_WAYS-1:0] upper_mask;
    logic [SF_TAG_WIDTH-1:0] candidate_tag;

    from_start       = ~((SF_WAYS'(1) << random_way_p2) - 1'b1);
    candidate_mask   = sf_view_p2.valid & ~sf_view_p2.uncorrectable & ~sf_lock_p2;
    upper_mask       = candidate_mask & from_start;
    candidate_onehot = (upper_mask != '0) ? lowest_way(upper_mask) : lowest_way(candidate_mask);

    candidate_way    = '0;
    candidate_tag    = '0;
    for (int way = 0; way < SF_WAYS; way++) begin
      if (candidate_onehot[way]) begin
        candidate_way = candidate_way | SF_WAY_WIDTH'(way);
        candidate_tag = candidate_tag | sf_entry_p2[way].tag;
      end
    end

    candidate_p2.valid     = |candidate_mask;
    candidate_p2.way       = candidate_way;
    candidate_p2.line_addr = {candidate_tag, sf_set_of(line_addr_p2)};
  end

endmodule
