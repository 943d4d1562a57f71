// -----------------------------------------------------------------------------
// lhn_snoop_cover.sv
// Snoop answers by opcode and reported state
// -----------------------------------------------------------------------------

module lhn_snoop_cover
  import lhn_pkg::*;
#(
    parameter int unsigned PORT_INDEX_WIDTH = 4
) (
    input logic                                 clk,
    input logic                                 rst_n,
    input logic            [   NUM_ENTRIES-1:0] rsp_hit,
    input logic            [   ENTRY_WIDTH-1:0] rsp_entry,
    input logic            [PORT_INDEX_WIDTH-1:0] rsp_port,
    input lhn_cstate_e                          rsp_state,
    input logic                                 rsp_data,
    input logic                                 rsp_fwd,
    input lhn_snp_opcode_e                      opcode_q [NUM_ENTRIES],
    input logic            [ NUM_REQ_PORTS-1:0] primary_q[NUM_ENTRIES]
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Answer of the snoop's own target, as against an SNP_INV sent beside it
  logic            answer;
  lhn_snp_opcode_e opcode;
  logic            no_data;

  assign answer  = (|rsp_hit) && primary_q[rsp_entry][rsp_port];
  assign opcode  = opcode_q[rsp_entry];
  assign no_data = !rsp_data && !rsp_fwd;

  c_fwd_shared_from_m_or_o: cover property (answer && opcode == SNP_FWD_SHARED && rsp_state == CS_O && rsp_fwd);
  c_fwd_shared_from_e: cover property (answer && opcode == SNP_FWD_SHARED && rsp_state == CS_S && rsp_fwd);
  c_fwd_shared_no_data: cover property (answer && opcode == SNP_FWD_SHARED && no_data);
  c_fwd_unique_forwarded: cover property (answer && opcode == SNP_FWD_UNIQUE && rsp_state == CS_I && rsp_fwd);
  c_fwd_unique_no_data: cover property (answer && opcode == SNP_FWD_UNIQUE && no_data);
  c_inv: cover property (answer && opcode == SNP_INV && rsp_state == CS_I && no_data);
  c_inv_data_with_data: cover property (answer && opcode == SNP_INV_DATA && rsp_data);
  c_inv_data_no_data: cover property (answer && opcode == SNP_INV_DATA && no_data);
  c_once_with_data: cover property (answer && opcode == SNP_ONCE && rsp_data);
  c_once_no_data: cover property (answer && opcode == SNP_ONCE && no_data);
  c_clean_from_m: cover property (answer && opcode == SNP_CLEAN && rsp_state == CS_E && rsp_data);
  c_clean_from_o: cover property (answer && opcode == SNP_CLEAN && rsp_state == CS_S && rsp_data);
  c_clean_from_e: cover property (answer && opcode == SNP_CLEAN && rsp_state == CS_E && no_data);
  c_clean_not_held: cover property (answer && opcode == SNP_CLEAN && rsp_state == CS_I && no_data);

endmodule

bind lhn_snoop lhn_snoop_cover #(
    .PORT_INDEX_WIDTH(PortIndexWidth)
) u_lhn_snoop_cover (
    .clk      (clk),
    .rst_n    (rst_n),
    .rsp_hit  (rsp_hit),
    .rsp_entry(rsp_entry),
    .rsp_port (rsp_port),
    .rsp_state(rsp_state),
    .rsp_data (rsp_data),
    .rsp_fwd  (rsp_fwd),
    .opcode_q (opcode_q),
    .primary_q(primary_q)
);
