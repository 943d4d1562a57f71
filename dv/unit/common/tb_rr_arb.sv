// -----------------------------------------------------------------------------
// tb_rr_arb.sv
// Round-robin arbiter order and fairness test
// -----------------------------------------------------------------------------

module tb_rr_arb;

  localparam int WatchdogCycles = 20000;
  localparam int ResetCycle = 3000;
  localparam int Configurations = 4;

  logic                      clk;
  logic                      rst_n;
  int                        seed;
  logic [Configurations-1:0] done;
  int                        errors      [Configurations];
  int                        longest_wait[Configurations];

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

  // Two requesters, the fabric's 4 and 17, and an odd count
  for (genvar config_index = 0; config_index < Configurations; config_index++) begin : g_config
    localparam int Sizes[Configurations] = '{2, 4, 5, 17};

    tb_rr_arb_harness #(
        .N          (Sizes[config_index]),
        .SEED_OFFSET(config_index)
    ) u_harness (
        .clk         (clk),
        .rst_n       (rst_n),
        .seed        (seed),
        .done        (done[config_index]),
        .errors      (errors[config_index]),
        .longest_wait(longest_wait[config_index])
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
      $display("configuration %0d: longest wait %0d grants", index, longest_wait[index]);
      total_errors += errors[index];
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d checks failed", total_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
