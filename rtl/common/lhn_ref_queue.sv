// -----------------------------------------------------------------------------
// lhn_ref_queue.sv
// Reference queue model for bound checkers
// -----------------------------------------------------------------------------

module lhn_ref_queue #(
    parameter  int WIDTH      = 8,
    parameter  int DEPTH      = 2,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                             clk,
    input  logic                             rst_n,
    input  logic                             push,
    input  logic                             pop,
    input  logic [     WIDTH-1:0]            push_data,
    output logic [     DEPTH-1:0][WIDTH-1:0] entries,
    output logic [CountWidth-1:0]            count
);

  logic [CountWidth-1:0]            count_q;
  logic [CountWidth-1:0]            write_slot;
  logic                             push_taken;
  logic                             entry_en;
  logic [     DEPTH-1:0][WIDTH-1:0] shifted;
  logic [     DEPTH-1:0][WIDTH-1:0] entry_d;
  logic [     DEPTH-1:0][WIDTH-1:0] entry_q;

  if (DEPTH < 1) begin : g_depth_check
    $error("DEPTH must be at least 1");
  end

  assign count   = count_q;
  assign entries = entry_q;

  // ---------------------------------------------------------------------------
  // Next entries
  // ---------------------------------------------------------------------------

  // A pop shifts every entry down one slot and a push lands behind the last
  // entry left. A push onto a full queue with no pop is dropped, and the
  // checkers flag it by their own room checks.
  assign write_slot = count_q - CountWidth'(pop);
  assign push_taken = push && (pop || (count_q != CountWidth'(DEPTH)));
  assign shifted    = entry_q >> WIDTH;
  assign entry_en   = push_taken || pop;

  always_comb begin
    for (int slot = 0; slot < DEPTH; slot++) begin
      if (push_taken && (write_slot == CountWidth'(slot))) begin
        entry_d[slot] = push_data;
      end else if (pop) begin
        entry_d[slot] = shifted[slot];
      end else begin
        entry_d[slot] = entry_q[slot];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------

  // Entries are reset so that fields a proof holds constant stay constant
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
      entry_q <= '0;
    end else if (entry_en) begin
      count_q <= count_q + CountWidth'(push_taken) - CountWidth'(pop);
      entry_q <= entry_d;
    end
  end

endmodule
