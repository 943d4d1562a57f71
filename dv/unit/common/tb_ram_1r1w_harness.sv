// -----------------------------------------------------------------------------
// tb_ram_1r1w_harness.sv
// One-read one-write RAM against a word model
// -----------------------------------------------------------------------------

module tb_ram_1r1w_harness #(
    parameter int WIDTH       = 32,
    parameter int DEPTH       = 16,
    parameter int MASK_WIDTH  = 1,
    parameter int CYCLES      = 6000,
    parameter int SEED_OFFSET = 0
) (
    input  logic clk,
    input  int   seed,
    output logic done,
    output int   errors,
    output int   reads
);

  localparam int AddressWidth = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int LaneWidth = WIDTH / MASK_WIDTH;
  localparam int HalfPeriod = 5;

  logic                    write_enable;
  logic [  MASK_WIDTH-1:0] write_mask;
  logic [AddressWidth-1:0] write_address;
  logic [       WIDTH-1:0] write_data;
  logic                    read_enable;
  logic [AddressWidth-1:0] read_address;
  logic [       WIDTH-1:0] read_data;

  lhn_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .MASK_WIDTH(MASK_WIDTH)
  ) u_dut (
      .clk          (clk),
      .write_enable (write_enable),
      .write_mask   (write_mask),
      .write_address(write_address),
      .write_data   (write_data),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int index = 0; index < WIDTH; index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    logic [     WIDTH-1:0] model         [DEPTH];
    logic [MASK_WIDTH-1:0] known         [DEPTH];
    logic                  read_pending;
    logic [     WIDTH-1:0] read_expected;
    logic [MASK_WIDTH-1:0] read_known;
    int                    address_span;

    done          = 1'b0;
    errors        = 0;
    reads         = 0;
    write_enable  = 1'b0;
    write_mask    = '0;
    write_address = '0;
    write_data    = '0;
    read_enable   = 1'b0;
    read_address  = '0;
    read_pending  = 1'b0;
    for (int index = 0; index < DEPTH; index++) begin
      known[index] = '0;
    end
    void'($urandom(seed + SEED_OFFSET));

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      if ((cycle % 400) == 0) begin
        address_span = ($urandom_range(1) != 0) ? DEPTH : ((DEPTH < 8) ? DEPTH : 8);
      end

      // A read never names the word written in the same cycle
      @(negedge clk);
      write_enable  = $urandom_range(99) < 50;
      write_mask    = MASK_WIDTH'($urandom());
      write_address = AddressWidth'($urandom_range(address_span - 1));
      write_data    = random_word();
      read_enable   = $urandom_range(99) < 60;
      read_address  = AddressWidth'($urandom_range(address_span - 1));
      if (write_enable && (read_address == write_address)) begin
        read_enable = 1'b0;
      end
      #(HalfPeriod - 1);

      if (read_pending) begin
        reads++;
        for (int lane = 0; lane < MASK_WIDTH; lane++) begin
          if (read_known[lane] &&
              (read_data[lane*LaneWidth+:LaneWidth] != read_expected[lane*LaneWidth+:LaneWidth])) begin
            errors++;
            $error("ram_1r1w %0dx%0d: lane %0d read %h, expected %h", DEPTH, WIDTH, lane,
                   read_data[lane*LaneWidth+:LaneWidth], read_expected[lane*LaneWidth+:LaneWidth]);
          end
        end
      end

      read_pending = read_enable;
      if (read_enable) begin
        read_expected = model[read_address];
        read_known    = known[read_address];
      end
      if (write_enable) begin
        for (int lane = 0; lane < MASK_WIDTH; lane++) begin
          if (write_mask[lane]) begin
            model[write_address][lane*LaneWidth+:LaneWidth] = write_data[lane*LaneWidth+:LaneWidth];
            known[write_address][lane] = 1'b1;
          end
        end
      end
    end

    done = 1'b1;
  end

endmodule
