// -----------------------------------------------------------------------------
// lhn_trk_chain_inv.sv
// Inductive invariants of the line chains
// -----------------------------------------------------------------------------

module lhn_trk_chain_inv
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter int unsigned ACTIVE    = 3,
    parameter int unsigned BINV_AT   = ACTIVE - 1,
    parameter int unsigned LINE_BITS = 1
) (
    input logic                                  clk,
    input logic                                  rst_n,
    // Only the phase, chain and line fields of each entry are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input lhn_trk_view_t [ACTIVE-1:0]            slot_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          [ACTIVE-1:0][ACTIVE-1:0] older,
    input logic                                  req_out_valid,
    input lhn_req_msg_t                          req_out,
    input logic                                  req_spare_valid,
    input lhn_req_msg_t                          req_spare,
    input logic                                  binv_valid,
    input logic          [LINE_ADDR_WIDTH-1:0]   binv_line,
    input logic                                  binv_claim,
    input logic                                  binv_claim_copy,
    input logic                                  defer_valid,
    input logic                                  backlog_full
);

  localparam int unsigned BinvSlot = (BINV_AT < ACTIVE) ? BINV_AT : 0;

  function automatic int unsigned slot_entry(input int unsigned slot);
    return (slot == BINV_AT) ? BINV_FIRST : slot;
  endfunction

  function automatic logic line_fits(input logic [LINE_ADDR_WIDTH-1:0] line);
    return (line >> LINE_BITS) == '0;
  endfunction

  function automatic logic request_fits(input lhn_req_msg_t msg);
    return line_fits(msg.req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]) && !msg.req.resend &&
        (msg.req.opcode != OP_BINV);
  endfunction

  logic [ACTIVE-1:0]             is_linked;
  logic [ACTIVE-1:0]             is_active;
  logic [ACTIVE-1:0]             has_older;
  logic [ACTIVE-1:0]             has_younger;
  logic [ACTIVE-1:0]             phase_ok;
  logic [ACTIVE-1:0]             idle_ok;
  logic [ACTIVE-1:0]             line_ok;
  logic [ACTIVE-1:0]             head_ok;
  logic [ACTIVE-1:0]             succ_ok;
  logic [ACTIVE-1:0]             active_ok;
  logic [ACTIVE-1:0]             lookup_ok;
  logic [ACTIVE-1:0][ACTIVE-1:0] pair_ok;
  logic                          order_ok;
  logic                          stage_ok;

  // Entry classes
  always_comb begin
    for (int slot = 0; slot < ACTIVE; slot++) begin
      is_linked[slot] = !((slot_view[slot].phase == PHASE_FREE) ||
                          (slot_view[slot].phase == PHASE_RESERVED) ||
                          (slot_view[slot].phase == PHASE_PARKED));
      is_active[slot] = slot_view[slot].looked_up || (slot_view[slot].phase == PHASE_PASS);
    end
  end

  always_comb begin
    for (int slot = 0; slot < ACTIVE; slot++) begin
      has_older[slot]   = 1'b0;
      has_younger[slot] = 1'b0;
      for (int other = 0; other < ACTIVE; other++) begin
        has_older[slot]   |= is_linked[other] && older[other][slot];
        has_younger[slot] |= is_linked[other] && older[slot][other];
      end
    end
  end

  // Reference order, a strict total order on each line
  always_comb begin
    order_ok = 1'b1;
    for (int slot = 0; slot < ACTIVE; slot++) begin
      for (int other = 0; other < ACTIVE; other++) begin
        if (slot == other) begin
          pair_ok[slot][other] = !is_linked[slot] || !older[slot][slot];
        end else begin
          pair_ok[slot][other] = !is_linked[slot] || !is_linked[other] ||
              (((older[slot][other] || older[other][slot]) ==
                (slot_view[slot].req.line_addr == slot_view[other].req.line_addr)) &&
               !(older[slot][other] && older[other][slot]));
        end
        for (int third = 0; third < ACTIVE; third++) begin
          if (is_linked[slot] && is_linked[other] && is_linked[third] &&
              older[slot][other] && older[other][third] && !older[slot][third]) begin
            order_ok = 1'b0;
          end
        end
      end
    end
  end

  // Entry state against the reference order
  //
  // A head has no linked entry ahead of it, a successor is the next entry of
  // the order, a tail has none behind it, and only a head is active.
  always_comb begin
    for (int slot = 0; slot < ACTIVE; slot++) begin
      phase_ok[slot] = (slot_view[slot].phase == PHASE_FREE) ||
                       (slot_view[slot].phase == PHASE_LOOKUP) ||
                       (slot_view[slot].phase == PHASE_PASS) ||
                       (slot_view[slot].phase == PHASE_REPLAY) ||
                       (slot_view[slot].phase == PHASE_WORK) ||
                       (slot_view[slot].phase == PHASE_COMPLETE) ||
                       (slot_view[slot].phase == PHASE_RELEASE);
      idle_ok[slot] = is_linked[slot] ||
                      !(slot_view[slot].head || slot_view[slot].succ_valid ||
                        slot_view[slot].looked_up);
      line_ok[slot] = !is_linked[slot] || line_fits(slot_view[slot].req.line_addr);
      head_ok[slot] = !is_linked[slot] || (slot_view[slot].head == !has_older[slot]);
      active_ok[slot] = !is_linked[slot] || !is_active[slot] || slot_view[slot].head;
      lookup_ok[slot] = !is_linked[slot] ||
                        ((slot_view[slot].looked_up ==
                          (slot_view[slot].complete_pass || (slot_view[slot].phase == PHASE_WORK))) &&
                         (slot_view[slot].complete_pass ||
                          !((slot_view[slot].phase == PHASE_COMPLETE) ||
                            (slot_view[slot].phase == PHASE_RELEASE))) &&
                         !(slot_view[slot].complete_pass && (slot_view[slot].phase == PHASE_LOOKUP)));
      succ_ok[slot] = !is_linked[slot] || (slot_view[slot].succ_valid == has_younger[slot]);
      if (is_linked[slot] && slot_view[slot].succ_valid) begin
        succ_ok[slot] = 1'b0;
        for (int next = 0; next < ACTIVE; next++) begin
          if ((slot_view[slot].succ == ENTRY_WIDTH'(slot_entry(next))) && is_linked[next] &&
              older[slot][next]) begin
            succ_ok[slot] = 1'b1;
            for (int between = 0; between < ACTIVE; between++) begin
              if (is_linked[between] && older[slot][between] && older[between][next]) begin
                succ_ok[slot] = 1'b0;
              end
            end
          end
        end
      end
    end
  end

  // Allocator stages hold only what the harness lets in
  assign stage_ok = (!req_out_valid || request_fits(req_out)) &&
                    (!req_spare_valid || request_fits(req_spare)) &&
                    (!binv_valid || (line_fits(binv_line) && (binv_claim == binv_claim_copy) &&
                                     (BINV_AT < ACTIVE) &&
                                     (slot_view[BinvSlot].phase == PHASE_FREE))) &&
                    !defer_valid && !backlog_full;

  // ---------------------------------------------------------------------------
  // Immediate assertions, proved with the chain order
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      a_inv_phase :
      assert (&phase_ok)
      else $error("entries of the cut in a phase the harness never reaches");

      a_inv_idle :
      assert (&idle_ok)
      else $error("an unlinked entry keeps its chain fields");

      a_inv_line :
      assert (&line_ok)
      else $error("a linked entry holds a line outside the harness lines");

      a_inv_pair :
      assert (&pair_ok)
      else $error("the reference order of two linked entries disagrees with their lines");

      a_inv_transitive :
      assert (order_ok)
      else $error("the reference order of a line is not transitive");

      a_inv_head :
      assert (&head_ok)
      else $error("a head flag disagrees with the reference order");

      a_inv_succ :
      assert (&succ_ok)
      else $error("a successor pointer disagrees with the reference order");

      a_inv_active :
      assert (&active_ok)
      else $error("an active entry is not its line head");

      a_inv_lookup :
      assert (&lookup_ok)
      else $error("a looked-up flag disagrees with the phase");

      a_inv_stage :
      assert (stage_ok)
      else $error("an allocator stage holds a request the harness never sends");
    end
  end

endmodule
