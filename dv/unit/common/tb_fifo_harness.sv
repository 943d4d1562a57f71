// -----------------------------------------------------------------------------
// tb_fifo_harness.sv
// Random push and pop against a queue model
// -----------------------------------------------------------------------------

module tb_fifo_harness #(
    parameter int DEPTH       = 4,
    parameter bit OUT_REG     = 1'b0,
    parameter int CYCLES      = 6000,
    parameter int SEED_OFFSET = 0
) (
    input  logic clk,
    input  logic rst_n,
    input  int   seed,
    output logic done,
    output int   errors,
    output int   transfers
);

  localparam int Width = 16;
  localparam int CountWidth = $clog2(DEPTH + 1);
  localparam int HalfPeriod = 5;

  logic                  in_valid;
  logic                  in_ready;
  logic [     Width-1:0] in_data;
  logic                  out_valid;
  logic                  out_ready;
  logic [     Width-1:0] out_data;
  logic [CountWidth-1:0] count;
  logic                  full;
  logic                  empty;
  logic [     Width-1:0] model     [$];

  lhn_fifo #(
      .WIDTH  (Width),
      .DEPTH  (DEPTH),
      .OUT_REG(OUT_REG)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count),
      .full     (full),
      .empty    (empty)
  );

  task automatic fail(input string what);
    errors++;
    $error("fifo depth %0d out_reg %0d: %s", DEPTH, OUT_REG, what);
  endtask

  initial begin
    int push_percent;
    int pop_percent;
    int entries;

    done      = 1'b0;
    errors    = 0;
    transfers = 0;
    in_valid  = 1'b0;
    in_data   = '0;
    out_ready = 1'b0;
    void'($urandom(seed + SEED_OFFSET));

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Phases that fill, drain and stream
      if ((cycle % 200) == 0) begin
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
            pop_percent  = 100;
          end
          default: begin
            push_percent = 50;
            pop_percent  = 50;
          end
        endcase
      end

      @(negedge clk);
      in_valid  = $urandom_range(99) < push_percent;
      in_data   = Width'($urandom());
      out_ready = $urandom_range(99) < pop_percent;
      #(HalfPeriod - 1);

      if (!rst_n) begin
        model.delete();
        continue;
      end

      // Outputs against the model before the edge
      if (count != CountWidth'(model.size())) begin
        fail($sformatf("count %0d, expected %0d", count, model.size()));
      end
      if (full != (model.size() == DEPTH)) begin
        fail($sformatf("full %b with %0d entries", full, model.size()));
      end
      if (empty != (model.size() == 0)) begin
        fail($sformatf("empty %b with %0d entries", empty, model.size()));
      end
      if (in_ready != (model.size() < DEPTH)) begin
        fail($sformatf("in_ready %b with %0d entries", in_ready, model.size()));
      end
      if (out_valid != (model.size() != 0)) begin
        fail($sformatf("out_valid %b with %0d entries", out_valid, model.size()));
      end
      if (out_valid && (model.size() != 0) && (out_data != model[0])) begin
        fail($sformatf("out_data %h, expected %h", out_data, model[0]));
      end

      // Model update at the edge
      entries = model.size();
      if (out_ready && (entries != 0)) begin
        void'(model.pop_front());
        transfers++;
      end
      if (in_valid && (entries < DEPTH)) begin
        model.push_back(in_data);
      end
    end

    done = 1'b1;
  end

endmodule
