// -----------------------------------------------------------------------------
// lhn_fab_req_switch_formal.sv
// Formal harness for the request switch
// -----------------------------------------------------------------------------

module lhn_fab_req_switch_formal
  import lhn_pkg::*;
#(
    parameter int PORTS      = 3,
    parameter int SLICES     = 2,
    parameter int STAMP_BITS = 4
) (
    input logic                                          clk,
    input logic                                          rst_n,
    input logic [ PORTS-1:0][SLICES-1:0]                 port_fab_req_valid,
    input logic [ PORTS-1:0][SLICES-1:0][STAMP_BITS-1:0] port_stamp,
    input logic [SLICES-1:0]                             slc_fab_req_ready
);

  logic                                  first_cycle_q = 1'b1;
  lhn_req_msg_t [ PORTS-1:0][SLICES-1:0] port_fab_req;
  logic         [ PORTS-1:0][SLICES-1:0] fab_port_req_ready;
  logic         [SLICES-1:0]             fab_slc_req_valid;
  lhn_req_msg_t [SLICES-1:0]             fab_slc_req;
  logic         [ PORTS-1:0][SLICES-1:0] held_q;
  lhn_req_msg_t [ PORTS-1:0][SLICES-1:0] held_req_q;

  // A request carries its port, a stamp within a window of 2^STAMP_BITS and
  // a line address that hashes to its slice. The checker compares requests
  // by their stamps, the only field left free.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      for (int slice = 0; slice < SLICES; slice++) begin
        port_fab_req[port][slice]          = '0;
        port_fab_req[port][slice].req.addr = PA_WIDTH'(slice) << LINE_OFFSET_WIDTH;
        port_fab_req[port][slice].src_port = PORT_ID_WIDTH'(port);
        port_fab_req[port][slice].stamp    = STAMP_WIDTH'(port_stamp[port][slice]);
      end
    end
  end

  lhn_fab_req_switch #(
      .PORTS (PORTS),
      .SLICES(SLICES)
  ) u_switch (
      .clk               (clk),
      .rst_n             (rst_n),
      .port_fab_req_valid(port_fab_req_valid),
      .port_fab_req      (port_fab_req),
      .fab_port_req_ready(fab_port_req_ready),
      .fab_slc_req_valid (fab_slc_req_valid),
      .fab_slc_req       (fab_slc_req),
      .slc_fab_req_ready (slc_fab_req_ready)
  );

  always_ff @(posedge clk) begin
    first_cycle_q <= 1'b0;
  end

  // Heads left waiting in the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= port_fab_req_valid & ~fab_port_req_ready;
    end
  end

  always_ff @(posedge clk) begin
    held_req_q <= port_fab_req;
  end

  // A port holds its head, unchanged, until the switch takes it
  always_comb begin
    if (first_cycle_q) begin
      assume (!rst_n);
    end
    if (rst_n) begin
      for (int port = 0; port < PORTS; port++) begin
        for (int slice = 0; slice < SLICES; slice++) begin
          if (held_q[port][slice]) begin
            assume (port_fab_req_valid[port][slice]);
            assume (port_fab_req[port][slice] == held_req_q[port][slice]);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Auxiliary invariants
  // ---------------------------------------------------------------------------

  // Induction starts from any state in which every assertion held for the
  // steps before, so the registers of each skid buffer are tied here to the
  // checker's reference queues. A request differs from the harness's own
  // only in its stamp bits, and a request in an output register also in its
  // port.
  lhn_req_msg_t stamp_mask;
  lhn_req_msg_t out_mask;

  always_comb begin
    stamp_mask        = '0;
    stamp_mask.stamp  = STAMP_WIDTH'((1 << STAMP_BITS) - 1);
    out_mask          = stamp_mask;
    out_mask.src_port = '1;
  end

  for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice_invariant
    logic               out_valid;
    logic               out_skid_valid;
    lhn_req_msg_t       out_data;
    lhn_req_msg_t       out_skid_data;
    logic         [1:0] out_count;
    lhn_req_msg_t [1:0] out_entries;
    logic               out_shape_ok;

    assign out_valid      = u_switch.g_slice[slice].u_out.out_valid_q;
    assign out_skid_valid = u_switch.g_slice[slice].u_out.skid_valid_q;
    assign out_data       = u_switch.g_slice[slice].u_out.out_data_q;
    assign out_skid_data  = u_switch.g_slice[slice].u_out.skid_data_q;
    assign out_count      = u_switch.u_lhn_fab_req_switch_chk.out_count[slice];
    assign out_entries    = u_switch.u_lhn_fab_req_switch_chk.out_entries[slice];

    always_comb begin
      out_shape_ok = 1'b1;
      for (int slot = 0; slot < 2; slot++) begin
        if (slot < 32'(out_count)) begin
          out_shape_ok &= ((out_entries[slot] ^ port_fab_req[0][slice]) & ~out_mask) == '0;
        end
      end
    end

    always @(posedge clk) begin
      if (rst_n) begin
        a_out_flags : assert (!out_skid_valid || out_valid);

        a_out_count : assert (32'(out_count) == 32'(out_valid) + 32'(out_skid_valid));

        a_out_data : assert (!out_valid || (out_data == out_entries[0]));

        a_out_skid_data : assert (!out_skid_valid || (out_skid_data == out_entries[1]));

        a_out_shape : assert (out_shape_ok);
      end
    end

    for (genvar port = 0; port < PORTS; port++) begin : g_port_invariant
      logic               head_valid;
      logic               head_skid_valid;
      lhn_req_msg_t       head_data;
      lhn_req_msg_t       head_skid_data;
      logic         [1:0] head_count;
      lhn_req_msg_t [1:0] head_entries;
      logic               head_shape_ok;

      assign head_valid      = u_switch.g_slice[slice].g_port[port].u_head.out_valid_q;
      assign head_skid_valid = u_switch.g_slice[slice].g_port[port].u_head.skid_valid_q;
      assign head_data       = u_switch.g_slice[slice].g_port[port].u_head.out_data_q;
      assign head_skid_data  = u_switch.g_slice[slice].g_port[port].u_head.skid_data_q;
      assign head_count      = u_switch.u_lhn_fab_req_switch_chk.head_count[slice][port];
      assign head_entries    = u_switch.u_lhn_fab_req_switch_chk.head_entries[slice][port];

      always_comb begin
        head_shape_ok = 1'b1;
        for (int slot = 0; slot < 2; slot++) begin
          if (slot < 32'(head_count)) begin
            head_shape_ok &= ((head_entries[slot] ^ port_fab_req[port][slice]) & ~stamp_mask) == '0;
          end
        end
      end

      always @(posedge clk) begin
        if (rst_n) begin
          a_head_flags : assert (!head_skid_valid || head_valid);

          a_head_count : assert (32'(head_count) == 32'(head_valid) + 32'(head_skid_valid));

          a_head_data : assert (!head_valid || (head_data == head_entries[0]));

          a_head_skid_data : assert (!head_skid_valid || (head_skid_data == head_entries[1]));

          a_head_shape : assert (head_shape_ok);
        end
      end
    end
  end

endmodule
