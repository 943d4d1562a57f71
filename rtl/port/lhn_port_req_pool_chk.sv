// -----------------------------------------------------------------------------
// lhn_port_req_pool_chk.sv
// Bound assertions for lhn_port_req_pool
// -----------------------------------------------------------------------------

module lhn_port_req_pool_chk
  import lhn_pkg::*;
#(
    parameter int SLOTS = REQ_CREDITS
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic         [       SLOTS-1:0]                     slot_valid_q,
    input logic         [       SLOTS-1:0]                     slot_error_q,
    input logic         [       SLOTS-1:0][SLICE_ID_WIDTH-1:0] slot_slice_q,
    input lhn_req_msg_t [       SLOTS-1:0]                     slot_msg_q,
    input logic         [  NUM_SLICES-1:0]                     pool_fab_req_valid,
    input lhn_req_msg_t [  NUM_SLICES-1:0]                     pool_fab_req,
    input logic         [  NUM_SLICES-1:0]                     fab_pool_req_ready,
    input logic         [  NUM_SLICES-1:0][         SLOTS-1:0] slice_grant,
    input logic         [       SLOTS-1:0]                     slot_pop,
    input logic                                                error_valid,
    input logic         [TXN_ID_WIDTH-1:0]                     error_txn_id,
    input logic                                                error_ready
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Handshakes
  // ---------------------------------------------------------------------------

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    a_head_stable :
    assert property (pool_fab_req_valid[slice] && !fab_pool_req_ready[slice]
                     |=> pool_fab_req_valid[slice] && $stable(
        pool_fab_req[slice]
    ))
    else $error("request head of slice %0d changed while stalled", slice);

    a_head_slice :
    assert property (pool_fab_req_valid[slice] |-> slice_of(
        pool_fab_req[slice].req.addr
    ) == SLICE_ID_WIDTH'(slice))
    else $error("request head of slice %0d hashes elsewhere", slice);

    a_grant_onehot :
    assert property ($onehot0(slice_grant[slice]))
    else $error("request head of slice %0d selects several slots", slice);

    a_grant_legal :
    assert property ((slice_grant[slice] & slot_error_q) == '0)
    else $error("illegal request offered to slice %0d", slice);

    // Every other legal request of the same slice in the pool is younger
    for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
      for (genvar other = 0; other < SLOTS; other++) begin : g_other
        if (other != slot) begin : g_pair
          a_head_oldest :
          assert property (slice_grant[slice][slot] && slot_valid_q[other] && !slot_error_q[other]
                           && (slot_slice_q[other] == SLICE_ID_WIDTH'(slice))
                           |-> !stamp_older(
              slot_msg_q[other].stamp, slot_msg_q[slot].stamp
          ))
          else $error("slice %0d head in slot %0d is younger than slot %0d", slice, slot, other);
        end
      end
    end
  end

  a_error_stable :
  assert property (error_valid && !error_ready |=> error_valid && $stable(error_txn_id))
  else $error("error head changed while stalled");

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------

  a_pop_valid :
  assert property ((slot_pop & ~slot_valid_q) == '0)
  else $error("request slot freed while empty");

endmodule

bind lhn_port_req_pool lhn_port_req_pool_chk #(
    .SLOTS(SLOTS)
) u_lhn_port_req_pool_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .slot_valid_q      (slot_valid_q),
    .slot_error_q      (slot_error_q),
    .slot_slice_q      (slot_slice_q),
    .slot_msg_q        (slot_msg_q),
    .pool_fab_req_valid(pool_fab_req_valid),
    .pool_fab_req      (pool_fab_req),
    .fab_pool_req_ready(fab_pool_req_ready),
    .slice_grant       (slice_grant),
    .slot_pop          (slot_pop),
    .error_valid       (error_valid),
    .error_txn_id      (error_txn_id),
    .error_ready       (error_ready)
);
