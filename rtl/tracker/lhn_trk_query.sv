// -----------------------------------------------------------------------------
// lhn_trk_query.sv
// Pipeline line and way-lock queries over live entries
// -----------------------------------------------------------------------------

module lhn_trk_query
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Entry state
    input lhn_trk_view_t [    NUM_ENTRIES-1:0] entry_view,
    input logic                                binv_pending,
    input logic          [LINE_ADDR_WIDTH-1:0] binv_pending_line,

    // Line query, answered the next cycle
    input  logic                       pipe_trk_cam_valid,
    input  logic [LINE_ADDR_WIDTH-1:0] pipe_trk_cam_line,
    output logic                       trk_pipe_cam_hit,

    // Way-lock query, answered the next cycle
    input  logic                              pipe_trk_lock_valid,
    input  logic           [SF_SET_WIDTH-1:0] pipe_trk_lock_set,
    output lhn_lock_mask_t                    trk_pipe_lock
);

  logic           [NUM_ENTRIES-1:0] line_known;
  logic           [NUM_ENTRIES-1:0] line_match;
  logic                             cam_hit_d;
  logic                             cam_hit_q;
  lhn_lock_mask_t                   lock_d;
  lhn_lock_mask_t                   lock_q;

  // ---------------------------------------------------------------------------
  // Line query
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      line_known[index] = !((entry_view[index].phase == PHASE_FREE) ||
                            (entry_view[index].phase == PHASE_RESERVED));
      line_match[index] = line_known[index] &&
                          (entry_view[index].req.line_addr == pipe_trk_cam_line);
    end
  end

  // A back-invalidation accepted but not yet linked already owns its line
  assign cam_hit_d = (|line_match) || (binv_pending && (binv_pending_line == pipe_trk_cam_line));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cam_hit_q <= 1'b0;
    end else if (pipe_trk_cam_valid) begin
      cam_hit_q <= cam_hit_d;
    end
  end

  assign trk_pipe_cam_hit = cam_hit_q;

  // ---------------------------------------------------------------------------
  // Way-lock query
  // ---------------------------------------------------------------------------

  always_comb begin
    lock_d = '0;
    for (int index = 0; index < NUM_ENTRIES; index++) begin
      if (line_known[index] && entry_view[index].sf_way_valid && (sf_set_of(
              entry_view[index].req.line_addr
          ) == pipe_trk_lock_set)) begin
        lock_d.sf_lock[entry_view[index].sf_way] = 1'b1;
      end
      if (line_known[index] && entry_view[index].slc_way_valid && (slc_set_of(
              entry_view[index].req.line_addr
          ) == pipe_trk_lock_set[SLC_SET_WIDTH-1:0])) begin
        lock_d.slc_lock[entry_view[index].slc_way] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= '0;
    end else if (pipe_trk_lock_valid) begin
      lock_q <= lock_d;
    end
  end

  assign trk_pipe_lock = lock_q;

endmodule
