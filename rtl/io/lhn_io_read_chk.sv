// -----------------------------------------------------------------------------
// lhn_io_read_chk.sv
// Bound assertions for lhn_io_read
// -----------------------------------------------------------------------------

module lhn_io_read_chk
  import lhn_pkg::*;
  import lhn_io_pkg::*;
(
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     hn_io_ar_ready,
    input logic [ IO_TABLE_WIDTH:0] accept_ptr_q,
    input logic [ IO_TABLE_WIDTH:0] split_ptr_q,
    input logic [ IO_TABLE_WIDTH:0] r_ptr_q,
    input logic [  IO_SLOT_WIDTH:0] head_q,
    input logic [  IO_SLOT_WIDTH:0] issue_q,
    input logic [  IO_SLOT_WIDTH:0] tail_q,
    input logic                     r_issue,
    input logic                     r_data_ready,
    input logic                     split_alloc,
    input logic                     rd_req_valid,
    input logic [IO_SLOT_WIDTH-1:0] rd_req_slot,
    input logic                     rd_req_ready,
    input logic                     dat_valid,
    input logic [ TXN_ID_WIDTH-1:0] dat_txn_id,
    input logic                     dat_beat,
    input logic                     error_valid,
    input logic [IO_SLOT_WIDTH-1:0] error_slot
);

  // ---------------------------------------------------------------------------
  // Beats still to come per slot
  // ---------------------------------------------------------------------------

  logic [     IO_SLOTS-1:0][BEATS_PER_LINE-1:0] owed_q;
  logic [IO_SLOT_WIDTH-1:0]                     dat_slot;
  logic [IO_SLOT_WIDTH-1:0]                     alloc_slot;

  assign dat_slot   = dat_txn_id[IO_SLOT_WIDTH-1:0];
  assign alloc_slot = head_q[IO_SLOT_WIDTH-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_q <= '0;
    end else begin
      if (rd_req_valid && rd_req_ready) begin
        owed_q[rd_req_slot] <= '1;
      end
      if (dat_valid) begin
        owed_q[dat_slot][dat_beat] <= 1'b0;
      end
      if (error_valid) begin
        owed_q[error_slot] <= '0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_ar_ready_after_init :
  assert property (hn_io_ar_ready |-> init_done)
  else $error("ARREADY before the slices are initialized");

  a_table_order :
  assert property (((accept_ptr_q - split_ptr_q) <= (accept_ptr_q - r_ptr_q))
                   && ((accept_ptr_q - r_ptr_q) <= (IO_TABLE_WIDTH + 1)'(IO_READS_MAX)))
  else $error("read table pointers out of order");

  a_ring_order :
  assert property (((head_q - issue_q) <= (head_q - tail_q))
                   && ((head_q - tail_q) <= (IO_SLOT_WIDTH + 1)'(IO_SLOTS)))
  else $error("read slot pointers out of order");

  a_beat_has_data :
  assert property (r_issue |-> r_data_ready)
  else $error("read beat sent before its data arrived");

  a_slot_reuse :
  assert property (split_alloc |-> (owed_q[alloc_slot] == '0))
  else $error("read slot given out while its last line still owes a beat");

  a_issue_owes_nothing :
  assert property ((rd_req_valid && rd_req_ready) |-> (owed_q[rd_req_slot] == '0))
  else $error("read slot issued while its last line still owes a beat");

  a_beat_owed :
  assert property (dat_valid |-> owed_q[dat_slot][dat_beat])
  else $error("read data for a slot that does not wait for that beat");

  a_error_owed :
  assert property (error_valid |-> (owed_q[error_slot] == '1))
  else $error("read ERROR for a slot that does not wait for it");

  a_read_data_only :
  assert property (dat_valid |-> !dat_txn_id[IO_TXN_DIR_BIT])
  else $error("read data for a write slot");

endmodule

bind lhn_io_read lhn_io_read_chk u_lhn_io_read_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .hn_io_ar_ready(hn_io_ar_ready),
    .accept_ptr_q  (accept_ptr_q),
    .split_ptr_q   (split_ptr_q),
    .r_ptr_q       (r_ptr_q),
    .head_q        (head_q),
    .issue_q       (issue_q),
    .tail_q        (tail_q),
    .r_issue       (r_issue),
    .r_data_ready  (r_data_ready),
    .split_alloc   (split_alloc),
    .rd_req_valid  (rd_req_valid),
    .rd_req_slot   (rd_req_slot),
    .rd_req_ready  (rd_req_ready),
    .dat_valid     (dat_valid),
    .dat_txn_id    (dat.txn_id),
    .dat_beat      (dat.beat),
    .error_valid   (error_valid),
    .error_slot    (error_slot)
);
