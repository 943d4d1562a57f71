// -----------------------------------------------------------------------------
// lhn_port_credit.sv
// Credit return counter for one inbound link
// -----------------------------------------------------------------------------

module lhn_port_credit #(
    parameter  int CREDITS   = 4,
    localparam int OwedWidth = $clog2(CREDITS + 1)
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic                 init_done,
    input  logic [OwedWidth-1:0] free_count,
    output logic                 credit
);

  logic                 init_pending_q;
  logic                 init_return;
  logic [OwedWidth-1:0] owed_q;
  logic [OwedWidth-1:0] owed_sum;
  logic                 send;
  logic                 credit_q;

  // ---------------------------------------------------------------------------
  // Owed credits
  // ---------------------------------------------------------------------------

  // The full count is owed once, when every slice has initialized
  assign init_return = init_pending_q && init_done;
  assign send = owed_q != '0;
  assign owed_sum    = owed_q + free_count + (init_return ? OwedWidth'(CREDITS) : '0)
                     - OwedWidth'(send);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_pending_q <= 1'b1;
      owed_q         <= '0;
      credit_q       <= 1'b0;
    end else begin
      if (init_return) begin
        init_pending_q <= 1'b0;
      end
      owed_q   <= owed_sum;
      credit_q <= send;
    end
  end

  assign credit = credit_q;

endmodule
