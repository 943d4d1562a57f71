// -----------------------------------------------------------------------------
// lhn_trk_bucket_formal.sv
// Formal harness for the retried-line buckets
// -----------------------------------------------------------------------------

module lhn_trk_bucket_formal
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter  int unsigned RETRY_DEPTH = 3,
    parameter  int unsigned LINK_DEPTH  = 2,
    parameter  int unsigned BUCKETS     = 4,
    parameter  int unsigned LINE_BITS   = 4,
    localparam int unsigned CountWidth  = $clog2(RETRY_DEPTH + 1)
) (
    input logic                                    clk,
    input logic                                    rst_n,
    input lhn_trk_view_t     [    NUM_ENTRIES-1:0] entry_view,
    input logic              [LINE_ADDR_WIDTH-1:0] request_line,
    input logic                                    retry_push_valid,
    input lhn_retry_class_e                        retry_push_class,
    input lhn_trk_retry_id_t                       retry_push_id,
    input logic              [    NUM_CLASSES-1:0] retry_sent,
    input logic              [    NUM_CLASSES-1:0] link_pop,
    input logic                                    grant_ready
);

  logic                                                 first_cycle_q = 1'b1;
  logic              [NUM_CLASSES-1:0]                  link_head_valid;
  logic              [NUM_CLASSES-1:0][ENTRY_WIDTH-1:0] link_head_entry;
  logic              [NUM_CLASSES-1:0]                  retry_waiting;
  logic              [NUM_ENTRIES-1:0]                  reserve_en;
  lhn_trk_retry_id_t                                    reserve_id;
  lhn_retry_class_e                                     reserve_class;
  logic                                                 grant_valid;
  lhn_trk_notice_t                                      grant_notice;
  logic              [NUM_CLASSES-1:0][ CountWidth-1:0] queued_q;
  logic              [NUM_CLASSES-1:0][ CountWidth-1:0] unsent_q;
  logic              [NUM_CLASSES-1:0]                  pushed;
  logic              [NUM_CLASSES-1:0]                  granted;
  logic              [NUM_CLASSES-1:0][LINE_BITS-1:0]   linked_line;

  lhn_trk_grant #(
      .RETRY_DEPTH(RETRY_DEPTH),
      .LINK_DEPTH (LINK_DEPTH),
      .BUCKETS    (BUCKETS)
  ) u_grant (
      .clk             (clk),
      .rst_n           (rst_n),
      .entry_view      (entry_view),
      .request_line    (request_line),
      .retry_push_valid(retry_push_valid),
      .retry_push_class(retry_push_class),
      .retry_push_id   (retry_push_id),
      .retry_sent      (retry_sent),
      .link_pop        (link_pop),
      .link_head_valid (link_head_valid),
      .link_head_entry (link_head_entry),
      .retry_waiting   (retry_waiting),
      .retry_queued    (),
      .retry_line_pending(),
      .retry_granted   (),
      .reserve_full    (),
      .hold_claim      ('0),
      .hold_general    (1'b0),
      .reserve_en      (reserve_en),
      .reserve_id      (reserve_id),
      .reserve_class   (reserve_class),
      .grant_valid     (grant_valid),
      .grant_notice    (grant_notice),
      .grant_ready     (grant_ready)
  );

  // Unit state for the invariants
  localparam int unsigned LinkIndexWidth = (LINK_DEPTH > 1) ? $clog2(LINK_DEPTH) : 1;

  logic [NUM_CLASSES-1:0][    CountWidth-1:0] fifo_count;
  logic [NUM_CLASSES-1:0][    CountWidth-1:0] fifo_unsent;
  logic [NUM_CLASSES-1:0]                     link_write_wrap;
  logic [NUM_CLASSES-1:0][LinkIndexWidth-1:0] link_write_index;
  logic [NUM_CLASSES-1:0]                     link_read_wrap;
  logic [NUM_CLASSES-1:0][LinkIndexWidth-1:0] link_read_index;

  assign fifo_count[0]       = u_grant.g_class[0].u_retry_fifo.count_q;
  assign fifo_count[1]       = u_grant.g_class[1].u_retry_fifo.count_q;
  assign fifo_unsent[0]      = u_grant.g_class[0].u_retry_fifo.unsent_q;
  assign fifo_unsent[1]      = u_grant.g_class[1].u_retry_fifo.unsent_q;
  assign link_write_wrap[0]  = u_grant.g_class[0].link_write_slot_q.wrap;
  assign link_write_wrap[1]  = u_grant.g_class[1].link_write_slot_q.wrap;
  assign link_write_index[0] = u_grant.g_class[0].link_write_slot_q.index;
  assign link_write_index[1] = u_grant.g_class[1].link_write_slot_q.index;
  assign link_read_wrap[0]   = u_grant.g_class[0].link_read_slot_q.wrap;
  assign link_read_wrap[1]   = u_grant.g_class[1].link_read_slot_q.wrap;
  assign link_read_index[0]  = u_grant.g_class[0].link_read_slot_q.index;
  assign link_read_index[1]  = u_grant.g_class[1].link_read_slot_q.index;

  lhn_trk_bucket_inv #(
      .RETRY_DEPTH(RETRY_DEPTH),
      .LINK_DEPTH (LINK_DEPTH),
      .LINE_BITS  (LINE_BITS)
  ) u_bucket_inv (
      .clk             (clk),
      .rst_n           (rst_n),
      .fifo_count      (fifo_count),
      .fifo_unsent     (fifo_unsent),
      .link_write_wrap (link_write_wrap),
      .link_write_index(link_write_index),
      .link_read_wrap  (link_read_wrap),
      .link_read_index (link_read_index),
      .retry_count     (u_grant.u_lhn_trk_grant_chk.retry_count_q),
      .unsent_count    (u_grant.u_lhn_trk_grant_chk.unsent_count_q),
      .retry_head      (u_grant.u_lhn_trk_grant_chk.retry_head_q),
      .retry_tail      (u_grant.u_lhn_trk_grant_chk.retry_tail_q),
      .retry_live      (u_grant.u_lhn_trk_grant_chk.retry_live_q),
      .retry_line      (u_grant.u_lhn_trk_grant_chk.retry_line_q),
      .link_count      (u_grant.u_lhn_trk_grant_chk.link_count_q),
      .link_head       (u_grant.u_lhn_trk_grant_chk.link_head_q),
      .link_tail       (u_grant.u_lhn_trk_grant_chk.link_tail_q),
      .link_live       (u_grant.u_lhn_trk_grant_chk.link_live_q),
      .link_line       (u_grant.u_lhn_trk_grant_chk.link_line_q),
      .queued          (queued_q),
      .unsent          (unsent_q)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Retried requests held and RETRY messages still to leave
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      pushed[class_index]  = retry_push_valid && (retry_push_class == class_index);
      granted[class_index] = grant_valid && grant_ready && (reserve_class == class_index);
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

  // A parked reservation links the line of its entry, any other the line of the resend
  always_comb begin
    for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
      if (entry_view[link_head_entry[class_index]].phase == PHASE_PARKED) begin
        linked_line[class_index] = entry_view[link_head_entry[class_index]].req.line_addr[LINE_BITS-1:0];
      end else begin
        linked_line[class_index] = request_line[LINE_BITS-1:0];
      end
    end
  end

  // Lines use the low LINE_BITS bits. A reservation links with the line of
  // the request that was retried, as a resend repeats its request, which the
  // checker's reference queue holds in grant order.
  always_comb begin
    if (rst_n) begin
      assume ((request_line >> LINE_BITS) == '0);
      for (int index = 0; index < NUM_ENTRIES; index++) begin
        assume ((entry_view[index].req.line_addr >> LINE_BITS) == '0);
      end
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        if (link_pop[class_index]) begin
          assume (linked_line[class_index] == u_grant.u_lhn_trk_grant_chk.link_line_q[class_index][
                  u_grant.u_lhn_trk_grant_chk.link_head_q[class_index]][LINE_BITS-1:0]);
        end
      end
    end
  end

  // The FIFOs never overflow, each RETRY leaves after its retry, and the
  // linking stage removes one reservation at most per cycle, from a head
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int class_index = 0; class_index < NUM_CLASSES; class_index++) begin
        assume (!pushed[class_index] || (32'(queued_q[class_index]) < RETRY_DEPTH));
        assume (!retry_sent[class_index] || (unsent_q[class_index] != '0) || pushed[class_index]);
        assume (!link_pop[class_index] || link_head_valid[class_index]);
      end
      assume ((link_pop & (link_pop - 1'b1)) == '0);
    end
  end

endmodule
