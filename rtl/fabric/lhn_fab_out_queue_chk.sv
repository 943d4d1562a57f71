// -----------------------------------------------------------------------------
// lhn_fab_out_queue_chk.sv
// Bound assertions for lhn_fab_out_queue
// -----------------------------------------------------------------------------

module lhn_fab_out_queue_chk #(
    parameter  int OUTPUTS    = 17,
    parameter  int DEPTH      = 5,
    parameter  int WINDOW     = 3,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic                               clk,
    input logic                               rst_n,
    input logic                               in_valid,
    input logic                               in_ready,
    input logic [   OUTPUTS-1:0]              in_dest,
    input logic [     DEPTH-1:0]              entry_valid_q,
    input logic [     DEPTH-1:0][OUTPUTS-1:0] entry_dest_q,
    input logic [     DEPTH-1:0]              entry_gone_q,
    input logic [    WINDOW-1:0]              entry_live,
    input logic [    WINDOW-1:0]              head_take,
    input logic [CountWidth-1:0]              count_q
);

  logic [CountWidth-1:0] valid_count;
  logic [CountWidth-1:0] model_count_q [OUTPUTS];
  logic [   OUTPUTS-1:0] count_ok;

  always_comb begin
    valid_count = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      valid_count = valid_count + CountWidth'(entry_valid_q[slot]);
    end
  end

  // ---------------------------------------------------------------------------
  // Entries held per output
  // ---------------------------------------------------------------------------

  // Counts rise on a push and fall on a take, so a lost or repeated entry
  // shows as a live entry count that differs
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
        model_count_q[output_index] <= '0;
      end
    end else begin
      for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
        logic [CountWidth-1:0] taken_count;
        taken_count = '0;
        for (int slot = 0; slot < WINDOW; slot++) begin
          taken_count = taken_count + CountWidth'(head_take[slot] &&
                                                  entry_dest_q[slot][output_index]);
        end
        model_count_q[output_index] <= model_count_q[output_index]
                                       + CountWidth'(in_valid && in_ready && in_dest[output_index])
                                       - taken_count;
      end
    end
  end

  always_comb begin
    for (int output_index = 0; output_index < OUTPUTS; output_index++) begin
      logic [CountWidth-1:0] live_count;
      live_count = '0;
      for (int slot = 0; slot < DEPTH; slot++) begin
        live_count = live_count + CountWidth'(entry_valid_q[slot] && !entry_gone_q[slot] &&
                                              entry_dest_q[slot][output_index]);
      end
      count_ok[output_index] = (live_count == model_count_q[output_index]);
    end
  end

  // ---------------------------------------------------------------------------
  // Immediate assertions, also proved formally
  // ---------------------------------------------------------------------------

  always @(posedge clk) begin
    if (rst_n) begin
      a_entries_kept :
      assert (&count_ok)
      else
        $error(
            "lhn_fab_out_queue live entries disagree with pushes and takes, outputs %b", count_ok
        );
    end
  end

  // ---------------------------------------------------------------------------
  // Concurrent assertions
  // ---------------------------------------------------------------------------

  // The formal front end takes no sequences, so these stay in simulation
`ifndef FORMAL
  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_entries_kept_sva :
  assert property (&count_ok)
  else
    $error("lhn_fab_out_queue live entries disagree with pushes and takes, outputs %b", count_ok);

  a_count_bound :
  assert property (32'(count_q) <= DEPTH)
  else $error("lhn_fab_out_queue count %0d exceeds %0d", count_q, DEPTH);

  a_count_matches :
  assert property (count_q == valid_count)
  else $error("lhn_fab_out_queue count %0d, valid entries %0d", count_q, valid_count);

  a_in_dest_onehot :
  assert property (in_valid |-> $onehot(in_dest))
  else $error("lhn_fab_out_queue entry names no output");

  for (genvar slot = 0; slot < DEPTH; slot++) begin : g_slot
    a_dest_onehot :
    assert property (entry_valid_q[slot] |-> $onehot(entry_dest_q[slot]))
    else $error("lhn_fab_out_queue entry %0d names no single output", slot);

    a_gone_valid :
    assert property (entry_gone_q[slot] |-> entry_valid_q[slot])
    else $error("lhn_fab_out_queue empty entry %0d marked gone", slot);

    // A taken entry leaves the window in the next cycle
    if (slot >= WINDOW) begin : g_gone_window
      a_gone_in_window :
      assert property (!entry_gone_q[slot])
      else $error("lhn_fab_out_queue entry %0d marked gone outside the window", slot);
    end

    if (slot > 0) begin : g_packed
      a_packed :
      assert property (entry_valid_q[slot] |-> entry_valid_q[slot-1])
      else $error("lhn_fab_out_queue entry %0d valid above a hole", slot);
    end
  end

  for (genvar slot = 0; slot < WINDOW; slot++) begin : g_window
    a_take_live :
    assert property (head_take[slot] |-> entry_live[slot])
    else $error("lhn_fab_out_queue took entry %0d, which is empty or gone", slot);

    for (genvar older = 0; older < slot; older++) begin : g_older
      a_order_per_output :
      assert property (head_take[slot] && entry_live[older] && !head_take[older]
                       |-> (entry_dest_q[older] & entry_dest_q[slot]) == '0)
      else
        $error(
            "lhn_fab_out_queue entry %0d passed older entry %0d to the same output", slot, older
        );
    end
  end
`endif

endmodule

bind lhn_fab_out_queue lhn_fab_out_queue_chk #(
    .OUTPUTS(OUTPUTS),
    .DEPTH  (DEPTH),
    .WINDOW (WINDOW)
) u_lhn_fab_out_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .in_valid     (in_valid),
    .in_ready     (in_ready),
    .in_dest      (in_dest),
    .entry_valid_q(entry_valid_q),
    .entry_dest_q (entry_dest_q),
    .entry_gone_q (entry_gone_q),
    .entry_live   (entry_live[WINDOW-1:0]),
    .head_take    (head_take),
    .count_q      (count_q)
);
