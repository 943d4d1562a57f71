// -----------------------------------------------------------------------------
// lhn_top_fault.sv
// Port-level faults around the block, for test checks
// -----------------------------------------------------------------------------

// The fault run script renames the block in its copy of rtl/ to lhn_top_core
// and defines exactly one of the LHN_FAULT_ macros at the top of this file.
// Each fault changes what the block drives or receives at its own ports, so
// that a test can be seen to fail without a change inside the design.

module lhn_top
  import lhn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic     [NUM_REQ_PORTS-1:0] rn_hn_req_valid,
    input  lhn_req_t [NUM_REQ_PORTS-1:0] rn_hn_req,
    output logic     [NUM_REQ_PORTS-1:0] hn_rn_req_credit,

    input  logic      [NUM_REQ_PORTS-1:0] rn_hn_rsp_valid,
    input  lhn_rspi_t [NUM_REQ_PORTS-1:0] rn_hn_rsp,
    output logic      [NUM_REQ_PORTS-1:0] hn_rn_rsp_credit,

    input  logic     [NUM_REQ_PORTS-1:0] rn_hn_dat_valid,
    input  lhn_dat_t [NUM_REQ_PORTS-1:0] rn_hn_dat,
    output logic     [NUM_REQ_PORTS-1:0] hn_rn_dat_credit,

    output logic     [NUM_REQ_PORTS-1:0] hn_rn_snp_valid,
    output lhn_snp_t [NUM_REQ_PORTS-1:0] hn_rn_snp,
    input  logic     [NUM_REQ_PORTS-1:0] rn_hn_snp_ready,

    output logic      [NUM_REQ_PORTS-1:0] hn_rn_rsp_valid,
    output lhn_rspo_t [NUM_REQ_PORTS-1:0] hn_rn_rsp,
    input  logic      [NUM_REQ_PORTS-1:0] rn_hn_rsp_ready,

    output logic     [NUM_REQ_PORTS-1:0] hn_rn_dat_valid,
    output lhn_dat_t [NUM_REQ_PORTS-1:0] hn_rn_dat,
    input  logic     [NUM_REQ_PORTS-1:0] rn_hn_dat_ready,

    input  logic        io_hn_aw_valid,
    input  lhn_axi_ax_t io_hn_aw,
    output logic        hn_io_aw_ready,
    input  logic        io_hn_w_valid,
    input  lhn_axi_w_t  io_hn_w,
    output logic        hn_io_w_ready,
    output logic        hn_io_b_valid,
    output lhn_axi_b_t  hn_io_b,
    input  logic        io_hn_b_ready,
    input  logic        io_hn_ar_valid,
    input  lhn_axi_ax_t io_hn_ar,
    output logic        hn_io_ar_ready,
    output logic        hn_io_r_valid,
    output lhn_axi_r_t  hn_io_r,
    input  logic        io_hn_r_ready,

    output logic        [NUM_SLICES-1:0] hn_mem_aw_valid,
    output lhn_axi_ax_t [NUM_SLICES-1:0] hn_mem_aw,
    input  logic        [NUM_SLICES-1:0] mem_hn_aw_ready,
    output logic        [NUM_SLICES-1:0] hn_mem_w_valid,
    output lhn_axi_w_t  [NUM_SLICES-1:0] hn_mem_w,
    input  logic        [NUM_SLICES-1:0] mem_hn_w_ready,
    input  logic        [NUM_SLICES-1:0] mem_hn_b_valid,
    input  lhn_axi_b_t  [NUM_SLICES-1:0] mem_hn_b,
    output logic        [NUM_SLICES-1:0] hn_mem_b_ready,
    output logic        [NUM_SLICES-1:0] hn_mem_ar_valid,
    output lhn_axi_ax_t [NUM_SLICES-1:0] hn_mem_ar,
    input  logic        [NUM_SLICES-1:0] mem_hn_ar_ready,
    input  logic        [NUM_SLICES-1:0] mem_hn_r_valid,
    input  lhn_axi_r_t  [NUM_SLICES-1:0] mem_hn_r,
    output logic        [NUM_SLICES-1:0] hn_mem_r_ready,

    input  logic                        apb_hn_psel,
    input  logic                        apb_hn_penable,
    input  logic                        apb_hn_pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] apb_hn_paddr,
    input  logic [  APB_DATA_WIDTH-1:0] apb_hn_pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] apb_hn_pstrb,
    input  logic [                 2:0] apb_hn_pprot,
    output logic                        hn_apb_pready,
    output logic [  APB_DATA_WIDTH-1:0] hn_apb_prdata,
    output logic                        hn_apb_pslverr,

    output logic hn_irq
);

  // ===========================================================================
  // Block
  // ===========================================================================

  lhn_rspi_t   [NUM_REQ_PORTS-1:0] core_rsp_in;
  lhn_dat_t    [NUM_REQ_PORTS-1:0] core_dat_out;
  lhn_axi_r_t                      core_io_r;
  lhn_axi_w_t  [   NUM_SLICES-1:0] core_mem_w;
  logic        [   NUM_SLICES-1:0] core_mem_b_ready;
  logic        [   NUM_SLICES-1:0] core_mem_r_ready;
  logic                            core_io_ar_valid;
  lhn_axi_ax_t                     core_io_ar;
  logic                            core_io_ar_ready;
  logic        [APB_ADDR_WIDTH-1:0] core_apb_paddr;
  logic                            core_apb_pready;
  logic        [APB_DATA_WIDTH-1:0] core_apb_prdata;
  logic                            core_apb_pslverr;

  lhn_top_core u_core (
      .*,
      .rn_hn_rsp     (core_rsp_in),
      .hn_rn_dat     (core_dat_out),
      .hn_io_r       (core_io_r),
      .hn_mem_w      (core_mem_w),
      .hn_mem_b_ready(core_mem_b_ready),
      .hn_mem_r_ready(core_mem_r_ready),
      .io_hn_ar_valid(core_io_ar_valid),
      .io_hn_ar      (core_io_ar),
      .hn_io_ar_ready(core_io_ar_ready),
      .apb_hn_paddr  (core_apb_paddr),
      .hn_apb_pready (core_apb_pready),
      .hn_apb_prdata (core_apb_prdata),
      .hn_apb_pslverr(core_apb_pslverr)
  );

  // ===========================================================================
  // Snoop opcodes by port and HTID
  // ===========================================================================

  lhn_snp_opcode_e snoop_op[NUM_REQ_PORTS][2**HTID_WIDTH];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_REQ_PORTS; p++) begin
      if (hn_rn_snp_valid[p] && rn_hn_snp_ready[p]) snoop_op[p][hn_rn_snp[p].htid] <= hn_rn_snp[p].opcode;
    end
  end

  // ===========================================================================
  // Faults
  // ===========================================================================

  // Snoop answers. LHN_FAULT_SNP_STATE replaces a state that FWD_UNIQUE,
  // INV_DATA, ONCE or CLEAN does not allow before the block sees it, as a
  // home that never checks those answers would take them.
  always_comb begin
    core_rsp_in = rn_hn_rsp;
