// -----------------------------------------------------------------------------
// lhn_trk_retry_fifo.sv
// Retried requester FIFO of one class, held in RAM
// -----------------------------------------------------------------------------

module lhn_trk_retry_fifo
  import lhn_pkg::*;
  import lhn_trk_pkg::*;
#(
    parameter  int unsigned DEPTH        = RETRY_FIFO_DEPTH,
    localparam int unsigned AddressWidth = $clog2(DEPTH),
    localparam int unsigned CountWidth   = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Appends, each with a RETRY message still to leave
    input logic              push_valid,
    input lhn_trk_retry_id_t push_id,
    input logic              retry_sent,

    // Head, offered once its RETRY message has left
    output logic              head_valid,
    output lhn_trk_retry_id_t head_id,
    input  logic              pop,

    output logic empty
);

  localparam logic [AddressWidth-1:0] LastAddress = AddressWidth'(DEPTH - 1);

  logic              [AddressWidth-1:0] head_q;
  logic              [AddressWidth-1:0] head_next;
  logic              [AddressWidth-1:0] tail_q;
  logic              [AddressWidth-1:0] tail_next;
  logic              [  CountWidth-1:0] count_q;
  logic              [  CountWidth-1:0] unsent_q;
  logic                                 loaded_q;
  logic                                 loaded_d;
  logic                                 read_enable;
  logic              [AddressWidth-1:0] read_address;
  lhn_trk_retry_id_t                    read_data;

  assign head_next = (head_q == LastAddress) ? '0 : head_q + 1'b1;
  assign tail_next = (tail_q == LastAddress) ? '0 : tail_q + 1'b1;

  assign empty = (count_q == '0);

  // Messages leave in append order, so the head's RETRY has left once more entries wait than messages
  assign head_valid = loaded_q && (count_q > unsent_q);
  assign head_id    = read_data;

  // ---------------------------------------------------------------------------
  // Head prefetch
  // ---------------------------------------------------------------------------

  // The RAM output register holds the head; a pop reads the next word in the same cycle
  always_comb begin
    read_enable  = 1'b0;
    read_address = head_q;
    loaded_d     = loaded_q;
    if (pop) begin
      read_enable  = (count_q > CountWidth'(1));
      read_address = head_next;
      loaded_d     = read_enable;
    end else if (!loaded_q && !empty) begin
      read_enable = 1'b1;
      loaded_d    = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Pointers and counts
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q   <= '0;
      tail_q   <= '0;
      count_q  <= '0;
      unsent_q <= '0;
      loaded_q <= 1'b0;
    end else begin
      loaded_q <= loaded_d;
      if (pop) begin
        head_q <= head_next;
      end
      if (push_valid) begin
        tail_q <= tail_next;
      end
      if (push_valid != pop) begin
        count_q <= push_valid ? count_q + 1'b1 : count_q - 1'b1;
      end
      if (push_valid != retry_sent) begin
        unsent_q <= push_valid ? unsent_q + 1'b1 : unsent_q - 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------

  lhn_ram_1r1w #(
      .WIDTH     (RETRY_ID_WIDTH),
      .DEPTH     (DEPTH),
      .MASK_WIDTH(1)
  ) u_ram (
      .clk          (clk),
      .write_enable (push_valid),
      .write_mask   (1'b1),
      .write_address(tail_q),
      .write_data   (push_id),
      .read_enable  (read_enable),
      .read_address (read_address),
      .read_data    (read_data)
  );

endmodule
