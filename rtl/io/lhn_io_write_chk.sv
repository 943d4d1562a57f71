// -----------------------------------------------------------------------------
// lhn_io_write_chk.sv
// Bound assertions for lhn_io_write
// -----------------------------------------------------------------------------

module lhn_io_write_chk
  import lhn_pkg::*;
  import lhn_io_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       init_done,
    input logic                       hn_io_aw_ready,
    input logic                       hn_io_w_ready,
    input logic [   IO_TABLE_WIDTH:0] accept_ptr_q,
    input logic [   IO_TABLE_WIDTH:0] w_ptr_q,
    input logic [   IO_TABLE_WIDTH:0] b_ptr_q,
    input logic [    IO_SLOT_WIDTH:0] head_q,
    input logic [    IO_SLOT_WIDTH:0] issue_q,
    input logic [    IO_SLOT_WIDTH:0] tail_q,
    input logic                       wr_req_valid,
    input logic                       wr_req_ready,
    input logic [ IO_TABLE_WIDTH-1:0] issue_txn,
    input logic [   AXI_ID_WIDTH-1:0] table_id      [IO_WRITES_MAX],
    input logic [  IO_WRITES_MAX-1:0] table_complete,
    input logic                       b_valid,
    input logic                       b_ready,
    input logic [ IO_TABLE_WIDTH-1:0] slot_txn      [IO_SLOTS],
    input logic [       IO_SLOTS-1:0] slot_done,
    input logic                       wrgo_valid,
    input logic                       wrgo_ready,
    input logic                       w_valid,
    input logic                       w_started_q,
    input logic                       w_incr,
    input logic                       w_bad,
    input logic [LINE_ADDR_WIDTH-1:0] w_line_q,
    input logic [LINE_ADDR_WIDTH-1:0] w_slot_line
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_ready_after_init :
  assert property ((hn_io_aw_ready || hn_io_w_ready) |-> init_done)
  else $error("AWREADY or WREADY before the slices are initialized");

  a_table_order :
  assert property (((accept_ptr_q - w_ptr_q) <= (accept_ptr_q - b_ptr_q))
                   && ((accept_ptr_q - b_ptr_q) <= (IO_TABLE_WIDTH + 1)'(IO_WRITES_MAX)))
  else $error("write table pointers out of order");

  a_ring_order :
  assert property (((head_q - issue_q) <= (head_q - tail_q))
                   && ((head_q - tail_q) <= (IO_SLOT_WIDTH + 1)'(IO_SLOTS)))
  else $error("write slot pointers out of order");

  a_grant_room :
  assert property (wrgo_valid |-> wrgo_ready)
  else $error("write grant arrived with its queue full");

  // A line of a write starts only when every older write of its ID is complete
  for (genvar entry = 0; entry < IO_WRITES_MAX; entry++) begin : g_order
    logic [IO_TABLE_WIDTH-1:0] entry_age;
    logic [IO_TABLE_WIDTH-1:0] issue_age;

    assign entry_age = IO_TABLE_WIDTH'(entry) - b_ptr_q[IO_TABLE_WIDTH-1:0];
    assign issue_age = issue_txn - b_ptr_q[IO_TABLE_WIDTH-1:0];

    a_same_id_order :
    assert property (wr_req_valid && wr_req_ready && (entry_age < issue_age)
                     && (table_id[entry] == table_id[issue_txn])
                     |-> table_complete[entry])
    else $error("write line issued before older write %0d of its ID completed", entry);
  end

  // The previous beat's line is the line of the slot that an increasing burst fills
  a_w_line :
  assert property (w_valid && w_started_q && w_incr && !w_bad |-> w_line_q == w_slot_line)
  else $error("W engine line %0h differs from its slot's line %0h", w_line_q, w_slot_line);

  a_b_complete :
  assert property (b_valid |-> table_complete[b_ptr_q[IO_TABLE_WIDTH-1:0]])
  else $error("B offered for an incomplete write");

  // Lines of the write answering B, found from the slots rather than its count
  logic [IO_SLOTS-1:0] b_slot_open;

  always_comb begin
    for (int slot = 0; slot < IO_SLOTS; slot++) begin
      logic [IO_SLOT_WIDTH-1:0] offset;
      offset = IO_SLOT_WIDTH'(slot) - tail_q[IO_SLOT_WIDTH-1:0];
      b_slot_open[slot] = ((IO_SLOT_WIDTH + 1)'(offset) < (head_q - tail_q))
                        && (slot_txn[slot] == b_ptr_q[IO_TABLE_WIDTH-1:0])
                        && !slot_done[slot];
    end
  end

  a_b_lines_done :
  assert property (b_valid && b_ready |-> (b_slot_open == '0) && (w_ptr_q != b_ptr_q))
  else $error("B sent for write %0d with lines %h not answered", $sampled(b_ptr_q),
              $sampled(b_slot_open));

endmodule

bind lhn_io_write lhn_io_write_chk u_lhn_io_write_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .init_done     (init_done),
    .hn_io_aw_ready(hn_io_aw_ready),
    .hn_io_w_ready (hn_io_w_ready),
    .accept_ptr_q  (accept_ptr_q),
    .w_ptr_q       (w_ptr_q),
    .b_ptr_q       (b_ptr_q),
    .head_q        (head_q),
    .issue_q       (issue_q),
    .tail_q        (tail_q),
    .wr_req_valid  (issue_send),
    .wr_req_ready  (issue_ready),
    .issue_txn     (issue_txn),
    .table_id      (table_id_q),
    .table_complete(table_complete),
    .b_valid       (b_valid),
    .b_ready       (b_ready),
    .slot_txn      (slot_txn_q),
    .slot_done     (slot_done_q),
    .wrgo_valid    (wrgo_valid),
    .wrgo_ready    (wrgo_ready),
    .w_valid       (w_valid),
    .w_started_q   (w_started_q),
    .w_incr        (w_burst.burst == AXI_BURST_INCR),
    .w_bad         (w_burst.bad),
    .w_line_q      (w_line_q),
    .w_slot_line   (slot_line_q[w_slot_q])
);