`ifdef LHN_FAULT_SNP_STATE
    for (int p = 0; p < NUM_REQ_PORTS; p++) begin
      if (rn_hn_rsp[p].opcode == RSPI_SNP_RESP) begin
        case (snoop_op[p][rn_hn_rsp[p].htid])
          SNP_FWD_UNIQUE, SNP_INV_DATA: core_rsp_in[p].new_state = CS_I;
          SNP_ONCE: begin
            if (!(rn_hn_rsp[p].new_state inside {CS_I, CS_E, CS_M, CS_O})) core_rsp_in[p].new_state = CS_O;
          end
          SNP_CLEAN: begin
            if (!(rn_hn_rsp[p].new_state inside {CS_I, CS_S, CS_E})) core_rsp_in[p].new_state = CS_O;
          end
          default: ;
        endcase
      end
    end
`endif
  end

  // Line reads whose first beat was poisoned without resp_err, by port and
  // txn_id
  logic [NUM_TXN_IDS-1:0] first_beat_poisoned[NUM_REQ_PORTS];

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_REQ_PORTS; p++) begin
      if (hn_rn_dat_valid[p] && rn_hn_dat_ready[p] && core_dat_out[p].opcode == DAT_READ) begin
        first_beat_poisoned[p][core_dat_out[p].txn_id] <= !core_dat_out[p].beat && core_dat_out[p].poison &&
                                                         !core_dat_out[p].resp_err;
      end
    end
  end

  // Line and opcode of each request by port and txn_id, and the beats of
  // each line that a read returned poisoned without resp_err
  logic        [PA_WIDTH-1:0] request_addr  [NUM_REQ_PORTS][NUM_TXN_IDS];
  lhn_opcode_e                request_opcode[NUM_REQ_PORTS][NUM_TXN_IDS];
  logic        [         1:0] poisoned_beats[logic [PA_WIDTH-1:6]];
  logic        [PA_WIDTH-1:0] read_addr     [NUM_REQ_PORTS];
  logic                       line_read     [NUM_REQ_PORTS];

  always @(posedge clk) begin
    for (int p = 0; p < NUM_REQ_PORTS; p++) begin
      if (rn_hn_req_valid[p]) begin
        request_addr[p][rn_hn_req[p].txn_id]   = rn_hn_req[p].addr;
        request_opcode[p][rn_hn_req[p].txn_id] = rn_hn_req[p].opcode;
      end
      if (hn_rn_dat_valid[p] && rn_hn_dat_ready[p] && line_read[p] && core_dat_out[p].poison &&
          !core_dat_out[p].resp_err) begin
        if (!poisoned_beats.exists(read_addr[p][PA_WIDTH-1:6])) poisoned_beats[read_addr[p][PA_WIDTH-1:6]] = '0;
        poisoned_beats[read_addr[p][PA_WIDTH-1:6]][core_dat_out[p].beat] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int p = 0; p < NUM_REQ_PORTS; p++) begin
      read_addr[p] = request_addr[p][core_dat_out[p].txn_id];
      line_read[p] = core_dat_out[p].opcode == DAT_READ &&
                     request_opcode[p][core_dat_out[p].txn_id] inside {OP_RD_SHARED, OP_RD_UNIQUE};
    end
  end

  // Requester data. LHN_FAULT_POISON_LOST clears the poison of every beat
  // that is not a failed read, as a home that drops the poison of stored
  // stand-in data would send it. LHN_FAULT_POISON_STRAY poisons the second
  // beat of a line read whose first beat was poisoned without resp_err, as a
  // home that spread the poison of one word in error over the line would.
  // LHN_FAULT_POISON_STICKY poisons every later line read of a beat once
  // returned poisoned without resp_err, as a home that kept a word's poison
  // through a write of the whole word would.
  always_comb begin
    hn_rn_dat = core_dat_out;
