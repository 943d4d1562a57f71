// -----------------------------------------------------------------------------
// lhn_pipe_decide_chk.sv
// Bound assertions for the P3 decision's ownership rules
// -----------------------------------------------------------------------------

// Whole records are bound, and each property reads a few fields of them
/* verilator lint_off UNUSEDSIGNAL */
module lhn_pipe_decide_chk
  import lhn_pkg::*;
  import lhn_pipe_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             valid_p3,
    input lhn_pass_t        pass_p3,
    input lhn_pipe_action_t action_p3,
    input lhn_pass_result_t result_p3
);
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Snoop filter entry rules
  // ---------------------------------------------------------------------------

  // An owned entry names a holder, and a unique one has no other holder
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic sf_entry_ok(input lhn_sf_entry_t entry);
    /* verilator lint_on UNUSEDSIGNAL */
    case (entry.state)
      SF_I:    return (entry.presence == '0) && (entry.owner == '0);
      SF_S:    return (entry.presence != '0) && (entry.owner == '0);
      SF_O:    return |(entry.presence & owner_bit(entry.owner));
      default: return entry.presence == owner_bit(entry.owner);
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Exclusive grants
  // ---------------------------------------------------------------------------

  logic [NUM_REQ_PORTS-1:0] requester_bit;
  logic                     opcode_invalidates;
  logic [NUM_REQ_PORTS-1:0] invalidated;
  logic [NUM_REQ_PORTS-1:0] other_holders;
  logic                     grant_exclusive;
  logic                     exclusive_ok;
  logic                     sf_written_ok;

  assign requester_bit = port_bit(pass_p3.src_port);

  assign opcode_invalidates = (action_p3.snoop_opcode == SNP_INV) ||
                              (action_p3.snoop_opcode == SNP_INV_DATA) ||
                              (action_p3.snoop_opcode == SNP_FWD_UNIQUE);

  assign invalidated = action_p3.snoop ?
      ((opcode_invalidates ? action_p3.snoop_targets : '0) | action_p3.snoop_inv_targets) : '0;

  assign other_holders = result_p3.sf_presence & ~requester_bit;

  assign grant_exclusive = (result_p3.grant == CS_E) || (result_p3.grant == CS_M);

  // Every other holder is snooped to I by the pass that grants E or M
  assign exclusive_ok = !grant_exclusive || ((other_holders & ~invalidated) == '0);

  // A written entry keeps one owner at most, and a unique owner alone
  assign sf_written_ok = !action_p3.sf_write || sf_entry_ok(action_p3.sf_entry);

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n && valid_p3) begin
      a_exclusive_grant :
      assert (exclusive_ok)
      else $error("lhn_pipe granted %0d to port %0d of line %h with holders %h not invalidated",
                  result_p3.grant, pass_p3.src_port, pass_p3.line_addr, other_holders & ~invalidated);

      a_sf_one_owner :
      assert (sf_written_ok)
      else $error("lhn_pipe wrote SF entry %p for line %h", action_p3.sf_entry, pass_p3.line_addr);
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

`ifndef FORMAL
  default disable iff (!rst_n);

  default clocking @(posedge clk);
  endclocking

  a_exclusive_grant_sva :
  assert property (valid_p3 && grant_exclusive |-> (other_holders & ~invalidated) == '0)
  else $error("lhn_pipe granted %0d to port %0d of line %h with holders %h not invalidated",
              result_p3.grant, pass_p3.src_port, pass_p3.line_addr, other_holders & ~invalidated);

  a_sf_one_owner_sva :
  assert property (valid_p3 && action_p3.sf_write |-> sf_entry_ok(action_p3.sf_entry))
  else $error("lhn_pipe wrote SF entry %p for line %h", action_p3.sf_entry, pass_p3.line_addr);
`endif

endmodule

// The formal harness instantiates the checker beside the decision alone
`ifndef FORMAL
bind lhn_pipe lhn_pipe_decide_chk u_lhn_pipe_decide_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid_p3 (valid_p3),
    .pass_p3  (pass_p3),
    .action_p3(action_p3),
    .result_p3(result_p3)
);
`endif
