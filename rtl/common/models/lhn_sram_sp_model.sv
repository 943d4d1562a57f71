// -----------------------------------------------------------------------------
// lhn_sram_sp_model.sv
// Behavioral core of the single-port macro models
// -----------------------------------------------------------------------------

module lhn_sram_sp_model #(
    parameter  int WIDTH        = 32,
    parameter  int DEPTH        = 256,
    localparam int AddressWidth = $clog2(DEPTH)
) (
    input  logic                    clk,
    input  logic                    ce_in,
    input  logic                    we_in,
    input  logic [AddressWidth-1:0] addr_in,
    input  logic [       WIDTH-1:0] wd_in,
    output logic [       WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  // The output is unknown after a write so that the wrapper never relies on it
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        memory_q[addr_in] <= wd_in;
        rd_out            <= 'x;
      end else begin
        rd_out <= memory_q[addr_in];
      end
    end
  end

endmodule