`ifdef LHN_FAULT_POISON_LOST
    for (int p = 0; p < NUM_REQ_PORTS; p++) begin
      if (!core_dat_out[p].resp_err) hn_rn_dat[p].poison = 1'b0;
    end
`endif
`ifdef LHN_FAULT_POISON_STICKY
    for (int p = 0; p < NUM_REQ_PORTS; p++) begin
      if (line_read[p] && !core_dat_out[p].resp_err && poisoned_beats.exists(read_addr[p][PA_WIDTH-1:6])) begin
        if (poisoned_beats[read_addr[p][PA_WIDTH-1:6]][core_dat_out[p].beat]) hn_rn_dat[p].poison = 1'b1;
      end
    end
`endif
`ifdef LHN_FAULT_POISON_STRAY
    for (int p = 0; p < NUM_REQ_PORTS; p++) begin
      if (core_dat_out[p].opcode == DAT_READ && core_dat_out[p].beat && !core_dat_out[p].resp_err &&
          first_beat_poisoned[p][core_dat_out[p].txn_id] == 1'b1) begin
        hn_rn_dat[p].poison = 1'b1;
      end
    end
`endif
  end

  // Memory writes. LHN_FAULT_STAND_IN_DATA sets bit 0 of every all-zero
  // write beat, as a home whose stand-in for missing owner data is not zero
  // would write it.
  always_comb begin
    hn_mem_w = core_mem_w;
