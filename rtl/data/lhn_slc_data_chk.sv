// -----------------------------------------------------------------------------
// lhn_slc_data_chk.sv
// Bound assertions for lhn_slc_data
// -----------------------------------------------------------------------------

module lhn_slc_data_chk
  import lhn_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            pipe_da_req_valid,
    input lhn_da_req_t                     pipe_da_req,
    input logic          [  NUM_BANKS-1:0] da_pipe_space,
    input logic          [  NUM_BANKS-1:0] da_trk_space_freed,
    input logic                            trk_da_wr_valid,
    input lhn_da_wr_t                      trk_da_wr,
    input logic                            da_trk_wr_ready,
    input logic                            da_trk_wr_done_valid,
    input logic          [ENTRY_WIDTH-1:0] da_trk_wr_done_entry,
    input logic                            da_trk_buf_wr_valid,
    input lhn_buf_wr_t                     da_trk_buf_wr,
    input logic                            da_trk_rd_done_valid,
    input logic          [ENTRY_WIDTH-1:0] da_trk_rd_done_entry,
    input logic                            da_mem_wbb_valid,
    input lhn_wbb_fill_t                   da_mem_wbb,
    input logic                            da_dout_valid,
    input lhn_dat_t                        da_dout,
    input logic                            dout_da_ready,
    input logic          [  NUM_BANKS-1:0] read_push,
    input logic          [  NUM_BANKS-1:0] read_full,
    input logic          [  NUM_BANKS-1:0] read_grant,
    input logic          [  NUM_BANKS-1:0] direct_start,
    input logic          [  NUM_BANKS-1:0] bank_idle,
    input logic          [  NUM_BANKS-1:0] head_is_read,
    input logic          [  NUM_BANKS-1:0] read_want,
    input logic          [  NUM_BANKS-1:0] rmw_want,
    input logic          [  NUM_BANKS-1:0] write_want,
    input logic          [  NUM_BANKS-1:0] write_grant,
    input logic          [  NUM_BANKS-1:0] write_pop,
    input logic          [  NUM_BANKS-1:0] rmw_busy_q,
    input logic          [  NUM_BANKS-1:0] write_valid,
    input logic                            rmw_back,
    input logic          [ BANK_WIDTH-1:0] d_bank_q,
    input logic                            c_to_port,
    input logic                            out_full,
    input logic                            inject_request,
    input logic          [  NUM_BANKS-1:0] inject_hit,
    input logic                            da_cfg_inj_done
);

  // ---------------------------------------------------------------------------
  // Shadow line progress per entry
  // ---------------------------------------------------------------------------

  logic [NUM_ENTRIES-1:0] write_open_q;
  logic [NUM_ENTRIES-1:0] write_done_due_q;
  logic [NUM_ENTRIES-1:0] buf_open_q;
  logic [NUM_ENTRIES-1:0] rd_done_due_q;
  logic [  WBB_LINES-1:0] wbb_open_q;
  logic                   write_taken;

  logic                   unused_payload;
  assign unused_payload = ^{pipe_da_req, da_trk_buf_wr, da_mem_wbb};

  assign write_taken = trk_da_wr_valid && da_trk_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_open_q     <= '0;
      write_done_due_q <= '0;
      buf_open_q       <= '0;
      rd_done_due_q    <= '0;
      wbb_open_q       <= '0;
    end else begin
      if (write_taken) begin
        write_open_q[trk_da_wr.entry] <= !trk_da_wr.beat;
      end
      if (write_taken && trk_da_wr.beat) begin
        write_done_due_q[trk_da_wr.entry] <= 1'b1;
      end else if (da_trk_wr_done_valid) begin
        write_done_due_q[da_trk_wr_done_entry] <= 1'b0;
      end
      if (da_trk_buf_wr_valid) begin
        buf_open_q[da_trk_buf_wr.entry] <= !da_trk_buf_wr.beat;
      end
      if (da_trk_buf_wr_valid && da_trk_buf_wr.beat) begin
        rd_done_due_q[da_trk_buf_wr.entry] <= 1'b1;
      end else if (da_trk_rd_done_valid) begin
        rd_done_due_q[da_trk_rd_done_entry] <= 1'b0;
      end
      if (da_mem_wbb_valid) begin
        wbb_open_q[da_mem_wbb.slot] <= !da_mem_wbb.beat;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // Inputs
  // ---------------------------------------------------------------------------

  a_request_is_read :
  assert property (pipe_da_req_valid |-> pipe_da_req.op == DA_READ)
  else $error("lhn_slc_data request opcode %0d is not a read", pipe_da_req.op);

  // Request's bank and the space of the cycle before
  logic [BANK_WIDTH-1:0] request_bank;
  logic [ NUM_BANKS-1:0] space_q;

  assign request_bank = pipe_da_req.set[BANK_WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      space_q <= '1;
    end else begin
      space_q <= da_pipe_space;
    end
  end

  a_request_had_space :
  assert property (pipe_da_req_valid |-> da_pipe_space[request_bank])
  else $error("lhn_slc_data request to bank %0d without advertised space", request_bank);

  a_freed_on_rise :
  assert property (da_trk_space_freed == (da_pipe_space & ~space_q))
  else $error("lhn_slc_data space freed %b does not match the rise of space", da_trk_space_freed);

  a_read_queue_room :
  assert property ((read_push & read_full) == '0)
  else $error("lhn_slc_data read queue overflow");

  a_write_stable :
  assert property (trk_da_wr_valid && !da_trk_wr_ready |=> trk_da_wr_valid && $stable(trk_da_wr))
  else $error("lhn_slc_data write beat changed while stalled");

  a_write_beat_order :
  assert property (write_taken && trk_da_wr.beat |-> write_open_q[trk_da_wr.entry])
  else $error("lhn_slc_data write beat 1 of entry %0d without beat 0", trk_da_wr.entry);

  // ---------------------------------------------------------------------------
  // Banks and pipeline
  // ---------------------------------------------------------------------------

  a_bank_one_access :
  assert property (((read_grant | direct_start) & write_pop) == '0)
  else $error("lhn_slc_data bank stage register read and written in one cycle");

  a_rmw_bank_held :
  assert property (((read_grant | direct_start) & rmw_busy_q) == '0)
  else $error("lhn_slc_data bank read during its read-modify-write");

  a_read_grant_wanted :
  assert property ((read_grant & ~(read_want | rmw_want)) == '0)
  else $error("lhn_slc_data read slot granted to a bank whose head does not ask");

  a_write_grant_wanted :
  assert property ((write_grant & ~write_want) == '0)
  else $error("lhn_slc_data write slot granted to a bank whose head does not ask");

  a_write_at_head :
  assert property ((write_pop & head_is_read) == '0)
  else $error("lhn_slc_data write slot taken by a bank whose head is a read");

  a_direct_start_idle :
  assert property ((direct_start & ~bank_idle) == '0)
  else $error("lhn_slc_data direct start in a bank with queued work");

  a_direct_start_alone :
  assert property ((direct_start != '0) |-> (read_grant == '0) && $onehot(direct_start))
  else $error("lhn_slc_data direct start beside another read");

  a_rmw_writeback :
  assert property (rmw_back |-> rmw_busy_q[d_bank_q] && write_valid[d_bank_q])
  else $error("lhn_slc_data merge write without its held beat");

  a_port_never_stalls :
  assert property (c_to_port |-> !out_full)
  else $error("lhn_slc_data requester beat found the output FIFO full");

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------

  a_dout_stable :
  assert property (da_dout_valid && !dout_da_ready |=> da_dout_valid && $stable(da_dout))
  else $error("lhn_slc_data output beat changed while stalled");

  a_buf_beat_order :
  assert property (da_trk_buf_wr_valid && da_trk_buf_wr.beat |-> buf_open_q[da_trk_buf_wr.entry])
  else $error("lhn_slc_data buffer beat 1 of entry %0d without beat 0", da_trk_buf_wr.entry);

  a_wbb_beat_order :
  assert property (da_mem_wbb_valid && da_mem_wbb.beat |-> wbb_open_q[da_mem_wbb.slot])
  else $error("lhn_slc_data write-back beat 1 of slot %0d without beat 0", da_mem_wbb.slot);

  a_rd_done_once :
  assert property (da_trk_rd_done_valid |-> rd_done_due_q[da_trk_rd_done_entry])
  else $error("lhn_slc_data read done for entry %0d without its line", da_trk_rd_done_entry);

  a_wr_done_once :
  assert property (da_trk_wr_done_valid |-> write_done_due_q[da_trk_wr_done_entry])
  else $error("lhn_slc_data write done for entry %0d without its line", da_trk_wr_done_entry);

  a_inject_one_word :
  assert property ($onehot0(inject_hit))
  else $error("lhn_slc_data injection made in more than one bank in a cycle");

  a_inject_while_pending :
  assert property (da_cfg_inj_done |-> $past(inject_request))
  else $error("lhn_slc_data injection made without its PENDING bit");

endmodule

bind lhn_slc_data lhn_slc_data_chk u_lhn_slc_data_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .pipe_da_req_valid   (pipe_da_req_valid),
    .pipe_da_req         (pipe_da_req),
    .da_pipe_space       (da_pipe_space),
    .da_trk_space_freed  (da_trk_space_freed),
    .trk_da_wr_valid     (trk_da_wr_valid),
    .trk_da_wr           (trk_da_wr),
    .da_trk_wr_ready     (da_trk_wr_ready),
    .da_trk_wr_done_valid(da_trk_wr_done_valid),
    .da_trk_wr_done_entry(da_trk_wr_done_entry),
    .da_trk_buf_wr_valid (da_trk_buf_wr_valid),
    .da_trk_buf_wr       (da_trk_buf_wr),
    .da_trk_rd_done_valid(da_trk_rd_done_valid),
    .da_trk_rd_done_entry(da_trk_rd_done_entry),
    .da_mem_wbb_valid    (da_mem_wbb_valid),
    .da_mem_wbb          (da_mem_wbb),
    .da_dout_valid       (da_dout_valid),
    .da_dout             (da_dout),
    .dout_da_ready       (dout_da_ready),
    .read_push           (read_push),
    .read_full           (read_full),
    .read_grant          (read_grant),
    .direct_start        (direct_start),
    .bank_idle           (bank_idle),
    .head_is_read        (head_is_read),
    .read_want           (read_want),
    .rmw_want            (rmw_want),
    .write_want          (write_want),
    .write_grant         (write_grant),
    .write_pop           (write_pop),
    .rmw_busy_q          (rmw_busy_q),
    .write_valid         (write_valid),
    .rmw_back            (rmw_back),
    .d_bank_q            (d_bank_q),
    .c_to_port           (c_to_port),
    .out_full            (out_full),
    .inject_request      (inject_request),
    .inject_hit          (inject_hit),
    .da_cfg_inj_done     (da_cfg_inj_done)
);
