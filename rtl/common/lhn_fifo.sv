// -----------------------------------------------------------------------------
// lhn_fifo.sv
// Flop FIFO with valid and ready handshake
// -----------------------------------------------------------------------------

module lhn_fifo #(
    parameter  int WIDTH      = 8,
    parameter  int DEPTH      = 2,
    parameter  bit OUT_REG    = 1'b0,
    localparam int CountWidth = $clog2(DEPTH + 1)
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    output logic                  in_ready,
    input  logic [     WIDTH-1:0] in_data,
    output logic                  out_valid,
    input  logic                  out_ready,
    output logic [     WIDTH-1:0] out_data,
    output logic [CountWidth-1:0] count,
    output logic                  full,
    output logic                  empty
);

  localparam int PointerWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PointerWidth-1:0] LastPointer = PointerWidth'(DEPTH - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(DEPTH);

  logic                    push;
  logic                    pop;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [PointerWidth-1:0] write_pointer_d;
  logic [PointerWidth-1:0] read_pointer_q;
  logic [PointerWidth-1:0] read_pointer_d;
  logic [  CountWidth-1:0] count_q;
  logic [       DEPTH-1:0] entry_en;
  logic [       WIDTH-1:0] entry_q         [DEPTH];

  if (DEPTH < 1) begin : g_depth_check
    $error("DEPTH must be at least 1");
  end

  // ---------------------------------------------------------------------------
  // Handshake and occupancy
  // ---------------------------------------------------------------------------

  assign full            = count_q == FullCount;
  assign empty           = count_q == '0;
  assign count           = count_q;
  assign in_ready        = !full;
  assign out_valid       = !empty;
  assign push            = in_valid && in_ready;
  assign pop             = out_valid && out_ready;

  assign write_pointer_d = (write_pointer_q == LastPointer) ? '0 : write_pointer_q + 1'b1;
  assign read_pointer_d  = (read_pointer_q == LastPointer) ? '0 : read_pointer_q + 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_pointer_q <= '0;
      read_pointer_q  <= '0;
      count_q         <= '0;
    end else begin
      if (push) begin
        write_pointer_q <= write_pointer_d;
      end
      if (pop) begin
        read_pointer_q <= read_pointer_d;
      end
      if (push != pop) begin
        count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  always_comb begin
    for (int index = 0; index < DEPTH; index++) begin
      entry_en[index] = push && (write_pointer_q == PointerWidth'(index));
    end
  end

  always_ff @(posedge clk) begin
    for (int index = 0; index < DEPTH; index++) begin
      if (entry_en[index]) begin
        entry_q[index] <= in_data;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Output
  // ---------------------------------------------------------------------------

  if (OUT_REG) begin : g_out_reg
    logic             out_data_en;
    logic [WIDTH-1:0] out_data_d;
    logic [WIDTH-1:0] out_data_q;

    // The register holds a copy of the head, loaded with the head that follows this cycle
    assign out_data_en = pop || (empty && push);
    assign out_data_d  = (32'(count_q) > 32'd1) ? entry_q[read_pointer_d] : in_data;

    always_ff @(posedge clk) begin
      if (out_data_en) begin
        out_data_q <= out_data_d;
      end
    end

    assign out_data = out_data_q;
  end else begin : g_out_direct
    assign out_data = entry_q[read_pointer_q];
  end

endmodule