`ifdef LHN_FAULT_STAND_IN_DATA
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (core_mem_w[s].data == '0) hn_mem_w[s].data[0] = 1'b1;
    end
`endif
  end

  // I/O read data. LHN_FAULT_IO_STALE returns, for a beat address read
  // before, the data of its first read, as a home that served I/O reads
  // from a stale copy would. Bursts are taken as INCR with 32-byte beats.
  // LHN_FAULT_IO_BYTE inverts bit 0 of the highest nonzero byte of every R
  // beat, as a home that corrupted one byte of its read data would.
  logic [AXI_ADDR_WIDTH-1:0] read_addr_q[int][$];
  int                        read_beat  [int];
  logic [AXI_DATA_WIDTH-1:0] first_data [logic [AXI_ADDR_WIDTH-1:0]];
  logic [AXI_ADDR_WIDTH-1:0] beat_addr;

  always_comb begin
    hn_io_r   = core_io_r;
    beat_addr = '0;
    if (read_addr_q.exists(int'(core_io_r.id)) && read_addr_q[int'(core_io_r.id)].size() > 0) begin
      beat_addr = (read_addr_q[int'(core_io_r.id)][0] & ~AXI_ADDR_WIDTH'(31)) +
                  AXI_ADDR_WIDTH'(32 * (read_beat.exists(int'(core_io_r.id)) ? read_beat[int'(core_io_r.id)] : 0));
    end
`ifdef LHN_FAULT_IO_STALE
    if (hn_io_r_valid && first_data.exists(beat_addr)) hn_io_r.data = first_data[beat_addr];
`endif
`ifdef LHN_FAULT_IO_BYTE
    if (hn_io_r_valid) begin
      for (int lane = AXI_DATA_WIDTH / 8 - 1; lane >= 0; lane--) begin
        if (hn_io_r.data[lane*8+:8] != '0) begin
          hn_io_r.data[lane*8] = ~hn_io_r.data[lane*8];
          break;
        end
      end
    end
`endif
  end

  always @(posedge clk) begin
    if (io_hn_ar_valid && hn_io_ar_ready) read_addr_q[int'(io_hn_ar.id)].push_back(io_hn_ar.addr);
    if (hn_io_r_valid && io_hn_r_ready) begin
      if (!first_data.exists(beat_addr)) first_data[beat_addr] = core_io_r.data;
      if (core_io_r.last) begin
        void'(read_addr_q[int'(core_io_r.id)].pop_front());
        read_beat[int'(core_io_r.id)] = 0;
      end else begin
        read_beat[int'(core_io_r.id)] = (read_beat.exists(int'(core_io_r.id)) ? read_beat[int'(core_io_r.id)] : 0) + 1;
      end
    end
  end

  // Memory ready during initialization. LHN_FAULT_READY_IN_INIT drives BREADY
  // and RREADY of every memory master high for the first 64 cycles after
  // rst_n rises, while the slices are still initializing.
`ifdef LHN_FAULT_READY_IN_INIT
  logic [6:0] cycles_out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycles_out_of_reset <= '0;
    else if (!cycles_out_of_reset[6]) cycles_out_of_reset <= cycles_out_of_reset + 7'd1;
  end

  assign hn_mem_b_ready = core_mem_b_ready | {NUM_SLICES{rst_n && !cycles_out_of_reset[6]}};
  assign hn_mem_r_ready = core_mem_r_ready | {NUM_SLICES{rst_n && !cycles_out_of_reset[6]}};
`else
  assign hn_mem_b_ready = core_mem_b_ready;
  assign hn_mem_r_ready = core_mem_r_ready;
`endif

  // I/O read addresses. LHN_FAULT_AR_EXTRA keeps ARREADY high for one cycle
  // after the block drops it and holds the read taken then in a skid entry,
  // so that the port takes one read more than the block holds.
`ifdef LHN_FAULT_AR_EXTRA
  logic        core_ar_ready_q;
  logic        ar_skid_valid_q;
  lhn_axi_ax_t ar_skid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      core_ar_ready_q <= 1'b0;
      ar_skid_valid_q <= 1'b0;
      ar_skid_q       <= '0;
    end else begin
      core_ar_ready_q <= core_io_ar_ready;
      if (ar_skid_valid_q) begin
        if (core_io_ar_ready) ar_skid_valid_q <= 1'b0;
      end else if (io_hn_ar_valid && hn_io_ar_ready && !core_io_ar_ready) begin
        ar_skid_valid_q <= 1'b1;
        ar_skid_q       <= io_hn_ar;
      end
    end
  end

  assign core_io_ar_valid = ar_skid_valid_q || io_hn_ar_valid;
  assign core_io_ar       = ar_skid_valid_q ? ar_skid_q : io_hn_ar;
  assign hn_io_ar_ready   = !ar_skid_valid_q && (core_io_ar_ready || core_ar_ready_q);
`else
  assign core_io_ar_valid = io_hn_ar_valid;
  assign core_io_ar       = io_hn_ar;
  assign hn_io_ar_ready   = core_io_ar_ready;
`endif

  // APB address. LHN_FAULT_APB_ALIAS drops address bit 11, so that the upper
  // half of the space aliases the registers.
`ifdef LHN_FAULT_APB_ALIAS
  assign core_apb_paddr = {1'b0, apb_hn_paddr[APB_ADDR_WIDTH-2:0]};
`else
  assign core_apb_paddr = apb_hn_paddr;
`endif

  // APB ready. LHN_FAULT_APB_WAIT takes the block's answer into a register
  // and gives it one cycle later, which adds one wait state to every access.
  logic [APB_DATA_WIDTH-1:0] apb_prdata;
  logic                      apb_pslverr;

`ifdef LHN_FAULT_APB_WAIT
  logic                      apb_answer_q;
  logic [APB_DATA_WIDTH-1:0] apb_prdata_q;
  logic                      apb_pslverr_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_answer_q  <= 1'b0;
      apb_prdata_q  <= '0;
      apb_pslverr_q <= 1'b0;
    end else begin
      apb_answer_q  <= apb_hn_psel && apb_hn_penable && core_apb_pready && !apb_answer_q;
      apb_prdata_q  <= core_apb_prdata;
      apb_pslverr_q <= core_apb_pslverr;
    end
  end

  assign hn_apb_pready = apb_answer_q;
  assign apb_prdata    = apb_prdata_q;
  assign apb_pslverr   = apb_pslverr_q;
`else
  assign hn_apb_pready = core_apb_pready;
  assign apb_prdata    = core_apb_prdata;
  assign apb_pslverr   = core_apb_pslverr;
`endif

  // Maintenance status. LHN_FAULT_MAINT_REFUSED reads REFUSED as 0 and takes
  // MAINT_LIM_HI writes without an error. LHN_FAULT_MAINT_SLOW shows every
  // slice busy for 400 cycles after an accepted START, as a slow walk would.
`ifdef LHN_FAULT_MAINT_SLOW
  logic       apb_done;
  logic [8:0] maint_hold;

  assign apb_done = apb_hn_psel && apb_hn_penable && hn_apb_pready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) maint_hold <= '0;
    else if (apb_done && apb_hn_pwrite && apb_hn_paddr == 12'h030 && apb_hn_pwdata[4] && !hn_apb_pslverr) begin
      maint_hold <= 9'd400;
    end else if (maint_hold != 0) begin
      maint_hold <= maint_hold - 9'd1;
    end
  end
`endif

  // IRQ_ENABLE. LHN_FAULT_APB_FIELDS keeps bit 31 of the last IRQ_ENABLE
  // write and reads it back, as a register that stores a field not listed.
`ifdef LHN_FAULT_APB_FIELDS
  logic enable_bit_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) enable_bit_q <= 1'b0;
    else if (apb_hn_psel && apb_hn_penable && hn_apb_pready && apb_hn_pwrite && apb_hn_paddr == 12'h014) begin
      enable_bit_q <= apb_hn_pwdata[31];
    end
  end
`endif

  always_comb begin
    hn_apb_prdata  = apb_prdata;
    hn_apb_pslverr = apb_pslverr;
`ifdef LHN_FAULT_APB_FIELDS
    if (!apb_hn_pwrite && apb_hn_paddr == 12'h014) hn_apb_prdata[31] = enable_bit_q;
`endif
`ifdef LHN_FAULT_MAINT_REFUSED
    if (!apb_hn_pwrite && apb_hn_paddr == 12'h034) hn_apb_prdata[2] = 1'b0;
    if (apb_hn_pwrite && apb_hn_paddr == 12'h044) hn_apb_pslverr = 1'b0;
`endif
`ifdef LHN_FAULT_MAINT_SLOW
    if (!apb_hn_pwrite && apb_hn_paddr == 12'h034 && maint_hold != 0) begin
      hn_apb_prdata[0]    = 1'b1;
      hn_apb_prdata[1]    = 1'b0;
      hn_apb_prdata[7:4]  = 4'hF;
      hn_apb_prdata[11:8] = 4'h0;
    end
`endif
  end

endmodule
