// -----------------------------------------------------------------------------
// tb_age_arb_harness.sv
// Age arbiter against an allocation-order model
// -----------------------------------------------------------------------------

module tb_age_arb_harness #(
    parameter int N           = 8,
    parameter int MAX_ALLOC   = 2,
    parameter int CYCLES      = 6000,
    parameter int SEED_OFFSET = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    output logic done,
    output int   errors,
    output int   grants
);

  localparam int IndexWidth = (N > 1) ? $clog2(N) : 1;
  localparam int HalfPeriod = 5;

  logic [         N-1:0] alloc;
  logic [         N-1:0] request;
  logic [         N-1:0] grant;
  logic                  grant_valid;
  logic [IndexWidth-1:0] grant_index;

  lhn_age_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .alloc      (alloc),
      .request    (request),
      .grant      (grant),
      .grant_valid(grant_valid),
      .grant_index(grant_index)
  );

  task automatic fail(input string what);
    errors++;
    $error("age_arb N=%0d: %s", N, what);
  endtask

  initial begin
    int                    order           [$];
    logic [         N-1:0] live;
    int                    expected;
    int                    alloc_count;
    int                    request_percent;
    int                    free_percent;
    logic [IndexWidth-1:0] slot;

    done    = 1'b0;
    errors  = 0;
    grants  = 0;
    alloc   = '0;
    request = '0;
    live    = '0;
    void'($urandom(seed + SEED_OFFSET));

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if ((cycle % 300) == 0) begin
        request_percent = $urandom_range(20, 90);
        free_percent    = $urandom_range(20, 90);
      end

      // New slots are drawn from free ones and request from the next cycle on
      @(negedge clk);
      alloc       = '0;
      alloc_count = $urandom_range(MAX_ALLOC);
      for (int attempt = 0; attempt < 4 * alloc_count; attempt++) begin
        slot = IndexWidth'($urandom_range(N - 1));
        if (!live[slot] && ($countones(alloc) < alloc_count)) begin
          alloc[slot] = 1'b1;
        end
      end
      for (int index = 0; index < N; index++) begin
        request[index] = live[index] && ($urandom_range(99) < request_percent);
      end
      #(HalfPeriod - 1);

      if (!rst_n) begin
        order.delete();
        live = '0;
        continue;
      end

      expected = -1;
      foreach (order[position]) begin
        if ((expected < 0) && request[order[position]]) begin
          expected = order[position];
        end
      end

      if (expected < 0) begin
        if ((grant != '0) || grant_valid) begin
          fail($sformatf("grant %b without requests", grant));
        end
      end else begin
        grants++;
        if ((grant != (N'(1) << expected)) || !grant_valid || (grant_index != IndexWidth'(expected))) begin
          fail($sformatf("grant %b index %0d, expected slot %0d", grant, grant_index, expected));
        end

        // A granted slot often completes and frees
        if ($urandom_range(99) < free_percent) begin
          live[expected] = 1'b0;
        end
      end

      // An occasional free of a slot that did not win
      slot = IndexWidth'($urandom_range(N - 1));
      if (live[slot] && ($urandom_range(99) < 5)) begin
        live[slot] = 1'b0;
      end

      for (int position = order.size() - 1; position >= 0; position--) begin
        if (!live[order[position]]) begin
          order.delete(position);
        end
      end
      for (int index = 0; index < N; index++) begin
        if (alloc[index]) begin
          order.push_back(index);
          live[index] = 1'b1;
        end
      end
    end

    done = 1'b1;
  end

endmodule
