// -----------------------------------------------------------------------------
// lhn_top_cover.sv
// Cover points seen at the block's ports
// -----------------------------------------------------------------------------

// Whole messages are bound, and each cover point reads a few fields of them
/* verilator lint_off UNUSEDSIGNAL */
module lhn_top_cover
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic cfg_port_init_done,

    // Requester links
    input logic      [NUM_REQ_PORTS-1:0] rn_hn_req_valid,
    input lhn_req_t  [NUM_REQ_PORTS-1:0] rn_hn_req,
    input logic      [NUM_REQ_PORTS-1:0] rn_hn_dat_valid,
    input lhn_dat_t  [NUM_REQ_PORTS-1:0] rn_hn_dat,
    input logic      [NUM_REQ_PORTS-1:0] hn_rn_snp_valid,
    input lhn_snp_t  [NUM_REQ_PORTS-1:0] hn_rn_snp,
    input logic      [NUM_REQ_PORTS-1:0] rn_hn_snp_ready,
    input logic      [NUM_REQ_PORTS-1:0] hn_rn_rsp_valid,
    input lhn_rspo_t [NUM_REQ_PORTS-1:0] hn_rn_rsp,
    input logic      [NUM_REQ_PORTS-1:0] rn_hn_rsp_ready,
    input logic      [NUM_REQ_PORTS-1:0] hn_rn_dat_valid,
    input lhn_dat_t  [NUM_REQ_PORTS-1:0] hn_rn_dat,
    input logic      [NUM_REQ_PORTS-1:0] rn_hn_dat_ready,

    // I/O port
    input logic        io_hn_aw_valid,
    input lhn_axi_ax_t io_hn_aw,
    input logic        hn_io_aw_ready,
    input logic        io_hn_ar_valid,
    input lhn_axi_ax_t io_hn_ar,
    input logic        hn_io_ar_ready,
    input logic        hn_io_r_valid,
    input lhn_axi_r_t  hn_io_r,
    input logic        io_hn_r_ready,
    input logic        hn_io_b_valid,
    input lhn_axi_b_t  hn_io_b,
    input logic        io_hn_b_ready,

    // Memory masters
    input logic        [NUM_SLICES-1:0] hn_mem_aw_valid,
    input logic        [NUM_SLICES-1:0] mem_hn_aw_ready,
    input logic        [NUM_SLICES-1:0] mem_hn_b_valid,
    input lhn_axi_b_t  [NUM_SLICES-1:0] mem_hn_b,
    input logic        [NUM_SLICES-1:0] hn_mem_b_ready,
    input logic        [NUM_SLICES-1:0] hn_mem_ar_valid,
    input logic        [NUM_SLICES-1:0] mem_hn_ar_ready,
    input logic        [NUM_SLICES-1:0] mem_hn_r_valid,
    input lhn_axi_r_t  [NUM_SLICES-1:0] mem_hn_r,
    input logic        [NUM_SLICES-1:0] hn_mem_r_ready,

    // APB
    input logic apb_hn_psel,
    input logic apb_hn_penable
);
  /* verilator lint_on UNUSEDSIGNAL */

  localparam int unsigned MemReadLimit = 64;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned IoMaxLines = 64;

  default clocking @(posedge clk);
  endclocking

  // ---------------------------------------------------------------------------
  // Retry and credit grants
  // ---------------------------------------------------------------------------

  logic [NUM_REQ_PORTS-1:0] rsp_fire;
  logic [NUM_REQ_PORTS-1:0] retry_general;
  logic [NUM_REQ_PORTS-1:0] retry_evict;
  logic [NUM_REQ_PORTS-1:0] grant_general;
  logic [NUM_REQ_PORTS-1:0] grant_evict;
  logic [NUM_REQ_PORTS-1:0] resend;

  always_comb begin
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      rsp_fire[port]      = hn_rn_rsp_valid[port] && rn_hn_rsp_ready[port];
      retry_general[port] = rsp_fire[port] && (hn_rn_rsp[port].opcode == RSPO_RETRY)
                            && (hn_rn_rsp[port].retry_class == CLASS_GENERAL);
      retry_evict[port]   = rsp_fire[port] && (hn_rn_rsp[port].opcode == RSPO_RETRY)
                            && (hn_rn_rsp[port].retry_class == CLASS_EVICT);
      grant_general[port] = rsp_fire[port] && (hn_rn_rsp[port].opcode == RSPO_CRD_GRANT)
                            && (hn_rn_rsp[port].retry_class == CLASS_GENERAL);
      grant_evict[port]   = rsp_fire[port] && (hn_rn_rsp[port].opcode == RSPO_CRD_GRANT)
                            && (hn_rn_rsp[port].retry_class == CLASS_EVICT);
      resend[port]        = rn_hn_req_valid[port] && rn_hn_req[port].resend;
    end
  end

  c_retry_general: cover property (disable iff (!rst_n) |retry_general);
  c_retry_evict: cover property (disable iff (!rst_n) |retry_evict);
  c_crd_grant_general: cover property (disable iff (!rst_n) |grant_general);
  c_crd_grant_evict: cover property (disable iff (!rst_n) |grant_evict);
  c_resend: cover property (disable iff (!rst_n) |resend);

  // ---------------------------------------------------------------------------
  // Crossings
  // ---------------------------------------------------------------------------

  // Lines of the evictions each port has outstanding, by txn_id
  logic [NUM_REQ_PORTS-1:0][NUM_TXN_IDS-1:0]                      evict_open_q;
  logic [NUM_REQ_PORTS-1:0][NUM_TXN_IDS-1:0][LINE_ADDR_WIDTH-1:0] evict_line_q;
  logic [NUM_REQ_PORTS-1:0]                                       snoop_fire;
  logic [NUM_REQ_PORTS-1:0]                                       snoop_crosses;
  logic [NUM_REQ_PORTS-1:0]                                       evict_req;

  always_comb begin
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      evict_req[port] = rn_hn_req_valid[port] && !rn_hn_req[port].resend
                        && (rn_hn_req[port].opcode inside {OP_WB_DIRTY, OP_WB_CLEAN, OP_EVICT});
      snoop_fire[port] = hn_rn_snp_valid[port] && rn_hn_snp_ready[port];
      snoop_crosses[port] = 1'b0;
      for (int txn = 0; txn < NUM_TXN_IDS; txn++) begin
        if (evict_open_q[port][txn] && (evict_line_q[port][txn] == hn_rn_snp[port].line_addr)) begin
          snoop_crosses[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      evict_open_q <= '0;
    end else begin
      for (int port = 0; port < NUM_REQ_PORTS; port++) begin
        if (rsp_fire[port] && (hn_rn_rsp[port].opcode != RSPO_CRD_GRANT)) begin
          evict_open_q[port][hn_rn_rsp[port].txn_id] <= 1'b0;
        end
        if (evict_req[port]) begin
          evict_open_q[port][rn_hn_req[port].txn_id] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      if (evict_req[port]) begin
        evict_line_q[port][rn_hn_req[port].txn_id] <= rn_hn_req[port].addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
      end
    end
  end

  function automatic logic crossing(input logic [NUM_REQ_PORTS-1:0] fire,
                                    input logic [NUM_REQ_PORTS-1:0] crosses,
                                    input lhn_snp_t [NUM_REQ_PORTS-1:0] snoop,
                                    input lhn_snp_opcode_e opcode);
    logic found;
    found = 1'b0;
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      if (fire[port] && crosses[port] && (snoop[port].opcode == opcode)) begin
        found = 1'b1;
      end
    end
    return found;
  endfunction

  c_cross_fwd_shared: cover property (disable iff (!rst_n)
      crossing(snoop_fire, snoop_crosses, hn_rn_snp, SNP_FWD_SHARED));
  c_cross_fwd_unique: cover property (disable iff (!rst_n)
      crossing(snoop_fire, snoop_crosses, hn_rn_snp, SNP_FWD_UNIQUE));
  c_cross_inv: cover property (disable iff (!rst_n)
      crossing(snoop_fire, snoop_crosses, hn_rn_snp, SNP_INV));
  c_cross_inv_data: cover property (disable iff (!rst_n)
      crossing(snoop_fire, snoop_crosses, hn_rn_snp, SNP_INV_DATA));
  c_cross_once: cover property (disable iff (!rst_n)
      crossing(snoop_fire, snoop_crosses, hn_rn_snp, SNP_ONCE));
  c_cross_clean: cover property (disable iff (!rst_n)
      crossing(snoop_fire, snoop_crosses, hn_rn_snp, SNP_CLEAN));

  // Upgrades of one line from two ports, in one cycle or in adjacent cycles
  logic [NUM_REQ_PORTS-1:0] upgrade;
  logic [NUM_REQ_PORTS-1:0] upgrade_q;
  lhn_req_t [NUM_REQ_PORTS-1:0] req_q;
  logic upgrades_same_cycle;
  logic upgrades_adjacent;

  always_comb begin
    upgrades_same_cycle = 1'b0;
    upgrades_adjacent   = 1'b0;
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      upgrade[port] = rn_hn_req_valid[port] && (rn_hn_req[port].opcode == OP_UPGRADE);
    end
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      for (int other = 0; other < NUM_REQ_PORTS; other++) begin
        if ((port != other) && upgrade[port]
            && (rn_hn_req[port].addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]
                == rn_hn_req[other].addr[PA_WIDTH-1:LINE_OFFSET_WIDTH])
            && upgrade[other]) begin
          upgrades_same_cycle = 1'b1;
        end
        if ((port != other) && upgrade[port] && upgrade_q[other]
            && (rn_hn_req[port].addr[PA_WIDTH-1:LINE_OFFSET_WIDTH]
                == req_q[other].addr[PA_WIDTH-1:LINE_OFFSET_WIDTH])) begin
          upgrades_adjacent = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upgrade_q <= '0;
    end else begin
      upgrade_q <= upgrade;
    end
  end

  always_ff @(posedge clk) begin
    req_q <= rn_hn_req;
  end

  c_racing_upgrades_same_cycle: cover property (disable iff (!rst_n) upgrades_same_cycle);
  c_racing_upgrades_adjacent: cover property (disable iff (!rst_n) upgrades_adjacent);

  // ---------------------------------------------------------------------------
  // Buffers full
  // ---------------------------------------------------------------------------

  logic [NUM_SLICES-1:0][CountWidth-1:0] mem_reads_q;
  logic                                  reads_at_limit;
  logic                                  reads_at_pool;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_reads_q <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        mem_reads_q[slice] <= mem_reads_q[slice]
            + CountWidth'(hn_mem_ar_valid[slice] && mem_hn_ar_ready[slice])
            - CountWidth'(mem_hn_r_valid[slice] && hn_mem_r_ready[slice] && mem_hn_r[slice].last);
      end
    end
  end

  always_comb begin
    reads_at_limit = 1'b0;
    reads_at_pool  = 1'b0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      reads_at_limit |= mem_reads_q[slice] == CountWidth'(MemReadLimit);
      reads_at_pool  |= mem_reads_q[slice] == CountWidth'(GENERAL_ENTRIES);
    end
  end

  // Only general entries read memory, so a slice has at most 50 reads outstanding
  c_mem_reads_64: cover property (disable iff (!rst_n) reads_at_limit);
  c_mem_reads_general_pool: cover property (disable iff (!rst_n) reads_at_pool);

  // ---------------------------------------------------------------------------
  // Errors at the ports
  // ---------------------------------------------------------------------------

  logic mem_read_slverr;
  logic mem_read_decerr;
  logic mem_write_slverr;
  logic mem_write_decerr;
  logic poison_read;
  logic poison_written;

  always_comb begin
    mem_read_slverr  = 1'b0;
    mem_read_decerr  = 1'b0;
    mem_write_slverr = 1'b0;
    mem_write_decerr = 1'b0;
    poison_read      = 1'b0;
    poison_written   = 1'b0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      mem_read_slverr  |= mem_hn_r_valid[slice] && hn_mem_r_ready[slice] && (mem_hn_r[slice].resp == AXI_RESP_SLVERR);
      mem_read_decerr  |= mem_hn_r_valid[slice] && hn_mem_r_ready[slice] && (mem_hn_r[slice].resp == AXI_RESP_DECERR);
      mem_write_slverr |= mem_hn_b_valid[slice] && hn_mem_b_ready[slice] && (mem_hn_b[slice].resp == AXI_RESP_SLVERR);
      mem_write_decerr |= mem_hn_b_valid[slice] && hn_mem_b_ready[slice] && (mem_hn_b[slice].resp == AXI_RESP_DECERR);
    end
    for (int port = 0; port < NUM_REQ_PORTS; port++) begin
      poison_read    |= hn_rn_dat_valid[port] && rn_hn_dat_ready[port] && hn_rn_dat[port].poison
                        && !hn_rn_dat[port].resp_err;
      poison_written |= rn_hn_dat_valid[port] && rn_hn_dat[port].poison
                        && (rn_hn_dat[port].opcode == DAT_WRITE);
    end
  end

  c_mem_read_slverr: cover property (disable iff (!rst_n) mem_read_slverr);
  c_mem_read_decerr: cover property (disable iff (!rst_n) mem_read_decerr);
  c_mem_write_slverr: cover property (disable iff (!rst_n) mem_write_slverr);
  c_mem_write_decerr: cover property (disable iff (!rst_n) mem_write_decerr);
  c_poison_read: cover property (disable iff (!rst_n) poison_read);
  c_poison_written: cover property (disable iff (!rst_n) poison_written);
  c_io_read_slverr: cover property (disable iff (!rst_n)
      hn_io_r_valid && io_hn_r_ready && (hn_io_r.resp == AXI_RESP_SLVERR));
  c_io_write_slverr: cover property (disable iff (!rst_n)
      hn_io_b_valid && io_hn_b_ready && (hn_io_b.resp == AXI_RESP_SLVERR));

  // ---------------------------------------------------------------------------
  // I/O bursts
  // ---------------------------------------------------------------------------

  logic        io_aw_fire;
  logic        io_ar_fire;
  logic        io_fire;
  lhn_axi_ax_t io_ax;
  logic [5:0]  io_mask;
  logic [5:0]  io_offset;
  logic [12:0] io_bytes;
  logic [12:0] io_span;
  logic [6:0]  io_lines;
  logic        unused_io_fields;

  assign io_aw_fire = io_hn_aw_valid && hn_io_aw_ready;
  assign io_ar_fire = io_hn_ar_valid && hn_io_ar_ready;
  assign io_fire    = io_aw_fire || io_ar_fire;
  assign io_ax      = io_aw_fire ? io_hn_aw : io_hn_ar;

  assign unused_io_fields = ^{io_ax.id, io_ax.lock, io_ax.cache, io_ax.prot, io_ax.qos};

  // Lines an INCR burst touches, from its first byte to its last
  always_comb begin
    io_mask   = (6'd1 << io_ax.size) - 6'd1;
    io_offset = io_ax.addr[5:0] & ~io_mask;
    io_bytes  = (13'(io_ax.len) + 13'd1) << io_ax.size;
    io_span   = 13'(io_offset) + io_bytes - 13'd1;
    io_lines  = 7'(io_span >> LINE_OFFSET_WIDTH) + 7'd1;
  end

  c_io_fixed_size0: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_FIXED && io_ax.size == 3'd0);
  c_io_fixed_size1: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_FIXED && io_ax.size == 3'd1);
  c_io_fixed_size2: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_FIXED && io_ax.size == 3'd2);
  c_io_fixed_size3: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_FIXED && io_ax.size == 3'd3);
  c_io_fixed_size4: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_FIXED && io_ax.size == 3'd4);
  c_io_fixed_size5: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_FIXED && io_ax.size == 3'd5);
  c_io_incr_size0: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_INCR && io_ax.size == 3'd0);
  c_io_incr_size1: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_INCR && io_ax.size == 3'd1);
  c_io_incr_size2: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_INCR && io_ax.size == 3'd2);
  c_io_incr_size3: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_INCR && io_ax.size == 3'd3);
  c_io_incr_size4: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_INCR && io_ax.size == 3'd4);
  c_io_incr_size5: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_INCR && io_ax.size == 3'd5);
  c_io_wrap_size0: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_WRAP && io_ax.size == 3'd0);
  c_io_wrap_size1: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_WRAP && io_ax.size == 3'd1);
  c_io_wrap_size2: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_WRAP && io_ax.size == 3'd2);
  c_io_wrap_size3: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_WRAP && io_ax.size == 3'd3);
  c_io_wrap_size4: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_WRAP && io_ax.size == 3'd4);
  c_io_wrap_size5: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_WRAP && io_ax.size == 3'd5);
  c_io_one_line: cover property (disable iff (!rst_n) io_fire && io_ax.burst == AXI_BURST_INCR && io_lines == 7'd1);
  c_io_64_lines: cover property (disable iff (!rst_n)
      io_fire && io_ax.burst == AXI_BURST_INCR && io_lines == 7'(IoMaxLines));

  // ---------------------------------------------------------------------------
  // Reset
  // ---------------------------------------------------------------------------

  logic traffic_q;

  // Anything in flight at a port in the last cycle
  always_ff @(posedge clk) begin
    traffic_q <= (|rn_hn_req_valid) || (|hn_rn_rsp_valid) || (|hn_rn_dat_valid) || (|hn_rn_snp_valid)
                 || io_hn_aw_valid || io_hn_ar_valid || (|hn_mem_ar_valid) || (|hn_mem_aw_valid);
  end

  c_reset_during_init: cover property (rst_n && !cfg_port_init_done ##1 !rst_n);
  c_reset_under_traffic: cover property (rst_n && cfg_port_init_done ##1 !rst_n && traffic_q);
  c_reset_first_cycle_access: cover property (!rst_n ##1 rst_n ##1 apb_hn_psel && !apb_hn_penable);

endmodule

bind lhn_top lhn_top_cover u_lhn_top_cover (
    .clk               (clk),
    .rst_n             (rst_n),
    .cfg_port_init_done(cfg_port_init_done),
    .rn_hn_req_valid   (rn_hn_req_valid),
    .rn_hn_req         (rn_hn_req),
    .rn_hn_dat_valid   (rn_hn_dat_valid),
    .rn_hn_dat         (rn_hn_dat),
    .hn_rn_snp_valid   (hn_rn_snp_valid),
    .hn_rn_snp         (hn_rn_snp),
    .rn_hn_snp_ready   (rn_hn_snp_ready),
    .hn_rn_rsp_valid   (hn_rn_rsp_valid),
    .hn_rn_rsp         (hn_rn_rsp),
    .rn_hn_rsp_ready   (rn_hn_rsp_ready),
    .hn_rn_dat_valid   (hn_rn_dat_valid),
    .hn_rn_dat         (hn_rn_dat),
    .rn_hn_dat_ready   (rn_hn_dat_ready),
    .io_hn_aw_valid    (io_hn_aw_valid),
    .io_hn_aw          (io_hn_aw),
    .hn_io_aw_ready    (hn_io_aw_ready),
    .io_hn_ar_valid    (io_hn_ar_valid),
    .io_hn_ar          (io_hn_ar),
    .hn_io_ar_ready    (hn_io_ar_ready),
    .hn_io_r_valid     (hn_io_r_valid),
    .hn_io_r           (hn_io_r),
    .io_hn_r_ready     (io_hn_r_ready),
    .hn_io_b_valid     (hn_io_b_valid),
    .hn_io_b           (hn_io_b),
    .io_hn_b_ready     (io_hn_b_ready),
    .hn_mem_aw_valid   (hn_mem_aw_valid),
    .mem_hn_aw_ready   (mem_hn_aw_ready),
    .mem_hn_b_valid    (mem_hn_b_valid),
    .mem_hn_b          (mem_hn_b),
    .hn_mem_b_ready    (hn_mem_b_ready),
    .hn_mem_ar_valid   (hn_mem_ar_valid),
    .mem_hn_ar_ready   (mem_hn_ar_ready),
    .mem_hn_r_valid    (mem_hn_r_valid),
    .mem_hn_r          (mem_hn_r),
    .hn_mem_r_ready    (hn_mem_r_ready),
    .apb_hn_psel       (apb_hn_psel),
    .apb_hn_penable    (apb_hn_penable)
);
