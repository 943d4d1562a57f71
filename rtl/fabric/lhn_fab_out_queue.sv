// -----------------------------------------------------------------------------
// lhn_fab_out_queue.sv
// Source queue whose first entries leave out of order
// -----------------------------------------------------------------------------

module lhn_fab_out_queue #(
    parameter  int WIDTH      = 8,
    parameter  int OUTPUTS    = 17,
    parameter  int DEPTH      = 5,
    parameter  int WINDOW     = 3,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Entry
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    input  logic [OUTPUTS-1:0] in_dest,

    // Window of the oldest entries
    output logic [WINDOW-1:0][  WIDTH-1:0] head_data,
    output logic [WINDOW-1:0][OUTPUTS-1:0] head_dest,
    input  logic [WINDOW-1:0]              head_take
);

  logic [     DEPTH-1:0]                 entry_valid_q;
  logic [     DEPTH-1:0][     WIDTH-1:0] entry_data_q;
  logic [     DEPTH-1:0][   OUTPUTS-1:0] entry_dest_q;
  logic [     DEPTH-1:0]                 entry_gone_q;
  logic [     DEPTH-1:0]                 entry_valid_d;
  logic [     DEPTH-1:0][     WIDTH-1:0] entry_data_d;
  logic [     DEPTH-1:0][   OUTPUTS-1:0] entry_dest_d;
  logic [     DEPTH-1:0]                 entry_gone_d;
  logic [     DEPTH-1:0]                 entry_en;
  logic [     DEPTH-1:0]                 entry_live;
  logic [     DEPTH-1:0][CountWidth-1:0] new_position;
  logic [CountWidth-1:0]                 kept_count;
  logic [CountWidth-1:0]                 count_q;
  logic                                  push;

  if (WINDOW > DEPTH) begin : g_window_check
    $error("WINDOW must not exceed DEPTH");
  end

  // ---------------------------------------------------------------------------
  // Window
  // ---------------------------------------------------------------------------

  // An entry taken in the previous cycle is gone, and is removed in this one.
  // A live entry may leave ahead of older live ones only toward a different
  // output, so the order toward each output is kept.
  assign entry_live = entry_valid_q & ~entry_gone_q;

  always_comb begin
    logic [OUTPUTS-1:0] older_dest;
    older_dest = '0;
    for (int slot = 0; slot < WINDOW; slot++) begin
      head_data[slot] = entry_data_q[slot];
      head_dest[slot] = entry_live[slot] ? (entry_dest_q[slot] & ~older_dest) : '0;
      if (entry_live[slot]) begin
        older_dest = older_dest | entry_dest_q[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Compaction
  // ---------------------------------------------------------------------------

  // Taken entries still count until they are removed, so ready is a flop compare
  assign in_ready = count_q < CountWidth'(DEPTH);
  assign push     = in_valid && in_ready;

  always_comb begin
    logic [CountWidth-1:0] removed;
    removed    = '0;
    kept_count = '0;
    for (int slot = 0; slot < DEPTH; slot++) begin
      new_position[slot] = CountWidth'(slot) - removed;
      if (entry_valid_q[slot] && entry_gone_q[slot]) begin
        removed = removed + 1'b1;
      end
      kept_count = kept_count + CountWidth'(entry_live[slot]);
    end
  end

  // Position i takes the live entry that moves down to it, or the new entry.
  // An entry taken in this cycle is marked gone at its new position.
  always_comb begin
    for (int position = 0; position < DEPTH; position++) begin
      entry_valid_d[position] = push && (kept_count == CountWidth'(position));
      entry_data_d[position]  = in_data;
      entry_dest_d[position]  = in_dest;
      entry_gone_d[position]  = 1'b0;
      entry_en[position]      = entry_valid_d[position];
      for (int slot = position; (slot < DEPTH) && (slot <= position + WINDOW); slot++) begin
        if (entry_live[slot] && (new_position[slot] == CountWidth'(position))) begin
          entry_valid_d[position] = 1'b1;
          entry_data_d[position]  = entry_data_q[slot];
          entry_dest_d[position]  = entry_dest_q[slot];
          entry_gone_d[position]  = (slot < WINDOW) && head_take[slot];
          entry_en[position]      = slot != position;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid_q <= '0;
      entry_gone_q  <= '0;
      entry_dest_q  <= '0;
      count_q       <= '0;
    end else begin
      entry_valid_q <= entry_valid_d;
      entry_gone_q  <= entry_gone_d;
      count_q       <= kept_count + CountWidth'(push);
      for (int position = 0; position < DEPTH; position++) begin
        if (entry_en[position]) begin
          entry_dest_q[position] <= entry_dest_d[position];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int position = 0; position < DEPTH; position++) begin
      if (entry_en[position]) begin
        entry_data_q[position] <= entry_data_d[position];
      end
    end
  end

endmodule
