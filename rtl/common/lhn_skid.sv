// -----------------------------------------------------------------------------
// lhn_skid.sv
// Two-entry skid buffer with registered ready
// -----------------------------------------------------------------------------

module lhn_skid #(
    parameter int WIDTH = 8
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  logic             push;
  logic             out_free;
  logic             out_valid_q;
  logic             out_data_en;
  logic [WIDTH-1:0] out_data_q;
  logic             skid_valid_q;
  logic             skid_data_en;
  logic [WIDTH-1:0] skid_data_q;

  assign in_ready     = !skid_valid_q;
  assign push         = in_valid && in_ready;
  assign out_valid    = out_valid_q;
  assign out_data     = out_data_q;

  // The output register frees when it is empty or taken this cycle
  assign out_free     = !out_valid_q || out_ready;
  assign out_data_en  = out_free && (skid_valid_q || push);
  assign skid_data_en = push && !out_free;

  // ---------------------------------------------------------------------------
  // Valid flags
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid_q <= skid_valid_q || push;
      end
      if (out_free) begin
        skid_valid_q <= 1'b0;
      end else if (push) begin
        skid_valid_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Data registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (out_data_en) begin
      out_data_q <= skid_valid_q ? skid_data_q : in_data;
    end
    if (skid_data_en) begin
      skid_data_q <= in_data;
    end
  end

endmodule
