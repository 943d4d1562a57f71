// -----------------------------------------------------------------------------
// tb_secded.sv
// Exhaustive single and double error test of SECDED
// -----------------------------------------------------------------------------

module tb_secded;

  localparam int WatchdogCycles = 200000;

  logic clk;
  int seed;
  logic [2:0] done;
  int errors[3];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
  end

  // Slice data words, snoop filter entries and SLC tags
  tb_secded_harness #(
      .DATA_WIDTH (64),
      .POISON_BIT (1'b1),
      .CHECK_WIDTH(8),
      .SEED_OFFSET(0)
  ) u_data_word (
      .clk   (clk),
      .seed  (seed),
      .done  (done[0]),
      .errors(errors[0])
  );

  tb_secded_harness #(
      .DATA_WIDTH (53),
      .CHECK_WIDTH(7),
      .SEED_OFFSET(1)
  ) u_sf_entry (
      .clk   (clk),
      .seed  (seed),
      .done  (done[1]),
      .errors(errors[1])
  );

  tb_secded_harness #(
      .DATA_WIDTH (34),
      .CHECK_WIDTH(7),
      .SEED_OFFSET(2)
  ) u_slc_tag (
      .clk   (clk),
      .seed  (seed),
      .done  (done[2]),
      .errors(errors[2])
  );

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  initial begin
    wait (&done === 1'b1);
    if ((errors[0] + errors[1] + errors[2]) != 0) begin
      $fatal(1, "%0d checks failed", errors[0] + errors[1] + errors[2]);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
