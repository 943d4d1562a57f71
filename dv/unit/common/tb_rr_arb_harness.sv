// -----------------------------------------------------------------------------
// tb_rr_arb_harness.sv
// Round-robin arbiter against a pointer model
// -----------------------------------------------------------------------------

module tb_rr_arb_harness #(
    parameter int N           = 5,
    parameter int CYCLES      = 6000,
    parameter int SEED_OFFSET = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    output logic done,
    output int   errors,
    output int   longest_wait
);

  localparam int IndexWidth = (N > 1) ? $clog2(N) : 1;
  localparam int HalfPeriod = 5;

  logic [         N-1:0] request;
  logic                  accept;
  logic [         N-1:0] grant;
  logic                  grant_valid;
  logic [IndexWidth-1:0] grant_index;

  lhn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .request    (request),
      .accept     (accept),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  task automatic fail(input string what);
    errors++;
    $error("rr_arb N=%0d: %s", N, what);
  endtask

  initial begin
    int           pointer;
    int           expected;
    int           wait_count      [N];
    logic [N-1:0] pending;
    bit           sticky;
    int           arrival_percent;
    int           accept_percent;

    done         = 1'b0;
    errors       = 0;
    longest_wait = 0;
    request      = '0;
    accept       = 1'b0;
    pending      = '0;
    pointer      = 0;
    sticky       = 1'b1;
    for (int index = 0; index < N; index++) begin
      wait_count[index] = 0;
    end
    void'($urandom(seed + SEED_OFFSET));

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Held requests, as a requester waits for its grant, or free-running ones
      if ((cycle % 250) == 0) begin
        sticky          = $urandom_range(3) != 0;
        arrival_percent = $urandom_range(10, 90);
        accept_percent  = ($urandom_range(1) != 0) ? 100 : 60;
      end

      @(negedge clk);
      for (int index = 0; index < N; index++) begin
        if (!sticky) begin
          pending[index] = $urandom_range(99) < arrival_percent;
        end else if (!pending[index]) begin
          pending[index] = $urandom_range(99) < arrival_percent;
        end
      end
      request = pending;
      accept  = $urandom_range(99) < accept_percent;
      #(HalfPeriod - 1);

      if (!rst_n) begin
        pointer = 0;
        pending = '0;
        for (int index = 0; index < N; index++) begin
          wait_count[index] = 0;
        end
        continue;
      end

      // First requester at or after the pointer
      expected = -1;
      for (int offset = 0; offset < N; offset++) begin
        if ((expected < 0) && request[(pointer+offset)%N]) begin
          expected = (pointer + offset) % N;
        end
      end

      if (expected < 0) begin
        if ((grant != '0) || grant_valid) begin
          fail($sformatf("grant %b without requests", grant));
        end
      end else begin
        if ((grant != (N'(1) << expected)) || !grant_valid || (grant_index != IndexWidth'(expected))) begin
          fail($sformatf("grant %b index %0d, expected requester %0d", grant, grant_index, expected
               ));
        end
        if (accept) begin
          pointer = (expected + 1) % N;
          for (int index = 0; index < N; index++) begin
            if (index == expected) begin
              wait_count[index] = 0;
            end else if (request[index] && sticky) begin
              wait_count[index]++;
              longest_wait = (wait_count[index] > longest_wait) ? wait_count[index] : longest_wait;
            end
          end
          pending[expected] = 1'b0;
        end
      end

      if (!sticky) begin
        for (int index = 0; index < N; index++) begin
          wait_count[index] = 0;
        end
      end
    end

    if (longest_wait > N - 1) begin
      fail($sformatf("a held request waited for %0d other grants", longest_wait));
    end
    done = 1'b1;
  end

endmodule
