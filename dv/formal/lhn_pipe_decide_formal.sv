// -----------------------------------------------------------------------------
// lhn_pipe_decide_formal.sv
// Formal harness for the P3 decision's ownership rules
// -----------------------------------------------------------------------------

module lhn_pipe_decide_formal
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      valid_p3,
    input lhn_pass_t                                 pass_p3,
    input lhn_sf_entry_t       [        SF_WAYS-1:0] sf_entry_p3,
    input lhn_pipe_ecc_view_t                        sf_view_p3,
    input lhn_slc_tag_t        [       SLC_WAYS-1:0] tag_entry_p3,
    input lhn_pipe_ecc_view_t                        tag_view_p3,
    input logic                [       SLC_WAYS-1:0] tag_dirty_p3,
    input lhn_lock_mask_t                            lock_p3,
    input logic                [     PLRU_WIDTH-1:0] plru_p3,
    input logic                [   SF_WAY_WIDTH-1:0] victim_way_p3,
    input logic                [LINE_ADDR_WIDTH-1:0] victim_line_p3,
    input logic                                      victim_p3,
    input lhn_sf_state_e                             lookup_state_p3
);

  lhn_pipe_action_t    action_p3;
  lhn_pass_result_t    result_p3;
  logic                requester_opcode;
  logic                holder_answer;
  logic [SF_WAYS-1:0]  sf_hit_vector;

  lhn_pipe_decide u_decide (
      .pass_p3        (pass_p3),
      .sf_entry_p3    (sf_entry_p3),
      .sf_view_p3     (sf_view_p3),
      .tag_entry_p3   (tag_entry_p3),
      .tag_view_p3    (tag_view_p3),
      .tag_dirty_p3   (tag_dirty_p3),
      .lock_p3        (lock_p3),
      .plru_p3        (plru_p3),
      .victim_way_p3  (victim_way_p3),
      .victim_line_p3 (victim_line_p3),
      .victim_p3      (victim_p3),
      .lookup_state_p3(lookup_state_p3),
      .action_p3      (action_p3),
      .result_p3      (result_p3)
  );

  lhn_pipe_decide_chk u_lhn_pipe_decide_chk (
      .clk      (clk),
      .rst_n    (rst_n),
      .valid_p3 (valid_p3),
      .pass_p3  (pass_p3),
      .action_p3(action_p3),
      .result_p3(result_p3)
  );

  // ---------------------------------------------------------------------------
  // Input rules
  // ---------------------------------------------------------------------------

  // Entry rules that every SF write keeps, as a_sf_one_owner proves
  function automatic logic sf_entry_ok(input lhn_sf_entry_t entry);
    case (entry.state)
      SF_I:    return (entry.presence == '0) && (entry.owner == '0);
      SF_S:    return (entry.presence != '0) && (entry.owner == '0);
      SF_O:    return |(entry.presence & owner_bit(entry.owner));
      default: return entry.presence == owner_bit(entry.owner);
    endcase
  endfunction

  assign requester_opcode = (pass_p3.opcode == OP_RD_SHARED) || (pass_p3.opcode == OP_RD_UNIQUE) ||
                            (pass_p3.opcode == OP_UPGRADE) || (pass_p3.opcode == OP_WB_DIRTY) ||
                            (pass_p3.opcode == OP_WB_CLEAN) || (pass_p3.opcode == OP_EVICT);

  // A completion pass that follows the holder's answer finds the entry that
  // its lookup left, which was owned, because the tracker holds the line
  assign holder_answer = (pass_p3.kind == PASS_COMPLETE) &&
      (((pass_p3.opcode == OP_RD_SHARED) || (pass_p3.opcode == OP_RD_UNIQUE)) && !pass_p3.mem_err &&
       (pass_p3.snoop.protocol_err || pass_p3.snoop.forwarded) ||
       (pass_p3.opcode == OP_READ_ONCE) && (pass_p3.snoop.protocol_err || !pass_p3.snoop.any_data));

  assign sf_hit_vector = sf_view_p3.hit & ~sf_view_p3.uncorrectable;

  // The decision is combinational, so every cycle is a fresh input
  always_comb begin
    assume (rst_n);
    assume ((sf_view_p3.hit & ~sf_view_p3.valid) == '0);
    assume ((sf_hit_vector & (sf_hit_vector - 1'b1)) == '0);
    for (int way = 0; way < SF_WAYS; way++) begin
      assume (sf_view_p3.valid[way] == (sf_entry_p3[way].state != SF_I));
      assume (sf_entry_ok(sf_entry_p3[way]));
    end
    if (requester_opcode) begin
      assume (32'(pass_p3.src_port) < NUM_REQ_PORTS);
    end
    if (holder_answer) begin
      assume ((result_p3.sf_state == SF_O) || (result_p3.sf_state == SF_U));
    end
  end

endmodule
