// -----------------------------------------------------------------------------
// lhn_trk_alloc_cover.sv
// Retry, resend and pool cover points of the tracker
// -----------------------------------------------------------------------------

// Whole entry views are bound, and each cover point reads a few fields of them
/* verilator lint_off UNUSEDSIGNAL */
module lhn_trk_alloc_cover
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   a1_valid,
    input logic                                   a1_done,
    input lhn_retry_class_e                       a1_class,
    input logic                                   a1_accept,
    input logic                                   a1_retry,
    input logic                                   a1_resend_hit,
    input logic                                   a1_resend_head,
    input logic             [NUM_CLASSES-1:0]     retry_waiting,
    input logic             [NUM_ENTRIES-1:0]     pick_request,
    input logic             [NUM_ENTRIES-1:0]     is_free,
    input logic             [NUM_ENTRIES-1:0]     free_evict
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam logic [NUM_ENTRIES-1:0] MaintPool = pool_mask(MAINT_FIRST, MAINT_ENTRIES);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic request;

  assign request = a1_valid && a1_done;

  // Pools full
  c_pool_general_full: cover property ((is_free & GENERAL_POOL) == '0);
  c_pool_evict_full: cover property ((is_free & EVICT_POOL) == '0);
  c_pool_binv_full: cover property ((is_free & BINV_POOL) == '0);

  // Count for directed tests
  always @(posedge clk) begin
    if (rst_n && (is_free & BINV_POOL) == '0) lhn_cover_count_pkg::add_binv_pool_full();
  end
  c_pool_maint_full: cover property ((is_free & MaintPool) == '0);

  // A newcomer retried although an entry is free, because retried requests of its class wait
  c_retry_behind_reservation: cover property (request && a1_retry && retry_waiting[a1_class]
                                              && (|pick_request));
  c_evict_takes_general_entry: cover property (request && a1_accept && a1_class == CLASS_EVICT
                                               && free_evict == '0);
  c_resend_at_head: cover property (request && a1_resend_head);
  c_resend_parked: cover property (request && a1_resend_hit && !a1_resend_head);

endmodule

bind lhn_trk_alloc lhn_trk_alloc_cover u_lhn_trk_alloc_cover (
    .clk           (clk),
    .rst_n         (rst_n),
    .a1_valid      (a1_valid),
    .a1_done       (a1_done),
    .a1_class      (a1_class),
    .a1_accept     (a1_accept),
    .a1_retry      (a1_retry),
    .a1_resend_hit (a1_resend_hit),
    .a1_resend_head(a1_resend_head),
    .retry_waiting (retry_waiting),
    .pick_request  (pick_request),
    .is_free       (is_free),
    .free_evict    (free_evict)
);
