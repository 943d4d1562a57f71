// -----------------------------------------------------------------------------
// tb_ram.sv
// RAM wrapper test in flops or macros
// -----------------------------------------------------------------------------

module tb_ram;

  localparam int WatchdogCycles = 20000;
  localparam int SpCount = 4;
  localparam int RfCount = 4;

  logic               clk;
  int                 seed;
  logic [SpCount-1:0] sp_done;
  int                 sp_errors[SpCount];
  int                 sp_reads [SpCount];
  logic [RfCount-1:0] rf_done;
  int                 rf_errors[RfCount];
  int                 rf_reads [RfCount];

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
  end

  // A flop array, snoop filter and tag shaped arrays, and a masked data array
  for (genvar index = 0; index < SpCount; index++) begin : g_sp
    localparam int Widths[SpCount] = '{32, 60, 41, 72};
    localparam int Depths[SpCount] = '{16, 512, 256, 2048};
    localparam int Masks[SpCount] = '{4, 1, 1, 2};

    tb_ram_sp_harness #(
        .WIDTH      (Widths[index]),
        .DEPTH      (Depths[index]),
        .MASK_WIDTH (Masks[index]),
        .SEED_OFFSET(index)
    ) u_harness (
        .clk   (clk),
        .seed  (seed),
        .done  (sp_done[index]),
        .errors(sp_errors[index]),
        .reads (sp_reads[index])
    );
  end

  // A flop array, a line buffer shaped array, an odd depth and a folded narrow array
  for (genvar index = 0; index < RfCount; index++) begin : g_rf
    localparam int Widths[RfCount] = '{16, 512, 100, 11};
    localparam int Depths[RfCount] = '{32, 64, 200, 1088};
    localparam int Masks[RfCount] = '{2, 8, 1, 1};

    tb_ram_1r1w_harness #(
        .WIDTH      (Widths[index]),
        .DEPTH      (Depths[index]),
        .MASK_WIDTH (Masks[index]),
        .SEED_OFFSET(SpCount + index)
    ) u_harness (
        .clk   (clk),
        .seed  (seed),
        .done  (rf_done[index]),
        .errors(rf_errors[index]),
        .reads (rf_reads[index])
    );
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  initial begin
    int total_errors;
    total_errors = 0;

`ifdef LHN_ASAP7_MACROS
    // Macro choices worked out by hand from the footprint table
    if ((lhn_ram_macro_pkg::select_sp(
            60, 512
        ) != lhn_ram_macro_pkg::Sp128x64) || (lhn_ram_macro_pkg::select_sp(
            41, 256
        ) != lhn_ram_macro_pkg::Sp128x64) || (lhn_ram_macro_pkg::select_sp(
            36, 2048
        ) != lhn_ram_macro_pkg::Sp2048x39) || (lhn_ram_macro_pkg::select_1r1w(
            512, 64
        ) != lhn_ram_macro_pkg::Rf64x64) || (lhn_ram_macro_pkg::select_1r1w(
            100, 200
        ) != lhn_ram_macro_pkg::Rf128x64) || (lhn_ram_macro_pkg::select_1r1w(
            11, 1088
        ) != lhn_ram_macro_pkg::Rf128x64) || (lhn_ram_macro_pkg::rf_fold(
            11, 1088, lhn_ram_macro_pkg::RfWidth[lhn_ram_macro_pkg::Rf128x64]
        ) != 4)) begin
      total_errors++;
      $error("macro selection differs from the expected choices");
    end
    $display("built with macros");
`else
    $display("built with flops");
`endif

    wait ((&sp_done === 1'b1) && (&rf_done === 1'b1));
    for (int index = 0; index < SpCount; index++) begin
      $display("single-port %0d: %0d reads", index, sp_reads[index]);
      total_errors += sp_errors[index];
    end
    for (int index = 0; index < RfCount; index++) begin
      $display("one-read one-write %0d: %0d reads", index, rf_reads[index]);
      total_errors += rf_errors[index];
    end
    if (total_errors != 0) begin
      $fatal(1, "%0d checks failed", total_errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
