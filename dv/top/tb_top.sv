// -----------------------------------------------------------------------------
// tb_top.sv
// Top-level testbench of the home node
// -----------------------------------------------------------------------------

module tb_top;
  import lhn_pkg::*;
  import lhn_env_pkg::*;
  import lhn_top_test_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lhn_ctl_if ctl (.clk(clk));
  lhn_rn_if  rn_if[NUM_REQ_PORTS] (.clk(clk), .rst_n(ctl.rst_n));
  lhn_axi_if mem_if[NUM_SLICES] (.clk(clk), .rst_n(ctl.rst_n));
  lhn_axi_if io_if (.clk(clk), .rst_n(ctl.rst_n));
  lhn_apb_if apb_if (.clk(clk), .rst_n(ctl.rst_n));

  // ---------------------------------------------------------------------------
  // Port vectors
  // ---------------------------------------------------------------------------

  logic [NUM_REQ_PORTS-1:0]        rn_hn_req_valid;
  lhn_req_t [NUM_REQ_PORTS-1:0]    rn_hn_req;
  logic [NUM_REQ_PORTS-1:0]        hn_rn_req_credit;
  logic [NUM_REQ_PORTS-1:0]        rn_hn_rsp_valid;
  lhn_rspi_t [NUM_REQ_PORTS-1:0]   rn_hn_rsp;
  logic [NUM_REQ_PORTS-1:0]        hn_rn_rsp_credit;
  logic [NUM_REQ_PORTS-1:0]        rn_hn_dat_valid;
  lhn_dat_t [NUM_REQ_PORTS-1:0]    rn_hn_dat;
  logic [NUM_REQ_PORTS-1:0]        hn_rn_dat_credit;
  logic [NUM_REQ_PORTS-1:0]        hn_rn_snp_valid;
  lhn_snp_t [NUM_REQ_PORTS-1:0]    hn_rn_snp;
  logic [NUM_REQ_PORTS-1:0]        rn_hn_snp_ready;
  logic [NUM_REQ_PORTS-1:0]        hn_rn_rsp_valid;
  lhn_rspo_t [NUM_REQ_PORTS-1:0]   hn_rn_rsp;
  logic [NUM_REQ_PORTS-1:0]        rn_hn_rsp_ready;
  logic [NUM_REQ_PORTS-1:0]        hn_rn_dat_valid;
  lhn_dat_t [NUM_REQ_PORTS-1:0]    hn_rn_dat;
  logic [NUM_REQ_PORTS-1:0]        rn_hn_dat_ready;

  logic [NUM_SLICES-1:0]           hn_mem_aw_valid;
  lhn_axi_ax_t [NUM_SLICES-1:0]    hn_mem_aw;
  logic [NUM_SLICES-1:0]           mem_hn_aw_ready;
  logic [NUM_SLICES-1:0]           hn_mem_w_valid;
  lhn_axi_w_t [NUM_SLICES-1:0]     hn_mem_w;
  logic [NUM_SLICES-1:0]           mem_hn_w_ready;
  logic [NUM_SLICES-1:0]           mem_hn_b_valid;
  lhn_axi_b_t [NUM_SLICES-1:0]     mem_hn_b;
  logic [NUM_SLICES-1:0]           hn_mem_b_ready;
  logic [NUM_SLICES-1:0]           hn_mem_ar_valid;
  lhn_axi_ax_t [NUM_SLICES-1:0]    hn_mem_ar;
  logic [NUM_SLICES-1:0]           mem_hn_ar_ready;
  logic [NUM_SLICES-1:0]           mem_hn_r_valid;
  lhn_axi_r_t [NUM_SLICES-1:0]     mem_hn_r;
  logic [NUM_SLICES-1:0]           hn_mem_r_ready;

  for (genvar p = 0; p < NUM_REQ_PORTS; p++) begin : g_rn
    assign rn_hn_req_valid[p]         = rn_if[p].rn_hn_req_valid;
    assign rn_hn_req[p]               = rn_if[p].rn_hn_req;
    assign rn_if[p].hn_rn_req_credit  = hn_rn_req_credit[p];
    assign rn_hn_rsp_valid[p]         = rn_if[p].rn_hn_rsp_valid;
    assign rn_hn_rsp[p]               = rn_if[p].rn_hn_rsp;
    assign rn_if[p].hn_rn_rsp_credit  = hn_rn_rsp_credit[p];
    assign rn_hn_dat_valid[p]         = rn_if[p].rn_hn_dat_valid;
    assign rn_hn_dat[p]               = rn_if[p].rn_hn_dat;
    assign rn_if[p].hn_rn_dat_credit  = hn_rn_dat_credit[p];
    assign rn_if[p].hn_rn_snp_valid   = hn_rn_snp_valid[p];
    assign rn_if[p].hn_rn_snp         = hn_rn_snp[p];
    assign rn_hn_snp_ready[p]         = rn_if[p].rn_hn_snp_ready;
    assign rn_if[p].hn_rn_rsp_valid   = hn_rn_rsp_valid[p];
    assign rn_if[p].hn_rn_rsp         = hn_rn_rsp[p];
    assign rn_hn_rsp_ready[p]         = rn_if[p].rn_hn_rsp_ready;
    assign rn_if[p].hn_rn_dat_valid   = hn_rn_dat_valid[p];
    assign rn_if[p].hn_rn_dat         = hn_rn_dat[p];
    assign rn_hn_dat_ready[p]         = rn_if[p].rn_hn_dat_ready;
    initial lhn_vifs::rn[p] = rn_if[p];
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_mem
    assign mem_if[s].aw_valid = hn_mem_aw_valid[s];
    assign mem_if[s].aw       = hn_mem_aw[s];
    assign mem_hn_aw_ready[s] = mem_if[s].aw_ready;
    assign mem_if[s].w_valid  = hn_mem_w_valid[s];
    assign mem_if[s].w        = hn_mem_w[s];
    assign mem_hn_w_ready[s]  = mem_if[s].w_ready;
    assign mem_hn_b_valid[s]  = mem_if[s].b_valid;
    assign mem_hn_b[s]        = mem_if[s].b;
    assign mem_if[s].b_ready  = hn_mem_b_ready[s];
    assign mem_if[s].ar_valid = hn_mem_ar_valid[s];
    assign mem_if[s].ar       = hn_mem_ar[s];
    assign mem_hn_ar_ready[s] = mem_if[s].ar_ready;
    assign mem_hn_r_valid[s]  = mem_if[s].r_valid;
    assign mem_hn_r[s]        = mem_if[s].r;
    assign mem_if[s].r_ready  = hn_mem_r_ready[s];
    initial lhn_vifs::mem[s] = mem_if[s];
  end

  // Reset starts with a falling edge at time 2, so that the asynchronous reset
  // acts before the first clock edge even where flops start from random values
  initial begin
    ctl.rst_n     = 1'b1;
    lhn_vifs::ctl = ctl;
    lhn_vifs::io  = io_if;
    lhn_vifs::apb = apb_if;
  end

  // In two-state simulation an asynchronous reset acts on its edge alone. A
  // reset synchronizer that starts low from its random value would give the
  // flops it drives no edge, and they would keep their random values until the
  // first clock edge. Its output is held high until time 1 so that it always
  // falls, at release or when reset falls.
