// -----------------------------------------------------------------------------
// lhn_port_req_pool.sv
// Shared request slots with one oldest-first head per slice
// -----------------------------------------------------------------------------

module lhn_port_req_pool
  import lhn_pkg::*;
#(
    parameter  int SLOTS      = REQ_CREDITS,
    parameter  bit ERROR_HEAD = 1'b1,
    localparam int CountWidth = $clog2(SLOTS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Checked requests
    input  logic         in_valid,
    output logic         in_ready,
    input  lhn_req_msg_t in_msg,
    input  logic         in_error,

    // One head per slice
    output logic         [NUM_SLICES-1:0] pool_fab_req_valid,
    output lhn_req_msg_t [NUM_SLICES-1:0] pool_fab_req,
    input  logic         [NUM_SLICES-1:0] fab_pool_req_ready,

    // Oldest illegal request, answered by the port
    output logic                    error_valid,
    output logic [TXN_ID_WIDTH-1:0] error_txn_id,
    input  logic                    error_ready,

    // Slots freed this cycle
    output logic [CountWidth-1:0] free_count
);

  logic         [         SLOTS-1:0]                     slot_valid_q;
  logic         [         SLOTS-1:0]                     slot_error_q;
  logic         [         SLOTS-1:0][SLICE_ID_WIDTH-1:0] slot_slice_q;
  lhn_req_msg_t [         SLOTS-1:0]                     slot_msg_q;

  logic         [         SLOTS-1:0]                     slot_free;
  logic         [         SLOTS-1:0]                     alloc;
  logic                                                  push;
  logic         [    NUM_SLICES-1:0][         SLOTS-1:0] slice_request;
  logic         [    NUM_SLICES-1:0][         SLOTS-1:0] slice_grant;
  logic         [         SLOTS-1:0]                     slice_pop;
  logic         [         SLOTS-1:0]                     error_pop;
  logic         [         SLOTS-1:0]                     slot_pop;
  logic         [SLICE_ID_WIDTH-1:0]                     in_slice;

  // ---------------------------------------------------------------------------
  // Allocation
  // ---------------------------------------------------------------------------

  assign slot_free = ~slot_valid_q;
  assign alloc     = push ? (slot_free & (~slot_free + 1'b1)) : '0;
  assign in_ready  = |slot_free;
  assign push      = in_valid && in_ready;
  assign in_slice  = slice_of(in_msg.req.addr);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_valid_q <= '0;
      slot_error_q <= '0;
      slot_slice_q <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (alloc[slot]) begin
          slot_valid_q[slot] <= 1'b1;
          slot_error_q[slot] <= in_error;
          slot_slice_q[slot] <= in_slice;
        end else if (slot_pop[slot]) begin
          slot_valid_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      if (alloc[slot]) begin
        slot_msg_q[slot] <= in_msg;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice heads
  // ---------------------------------------------------------------------------

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    logic [$clog2(SLOTS)-1:0] grant_index;
    logic                     grant_valid;

    always_comb begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        slice_request[slice][slot] = slot_valid_q[slot] && !slot_error_q[slot]
                                     && (slot_slice_q[slot] == SLICE_ID_WIDTH'(slice));
      end
    end

    lhn_age_arb #(
        .N(SLOTS)
    ) u_age (
        .clk        (clk),
        .rst_n      (rst_n),
        .alloc      (alloc),
        .request    (slice_request[slice]),
        .grant      (slice_grant[slice]),
        .grant_valid(grant_valid),
        .grant_index(grant_index)
    );

    assign pool_fab_req_valid[slice] = grant_valid;
    assign pool_fab_req[slice]       = slot_msg_q[grant_index];
  end

  always_comb begin
    slice_pop = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if (fab_pool_req_ready[slice]) begin
        slice_pop = slice_pop | slice_grant[slice];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Error head
  // ---------------------------------------------------------------------------

  if (ERROR_HEAD) begin : g_error
    logic [        SLOTS-1:0] error_request;
    logic [        SLOTS-1:0] error_grant;
    logic [$clog2(SLOTS)-1:0] grant_index;

    assign error_request = slot_valid_q & slot_error_q;

    lhn_age_arb #(
        .N(SLOTS)
    ) u_age (
        .clk        (clk),
        .rst_n      (rst_n),
        .alloc      (alloc),
        .request    (error_request),
        .grant      (error_grant),
        .grant_valid(error_valid),
        .grant_index(grant_index)
    );

    assign error_txn_id = slot_msg_q[grant_index].req.txn_id;
    assign error_pop    = error_ready ? error_grant : '0;
  end else begin : g_no_error
    logic unused_error;

    assign unused_error = error_ready;
    assign error_valid  = 1'b0;
    assign error_txn_id = '0;
    assign error_pop    = '0;
  end

  // ---------------------------------------------------------------------------
  // Occupancy
  // ---------------------------------------------------------------------------

  assign slot_pop = slice_pop | error_pop;

  always_comb begin
    free_count = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      free_count = free_count + CountWidth'(slot_pop[slot]);
    end
  end

endmodule
