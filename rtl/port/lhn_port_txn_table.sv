// -----------------------------------------------------------------------------
// lhn_port_txn_table.sv
// Outstanding and retried state per requester transaction ID
// -----------------------------------------------------------------------------

module lhn_port_txn_table
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Accepted legal request
    input logic                           accept_valid,
    input logic        [TXN_ID_WIDTH-1:0] accept_txn_id,
    input lhn_opcode_e                    accept_opcode,
    input logic                           accept_resend,

    // RETRY sent to the requester
    input logic                    retry_valid,
    input logic [TXN_ID_WIDTH-1:0] retry_txn_id,

    // Final responses sent to the requester
    input logic                    rsp_done_valid,
    input logic [TXN_ID_WIDTH-1:0] rsp_done_txn_id,
    input logic                    dat_done_valid,
    input logic [TXN_ID_WIDTH-1:0] dat_done_txn_id,

    // Lookups
    input  logic        [TXN_ID_WIDTH-1:0] check_txn_id,
    output logic                           check_outstanding,
    output logic                           check_retried,
    input  logic        [TXN_ID_WIDTH-1:0] rsp_txn_id,
    output logic                           rsp_outstanding,
    output lhn_opcode_e                    rsp_opcode,
    input  logic        [TXN_ID_WIDTH-1:0] dat_txn_id,
    output logic                           dat_outstanding,
    output lhn_opcode_e                    dat_opcode
);

  logic        [NUM_TXN_IDS-1:0] outstanding_q;
  logic        [NUM_TXN_IDS-1:0] retried_q;
  lhn_opcode_e [NUM_TXN_IDS-1:0] opcode_q;

  logic        [NUM_TXN_IDS-1:0] accept_hit;
  logic        [NUM_TXN_IDS-1:0] retry_hit;
  logic        [NUM_TXN_IDS-1:0] done_hit;
  logic        [NUM_TXN_IDS-1:0] opcode_en;

  // ---------------------------------------------------------------------------
  // Updates
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int id = 0; id < NUM_TXN_IDS; id++) begin
      accept_hit[id] = accept_valid && (accept_txn_id == TXN_ID_WIDTH'(id));
      retry_hit[id] = retry_valid && (retry_txn_id == TXN_ID_WIDTH'(id));
      done_hit[id]   = (rsp_done_valid && (rsp_done_txn_id == TXN_ID_WIDTH'(id)))
                     || (dat_done_valid && (dat_done_txn_id == TXN_ID_WIDTH'(id)));
      opcode_en[id] = accept_hit[id] && !accept_resend;
    end
  end

  // A new acceptance wins over a final response of the same ID
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
      retried_q     <= '0;
      opcode_q      <= '{default: OP_RD_SHARED};
    end else begin
      for (int id = 0; id < NUM_TXN_IDS; id++) begin
        if (accept_hit[id]) begin
          outstanding_q[id] <= 1'b1;
        end else if (done_hit[id]) begin
          outstanding_q[id] <= 1'b0;
        end

        if (retry_hit[id]) begin
          retried_q[id] <= 1'b1;
        end else if (accept_hit[id] || done_hit[id]) begin
          retried_q[id] <= 1'b0;
        end

        if (opcode_en[id]) begin
          opcode_q[id] <= accept_opcode;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------

  assign check_outstanding = outstanding_q[check_txn_id];
  assign check_retried     = retried_q[check_txn_id];
  assign rsp_outstanding   = outstanding_q[rsp_txn_id];
  assign rsp_opcode        = opcode_q[rsp_txn_id];
  assign dat_outstanding   = outstanding_q[dat_txn_id];
  assign dat_opcode        = opcode_q[dat_txn_id];

endmodule
