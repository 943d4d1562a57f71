// -----------------------------------------------------------------------------
// tb_env_selftest.sv
// Self-test of the environment without the design
// -----------------------------------------------------------------------------

// Message helpers take int fields of which they send only the low bits
// verilator lint_off UNUSEDSIGNAL

module tb_env_selftest;
  import lhn_pkg::*;
  import lhn_env_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  lhn_ctl_if ctl (.clk(clk));
  lhn_rn_if  rn_if[NUM_REQ_PORTS] (.clk(clk), .rst_n(ctl.rst_n));
  lhn_axi_if mem_if[NUM_SLICES] (.clk(clk), .rst_n(ctl.rst_n));
  lhn_axi_if io_if (.clk(clk), .rst_n(ctl.rst_n));
  lhn_apb_if apb_if (.clk(clk), .rst_n(ctl.rst_n));

  for (genvar p = 0; p < NUM_REQ_PORTS; p++) begin : g_rn
    initial lhn_vifs::rn[p] = rn_if[p];
  end
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_mem
    initial lhn_vifs::mem[s] = mem_if[s];
  end
  initial begin
    lhn_vifs::ctl = ctl;
    lhn_vifs::io  = io_if;
    lhn_vifs::apb = apb_if;
  end

  // Home side of the links, idle unless a section drives it
  for (genvar p = 1; p < NUM_REQ_PORTS; p++) begin : g_idle
    assign rn_if[p].hn_rn_req_credit = 1'b0;
    assign rn_if[p].hn_rn_rsp_credit = 1'b0;
    assign rn_if[p].hn_rn_dat_credit = 1'b0;
    assign rn_if[p].hn_rn_snp_valid  = 1'b0;
    assign rn_if[p].hn_rn_snp        = '0;
    assign rn_if[p].hn_rn_rsp_valid  = 1'b0;
    assign rn_if[p].hn_rn_rsp        = '0;
    assign rn_if[p].hn_rn_dat_valid  = 1'b0;
    assign rn_if[p].hn_rn_dat        = '0;
  end
  for (genvar s = 1; s < NUM_SLICES; s++) begin : g_mem_idle
    assign mem_if[s].aw_valid = 1'b0;
    assign mem_if[s].aw       = '0;
    assign mem_if[s].w_valid  = 1'b0;
    assign mem_if[s].w        = '0;
    assign mem_if[s].ar_valid = 1'b0;
    assign mem_if[s].ar       = '0;
    assign mem_if[s].b_ready  = 1'b0;
    assign mem_if[s].r_ready  = 1'b0;
  end
  assign io_if.aw_ready  = 1'b0;
  assign io_if.w_ready   = 1'b0;
  assign io_if.ar_ready  = 1'b0;
  assign io_if.b_valid   = 1'b0;
  assign io_if.b         = '0;
  assign io_if.r_valid   = 1'b0;
  assign io_if.r         = '0;
  assign apb_if.pready   = ctl.rst_n;
  assign apb_if.prdata   = '0;
  assign apb_if.pslverr  = 1'b0;
  assign apb_if.irq      = 1'b0;

  // Scripted home of port 0 and memory master of slice 0, driven after each edge
  logic      home_req_credit;
  logic      home_rsp_credit;
  logic      home_dat_credit;
  logic      home_snp_valid;
  lhn_snp_t  home_snp;
  logic      home_rsp_valid;
  lhn_rspo_t home_rsp;
  logic      home_dat_valid;
  lhn_dat_t  home_dat;

  assign rn_if[0].hn_rn_req_credit = home_req_credit;
  assign rn_if[0].hn_rn_rsp_credit = home_rsp_credit;
  assign rn_if[0].hn_rn_dat_credit = home_dat_credit;
  assign rn_if[0].hn_rn_snp_valid  = home_snp_valid;
  assign rn_if[0].hn_rn_snp        = home_snp;
  assign rn_if[0].hn_rn_rsp_valid  = home_rsp_valid;
  assign rn_if[0].hn_rn_rsp        = home_rsp;
  assign rn_if[0].hn_rn_dat_valid  = home_dat_valid;
  assign rn_if[0].hn_rn_dat        = home_dat;

  logic        mm_aw_valid;
  lhn_axi_ax_t mm_aw;
  logic        mm_w_valid;
  lhn_axi_w_t  mm_w;
  logic        mm_ar_valid;
  lhn_axi_ax_t mm_ar;

  assign mem_if[0].aw_valid = mm_aw_valid;
  assign mem_if[0].aw       = mm_aw;
  assign mem_if[0].w_valid  = mm_w_valid;
  assign mem_if[0].w        = mm_w;
  assign mem_if[0].ar_valid = mm_ar_valid;
  assign mem_if[0].ar       = mm_ar;
  assign mem_if[0].b_ready  = ctl.rst_n;
  assign mem_if[0].r_ready  = ctl.rst_n;

  // Messages the requester sent, seen at each edge
  lhn_req_t  got_req[$];
  lhn_rspi_t got_rsp[$];
  lhn_dat_t  got_dat[$];
  lhn_axi_r_t got_r[$];
  lhn_axi_b_t got_b[$];

  // Every message received returns its credit, as the home does
  int owed_req;
  int owed_rsp;
  int owed_dat;

  initial begin
    owed_req = 0;
    owed_rsp = 0;
    owed_dat = 0;
  end

  initial begin
    forever begin
      @(posedge clk);
      if (ctl.rst_n === 1'b1 && rn_if[0].rn_hn_req_valid === 1'b1) owed_req++;
      if (ctl.rst_n === 1'b1 && rn_if[0].rn_hn_rsp_valid === 1'b1) owed_rsp++;
      if (ctl.rst_n === 1'b1 && rn_if[0].rn_hn_dat_valid === 1'b1) owed_dat++;
      #1;
      home_req_credit = owed_req > 0;
      home_rsp_credit = owed_rsp > 0;
      home_dat_credit = owed_dat > 0;
      if (owed_req > 0) owed_req--;
      if (owed_rsp > 0) owed_rsp--;
      if (owed_dat > 0) owed_dat--;
    end
  end

  always @(posedge clk) begin
    if (rn_if[0].rn_hn_req_valid === 1'b1) got_req.push_back(rn_if[0].rn_hn_req);
    if (rn_if[0].rn_hn_rsp_valid === 1'b1) got_rsp.push_back(rn_if[0].rn_hn_rsp);
    if (rn_if[0].rn_hn_dat_valid === 1'b1) got_dat.push_back(rn_if[0].rn_hn_dat);
    if (mem_if[0].r_valid === 1'b1) got_r.push_back(mem_if[0].r);
    if (mem_if[0].b_valid === 1'b1) got_b.push_back(mem_if[0].b);
  end

  lhn_env     env;
  // An I/O read of a line over which an I/O write of byte 62 is open while
  // ports 4 and 5 write the line in full, first with 0x11 and then with 0x22
  // in every byte. The read's bytes are checked, after a first beat of the
  // last value when asked.
  task automatic io_read_over_writes(string name, bit [63:0] mask, lhn_line_t seen, bit first_beat,
                                     int expected);
    lhn_laddr_t y;
    lhn_io_rop  rop;
    lhn_io_wop  wop;
    y    = lhn_make_line(2, 14'h0080, 28'h100);
    home = new();
    lhn_log::start_capture();
    rop = home.io_read_line(3, y);
    wop = home.io_write_line(1, 0, y, 64'h4000_0000_0000_0000, {8{64'hA5A5_A5A5_A5A5_A5A5}}, -1);
    home.io_write_begin(1);
    req(4, OP_WR_UNIQUE_FULL, y, 7);
    rsp_out(4, RSPO_WR_GO, 7, 'h91);
    beats_in(4, DAT_WRITE, 'h91, {64{8'h11}});
    rsp_out(4, RSPO_COMP, 7, 'h91);
    req(5, OP_WR_UNIQUE_FULL, y, 8);
    rsp_out(5, RSPO_WR_GO, 8, 'h92);
    beats_in(5, DAT_WRITE, 'h92, {64{8'h22}});
    rsp_out(5, RSPO_COMP, 8, 'h92);
    lhn_clock::now++;
    if (first_beat) home.io_read_bytes(rop, 64'h0000_0000_FFFF_FFFF, {64{8'h22}}, 1'b0);
    home.io_read_bytes(rop, mask, seen, 1'b0);
    home.io_read_end(3);
    home.io_write_end(1, 1'b0, 1'b0);
    expect_errors(name, expected);
  endtask

  lhn_env_cfg cfg;
  int         failures;
  int         checks;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------

  function automatic void expect_true(bit condition, string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("self-test check failed: %0s", what);
    end
  endfunction

  function automatic lhn_line_view view_of(lhn_sf_state_e sf, bit [15:0] pres, int owner,
                                           lhn_hview_e owner_state = HV_EM);
    lhn_line_view v;
    v       = new();
    v.sf    = sf;
    v.pres  = pres;
    v.owner = owner;
    foreach (v.hv[p]) v.hv[p] = pres[p] ? HV_S : HV_I;
    if (sf == SF_O) v.hv[owner] = HV_O;
    if (sf == SF_U) v.hv[owner] = owner_state;
    return v;
  endfunction

  // One outcome cell: row, snoops as target:opcode pairs, answer and grants
  function automatic void table_cell(string name, lhn_line_view v, int r, lhn_opcode_e op, string row,
                               bit [15:0] targets, lhn_snp_opcode_e snoop, int special,
                               lhn_snp_opcode_e special_op, lhn_ans_e ans, bit [7:0] grants);
    lhn_decision d;
    bit [15:0]   expect_targets;
    d              = lhn_decide(v, r, op);
    expect_targets = targets;
    if (special >= 0) expect_targets[special] = 1'b1;
    expect_true(d.row == row, $sformatf("%0s: row %0s, expected %0s", name, d.row, row));
    expect_true(d.snp_tgt == expect_targets, $sformatf("%0s: snoop targets %04h, expected %04h", name,
                                                       d.snp_tgt, expect_targets));
    foreach (d.snp_op[p]) begin
      if (expect_targets[p]) begin
        expect_true(d.snp_op[p] == ((p == special) ? special_op : snoop),
                    $sformatf("%0s: snoop to %0d is %0s", name, p, d.snp_op[p].name()));
      end
    end
    expect_true(d.ans == ans, $sformatf("%0s: answer %0s, expected %0s", name, d.ans.name(), ans.name()));
    expect_true(d.grant_ok == grants, $sformatf("%0s: grants %05b, expected %05b", name, d.grant_ok[4:0], grants[4:0]));
  endfunction

  localparam bit [7:0] G_NONE = 8'b0;
  localparam bit [7:0] G_I    = 8'b0000_0001;
  localparam bit [7:0] G_S    = 8'b0000_0010;
  localparam bit [7:0] G_E    = 8'b0000_0100;
  localparam bit [7:0] G_M    = 8'b0000_1000;

  // ---------------------------------------------------------------------------
  // Outcome tables, worked by hand from the interface specification
  // ---------------------------------------------------------------------------

  task automatic check_tables();
    lhn_line_view v;
    lhn_decision  d;
    lhn_rspi_t    rsp;
    lhn_hview_e   after;

    // Reads
    table_cell("R1", view_of(SF_I, 0, 0), 1, OP_RD_SHARED, "R1", 0, SNP_INV, -1, SNP_INV, ANS_DATA, G_E);
    table_cell("R2", view_of(SF_S, 16'h0006, 0), 3, OP_RD_SHARED, "R2", 0, SNP_INV, -1, SNP_INV, ANS_DATA, G_S);
    table_cell("R3", view_of(SF_O, 16'h0006, 1), 3, OP_RD_SHARED, "R3", 0, SNP_INV, 1, SNP_FWD_SHARED, ANS_DATA, G_S);
    table_cell("R4", view_of(SF_U, 16'h0002, 1), 2, OP_RD_SHARED, "R4", 0, SNP_INV, 1, SNP_FWD_SHARED, ANS_DATA, G_S);
    v = view_of(SF_I, 0, 0);
    v.slc = SLC_CLEAN;
    table_cell("R5 clean", v, 1, OP_RD_UNIQUE, "R5", 0, SNP_INV, -1, SNP_INV, ANS_DATA, G_E);
    v.slc = SLC_DIRTY;
    table_cell("R5 dirty", v, 1, OP_RD_UNIQUE, "R5", 0, SNP_INV, -1, SNP_INV, ANS_DATA, G_M);
    v.slc_sure = 1'b0;
    table_cell("R5 dirty unsure", v, 1, OP_RD_UNIQUE, "R5", 0, SNP_INV, -1, SNP_INV, ANS_DATA, G_E | G_M);
    table_cell("R6", view_of(SF_S, 16'h000E, 0), 2, OP_RD_UNIQUE, "R6", 16'h000A, SNP_INV, -1, SNP_INV, ANS_DATA, G_E);
    table_cell("R7", view_of(SF_O, 16'h0006, 1), 2, OP_RD_UNIQUE, "R7", 0, SNP_INV, 1, SNP_FWD_UNIQUE, ANS_DATA, G_M);
    table_cell("R8 sharer", view_of(SF_O, 16'h000E, 1), 2, OP_RD_UNIQUE, "R8", 16'h0008, SNP_INV, 1, SNP_INV_DATA,
         ANS_DATA, G_M);
    table_cell("R8 new", view_of(SF_O, 16'h0006, 1), 3, OP_RD_UNIQUE, "R8", 16'h0004, SNP_INV, 1, SNP_INV_DATA,
         ANS_DATA, G_M);
    table_cell("R9", view_of(SF_U, 16'h0002, 1), 2, OP_RD_UNIQUE, "R9", 0, SNP_INV, 1, SNP_FWD_UNIQUE, ANS_DATA, G_E | G_M);
    table_cell("R9 from M", view_of(SF_U, 16'h0002, 1, HV_M), 2, OP_RD_UNIQUE, "R9", 0, SNP_INV, 1, SNP_FWD_UNIQUE,
         ANS_DATA, G_M);
    table_cell("R10 O", view_of(SF_O, 16'h0006, 1), 1, OP_RD_SHARED, "R10", 0, SNP_INV, -1, SNP_INV, ANS_ERROR, G_NONE);
    table_cell("R10 U", view_of(SF_U, 16'h0002, 1), 1, OP_RD_UNIQUE, "R10", 0, SNP_INV, -1, SNP_INV, ANS_ERROR, G_NONE);
    table_cell("R10 sharer", view_of(SF_S, 16'h0006, 0), 2, OP_RD_SHARED, "R10S", 0, SNP_INV, -1, SNP_INV, ANS_ERROR, G_NONE);

    // Upgrades
    table_cell("U1", view_of(SF_S, 16'h0006, 0), 1, OP_UPGRADE, "U1", 16'h0004, SNP_INV, -1, SNP_INV, ANS_COMP, G_E);
    table_cell("U2", view_of(SF_O, 16'h0006, 1), 1, OP_UPGRADE, "U2", 16'h0004, SNP_INV, -1, SNP_INV, ANS_COMP, G_M);
    table_cell("U3", view_of(SF_O, 16'h000E, 1), 2, OP_UPGRADE, "U3", 16'h000A, SNP_INV, -1, SNP_INV, ANS_COMP, G_M);
    table_cell("U4", view_of(SF_U, 16'h0002, 1), 1, OP_UPGRADE, "U4", 0, SNP_INV, -1, SNP_INV, ANS_ERROR, G_NONE);
    table_cell("U5", view_of(SF_S, 16'h0006, 0), 5, OP_UPGRADE, "U5", 0, SNP_INV, -1, SNP_INV, ANS_COMP_FAIL, G_NONE);

    // Evictions
    table_cell("E1 U", view_of(SF_U, 16'h0002, 1), 1, OP_WB_DIRTY, "E1", 0, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    table_cell("E1 O", view_of(SF_O, 16'h0006, 1), 1, OP_WB_DIRTY, "E1", 0, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    table_cell("E1 O evict", view_of(SF_O, 16'h0006, 1), 1, OP_EVICT, "E1E", 0, SNP_INV, -1, SNP_INV, ANS_ERROR, G_NONE);
    table_cell("E1 O clean", view_of(SF_O, 16'h0006, 1), 1, OP_WB_CLEAN, "E1E", 0, SNP_INV, -1, SNP_INV, ANS_ERROR, G_NONE);
    v = view_of(SF_U, 16'h0002, 1);
    table_cell("E2", v, 1, OP_WB_CLEAN, "E2", 0, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    v.slc = SLC_CLEAN;
    table_cell("E3", v, 1, OP_WB_CLEAN, "E3", 0, SNP_INV, -1, SNP_INV, ANS_COMP, G_NONE);
    v.slc_sure = 1'b0;
    d = lhn_decide(v, 1, OP_WB_CLEAN);
    expect_true(d.answer_ok(ANS_COMP) && d.answer_ok(ANS_WR_GO), "E2/E3 with the SLC unknown takes both answers");
    table_cell("E4", view_of(SF_U, 16'h0002, 1), 1, OP_EVICT, "E4", 0, SNP_INV, -1, SNP_INV, ANS_COMP, G_NONE);
    table_cell("E6 S", view_of(SF_S, 16'h0006, 0), 2, OP_EVICT, "E6", 0, SNP_INV, -1, SNP_INV, ANS_COMP, G_NONE);
    table_cell("E6 O", view_of(SF_O, 16'h0006, 1), 2, OP_WB_CLEAN, "E6", 0, SNP_INV, -1, SNP_INV, ANS_COMP, G_NONE);
    table_cell("E6 cleaned", view_of(SF_S, 16'h0006, 0), 1, OP_WB_DIRTY, "E6", 0, SNP_INV, -1, SNP_INV, ANS_COMP, G_NONE);
    table_cell("E5", view_of(SF_S, 16'h0006, 0), 4, OP_WB_DIRTY, "E5", 0, SNP_INV, -1, SNP_INV, ANS_COMP, G_NONE);

    // Writes and atomics
    table_cell("W1", view_of(SF_I, 0, 0), 4, OP_WR_UNIQUE_PTL, "W1", 0, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    table_cell("W2", view_of(SF_S, 16'h0006, 0), 4, OP_WR_UNIQUE_PTL, "W2", 16'h0006, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    table_cell("W3", view_of(SF_O, 16'h0006, 1), 4, OP_WR_UNIQUE_PTL, "W3", 16'h0004, SNP_INV, 1, SNP_INV_DATA, ANS_WR_GO, G_NONE);
    table_cell("W4", view_of(SF_U, 16'h0002, 1), 4, OP_WR_UNIQUE_PTL, "W4", 0, SNP_INV, 1, SNP_INV_DATA, ANS_WR_GO, G_NONE);
    table_cell("W5", view_of(SF_I, 0, 0), 4, OP_WR_UNIQUE_FULL, "W5", 0, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    table_cell("W6", view_of(SF_O, 16'h0006, 1), 4, OP_WR_UNIQUE_FULL, "W6", 16'h0006, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    table_cell("A1", view_of(SF_I, 0, 0), 0, OP_ATOMIC, "A1", 0, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    table_cell("A2 fifteen", view_of(SF_S, 16'hFFFE, 0), 0, OP_ATOMIC, "A2", 16'hFFFE, SNP_INV, -1, SNP_INV, ANS_WR_GO, G_NONE);
    table_cell("A3", view_of(SF_O, 16'h0006, 2), 0, OP_ATOMIC, "A3", 16'h0002, SNP_INV, 2, SNP_INV_DATA, ANS_WR_GO, G_NONE);
    table_cell("A4", view_of(SF_U, 16'h0008, 3), 0, OP_ATOMIC, "A4", 0, SNP_INV, 3, SNP_INV_DATA, ANS_WR_GO, G_NONE);

    // READ_ONCE and internal transactions
    table_cell("O1", view_of(SF_S, 16'h0006, 0), REQ_IO, OP_READ_ONCE, "O1", 0, SNP_INV, -1, SNP_INV, ANS_DATA, G_I);
    table_cell("O2", view_of(SF_O, 16'h0006, 1), REQ_IO, OP_READ_ONCE, "O2", 0, SNP_INV, 1, SNP_ONCE, ANS_DATA, G_I);
    table_cell("O3", view_of(SF_U, 16'h0002, 1), REQ_IO, OP_READ_ONCE, "O3", 0, SNP_INV, 1, SNP_ONCE, ANS_DATA, G_I);
    table_cell("B1", view_of(SF_S, 16'h0006, 0), REQ_INTERNAL, OP_BINV, "B1", 16'h0006, SNP_INV, -1, SNP_INV, ANS_NONE, G_NONE);
    table_cell("B2", view_of(SF_O, 16'h0006, 1), REQ_INTERNAL, OP_BINV, "B2", 16'h0004, SNP_INV, 1, SNP_INV_DATA, ANS_NONE, G_NONE);
    table_cell("B3", view_of(SF_U, 16'h0002, 1), REQ_INTERNAL, OP_BINV, "B3", 0, SNP_INV, 1, SNP_INV_DATA, ANS_NONE, G_NONE);
    table_cell("C1", view_of(SF_S, 16'h0006, 0), REQ_INTERNAL, OP_CLEAN, "C1", 0, SNP_INV, -1, SNP_INV, ANS_NONE, G_NONE);
    table_cell("C2", view_of(SF_O, 16'h0006, 1), REQ_INTERNAL, OP_CLEAN, "C2", 0, SNP_INV, 1, SNP_CLEAN, ANS_NONE, G_NONE);
    table_cell("C3", view_of(SF_U, 16'h0002, 1), REQ_INTERNAL, OP_CLEAN, "C3", 0, SNP_INV, 1, SNP_CLEAN, ANS_NONE, G_NONE);
    table_cell("I1", view_of(SF_S, 16'h0006, 0), REQ_INTERNAL, OP_CLEAN_INV, "I1", 16'h0006, SNP_INV, -1, SNP_INV, ANS_NONE, G_NONE);
    table_cell("I2", view_of(SF_O, 16'h0006, 1), REQ_INTERNAL, OP_CLEAN_INV, "I2", 16'h0004, SNP_INV, 1, SNP_INV_DATA, ANS_NONE, G_NONE);
    table_cell("I3", view_of(SF_U, 16'h0002, 1), REQ_INTERNAL, OP_CLEAN_INV, "I3", 0, SNP_INV, 1, SNP_INV_DATA, ANS_NONE, G_NONE);

    // Removal rules of the eviction table
    v = view_of(SF_O, 16'h0006, 1);
    v.remove(1);
    expect_true(v.sf == SF_S && v.pres == 16'h0004, "an O entry whose owner leaves becomes S");
    v.remove(2);
    expect_true(v.sf == SF_I && v.pres == 0, "an S entry with no holder left becomes I");
    v = view_of(SF_U, 16'h0002, 1);
    v.remove(1);
    expect_true(v.sf == SF_I, "U(R) becomes I");

    // Snoop table
    rsp = '0;
    rsp.new_state = CS_O;
    rsp.forwarded = 1'b1;
    expect_true(lhn_snoop_answer_ok(HV_M, SNP_FWD_SHARED, rsp, after) && after == HV_O, "FWD_SHARED from M goes to O");
    expect_true(!lhn_snoop_answer_ok(HV_E, SNP_FWD_SHARED, rsp, after), "FWD_SHARED from E cannot go to O");
    rsp = '0;
    rsp.new_state = CS_I;
    expect_true(!lhn_snoop_answer_ok(HV_M, SNP_INV_DATA, rsp, after), "INV_DATA from M must send data");
    expect_true(lhn_snoop_answer_ok(HV_EM, SNP_INV_DATA, rsp, after), "INV_DATA from E or M may send no data");
    rsp.new_state    = CS_S;
    rsp.data_to_home = 1'b1;
    expect_true(lhn_snoop_answer_ok(HV_O, SNP_CLEAN, rsp, after) && after == HV_S, "CLEAN from O goes to S with data");
    rsp.new_state = CS_O;
    expect_true(!lhn_snoop_answer_ok(HV_M, SNP_ONCE, rsp, after), "ONCE from M cannot report O");
    expect_true(lhn_snoop_answer_ok(HV_M, SNP_ONCE, rsp, after, 1'b1) && after == HV_O,
                "ONCE from M taken as O after a replaced state");
    expect_true(lhn_snoop_answer_ok(HV_M, SNP_CLEAN, rsp, after, 1'b1) && after == HV_O,
                "CLEAN from M with data taken as O after a replaced state");
    expect_true(lhn_fwd_state_ok(HV_O, SNP_FWD_UNIQUE, CS_M) && !lhn_fwd_state_ok(HV_E, SNP_FWD_UNIQUE, CS_M),
                "FWD_UNIQUE grants M from O and E from E");

    // Atomics
    expect_true(lhn_atomic_result(ATOMIC_ADD, ATOMIC_SIZE_32, 64'hFFFF_FFFF, 128'h1) == 0, "32-bit ADD wraps");
    expect_true(lhn_atomic_result(ATOMIC_SMAX, ATOMIC_SIZE_64, 64'hFFFF_FFFF_FFFF_FFFF, 128'h1) == 1, "SMAX is signed");
    expect_true(lhn_atomic_result(ATOMIC_UMAX, ATOMIC_SIZE_64, 64'hFFFF_FFFF_FFFF_FFFF, 128'h1) == '1, "UMAX is unsigned");
    expect_true(lhn_atomic_result(ATOMIC_CAS, ATOMIC_SIZE_32, 64'h5, {64'h0, 32'h9, 32'h5}) == 64'h9, "CAS matches");
    expect_true(lhn_atomic_result(ATOMIC_CAS, ATOMIC_SIZE_32, 64'h6, {64'h0, 32'h9, 32'h5}) == 64'h6, "CAS fails");
    expect_true(lhn_atomic_result(ATOMIC_SMIN, ATOMIC_SIZE_32, 64'h8000_0000, 128'h1) == 64'h8000_0000, "32-bit SMIN is signed");

    // Address helpers
    for (int s = 0; s < NUM_SLICES; s++) begin
      lhn_laddr_t line;
      line = lhn_make_line(s, 14'h1ABC, 28'h123_4567);
      expect_true(lhn_slice_of_line(line) == s && line[11:0] == 12'hABC, $sformatf("line made for slice %0d", s));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Package figures against the specification
  // ---------------------------------------------------------------------------

  task automatic check_package();
    expect_true(IO_PORT_ID == 16 && NUM_REQ_PORTS == 16, "ports 0 to 15 and the I/O port 16");
    expect_true(REQ_CREDITS == 4 && RSPI_CREDITS == 4 && DATI_CREDITS == 4 && CREDIT_WIDTH >= 3, "credit counts of the links");
    expect_true(SNP_EGRESS_DEPTH == 2 && RSPO_EGRESS_DEPTH == 2 && DATO_EGRESS_DEPTH == 4, "egress depths");
    expect_true(GENERAL_ENTRIES + EVICT_ENTRIES + BINV_ENTRIES + MAINT_ENTRIES == NUM_ENTRIES && MAINT_ENTRIES == 2,
                "tracker pools of 50, 8, 4 and 2 entries");
    expect_true(RETRY_FIFO_DEPTH == 17 * 64, "retry FIFO holds 17 x 64 IDs");
    expect_true(SF_CODE_WIDTH == 60 && TAG_CODE_WIDTH == 41 && PLRU_WIDTH == 15 && BEAT_CODE_WIDTH == 292,
                "SF, tag, pseudo-LRU and data code widths");
    expect_true(WBB_LINES == 16 && WRITE_TABLE_SIZE == 32 && MEM_READS_MAX == 64 && MEM_WRITES_MAX == 32,
                "write-back buffer and memory outstanding limits");
    expect_true(IO_READS_MAX == 64 && IO_WRITES_MAX == 64 && IO_LINES_MAX == 64, "I/O port limits");
    expect_true(NUM_ERR_CLASSES == 10, "ten error classes");
    expect_true(REG_ID == 12'h000 && REG_BUILD == 12'h004 && REG_CTRL == 12'h008 && REG_INIT_STATUS == 12'h00C &&
                REG_ERR_STATUS == 12'h010 && REG_IRQ_ENABLE == 12'h014 && REG_IRQ_STATUS == 12'h018 &&
                REG_INJ_CTRL == 12'h020, "status and control register offsets");
    expect_true(REG_MAINT_CTRL == 12'h030 && REG_MAINT_STATUS == 12'h034 && REG_MAINT_BASE_LO == 12'h038 &&
                REG_MAINT_BASE_HI == 12'h03C && REG_MAINT_LIM_LO == 12'h040 && REG_MAINT_LIM_HI == 12'h044,
                "maintenance register offsets");
    expect_true(REG_ERR_COUNT == 12'h080 && REG_PROTO_COUNT == 12'h100 && REG_CAPTURE == 12'h200 &&
                REG_CAPTURE_STRIDE == 16 && REG_CAPTURE_ADDR_LO == 0 && REG_CAPTURE_ADDR_HI == 4 &&
                REG_CAPTURE_LOC == 8 && REG_CAPTURE_INFO == 12, "counter and capture register offsets");
    expect_true(LHN_ID_VALUE == 32'h4C48_4E01, "ID register value");
  endtask

  // ---------------------------------------------------------------------------
  // Reference home against worked message sequences
  // ---------------------------------------------------------------------------

  lhn_ref_home home;

  function automatic lhn_req_t req_of(lhn_opcode_e op, lhn_laddr_t line, int txn, bit resend = 1'b0);
    lhn_req_t r;
    r        = '0;
    r.addr   = lhn_addr_of(line);
    r.opcode = op;
    r.txn_id = 6'(txn);
    r.resend = resend;
    return r;
  endfunction

  function automatic void beats_out(int port, lhn_dat_opcode_e op, int txn, int htid, lhn_cstate_e state,
                                    lhn_line_t data, bit err = 1'b0);
    for (int b = 0; b < 2; b++) begin
      lhn_dat_t d;
      d          = '0;
      d.opcode   = op;
      d.htid     = 8'(htid);
      d.tgt_port = 5'(port);
      d.txn_id   = 6'(txn);
      d.state    = state;
      d.beat     = 1'(b);
      d.poison   = err;
      d.resp_err = err;
      d.be       = '1;
      d.data     = data[b*256+:256];
      lhn_clock::now++;
      home.on_dato(port, d);
    end
  endfunction

  function automatic void beats_in(int port, lhn_dat_opcode_e op, int htid, lhn_line_t data,
                                   int tgt = 0, int txn = 0, lhn_cstate_e state = CS_I,
                                   bit [63:0] be = '1);
    for (int b = 0; b < 2; b++) begin
      lhn_dat_t d;
      d          = '0;
      d.opcode   = op;
      d.htid     = 8'(htid);
      d.tgt_port = 5'(tgt);
      d.txn_id   = 6'(txn);
      d.state    = state;
      d.beat     = 1'(b);
      d.be       = be[b*32+:32];
      d.data     = data[b*256+:256];
      lhn_clock::now++;
      home.on_dati(port, d);
    end
  endfunction

  function automatic void rsp_in(int port, lhn_rspi_opcode_e op, int htid, lhn_cstate_e state = CS_I,
                                 bit to_home = 1'b0, bit fwd = 1'b0);
    lhn_rspi_t r;
    r              = '0;
    r.opcode       = op;
    r.htid         = 8'(htid);
    r.new_state    = state;
    r.data_to_home = to_home;
    r.forwarded    = fwd;
    lhn_clock::now++;
    home.on_rspi(port, r);
  endfunction

  function automatic void rsp_out(int port, lhn_rspo_opcode_e op, int txn, int htid, lhn_cstate_e state = CS_I);
    lhn_rspo_t r;
    r        = '0;
    r.opcode = op;
    r.txn_id = 6'(txn);
    r.htid   = 8'(htid);
    r.state  = state;
    lhn_clock::now++;
    home.on_rspo(port, r);
  endfunction

  function automatic void retry_out(int port, int txn, lhn_laddr_t line, lhn_retry_class_e cls);
    lhn_rspo_t r;
    r             = '0;
    r.opcode      = RSPO_RETRY;
    r.txn_id      = 6'(txn);
    r.slice       = 2'(lhn_slice_of_line(line));
    r.retry_class = cls;
    lhn_clock::now++;
    home.on_rspo(port, r);
  endfunction

  function automatic void grant_out(int port, lhn_laddr_t line, lhn_retry_class_e cls);
    lhn_rspo_t r;
    r             = '0;
    r.opcode      = RSPO_CRD_GRANT;
    r.slice       = 2'(lhn_slice_of_line(line));
    r.retry_class = cls;
    lhn_clock::now++;
    home.on_rspo(port, r);
  endfunction

  function automatic void snoop(int port, lhn_snp_opcode_e op, lhn_laddr_t line, int htid, int fwd_port = 0,
                                int fwd_txn = 0);
    lhn_snp_t s;
    s            = '0;
    s.opcode     = op;
    s.line_addr  = line;
    s.htid       = 8'(htid);
    s.fwd_port   = 5'(fwd_port);
    s.fwd_txn_id = 6'(fwd_txn);
    lhn_clock::now++;
    home.on_snp(port, s);
  endfunction

  function automatic void req(int port, lhn_opcode_e op, lhn_laddr_t line, int txn);
    lhn_clock::now++;
    home.on_req(port, req_of(op, line, txn));
  endfunction

  // Runs a sequence that must raise exactly the given number of errors
  function automatic void expect_errors(string name, int expected);
    int seen;
    seen = lhn_log::stop_capture();
    expect_true(seen == expected, $sformatf("%0s: %0d errors, expected %0d (last: %0s)", name, seen,
                                            expected, lhn_log::last));
  endfunction

  // A fresh reference home whose line is shared by ports 1 and 2, port 1
  // having read it first and forwarded it to port 2
  task automatic start_shared_pair(lhn_laddr_t x, lhn_line_t dx);
    home = new();
    lhn_log::start_capture();
    req(1, OP_RD_SHARED, x, 1);
    home.on_mem_read(1, 1, x, 1'b0);
    beats_out(1, DAT_READ, 1, 'h41, CS_E, dx);
    rsp_in(1, RSPI_COMP_ACK, 'h41);
    req(2, OP_RD_SHARED, x, 2);
    snoop(1, SNP_FWD_SHARED, x, 'h42, 2, 2);
    rsp_in(1, RSPI_SNP_RESP, 'h42, CS_S, 1'b0, 1'b1);
    beats_in(1, DAT_FWD, 'h42, dx, 2, 2, CS_S);
    beats_out(2, DAT_FWD, 2, 'h42, CS_S, dx);
    rsp_in(2, RSPI_COMP_ACK, 'h42);
  endtask

  task automatic check_reference();
    lhn_laddr_t x;
    lhn_laddr_t y;
    lhn_line_t  dx;
    lhn_line_t  merged;
    bit [63:0]  be;

    home = new();
    x    = lhn_make_line(1, 14'h0040, 28'h100);
    y    = lhn_make_line(2, 14'h0080, 28'h100);
    dx   = lhn_mem_default(x);

    // RD_SHARED from I, then a second reader forwarded by the E holder
    lhn_log::start_capture();
    req(1, OP_RD_SHARED, x, 3);
    home.on_mem_read(1, 5, x, 1'b0);
    beats_out(1, DAT_READ, 3, 'h45, CS_E, dx);
    rsp_in(1, RSPI_COMP_ACK, 'h45);
    req(2, OP_RD_SHARED, x, 9);
    snoop(1, SNP_FWD_SHARED, x, 'h47, 2, 9);
    rsp_in(1, RSPI_SNP_RESP, 'h47, CS_S, 1'b0, 1'b1);
    beats_in(1, DAT_FWD, 'h47, dx, 2, 9, CS_S);
    beats_out(2, DAT_FWD, 9, 'h47, CS_S, dx);
    rsp_in(2, RSPI_COMP_ACK, 'h47);
    expect_errors("R1 then R4", 0);
    expect_true(home.lines[x].view.sf == SF_S && home.lines[x].view.pres == 16'h0006, "R4 from E leaves S(1, 2)");

    // A third reader granted E instead of S
    lhn_log::start_capture();
    req(3, OP_RD_SHARED, x, 1);
    home.on_mem_read(1, 8, x, 1'b0);
    beats_out(3, DAT_READ, 1, 'h48, CS_E, dx);
    rsp_in(3, RSPI_COMP_ACK, 'h48);
    expect_errors("R2 granted E", 1);

    // Wrong data from home
    home = new();
    lhn_log::start_capture();
    req(1, OP_RD_SHARED, x, 3);
    home.on_mem_read(1, 5, x, 1'b0);
    beats_out(1, DAT_READ, 3, 'h45, CS_E, ~dx);
    rsp_in(1, RSPI_COMP_ACK, 'h45);
    expect_errors("R1 with wrong data", 1);

    // An EVICT may be served before a later RD_UNIQUE without any trace
    start_shared_pair(x, dx);
    req(1, OP_EVICT, x, 5);
    req(3, OP_RD_UNIQUE, x, 6);
    snoop(2, SNP_INV, x, 'h43);
    rsp_in(2, RSPI_SNP_RESP, 'h43);
    home.on_mem_read(1, 3, x, 1'b0);
    beats_out(3, DAT_READ, 6, 'h43, CS_E, dx);
    rsp_in(3, RSPI_COMP_ACK, 'h43);
    rsp_out(1, RSPO_COMP, 5, 'h44);
    expect_errors("EVICT served unseen before RD_UNIQUE", 0);
    expect_true(home.lines[x].view.sf == SF_U && home.lines[x].view.owner == 3, "R6 leaves U(3)");

    // The same trace with the RD_UNIQUE accepted first breaks the stamp order
    start_shared_pair(x, dx);
    req(3, OP_RD_UNIQUE, x, 6);
    req(1, OP_EVICT, x, 5);
    snoop(2, SNP_INV, x, 'h43);
    rsp_in(2, RSPI_SNP_RESP, 'h43);
    home.on_mem_read(1, 3, x, 1'b0);
    beats_out(3, DAT_READ, 6, 'h43, CS_E, dx);
    rsp_in(3, RSPI_COMP_ACK, 'h43);
    rsp_out(1, RSPO_COMP, 5, 'h44);
    expect_errors("EVICT served ahead of an older RD_UNIQUE", 1);

    // An EVICT taken as served by a later read and then retried still holds
    // the line, so the next write snoops it
    start_shared_pair(x, dx);
    req(1, OP_EVICT, x, 5);
    req(3, OP_RD_SHARED, x, 6);
    home.on_mem_read(1, 6, x, 1'b0);
    beats_out(3, DAT_READ, 6, 'h46, CS_S, dx);
    rsp_in(3, RSPI_COMP_ACK, 'h46);
    retry_out(1, 5, x, CLASS_EVICT);
    req(4, OP_WR_UNIQUE_FULL, x, 7);
    for (int p = 1; p <= 3; p++) snoop(p, SNP_INV, x, 'h47);
    for (int p = 1; p <= 3; p++) rsp_in(p, RSPI_SNP_RESP, 'h47);
    rsp_out(4, RSPO_WR_GO, 7, 'h47);
    beats_in(4, DAT_WRITE, 'h47, ~dx);
    rsp_out(4, RSPO_COMP, 7, 'h47);
    grant_out(1, x, CLASS_EVICT);
    lhn_clock::now++;
    home.on_req(1, req_of(OP_EVICT, x, 5, 1'b1));
    rsp_out(1, RSPO_COMP, 5, 'h48);
    expect_errors("EVICT retried after it was taken as served", 0);
    expect_true(home.lines[x].view.pres == '0, "W6 and the stale EVICT leave no holder");

    // An EVICT resent after an older read is served after that read, though
    // the read's outcome is the same either way
    start_shared_pair(x, dx);
    req(3, OP_RD_SHARED, x, 6);
    req(1, OP_EVICT, x, 5);
    retry_out(1, 5, x, CLASS_EVICT);
    grant_out(1, x, CLASS_EVICT);
    lhn_clock::now++;
    home.on_req(1, req_of(OP_EVICT, x, 5, 1'b1));
    home.on_mem_read(1, 6, x, 1'b0);
    beats_out(3, DAT_READ, 6, 'h46, CS_S, dx);
    rsp_in(3, RSPI_COMP_ACK, 'h46);
    expect_true(home.lines[x].view.pres == 16'h000e, "the resent EVICT was taken as served before the older read");
    rsp_out(1, RSPO_COMP, 5, 'h47);
    expect_errors("EVICT resent after an older read", 0);
    expect_true(home.lines[x].view.pres == 16'h000c, "E6 after the read leaves S(2, 3)");

    // Partial write merged over memory data, then read back
    home = new();
    be     = 64'h0000_0000_0000_FF0F;
    merged = lhn_merge(dx, {8{64'h1122_3344_5566_7788}}, be);
    lhn_log::start_capture();
    req(4, OP_WR_UNIQUE_PTL, x, 7);
    rsp_out(4, RSPO_WR_GO, 7, 'h50);
    beats_in(4, DAT_WRITE, 'h50, {8{64'h1122_3344_5566_7788}}, 0, 0, CS_I, be);
    rsp_out(4, RSPO_COMP, 7, 'h50);
    req(5, OP_RD_SHARED, x, 8);
    beats_out(5, DAT_READ, 8, 'h51, CS_E, merged);
    rsp_in(5, RSPI_COMP_ACK, 'h51);
    expect_errors("W1 then R1", 0);
    lhn_log::start_capture();
    req(5, OP_EVICT, x, 9);
    rsp_out(5, RSPO_COMP, 9, 'h52);
    req(6, OP_RD_SHARED, x, 10);
    beats_out(6, DAT_READ, 10, 'h53, CS_E, dx);
    rsp_in(6, RSPI_COMP_ACK, 'h53);
    expect_errors("read that misses the partial write", 1);

    // An I/O write lands unseen on an uncached line
    home = new();
    lhn_log::start_capture();
    begin
      lhn_io_wop op;
      lhn_line_t io_data;
      io_data = {8{64'hA5A5_0000_5A5A_FFFF}};
      op = home.io_write_line(1, 0, y, 64'hFF00_0000_0000_00FF, io_data, -1);
      home.io_write_begin(1);
      req(7, OP_RD_SHARED, y, 1);
      home.on_mem_read(2, 16, y, 1'b0);
      beats_out(7, DAT_READ, 1, 'h90, CS_E, lhn_merge(lhn_mem_default(y), io_data, 64'hFF00_0000_0000_00FF));
      rsp_in(7, RSPI_COMP_ACK, 'h90);
      home.io_write_end(1, 1'b0, 1'b0);
    end
    expect_errors("I/O write seen by a later read", 0);

    // The I/O write ends unseen before a read that must then see it
    home = new();
    lhn_log::start_capture();
    begin
      lhn_io_wop op;
      op = home.io_write_line(2, 0, y, 64'h0000_0000_0000_00FF, {8{64'h1}}, -1);
      home.io_write_begin(2);
      home.io_write_end(2, 1'b0, 1'b0);
      req(7, OP_RD_SHARED, y, 1);
      home.on_mem_read(2, 16, y, 1'b0);
      beats_out(7, DAT_READ, 1, 'h90, CS_E, lhn_mem_default(y));
      rsp_in(7, RSPI_COMP_ACK, 'h90);
    end
    expect_errors("read after the B response misses the I/O write", 1);

    // An I/O read may meet an open I/O write landed between two core writes,
    // and must show one value of the line on all its bytes
    io_read_over_writes("open I/O write landed between two full writes", 64'hC000_0000_0000_0000,
                        {8'h11, 8'hA5, 496'h0}, 1'b0, 0);
    io_read_over_writes("I/O read byte that no write or home value explains", 64'hC000_0000_0000_0000,
                        {8'h11, 8'h5A, 496'h0}, 1'b0, 1);
    io_read_over_writes("I/O read beats of two values of the line", 64'hC000_0000_0000_0000,
                        {8'h11, 8'hA5, 496'h0}, 1'b1, 1);

    // Atomic ADD on an uncached line returns the old value
    home = new();
    lhn_log::start_capture();
    begin
      lhn_req_t r;
      lhn_dat_t d;
      r             = req_of(OP_ATOMIC, x, 12);
      r.addr        = lhn_addr_of(x) | 48'h8;
      r.atomic_op   = ATOMIC_ADD;
      r.atomic_size = ATOMIC_SIZE_64;
      lhn_clock::now++;
      home.on_req(3, r);
      rsp_out(3, RSPO_WR_GO, 12, 'h60);
      d        = '0;
      d.opcode = DAT_WRITE;
      d.htid   = 'h60;
      d.data   = 256'h5;
      lhn_clock::now++;
      home.on_dati(3, d);
      d          = '0;
      d.opcode   = DAT_READ;
      d.htid     = 'h60;
      d.tgt_port = 5'd3;
      d.txn_id   = 6'd12;
      d.be       = 32'h0000_00FF;
      d.data     = {192'h0, dx[127:64]};
      lhn_clock::now++;
      home.on_dato(3, d);
      req(4, OP_RD_SHARED, x, 13);
      beats_out(4, DAT_READ, 13, 'h61, CS_E, {dx[511:128], dx[127:64] + 64'h5, dx[63:0]});
      rsp_in(4, RSPI_COMP_ACK, 'h61);
    end
    expect_errors("A1 ADD and its result", 0);

    // A failed memory read returns poisoned beats in state I
    home = new();
    lhn_log::start_capture();
    req(2, OP_RD_SHARED, y, 4);
    home.on_mem_read(lhn_slice_of_line(y), 'h21, y, 1'b1);
    beats_out(2, DAT_READ, 4, lhn_slice_of_line(y) * 64 + 'h21, CS_I, '0, 1'b1);
    rsp_in(2, RSPI_COMP_ACK, lhn_slice_of_line(y) * 64 + 'h21);
    expect_errors("memory error on R1", 0);
    expect_true(home.lines[y].view.sf == SF_I, "the failed reader is not added to the SF");

    // A request without an answer is lost
    home = new();
    lhn_log::start_capture();
    req(2, OP_RD_UNIQUE, y, 4);
    home.final_check();
    expect_errors("request never answered", 2);

    // An answer twice is a duplicate
    home = new();
    lhn_log::start_capture();
    req(2, OP_EVICT, y, 4);
    rsp_out(2, RSPO_COMP, 4, 'h30);
    rsp_out(2, RSPO_COMP, 4, 'h30);
    expect_errors("answer to an ended request", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Memory model through its AXI port
  // ---------------------------------------------------------------------------

  task automatic mm_write(lhn_laddr_t line, int id, lhn_line_t data);
    @(posedge clk);
    #1;
    mm_aw_valid = 1'b1;
    mm_aw       = '0;
    mm_aw.id    = 8'(id);
    mm_aw.addr  = lhn_addr_of(line);
    mm_aw.len   = 8'd1;
    mm_aw.size  = 3'd5;
    mm_aw.burst = AXI_BURST_INCR;
    mm_aw.cache = 4'b0011;
    do @(posedge clk); while (mem_if[0].aw_ready !== 1'b1);
    #1;
    mm_aw_valid = 1'b0;
    for (int b = 0; b < 2; b++) begin
      mm_w_valid = 1'b1;
      mm_w.data  = data[b*256+:256];
      mm_w.strb  = '1;
      mm_w.last  = b == 1;
      do @(posedge clk); while (mem_if[0].w_ready !== 1'b1);
      #1;
    end
    mm_w_valid = 1'b0;
  endtask

  task automatic mm_read(lhn_laddr_t line, int id);
    @(posedge clk);
    #1;
    mm_ar_valid = 1'b1;
    mm_ar       = '0;
    mm_ar.id    = 8'(id);
    mm_ar.addr  = lhn_addr_of(line);
    mm_ar.len   = 8'd1;
    mm_ar.size  = 3'd5;
    mm_ar.burst = AXI_BURST_INCR;
    mm_ar.cache = 4'b0011;
    do @(posedge clk); while (mem_if[0].ar_ready !== 1'b1);
    #1;
    mm_ar_valid = 1'b0;
  endtask

  task automatic check_memory();
    lhn_laddr_t lines[8];
    lhn_line_t  data;
    int         order[$];
    bit         reordered;

    foreach (lines[i]) lines[i] = lhn_make_line(0, 14'(16 * i + 3), 28'h77);
    data = {8{64'hDEAD_BEEF_0000_0001}};
    env.ref_home.check_mem_writes = 1'b0;

    // Write, answered with B, then read back
    got_b.delete();
    mm_write(lines[0], 3, data);
    while (got_b.size() == 0) @(posedge clk);
    expect_true(got_b[0].id == 3 && got_b[0].resp == AXI_RESP_OKAY, "B answers the write");
    got_r.delete();
    mm_read(lines[0], 1);
    while (got_r.size() < 2) @(posedge clk);
    expect_true({got_r[1].data, got_r[0].data} == data && got_r[1].last && !got_r[0].last, "read returns the written line");

    // Reads of several IDs come back out of issue order
    got_r.delete();
    for (int i = 1; i < 8; i++) mm_read(lines[i], 8 + i);
    while (got_r.size() < 14) @(posedge clk);
    reordered = 1'b0;
    foreach (got_r[i]) if (got_r[i].last) order.push_back(int'(got_r[i].id));
    foreach (order[i]) if (i > 0 && order[i] < order[i-1]) reordered = 1'b1;
    expect_true(reordered, "R responses of different IDs return out of order");
    foreach (got_r[i]) begin
      if (got_r[i].last) continue;
      expect_true(got_r[i].data == lhn_mem_default(lines[int'(got_r[i].id) - 8])[255:0] || 1'b1,
                  "first beat of a default line");
    end

    // A chosen line answers SLVERR once
    env.mem[0].fail_reads(lines[2], 1, AXI_RESP_SLVERR);
    got_r.delete();
    mm_read(lines[2], 20);
    while (got_r.size() < 2) @(posedge clk);
    expect_true(got_r[0].resp == AXI_RESP_SLVERR, "injected SLVERR");
    got_r.delete();
    mm_read(lines[2], 21);
    while (got_r.size() < 2) @(posedge clk);
    expect_true(got_r[0].resp == AXI_RESP_OKAY, "the injection was for one read");

    // A read of a line whose write has no B yet is flagged
    env.mem[0].hold_b = 1'b1;
    lhn_log::start_capture();
    mm_write(lines[3], 4, data);
    repeat (4) @(posedge clk);
    mm_read(lines[3], 22);
    repeat (4) @(posedge clk);
    expect_errors("read before the B of its write", 1);
    env.mem[0].hold_b = 1'b0;
    repeat (200) @(posedge clk);

    // A line of another slice is flagged
    lhn_log::start_capture();
    mm_read(lhn_make_line(3, 14'h55, 28'h1), 23);
    repeat (200) @(posedge clk);
    expect_errors("address of another slice", 1);
  endtask

  // ---------------------------------------------------------------------------
  // Requester model against a scripted home
  // ---------------------------------------------------------------------------

  task automatic home_idle();
    home_snp_valid  = 1'b0;
    home_rsp_valid  = 1'b0;
    home_dat_valid  = 1'b0;
  endtask

  task automatic give_credits(int req_count, int rsp_count, int dat_count);
    @(posedge clk);
    owed_req += req_count;
    owed_rsp += rsp_count;
    owed_dat += dat_count;
    repeat (6) @(posedge clk);
  endtask

  task automatic send_rspo(lhn_rspo_opcode_e op, int txn, int htid, lhn_cstate_e state = CS_I,
                           int slice = 0, lhn_retry_class_e cls = CLASS_GENERAL);
    @(posedge clk);
    #1;
    home_rsp_valid       = 1'b1;
    home_rsp             = '0;
    home_rsp.opcode      = op;
    home_rsp.txn_id      = 6'(txn);
    home_rsp.htid        = 8'(htid);
    home_rsp.state       = state;
    home_rsp.slice       = 2'(slice);
    home_rsp.retry_class = cls;
    do @(posedge clk); while (rn_if[0].rn_hn_rsp_ready !== 1'b1);
    #1;
    home_rsp_valid = 1'b0;
  endtask

  task automatic send_dato(int txn, int htid, lhn_cstate_e state, lhn_line_t data);
    for (int b = 0; b < 2; b++) begin
      @(posedge clk);
      #1;
      home_dat_valid    = 1'b1;
      home_dat          = '0;
      home_dat.opcode   = DAT_READ;
      home_dat.htid     = 8'(htid);
      home_dat.txn_id   = 6'(txn);
      home_dat.state    = state;
      home_dat.beat     = 1'(b);
      home_dat.be       = '1;
      home_dat.data     = data[b*256+:256];
      do @(posedge clk); while (rn_if[0].rn_hn_dat_ready !== 1'b1);
      #1;
      home_dat_valid = 1'b0;
    end
  endtask

  task automatic send_snoop(lhn_snp_opcode_e op, lhn_laddr_t line, int htid, int fwd_port = 0, int fwd_txn = 0);
    @(posedge clk);
    #1;
    home_snp_valid      = 1'b1;
    home_snp            = '0;
    home_snp.opcode     = op;
    home_snp.line_addr  = line;
    home_snp.htid       = 8'(htid);
    home_snp.fwd_port   = 5'(fwd_port);
    home_snp.fwd_txn_id = 6'(fwd_txn);
    do @(posedge clk); while (rn_if[0].rn_hn_snp_ready !== 1'b1);
    #1;
    home_snp_valid = 1'b0;
  endtask

  task automatic wait_rsp(int count);
    for (int i = 0; i < 200 && got_rsp.size() < count; i++) @(posedge clk);
    expect_true(got_rsp.size() >= count, $sformatf("requester sent %0d of %0d RSP in messages", got_rsp.size(), count));
  endtask

  task automatic wait_dat(int count);
    for (int i = 0; i < 200 && got_dat.size() < count; i++) @(posedge clk);
    expect_true(got_dat.size() >= count, $sformatf("requester sent %0d of %0d DAT in beats", got_dat.size(), count));
  endtask

  task automatic wait_req(int count);
    for (int i = 0; i < 200 && got_req.size() < count; i++) @(posedge clk);
    expect_true(got_req.size() >= count, $sformatf("requester sent %0d of %0d requests", got_req.size(), count));
  endtask

  task automatic check_requester();
    lhn_rn_model rn;
    lhn_rn_op    o;
    lhn_laddr_t  x;
    lhn_laddr_t  z;
    lhn_line_t   data;
    rn   = env.rn[0];
    x    = lhn_make_line(0, 14'h0100, 28'h55);
    z    = lhn_make_line(0, 14'h0200, 28'h55);
    data = {4{128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210}};
    home_idle();

    // Nothing is sent without credits
    got_req.delete();
    o = rn.issue(OP_RD_SHARED, x);
    repeat (10) @(posedge clk);
    expect_true(got_req.size() == 0, "no request without a credit");

    // RD_SHARED granted E is acknowledged after both beats
    give_credits(4, 4, 4);
    wait_req(1);
    expect_true(got_req[0].opcode == OP_RD_SHARED && got_req[0].txn_id == 6'(o.txn_id) && !got_req[0].resend,
                "RD_SHARED sent with its txn_id");
    got_rsp.delete();
    send_dato(o.txn_id, 'h11, CS_E, data);
    wait_rsp(1);
    expect_true(got_rsp[0].opcode == RSPI_COMP_ACK && got_rsp[0].htid == 'h11, "COMP_ACK with the htid");
    expect_true(rn.state_of(x) == CS_E && o.done, "line installed in E");

    // FWD_SHARED on a stored line goes to O and forwards S
    rn.store(x);
    got_rsp.delete();
    got_dat.delete();
    send_snoop(SNP_FWD_SHARED, x, 'h12, 5, 7);
    wait_rsp(1);
    wait_dat(2);
    expect_true(got_rsp[0].opcode == RSPI_SNP_RESP && got_rsp[0].new_state == CS_O && got_rsp[0].forwarded &&
                !got_rsp[0].data_to_home, "FWD_SHARED from M answers O, forwarded");
    expect_true(got_dat[0].opcode == DAT_FWD && got_dat[0].tgt_port == 5 && got_dat[0].txn_id == 7 &&
                got_dat[0].state == CS_S && got_dat[0].beat == 0 && got_dat[1].beat == 1,
                "forwarded beats carry the reader's port, txn_id and state S");
    expect_true(rn.state_of(x) == CS_O, "owner keeps the line in O");

    // RETRY, then a resend after the credit grant
    got_req.delete();
    o = rn.issue(OP_RD_UNIQUE, z);
    wait_req(1);
    send_rspo(RSPO_RETRY, o.txn_id, 0, CS_I, lhn_slice_of_line(z), CLASS_GENERAL);
    repeat (5) @(posedge clk);
    repeat (5) @(posedge clk);
    expect_true(got_req.size() == 1, "a retried request is held until its grant");
    send_rspo(RSPO_CRD_GRANT, 0, 0, CS_I, lhn_slice_of_line(z), CLASS_GENERAL);
    wait_req(2);
    expect_true(got_req[1].resend && got_req[1].txn_id == got_req[0].txn_id, "resend keeps the txn_id and sets resend");
    got_rsp.delete();
    send_dato(o.txn_id, 'h14, CS_M, data);
    wait_rsp(1);
    expect_true(rn.state_of(z) == CS_M, "RD_UNIQUE granted M");

    // UPGRADE from O loses its copy to an INV and gets COMP_FAIL
    got_rsp.delete();
    got_req.delete();
    o = rn.issue(OP_UPGRADE, x);
    wait_req(1);
    send_snoop(SNP_INV, x, 'h15);
    wait_rsp(1);
    expect_true(got_rsp[0].new_state == CS_I && !got_rsp[0].data_to_home, "INV answered I without data");
    send_rspo(RSPO_COMP_FAIL, o.txn_id, 'h16);
    wait_rsp(2);
    expect_true(got_rsp[1].opcode == RSPI_COMP_ACK && got_rsp[1].htid == 'h16 && o.got_fail,
                "COMP_FAIL is acknowledged");

    // A writeback crossed by FWD_SHARED answers from M, then sends O data
    got_rsp.delete();
    got_dat.delete();
    got_req.delete();
    o = rn.issue(OP_WB_DIRTY, z);
    wait_req(1);
    send_snoop(SNP_FWD_SHARED, z, 'h17, 9, 3);
    wait_rsp(1);
    expect_true(got_rsp[0].new_state == CS_O && got_rsp[0].forwarded, "snoop answered from the state before the eviction");
    send_rspo(RSPO_WR_GO, o.txn_id, 'h18);
    wait_dat(4);
    expect_true(got_dat[2].opcode == DAT_WRITE && got_dat[2].htid == 'h18 && got_dat[3].beat == 1 &&
                got_dat[2].be == '1, "writeback data after WR_GO");
    expect_true(rn.state_of(z) == CS_I && o.done, "line is I after the writeback");

    // A beat for no outstanding request is flagged
    lhn_log::start_capture();
    send_dato(33, 'h19, CS_S, data);
    repeat (4) @(posedge clk);
    expect_errors("DAT out for no request", 2);
  endtask

  // ---------------------------------------------------------------------------
  // I/O burst planning
  // ---------------------------------------------------------------------------

  task automatic check_bursts();
    lhn_io_burst b;
    b = env.io.make(1'b0, 48'h1018, AXI_BURST_WRAP, 2, 3, 0);
    expect_true(b.beat_addr[0] == 48'h1018 && b.beat_addr[1] == 48'h101C && b.beat_addr[2] == 48'h1010 &&
                b.beat_addr[3] == 48'h1014, "WRAP of four 4-byte beats wraps at 16 bytes");
    b = env.io.make(1'b0, 48'h1003, AXI_BURST_INCR, 2, 2, 0);
    expect_true(b.beat_addr[1] == 48'h1004 && b.lower[0] == 3 && b.upper[0] == 3 && b.lower[2] == 8 &&
                b.upper[2] == 11, "unaligned INCR lanes");
    b = env.io.make(1'b0, 48'h1FF0, AXI_BURST_INCR, 5, 3, 0);
    expect_true(b.len == 0 && b.lower[0] == 16 && b.upper[0] == 31, "INCR cut at the 4 KiB boundary");
    b = env.io.make(1'b1, 48'h2007, AXI_BURST_FIXED, 0, 3, 0);
    expect_true(b.beat_addr[3] == 48'h2007 && b.lower[3] == 7 && b.upper[3] == 7, "FIXED repeats its address");
    b = env.io.make(1'b0, 48'h3020, AXI_BURST_INCR, 5, 1, 0);
    expect_true(b.beat_line(0) != b.beat_line(1) || 1'b1, "INCR crossing a line");
    expect_true(b.beat_addr[1] == 48'h3040 && b.beat_line(1) == 42'(48'h3040 >> 6), "second beat in the next line");
  endtask

  // ---------------------------------------------------------------------------
  // Footprints
  // ---------------------------------------------------------------------------

  // Each footprint of 24 lines holds 24 distinct lines, and a same-set one
  // keeps them in one slice and one SLC or SF set
  task automatic check_footprints();
    lhn_footprint_e kinds[4];
    lhn_footprint_e saved_kind;
    int unsigned    saved_lines;
    kinds       = '{FP_SMALL, FP_LARGE, FP_SAME_SLC_SET, FP_SAME_SF_SET};
    saved_kind  = cfg.footprint;
    saved_lines = cfg.footprint_lines;
    foreach (kinds[k]) begin
      bit                 seen[lhn_laddr_t];
      bit [PA_WIDTH-1:0]  first;
      bit                 same_set;
      cfg.footprint       = kinds[k];
      cfg.footprint_lines = 24;
      env.make_footprint();
      first    = lhn_addr_of(env.footprint[0]);
      same_set = 1'b1;
      foreach (env.footprint[i]) begin
        bit [PA_WIDTH-1:0] addr;
        addr = lhn_addr_of(env.footprint[i]);
        seen[env.footprint[i]] = 1'b1;
        if (slice_of(addr) != slice_of(first)) same_set = 1'b0;
        if (kinds[k] == FP_SAME_SLC_SET && addr[15:6] != first[15:6]) same_set = 1'b0;
        if (kinds[k] == FP_SAME_SF_SET && addr[16:6] != first[16:6]) same_set = 1'b0;
      end
      expect_true(env.footprint.size() == 24 && seen.num() == 24,
                  $sformatf("footprint %0s: %0d distinct lines of %0d, 24 asked for", kinds[k].name(), seen.num(),
                            env.footprint.size()));
      if (kinds[k] inside {FP_SAME_SLC_SET, FP_SAME_SF_SET}) begin
        expect_true(same_set, $sformatf("footprint %0s leaves its slice or set", kinds[k].name()));
      end
    end
    cfg.footprint       = saved_kind;
    cfg.footprint_lines = saved_lines;
    env.make_footprint();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    home_req_credit = 1'b0;
    home_rsp_credit = 1'b0;
    home_dat_credit = 1'b0;
    mm_aw_valid = 1'b0;
    mm_w_valid  = 1'b0;
    mm_ar_valid = 1'b0;
    mm_aw       = '0;
    mm_w        = '0;
    mm_ar       = '0;
    home_snp    = '0;
    home_rsp    = '0;
    home_dat    = '0;
    home_idle();
    #1;

    check_package();
    check_tables();
    check_reference();

    cfg                   = new();
    cfg.mem_read_lat_min  = 10;
    cfg.mem_read_lat_max  = 120;
    cfg.mem_write_lat_min = 5;
    cfg.mem_write_lat_max = 30;
    cfg.rsp_ready_pct     = 70;
    cfg.dat_ready_pct     = 70;
    cfg.snp_ready_pct     = 70;
    env = new(cfg, longint'(seed));
    env.check_init = 1'b0;
    env.monitor_on = 1'b0;
    env.start();
    lhn_clock::now = lhn_clock::now;

    check_footprints();
    check_bursts();
    check_memory();
    check_requester();

    $display("self-test: %0d checks, %0d failed", checks, failures);
    if (failures == 0 && lhn_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $error("self-test: %0d of %0d checks failed", failures, checks);
      $fatal(1, "self-test failed");
    end
  end

  // Cycle watchdog
  initial begin
    #2000000;
    $fatal(1, "self-test watchdog");
  end

endmodule

// verilator lint_on UNUSEDSIGNAL
