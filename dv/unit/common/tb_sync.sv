// -----------------------------------------------------------------------------
// tb_sync.sv
// Reset synchronizer and clock gate test
// -----------------------------------------------------------------------------

module tb_sync;

  localparam int Period = 10;
  localparam int Trials = 200;
  localparam int WatchdogCycles = 20000;

  logic clk;
  logic rst_n;
  logic rst_sync_n;
  logic enable;
  logic test_enable;
  logic clk_gated;
  int   seed;
  int   errors;
  int   gated_edges;
  int   expected_edges;
  time  last_clk_rise;
  time  last_clk_fall;

  lhn_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  lhn_clk_gate u_clk_gate (
      .clk        (clk),
      .enable     (enable),
      .test_enable(test_enable),
      .clk_gated  (clk_gated)
  );

  initial begin
    clk = 1'b0;
    forever #(Period / 2) clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  // Inputs change between clock edges, never on one
  task automatic wait_off_edge();
    @(clk);
    repeat ($urandom_range(Period / 2 - 2) + 1) #1;
  endtask

  task automatic fail(input string what);
    errors++;
    $error("%s", what);
  endtask

  // ---------------------------------------------------------------------------
  // Clock gate monitor
  // ---------------------------------------------------------------------------

  initial begin
    forever begin
      @(posedge clk);
      last_clk_rise = $time;
      if (enable || test_enable) begin
        expected_edges++;
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk);
      last_clk_fall = $time;
    end
  end

  // The gated clock may only move with the clock
  initial begin
    forever begin
      @(posedge clk_gated);
      gated_edges++;
      if ($time != last_clk_rise) begin
        fail($sformatf("gated clock rose at %0t, away from a clock edge", $time));
      end
    end
  end

  initial begin
    forever begin
      @(negedge clk_gated);
      if ($time != last_clk_fall) begin
        fail($sformatf("gated clock fell at %0t, away from a clock edge", $time));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  initial begin
    errors         = 0;
    gated_edges    = 0;
    expected_edges = 0;
    enable         = 1'b0;
    test_enable    = 1'b0;
    rst_n          = 1'b1;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    for (int trial = 0; trial < Trials; trial++) begin
      // Assert at a random point of the cycle
      wait_off_edge();
      rst_n = 1'b0;
      #1;
      if (rst_sync_n !== 1'b0) begin
        fail("synchronized reset did not assert at once");
      end

      // Release between edges, then count the edges until the output follows
      repeat ($urandom_range(3) + 1) @(posedge clk);
      repeat ($urandom_range(Period / 2 - 2) + 1) #1;
      rst_n = 1'b1;
      @(posedge clk);
      #1;
      if (rst_sync_n !== 1'b0) begin
        fail("synchronized reset released after one edge");
      end
      @(posedge clk);
      #1;
      if (rst_sync_n !== 1'b1) begin
        fail("synchronized reset not released after two edges");
      end

      // Enables change in either clock phase, the gate follows the value at each rising edge
      repeat ($urandom_range(
          8
      ) + 1) begin
        wait_off_edge();
        enable      = $urandom_range(1) != 0;
        test_enable = $urandom_range(7) == 0;
      end
    end

    @(negedge clk);
    $display("gated clock: %0d rising edges, %0d expected", gated_edges, expected_edges);
    if (gated_edges != expected_edges) begin
      fail("gated clock edge count differs");
    end
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