`ifndef LHN_GATE_LEVEL
  initial begin
    force u_dut.rst_sync_n = 1'b1;
    #1;
    release u_dut.rst_sync_n;
  end
`endif

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------

  lhn_top u_dut (
    .clk              (clk),
    .rst_n            (ctl.rst_n),
    .rn_hn_req_valid  (rn_hn_req_valid),
    .rn_hn_req        (rn_hn_req),
    .hn_rn_req_credit (hn_rn_req_credit),
    .rn_hn_rsp_valid  (rn_hn_rsp_valid),
    .rn_hn_rsp        (rn_hn_rsp),
    .hn_rn_rsp_credit (hn_rn_rsp_credit),
    .rn_hn_dat_valid  (rn_hn_dat_valid),
    .rn_hn_dat        (rn_hn_dat),
    .hn_rn_dat_credit (hn_rn_dat_credit),
    .hn_rn_snp_valid  (hn_rn_snp_valid),
    .hn_rn_snp        (hn_rn_snp),
    .rn_hn_snp_ready  (rn_hn_snp_ready),
    .hn_rn_rsp_valid  (hn_rn_rsp_valid),
    .hn_rn_rsp        (hn_rn_rsp),
    .rn_hn_rsp_ready  (rn_hn_rsp_ready),
    .hn_rn_dat_valid  (hn_rn_dat_valid),
    .hn_rn_dat        (hn_rn_dat),
    .rn_hn_dat_ready  (rn_hn_dat_ready),
    .io_hn_aw_valid   (io_if.aw_valid),
    .io_hn_aw         (io_if.aw),
    .hn_io_aw_ready   (io_if.aw_ready),
    .io_hn_w_valid    (io_if.w_valid),
    .io_hn_w          (io_if.w),
    .hn_io_w_ready    (io_if.w_ready),
    .hn_io_b_valid    (io_if.b_valid),
    .hn_io_b          (io_if.b),
    .io_hn_b_ready    (io_if.b_ready),
    .io_hn_ar_valid   (io_if.ar_valid),
    .io_hn_ar         (io_if.ar),
    .hn_io_ar_ready   (io_if.ar_ready),
    .hn_io_r_valid    (io_if.r_valid),
    .hn_io_r          (io_if.r),
    .io_hn_r_ready    (io_if.r_ready),
    .hn_mem_aw_valid  (hn_mem_aw_valid),
    .hn_mem_aw        (hn_mem_aw),
    .mem_hn_aw_ready  (mem_hn_aw_ready),
    .hn_mem_w_valid   (hn_mem_w_valid),
    .hn_mem_w         (hn_mem_w),
    .mem_hn_w_ready   (mem_hn_w_ready),
    .mem_hn_b_valid   (mem_hn_b_valid),
    .mem_hn_b         (mem_hn_b),
    .hn_mem_b_ready   (hn_mem_b_ready),
    .hn_mem_ar_valid  (hn_mem_ar_valid),
    .hn_mem_ar        (hn_mem_ar),
    .mem_hn_ar_ready  (mem_hn_ar_ready),
    .mem_hn_r_valid   (mem_hn_r_valid),
    .mem_hn_r         (mem_hn_r),
    .hn_mem_r_ready   (hn_mem_r_ready),
    .apb_hn_psel      (apb_if.psel),
    .apb_hn_penable   (apb_if.penable),
    .apb_hn_pwrite    (apb_if.pwrite),
    .apb_hn_paddr     (apb_if.paddr),
    .apb_hn_pwdata    (apb_if.pwdata),
    .apb_hn_pstrb     (apb_if.pstrb),
    .apb_hn_pprot     (apb_if.pprot),
    .hn_apb_pready    (apb_if.pready),
    .hn_apb_prdata    (apb_if.prdata),
    .hn_apb_pslverr   (apb_if.pslverr),
    .hn_irq           (apb_if.irq)
  );

  // ---------------------------------------------------------------------------
  // Reset rules of the memory and I/O ports
  // ---------------------------------------------------------------------------

  mem_reset_quiet_a : assert property (@(posedge clk)
    !ctl.rst_n |-> hn_mem_aw_valid == 0 && hn_mem_w_valid == 0 && hn_mem_ar_valid == 0 &&
                   hn_mem_b_ready == 0 && hn_mem_r_ready == 0);
  io_reset_quiet_a : assert property (@(posedge clk)
    !ctl.rst_n |-> !io_if.aw_ready && !io_if.w_ready && !io_if.ar_ready && !io_if.b_valid &&
                   !io_if.r_valid);

