// -----------------------------------------------------------------------------
// lhn_port_credit_formal.sv
// Formal harness for the credit counter and its link
// -----------------------------------------------------------------------------

module lhn_port_credit_formal #(
    parameter  int CREDITS   = 4,
    localparam int OwedWidth = $clog2(CREDITS + 1)
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 init_done,
    input logic                 flit,
    input logic [OwedWidth-1:0] free_count
);

  localparam int QuietWidth = $clog2(CREDITS + 2);

  logic                  first_cycle_q = 1'b1;
  logic                  credit;
  logic                  init_seen_q;
  logic [ OwedWidth-1:0] held_q;
  logic [ OwedWidth-1:0] used_q;
  logic [QuietWidth-1:0] quiet_q;
  logic [          31:0] link_total;

  lhn_port_credit #(
      .CREDITS(CREDITS)
  ) u_credit (
      .clk       (clk),
      .rst_n     (rst_n),
      .init_done (init_done),
      .free_count(free_count),
      .credit    (credit)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Requester credits, occupied buffers and cycles without a free
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_seen_q <= 1'b0;
      held_q      <= '0;
      used_q      <= '0;
      quiet_q     <= '0;
    end else begin
      init_seen_q <= init_seen_q || init_done;
      held_q      <= held_q + OwedWidth'(credit) - OwedWidth'(flit);
      used_q      <= used_q + OwedWidth'(flit) - free_count;
      if (free_count != '0 || (init_done && !init_seen_q)) begin
        quiet_q <= '0;
      end else if (32'(quiet_q) < CREDITS + 1) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end
  end

  // A flit spends a held credit, and only occupied buffers are freed
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume (!flit || held_q != '0);
      assume (free_count <= used_q);
    end
  end

  // Credits held and buffers in use never pass the limit, and every freed
  // buffer is returned as a credit within CREDITS + 1 cycles of the last free
  assign link_total = 32'(held_q) + 32'(used_q);

  always @(posedge clk) begin
    if (rst_n) begin
      a_link_limit :
      assert (link_total <= CREDITS);

      a_link_returned :
      assert (!init_seen_q || 32'(quiet_q) < CREDITS + 1 || link_total == CREDITS);
    end
  end

endmodule
