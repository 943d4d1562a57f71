// -----------------------------------------------------------------------------
// tb_fifo.sv
// FIFO test over depths 1 to 4 and 16
// -----------------------------------------------------------------------------

module tb_fifo;

  localparam int WatchdogCycles = 20000;
  localparam int ResetCycle = 3000;
  localparam int Configurations = 10;

  logic                      clk;
  logic                      rst_n;
  int                        seed;
  logic [Configurations-1:0] done;
  int                        errors   [Configurations];
  int                        transfers[Configurations];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Reset at the start and again under traffic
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

  for (genvar config_index = 0; config_index < Configurations; config_index++) begin : g_config
    localparam int Depths[5] = '{1, 2, 3, 4, 16};

    tb_fifo_harness #(
        .DEPTH      (Depths[config_index/2]),
        .OUT_REG    (1'(config_index % 2)),
        .SEED_OFFSET(config_index)
    ) u_harness (
        .clk      (clk),
        .rst_n    (rst_n),
        .seed     (seed),
        .done     (done[config_index]),
        .errors   (errors[config_index]),
        .transfers(transfers[config_index])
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
      $display("configuration %0d: %0d transfers", index, transfers[index]);
      total_errors += errors[index];
      if (transfers[index] < 1000) begin
        total_errors++;
        $error("configuration %0d moved only %0d words", index, transfers[index]);
      end
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d checks failed", total_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
