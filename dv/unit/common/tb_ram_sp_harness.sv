// -----------------------------------------------------------------------------
// tb_ram_sp_harness.sv
// Single-port RAM against a word model
// -----------------------------------------------------------------------------

module tb_ram_sp_harness #(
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

  logic                    enable;
  logic                    write_enable;
  logic [  MASK_WIDTH-1:0] write_mask;
  logic [AddressWidth-1:0] address;
  logic [       WIDTH-1:0] write_data;
  logic [       WIDTH-1:0] read_data;

  lhn_ram_sp #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .MASK_WIDTH(MASK_WIDTH)
  ) u_dut (
      .clk         (clk),
      .enable      (enable),
      .write_enable(write_enable),
      .write_mask  (write_mask),
      .address     (address),
      .write_data  (write_data),
      .read_data   (read_data)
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
    int                    write_percent;
    int                    address_span;

    done         = 1'b0;
    errors       = 0;
    reads        = 0;
    enable       = 1'b0;
    write_enable = 1'b0;
    write_mask   = '0;
    address      = '0;
    write_data   = '0;
    read_pending = 1'b0;
    for (int index = 0; index < DEPTH; index++) begin
      known[index] = '0;
    end
    void'($urandom(seed + SEED_OFFSET));

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Phases over a few words to make reads hit written data
      if ((cycle % 400) == 0) begin
        write_percent = $urandom_range(20, 70);
        address_span  = ($urandom_range(1) != 0) ? DEPTH : ((DEPTH < 8) ? DEPTH : 8);
      end

      @(negedge clk);
      enable       = $urandom_range(99) < 80;
      write_enable = $urandom_range(99) < write_percent;
      write_mask   = MASK_WIDTH'($urandom());
      address      = AddressWidth'($urandom_range(address_span - 1));
      write_data   = random_word();
      #(HalfPeriod - 1);

      // Read data is checked in the cycle after the read only
      if (read_pending) begin
        reads++;
        for (int lane = 0; lane < MASK_WIDTH; lane++) begin
          if (read_known[lane] &&
              (read_data[lane*LaneWidth+:LaneWidth] != read_expected[lane*LaneWidth+:LaneWidth])) begin
            errors++;
            $error("ram_sp %0dx%0d: lane %0d read %h, expected %h", DEPTH, WIDTH, lane,
                   read_data[lane*LaneWidth+:LaneWidth], read_expected[lane*LaneWidth+:LaneWidth]);
          end
        end
      end

      read_pending = enable && !write_enable;
      if (read_pending) begin
        read_expected = model[address];
        read_known    = known[address];
      end
      if (enable && write_enable) begin
        for (int lane = 0; lane < MASK_WIDTH; lane++) begin
          if (write_mask[lane]) begin
            model[address][lane*LaneWidth+:LaneWidth] = write_data[lane*LaneWidth+:LaneWidth];
            known[address][lane] = 1'b1;
          end
        end
      end
    end

    done = 1'b1;
  end

endmodule
