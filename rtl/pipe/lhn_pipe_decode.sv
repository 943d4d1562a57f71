// -----------------------------------------------------------------------------
// lhn_pipe_decode.sv
// SECDED correction and tag compare
// -----------------------------------------------------------------------------

module lhn_pipe_decode
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input  logic               [        SF_WAYS-1:0][ SF_CODE_WIDTH-1:0] sf_code_p2,
    input  logic               [       SLC_WAYS-1:0][TAG_CODE_WIDTH-1:0] tag_code_p2,
    // Only the tag bits of the line are compared here
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic               [LINE_ADDR_WIDTH-1:0]                     line_addr_p2,
    /* verilator lint_on UNUSEDSIGNAL */
    output lhn_sf_entry_t      [        SF_WAYS-1:0]                     sf_entry_p2,
    output lhn_pipe_ecc_view_t                                           sf_view_p2,
    output lhn_slc_tag_t       [       SLC_WAYS-1:0]                     tag_entry_p2,
    output lhn_pipe_ecc_view_t                                           tag_view_p2,
    output logic               [       SLC_WAYS-1:0]                     tag_dirty_p2
);

  logic [ SF_TAG_WIDTH-1:0] sf_tag;
  logic [SLC_TAG_WIDTH-1:0] slc_tag;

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

endmodule
