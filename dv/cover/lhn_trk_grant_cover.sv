// -----------------------------------------------------------------------------
// lhn_trk_grant_cover.sv
// Credit grant cover points of the tracker
// -----------------------------------------------------------------------------

/* verilator lint_off UNUSEDSIGNAL */
module lhn_trk_grant_cover
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic                                 clk,
    input logic                                 rst_n,
    input logic                                 granting,
    input lhn_retry_class_e                     chosen,
    input logic             [NUM_CLASSES-1:0]   class_can,
    input logic             [NUM_ENTRIES-1:0]   evict_pool_free
);
  /* verilator lint_on UNUSEDSIGNAL */

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  c_grant_general: cover property (granting && chosen == CLASS_GENERAL);
  c_grant_evict: cover property (granting && chosen == CLASS_EVICT && evict_pool_free != '0);
  c_grant_evict_general_entry: cover property (granting && chosen == CLASS_EVICT
                                               && evict_pool_free == '0);
  c_grant_both_classes_ready: cover property (&class_can);

endmodule

bind lhn_trk_grant lhn_trk_grant_cover u_lhn_trk_grant_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .granting       (granting),
    .chosen         (chosen),
    .class_can      (class_can),
    .evict_pool_free(evict_pool_free)
);
