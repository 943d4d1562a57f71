// -----------------------------------------------------------------------------
// tb_age_arb.sv
// Oldest-first arbiter test
// -----------------------------------------------------------------------------

module tb_age_arb;

  localparam int WatchdogCycles = 20000;
  localparam int ResetCycle = 3000;
  localparam int Configurations = 4;

  logic                      clk;
  logic                      rst_n;
  int                        seed;
  logic [Configurations-1:0] done;
  int                        errors[Configurations];
  int                        grants[Configurations];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (ResetCycle) @(negedge clk);
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  end

  // Small sizes and the tracker's 64 slots, with one to four allocations a cycle
  for (genvar config_index = 0; config_index < Configurations; config_index++) begin : g_config
    localparam int Sizes[Configurations] = '{3, 8, 64, 64};
    localparam int Allocs[Configurations] = '{1, 2, 1, 4};

    tb_age_arb_harness #(
        .N          (Sizes[config_index]),
        .MAX_ALLOC  (Allocs[config_index]),
        .SEED_OFFSET(config_index)
    ) u_harness (
        .clk   (clk),
        .rst_n (rst_n),
        .seed  (seed),
        .done  (done[config_index]),
        .errors(errors[config_index]),
        .grants(grants[config_index])
    );
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  initial begin
    int total_errors;
    wait (&done === 1'b1);
    total_errors = 0;
    for (int index = 0; index < Configurations; index++) begin
      $display("configuration %0d: %0d grants", index, grants[index]);
      total_errors += errors[index];
      if (grants[index] < 1000) begin
        total_errors++;
        $error("configuration %0d made only %0d grants", index, grants[index]);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d checks failed", total_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