`ifndef LHN_GATE_LEVEL
  // ---------------------------------------------------------------------------
  // SF fault after a lookup
  // ---------------------------------------------------------------------------

  // The armed line's SF code word loses data bits 0 and 1 one cycle after the
  // line's lookup. The registers' injection cannot do this, because only a
  // write of the way carries it and no pass writes the way in that window.
  int                                 fault_slice;
  int                                 fault_way;
  logic [LINE_ADDR_WIDTH-1:0]         fault_line;
  event                               fault_now;

  // The fault's records and the test's flags are set in place
  /* verilator lint_off BLKSEQ */
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_sf_fault
    always @(negedge clk) begin
      if (lhn_top_test_pkg::sf_fault_armed &&
          u_dut.g_slice[slice].u_slice.u_pipe.pipe_trk_result_valid &&
          (u_dut.g_slice[slice].u_slice.u_pipe.pipe_trk_result.kind == PASS_LOOKUP) &&
          !u_dut.g_slice[slice].u_slice.u_pipe.pipe_trk_result.replay &&
          u_dut.g_slice[slice].u_slice.u_pipe.pipe_trk_result.need_complete &&
          u_dut.g_slice[slice].u_slice.u_pipe.pipe_trk_result.sf_way_valid &&
          (u_dut.g_slice[slice].u_slice.u_pipe.pass_p4.line_addr ==
           lhn_top_test_pkg::sf_fault_line)) begin
        lhn_top_test_pkg::sf_fault_armed = 1'b0;
        fault_slice = slice;
        fault_way   = int'(u_dut.g_slice[slice].u_slice.u_pipe.pipe_trk_result.sf_way);
        fault_line  = lhn_top_test_pkg::sf_fault_line;
        @(negedge clk);
        ->fault_now;
        lhn_top_test_pkg::sf_fault_way  = fault_way;
        lhn_top_test_pkg::sf_fault_made = 1'b1;
      end
    end
    /* verilator lint_on BLKSEQ */

    for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
      for (genvar way = 0; way < SF_WAYS; way++) begin : g_way
        always @(fault_now) begin
          if ((fault_slice == slice) && (fault_way == way) &&
              (bank_of(fault_line) == BANK_WIDTH'(bank))) begin
            u_dut.g_slice[slice].u_slice.u_pipe.u_arrays.g_bank[bank].g_sf_way[way].u_sf_ram.g_flop.
                memory_q[fault_line[SF_SET_WIDTH-1:BANK_WIDTH]] ^= SF_CODE_WIDTH'(2'b11);
          end
        end
      end
    end
  end
`endif

