// -----------------------------------------------------------------------------
// lhn_trk_link_formal.sv
// Formal harness for request linking with the credit grants
// -----------------------------------------------------------------------------

module lhn_trk_link_formal
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter  int unsigned RETRY_DEPTH = 3,
    parameter  int unsigned LINK_DEPTH  = 2,
    localparam int unsigned CountWidth  = $clog2(RETRY_DEPTH + 1)
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         init_done,
    input logic                                         fab_trk_req_valid,
    input lhn_req_msg_t                                 fab_trk_req,
    input logic                                         pipe_trk_binv_valid,
    input lhn_binv_req_t                                pipe_trk_binv,
    input logic                                         maint_trk_req_valid,
    input logic          [         LINE_ADDR_WIDTH-1:0] maint_trk_req_line,
    input logic                                         maint_trk_req_inv,
    input logic                                         maint_trk_hold_valid,
    input logic          [SLC_SET_WIDTH-BANK_WIDTH-1:0] maint_trk_hold_group,
    input logic                                         maint_trk_stall,
    input logic          [               NUM_BANKS-1:0] maint_trk_bank_block,
    input lhn_trk_view_t [             NUM_ENTRIES-1:0] entry_view,
    input logic                                         notice_ready,
    input logic          [             NUM_CLASSES-1:0] retry_sent,
    input logic                                         grant_ready
);

  logic                                                 first_cycle_q = 1'b1;
  logic              [NUM_CLASSES-1:0]                  retry_waiting;
  logic              [NUM_CLASSES-1:0]                  retry_queued;
  logic                                                 retry_line_pending;
  logic              [NUM_CLASSES-1:0]                  retry_granted;
  logic              [NUM_CLASSES-1:0]                  reserve_full;
  logic              [NUM_CLASSES-1:0]                  hold_claim;
  logic                                                 hold_general;
  logic              [NUM_CLASSES-1:0]                  link_head_valid;
  logic              [NUM_CLASSES-1:0][ENTRY_WIDTH-1:0] link_head_entry;
  logic              [NUM_ENTRIES-1:0]                  reserve_en;
  logic                                                 retry_push_valid;
  lhn_retry_class_e                                     retry_push_class;
  lhn_trk_retry_id_t                                    retry_push_id;
  logic              [NUM_CLASSES-1:0]                  link_pop;
  lhn_trk_retry_id_t                                    reserve_id;
  lhn_retry_class_e                                     reserve_class;
  logic                                                 grant_valid;
  lhn_trk_notice_t                                      grant_notice;
  lhn_req_msg_t                                         resend_error_req;
  logic              [NUM_CLASSES-1:0][ CountWidth-1:0] queued_q;
  logic              [NUM_CLASSES-1:0][ CountWidth-1:0] unsent_q;
  logic              [NUM_CLASSES-1:0]                  pushed;
  logic              [NUM_CLASSES-1:0]                  granted;

  // Outputs that only the rest of the tracker uses are left open
  /* verilator lint_off PINCONNECTEMPTY */
  lhn_trk_alloc u_alloc (
      .clk                 (clk),
      .rst_n               (rst_n),
      .init_done           (init_done),
      .fab_trk_req_valid   (fab_trk_req_valid),
      .fab_trk_req         (fab_trk_req),
      .trk_fab_req_ready   (),
      .pipe_trk_binv_valid (pipe_trk_binv_valid),
      .pipe_trk_binv       (pipe_trk_binv),
      .trk_pipe_binv_avail (),
      .maint_trk_req_valid (maint_trk_req_valid),
      .maint_trk_req_line  (maint_trk_req_line),
      .maint_trk_req_inv   (maint_trk_req_inv),
      .trk_maint_req_ready (),
      .trk_maint_idle      (),
      .maint_trk_hold_valid(maint_trk_hold_valid),
      .maint_trk_hold_group(maint_trk_hold_group),
      .maint_trk_stall     (maint_trk_stall),
      .maint_trk_bank_block(maint_trk_bank_block),
      .trk_maint_window    (),
      .entry_view          (entry_view),
      .retry_waiting       (retry_waiting),
      .link_head_valid     (link_head_valid),
      .link_head_entry     (link_head_entry),
      .grant_reserve       (reserve_en),
      .retry_queued        (retry_queued),
      .retry_line_pending  (retry_line_pending),
      .retry_granted       (retry_granted),
      .reserve_full        (reserve_full),
      .hold_claim          (hold_claim),
      .hold_general        (hold_general),
      .retry_push_valid    (retry_push_valid),
      .retry_push_class    (retry_push_class),
      .retry_push_id       (retry_push_id),
      .link_pop            (link_pop),
      .notice_valid        (),
      .notice              (),
      .notice_ready        (notice_ready),
      .take_en             (),
      .take_req            (),
      .take_way_valid      (),
      .take_way            (),
      .link_en             (),
      .link_head           (),
      .link_succ_valid     (),
      .link_succ           (),
      .succ_en             (),
      .succ_entry          (),
      .unhead_en           (),
      .new_valid           (),
      .new_entry           (),
      .new_req             (),
      .claim_block         (),
      .binv_pending        (),
      .binv_pending_line   (),
      .resend_error        (),
      .resend_error_req    (resend_error_req)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  lhn_trk_grant #(
      .RETRY_DEPTH(RETRY_DEPTH),
      .LINK_DEPTH (LINK_DEPTH)
  ) u_grant (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_view      (entry_view),
      .request_line    (resend_error_req.req.addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]),
      .retry_push_valid(retry_push_valid),
      .retry_push_class(retry_push_class),
      .retry_push_id   (retry_push_id),
      .retry_sent      (retry_sent),
      .link_pop        (link_pop),
      .link_head_valid (link_head_valid),
      .link_head_entry (link_head_entry),
      .retry_waiting   (retry_waiting),
      .retry_queued      (retry_queued),
      .retry_line_pending(retry_line_pending),
      .retry_granted     (retry_granted),
      .reserve_full      (reserve_full),
      .hold_claim        (hold_claim),
      .hold_general      (hold_general),
      .reserve_en      (reserve_en),
      .reserve_id      (reserve_id),
      .reserve_class   (reserve_class),
      .grant_valid     (grant_valid),
      .grant_notice    (grant_notice),
      .grant_ready     (grant_ready)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Retried requests held and RETRY messages still to leave
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      pushed[class_index] = retry_push_valid &&
                            (retry_push_class == lhn_retry_class_e'(class_index));
      granted[class_index] = grant_valid && grant_ready &&
                             (reserve_class == lhn_retry_class_e'(class_index));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queued_q <= '0;
      unsent_q <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        queued_q[class_index] <= queued_q[class_index] + CountWidth'(pushed[class_index])
                                 - CountWidth'(granted[class_index]);
        unsent_q[class_index] <= unsent_q[class_index] + CountWidth'(pushed[class_index])
                                 - CountWidth'(retry_sent[class_index]);
      end
    end
  end

  // The small FIFOs never overflow, and each RETRY leaves after its retry
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        assume (!pushed[class_index] || (32'(queued_q[class_index]) < RETRY_DEPTH));
        assume (!retry_sent[class_index] || (unsent_q[class_index] != '0) || pushed[class_index]);
      end
    end
  end

endmodule
