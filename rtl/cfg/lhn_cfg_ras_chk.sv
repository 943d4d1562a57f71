// -----------------------------------------------------------------------------
// lhn_cfg_ras_chk.sv
// Bound assertions for lhn_cfg_ras
// -----------------------------------------------------------------------------

module lhn_cfg_ras_chk
  import lhn_pkg::*;
#(
    parameter  int CounterWidth = 32,
    localparam int StatusBits   = NUM_ERR_CLASSES + 1
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         apb_hn_psel,
    input logic                                         apb_hn_penable,
    input logic                                         hn_apb_pready,
    input logic                                         hn_irq,
    input logic                                         irq_en_q,
    input logic [     StatusBits-1:0]                   status_q,
    input logic [     StatusBits-1:0]                   status_clear,
    input logic [     StatusBits-1:0]                   irq_enable_q,
    input logic [NUM_ERR_CLASSES-1:0]                   class_hit,
    input logic [NUM_ERR_CLASSES-1:0]                   write_err_count,
    input logic [NUM_ERR_CLASSES-1:0][CounterWidth-1:0] err_count_q,
    input logic [      NUM_PORTS-1:0]                   write_proto_count,
    input logic [      NUM_PORTS-1:0][CounterWidth-1:0] proto_count_q,
    input logic [     NUM_SLICES-1:0]                   slice_busy_q,
    input logic [     NUM_SLICES-1:0]                   slice_done_q,
    input logic [     NUM_SLICES-1:0]                   inj_pending_q,
    input logic [     NUM_SLICES-1:0]                   inj_mask_q,
    input logic                                         inj_load_q,
    input logic                                         maint_start_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // At most one wait state, taken only by a setup phase that fell in reset
  a_pready :
  assert property (apb_hn_psel && apb_hn_penable && !hn_apb_pready |=> hn_apb_pready)
  else $error("APB access phase held for more than one wait state");

  // The sampled reset keeps out a setup phase that met the last edge of reset
  a_pready_after_setup :
  assert property (rst_n && apb_hn_psel && !apb_hn_penable |=> hn_apb_pready)
  else $error("APB setup phase not answered with PREADY");

  a_apb_phases :
  assert property (apb_hn_psel && !apb_hn_penable |=> apb_hn_psel && apb_hn_penable)
  else $error("APB setup phase not followed by an access phase");

  a_irq_level :
  assert property (hn_irq == $past(irq_en_q && ((status_q & irq_enable_q) != '0)))
  else $error("interrupt does not follow status and enables");

  a_status_sticky :
  assert property ((status_q & ~$past(status_q) & ~{1'b1, $past(class_hit)}) == '0)
  else $error("error status bit set without an event");

  a_status_w1c :
  assert property ((($past(status_q) & ~status_q) & ~$past(status_clear)) == '0)
  else $error("error status bit cleared without a write of 1");

  for (genvar class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin : g_class
    a_count_monotonic :
    assert property (!$past(
        write_err_count[class_index]
    ) |-> err_count_q[class_index] >= $past(
        err_count_q[class_index]
    ))
    else $error("error counter %0d went down without a write", class_index);
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_proto_monotonic :
    assert property (!$past(
        write_proto_count[port]
    ) |-> proto_count_q[port] >= $past(
        proto_count_q[port]
    ))
    else $error("protocol counter %0d went down without a write", port);
  end

  a_busy_done_disjoint :
  assert property ((slice_busy_q & slice_done_q) == '0)
  else $error("a slice is both busy and done");

  a_pending_masked :
  assert property ((inj_pending_q & ~inj_mask_q) == '0)
  else $error("injection pending on a slice outside the mask");

  // A new arming reaches the slices with PENDING as written
  a_load_pending :
  assert property (inj_load_q |-> (inj_pending_q == inj_mask_q))
  else $error("injection load sent without the written PENDING");

  a_load_pulse :
  assert property (inj_load_q |=> !inj_load_q)
  else $error("injection load held for more than one cycle");

  a_start_pulse :
  assert property (maint_start_q |=> !maint_start_q)
  else $error("maintenance start held for more than one cycle");

endmodule

bind lhn_cfg_ras lhn_cfg_ras_chk u_lhn_cfg_ras_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .apb_hn_psel      (apb_hn_psel),
    .apb_hn_penable   (apb_hn_penable),
    .hn_apb_pready    (hn_apb_pready),
    .hn_irq           (hn_irq),
    .irq_en_q         (irq_en_q),
    .status_q         (status_q),
    .status_clear     (status_clear),
    .irq_enable_q     (irq_enable_q),
    .class_hit        (class_hit),
    .write_err_count  (write_err_count),
    .err_count_q      (err_count_q),
    .write_proto_count(write_proto_count),
    .proto_count_q    (proto_count_q),
    .slice_busy_q     (slice_busy_q),
    .slice_done_q     (slice_done_q),
    .inj_pending_q    (inj_pending_q),
    .inj_mask_q       (inj_mask_q),
    .inj_load_q       (inj_load_q),
    .maint_start_q    (maint_start_q)
);
