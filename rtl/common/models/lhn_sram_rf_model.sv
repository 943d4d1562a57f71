// -----------------------------------------------------------------------------
// lhn_sram_rf_model.sv
// Behavioral core of the register file macro models
// -----------------------------------------------------------------------------

module lhn_sram_rf_model #(
    parameter  int WIDTH        = 64,
    parameter  int DEPTH        = 64,
    localparam int AddressWidth = $clog2(DEPTH)
) (
    input  logic                    wclk,
    input  logic                    wen_in,
    input  logic [AddressWidth-1:0] waddr_in,
    input  logic [       WIDTH-1:0] wdata_in,
    input  logic [       WIDTH-1:0] wmask_in,
    input  logic                    rclk,
    input  logic                    ren_in,
    input  logic [AddressWidth-1:0] raddr_in,
    output logic [       WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] memory_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      memory_q[waddr_in] <= (memory_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= memory_q[raddr_in];
    end
  end

endmodule
