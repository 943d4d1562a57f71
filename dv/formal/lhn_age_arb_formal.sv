// -----------------------------------------------------------------------------
// lhn_age_arb_formal.sv
// Formal harness and wait bound for the age arbiter
// -----------------------------------------------------------------------------

module lhn_age_arb_formal #(
    parameter int N = 4
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] alloc,
    input logic [N-1:0] request
);

  localparam int IndexWidth = $clog2(N);
  localparam int WaitWidth  = $clog2(N + 1);

  logic                  first_cycle_q = 1'b1;
  logic [         N-1:0] grant;
  logic                  grant_valid;
  logic [IndexWidth-1:0] grant_index;
  logic [         N-1:0] waiting_q;
  logic [         N-1:0] served_q;
  logic [ WaitWidth-1:0] wait_q        [N];
  logic                  wait_over;

  lhn_age_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .request    (request),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Slot use, as the tracker and the request pools keep it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
      served_q  <= '0;
      for (int index = 0; index < N; index++) begin
        wait_q[index] <= '0;
      end
    end else begin
      waiting_q <= request & ~grant;
      served_q  <= (served_q | grant) & ~alloc;
      for (int index = 0; index < N; index++) begin
        if (request[index] && !grant[index]) begin
          wait_q[index] <= wait_q[index] + 1'b1;
        end else begin
          wait_q[index] <= '0;
        end
      end
    end
  end

  // A request is held until granted, and a granted slot requests again only after its next allocation
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      assume ((alloc & request) == '0);
      assume ((waiting_q & ~request) == '0);
      assume ((served_q & request) == '0);
    end
  end

  // Every request must be granted within N - 1 cycles of waiting
  always_comb begin
    wait_over = 1'b0;
    for (int index = 0; index < N; index++) begin
      wait_over |= 32'(wait_q[index]) >= N;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_wait_bound :
      assert (!wait_over);
    end
  end

endmodule
