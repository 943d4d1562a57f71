// -----------------------------------------------------------------------------
// tb_skid.sv
// Skid buffer test against a queue model
// -----------------------------------------------------------------------------

module tb_skid;

  localparam int Width = 16;
  localparam int Capacity = 2;
  localparam int Cycles = 8000;
  localparam int ResetCycle = 4000;
  localparam int StreamCycles = 200;
  localparam int WatchdogCycles = 20000;
  localparam int HalfPeriod = 5;

  logic             clk;
  logic             rst_n;
  logic             reset_request;
  int               seed;
  int               errors;
  int               transfers;
  logic             in_valid;
  logic             in_ready;
  logic [Width-1:0] in_data;
  logic             out_valid;
  logic             out_ready;
  logic [Width-1:0] out_data;
  logic [Width-1:0] model         [$];

  lhn_skid #(
      .WIDTH(Width)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data)
  );

  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

  task automatic fail(input string what);
    errors++;
    $error("skid: %s", what);
  endtask

  // Drive at the falling edge and check just ahead of the rising edge
  task automatic step(input int push_percent, input int pop_percent, output bit moved);
    int entries;
    @(negedge clk);
    rst_n     = !reset_request;
    in_valid  = $urandom_range(99) < push_percent;
    in_data   = Width'($urandom());
    out_ready = $urandom_range(99) < pop_percent;
    moved     = 1'b0;
    #(HalfPeriod - 1);

    if (!rst_n) begin
      model.delete();
      return;
    end

    entries = model.size();
    if (in_ready != (entries < Capacity)) begin
      fail($sformatf("in_ready %b with %0d entries", in_ready, entries));
    end
    if (out_valid != (entries != 0)) begin
      fail($sformatf("out_valid %b with %0d entries", out_valid, entries));
    end
    if (out_valid && (entries != 0) && (out_data != model[0])) begin
      fail($sformatf("out_data %h, expected %h", out_data, model[0]));
    end

    if (out_ready && (entries != 0)) begin
      void'(model.pop_front());
      transfers++;
      moved = 1'b1;
    end
    if (in_valid && (entries < Capacity)) begin
      model.push_back(in_data);
    end
  endtask

  initial begin
    int push_percent;
    int pop_percent;
    int streamed;
    bit moved;

    errors    = 0;
    transfers = 0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    rst_n         = 1'b0;
    reset_request = 1'b1;
    repeat (3) step(50, 50, moved);
    reset_request = 1'b0;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      if ((cycle % 150) == 0) begin
        case ($urandom_range(
            3
        ))
          0: begin
            push_percent = 90;
            pop_percent  = 20;
          end
          1: begin
            push_percent = 20;
            pop_percent  = 90;
          end
          2: begin
            push_percent = 100;
            pop_percent  = 70;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end
      if (cycle == ResetCycle) begin
        reset_request = 1'b1;
        repeat (2) step(push_percent, pop_percent, moved);
        reset_request = 1'b0;
      end
      step(push_percent, pop_percent, moved);
    end

    // Full throughput with both sides always ready
    repeat (4) step(100, 100, moved);
    streamed = 0;
    repeat (StreamCycles) begin
      step(100, 100, moved);
      streamed += moved ? 1 : 0;
    end
    if (streamed != StreamCycles) begin
      fail($sformatf("streamed %0d words in %0d cycles", streamed, StreamCycles));
    end

    $display("skid: %0d transfers", transfers);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
