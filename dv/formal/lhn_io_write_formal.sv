// -----------------------------------------------------------------------------
// lhn_io_write_formal.sv
// Formal harness for the I/O write unit's same-ID order
// -----------------------------------------------------------------------------

module lhn_io_write_formal
  import lhn_pkg::*;
  import lhn_io_pkg::*;
#(
    parameter int WRITES    = 4,
    parameter int SLOTS     = 4,
    parameter int ID_BITS   = 1,
    parameter int LINE_BITS = 2
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     init_done,
    input logic                     io_hn_aw_valid,
    input logic [      ID_BITS-1:0] aw_id,
    input logic [    LINE_BITS-1:0] aw_line,
    input logic                     aw_half,
    input logic [              1:0] aw_len,
    input logic                     io_hn_w_valid,
    input logic                     w_strobe,
    input logic                     io_hn_b_ready,
    input logic                     wr_req_ready,
    input logic [IO_SLOT_WIDTH-1:0] resend_slot,
    input logic                     done_valid,
    input logic [IO_SLOT_WIDTH-1:0] done_slot,
    input logic                     done_error,
    input logic                     dat_ready
);

  // Library cell outputs that the harness does not need are left open
  /* verilator lint_off PINCONNECTEMPTY */

  logic                            first_cycle_q = 1'b1;
  lhn_axi_ax_t                     io_hn_aw;
  lhn_axi_w_t                      io_hn_w;
  logic                            hn_io_aw_ready;
  logic                            hn_io_w_ready;
  logic                            wr_req_valid;
  logic        [IO_SLOT_WIDTH-1:0] wr_req_slot;
  logic                            held_q;
  lhn_axi_ax_t                     held_aw_q;
  logic        [        SLOTS-1:0] requested_q;

  // Increasing full-width bursts of one to four beats in the first lines of
  // memory. Each beat writes all its lanes or none.
  always_comb begin
    io_hn_aw       = '0;
    io_hn_aw.id    = AXI_ID_WIDTH'(aw_id);
    io_hn_aw.addr  = (PA_WIDTH'(aw_line) << LINE_OFFSET_WIDTH) | (PA_WIDTH'(aw_half) << 5);
    io_hn_aw.len   = 8'(aw_len);
    io_hn_aw.size  = 3'd5;
    io_hn_aw.burst = AXI_BURST_INCR;
    io_hn_w        = '0;
    io_hn_w.strb   = {AXI_STRB_WIDTH{w_strobe}};
  end

  lhn_io_write #(
      .WRITES(WRITES),
      .SLOTS (SLOTS)
  ) u_write (
      .clk            (clk),
      .rst_n          (rst_n),
      .init_done      (init_done),
      .io_hn_aw_valid (io_hn_aw_valid),
      .io_hn_aw       (io_hn_aw),
      .hn_io_aw_ready (hn_io_aw_ready),
      .io_hn_w_valid  (io_hn_w_valid),
      .io_hn_w        (io_hn_w),
      .hn_io_w_ready  (hn_io_w_ready),
      .hn_io_b_valid  (),
      .hn_io_b        (),
      .io_hn_b_ready  (io_hn_b_ready),
      .wr_req_valid   (wr_req_valid),
      .wr_req_slot    (wr_req_slot),
      .wr_req_line    (),
      .wr_req_opcode  (),
      .wr_req_ready   (wr_req_ready),
      .resend_slot    (resend_slot),
      .resend_line    (),
      .resend_opcode  (),
      .wrgo_valid     (1'b0),
      .wrgo_slot      ('0),
      .wrgo_htid      ('0),
      .wrgo_ready     (),
      .done_valid     (done_valid),
      .done_slot      (done_slot),
      .done_error     (done_error),
      .dat_valid      (),
      .dat            (),
      .dat_ready      (dat_ready),
      .bad_burst_valid(),
      .bad_burst_addr ()
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Write bursts left waiting in the previous cycle, and line requests that
  // the home has taken and not yet answered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q      <= 1'b0;
      requested_q <= '0;
    end else begin
      held_q <= io_hn_aw_valid && !hn_io_aw_ready;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (wr_req_valid && wr_req_ready && (32'(wr_req_slot) == slot)) begin
          requested_q[slot] <= 1'b1;
        end else if (done_valid && (32'(done_slot) == slot)) begin
          requested_q[slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    held_aw_q <= io_hn_aw;
  end

  // The home answers only lines it has taken, each once. Write data goes
  // no further than the unit's own queues, so no grant arrives.
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      if (held_q) begin
        assume (io_hn_aw_valid);
        assume (io_hn_aw == held_aw_q);
      end
      if (done_valid) begin
        assume (32'(done_slot) < SLOTS);
        assume (requested_q[done_slot[$clog2(SLOTS)-1:0]]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Induction invariants of the home's side
  // ---------------------------------------------------------------------------

  // Every line the home holds, in the request buffer or taken, is issued, in
  // a held slot and not yet answered, and it is held in one place only
  localparam int SlotWidth = $clog2(SLOTS);
  localparam int ReqWidth = SlotWidth + LINE_ADDR_WIDTH + $bits(lhn_opcode_e);

  logic [SlotWidth:0] tail;
  logic [SlotWidth:0] issue;
  logic [SLOTS-1:0] slot_done;
  logic [SLOTS-1:0] slot_issued;
  logic req_out_valid;
  logic req_skid_valid;
  logic [SlotWidth-1:0] req_out_slot;
  logic [SlotWidth-1:0] req_skid_slot;
  logic home_ok;

  assign tail           = u_write.tail_q;
  assign issue          = u_write.issue_q;
  assign slot_done      = u_write.slot_done_q;
  assign req_out_valid  = u_write.u_req_out.out_valid_q;
  assign req_skid_valid = u_write.u_req_out.skid_valid_q;
  assign req_out_slot   = u_write.u_req_out.out_data_q[ReqWidth-1-:SlotWidth];
  assign req_skid_slot  = u_write.u_req_out.skid_data_q[ReqWidth-1-:SlotWidth];

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      logic [SlotWidth-1:0] offset;
      offset = SlotWidth'(slot) - tail[SlotWidth-1:0];
      slot_issued[slot] = (SlotWidth + 1)'(offset) < (issue - tail);
    end
    home_ok = ((requested_q & ~(slot_issued & ~slot_done)) == '0)
            && (!req_skid_valid || req_out_valid);
    if (req_out_valid) begin
      home_ok = home_ok && slot_issued[req_out_slot] && !slot_done[req_out_slot]
              && !requested_q[req_out_slot];
    end
    if (req_skid_valid) begin
      home_ok = home_ok && slot_issued[req_skid_slot] && !slot_done[req_skid_slot]
              && !requested_q[req_skid_slot] && (req_skid_slot != req_out_slot);
    end
  end

  // The checker's reference holds only the bursts this harness sends
  logic bursts_ok;

  always_comb begin
    bursts_ok = 1'b1;
    for (int entry = 0; entry < WRITES; entry++) begin
      if (u_write.u_lhn_io_write_chk.ref_live_q[entry]) begin
        bursts_ok = bursts_ok
                  && (u_write.u_lhn_io_write_chk.ref_type_q[entry] == AXI_BURST_INCR)
                  && (u_write.u_lhn_io_write_chk.ref_size_q[entry] == 3'd5)
                  && (u_write.u_lhn_io_write_chk.ref_len_q[entry] <= 8'd3)
                  && ((u_write.u_lhn_io_write_chk.ref_addr_q[entry]
                       >> (LINE_OFFSET_WIDTH + LINE_BITS)) == '0)
                  && (u_write.u_lhn_io_write_chk.ref_addr_q[entry][4:0] == '0);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      a_inv_home_now : assert (home_ok);

      a_inv_bursts_now : assert (bursts_ok);
    end
  end

  /* verilator lint_on PINCONNECTEMPTY */

endmodule
