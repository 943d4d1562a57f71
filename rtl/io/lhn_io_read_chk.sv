// -----------------------------------------------------------------------------
// lhn_io_read_chk.sv
// Bound assertions for lhn_io_read
// -----------------------------------------------------------------------------

module lhn_io_read_chk
  import lhn_pkg::*;
  import lhn_io_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    init_done,
    input logic                    hn_io_ar_ready,
    input logic [IO_TABLE_WIDTH:0] accept_ptr_q,
    input logic [IO_TABLE_WIDTH:0] split_ptr_q,
    input logic [IO_TABLE_WIDTH:0] r_ptr_q,
    input logic [ IO_SLOT_WIDTH:0] head_q,
    input logic [ IO_SLOT_WIDTH:0] issue_q,
    input logic [ IO_SLOT_WIDTH:0] tail_q,
    input logic                    r_issue,
    input logic                    r_data_ready,
    input logic                    dat_valid,
    input logic [TXN_ID_WIDTH-1:0] dat_txn_id
);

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
    .dat_valid     (dat_valid),
    .dat_txn_id    (dat.txn_id)
);