`ifdef LHN_GATE_LEVEL
  // ---------------------------------------------------------------------------
  // Known control outputs of the netlist
  // ---------------------------------------------------------------------------

  // The netlist starts from unknown values, and from the first reset on every
  // valid, ready, credit and interrupt output must be known
  logic reset_seen;

  initial reset_seen = 1'b0;
  always @(negedge ctl.rst_n) reset_seen = 1'b1;

  control_known_a : assert property (@(posedge clk)
    reset_seen |-> !$isunknown({hn_rn_req_credit, hn_rn_rsp_credit, hn_rn_dat_credit,
                                hn_rn_snp_valid, hn_rn_rsp_valid, hn_rn_dat_valid,
                                io_if.aw_ready, io_if.w_ready, io_if.b_valid, io_if.ar_ready,
                                io_if.r_valid, hn_mem_aw_valid, hn_mem_w_valid, hn_mem_b_ready,
                                hn_mem_ar_valid, hn_mem_r_ready, apb_if.pready, apb_if.irq}))
  else $error("control output unknown after reset");
`endif

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------

  initial begin
    lhn_top_tests tests;
    string        name;
    int unsigned  seed;
    if (!$value$plusargs("test=%s", name)) name = "rand_coherence";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    #2;
    tests = new(seed);
    tests.run(name);
  end

endmodule
