// -----------------------------------------------------------------------------
// lhn_cfg_ras.sv
// APB registers, error logging, injection and maintenance control
// -----------------------------------------------------------------------------

module lhn_cfg_ras
  import lhn_pkg::*;
#(
    parameter int EVENT_COUNT_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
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

    // Slices
    output lhn_slice_cfg_t    [NUM_SLICES-1:0]                        cfg_slc_cfg,
    input  lhn_slice_status_t [NUM_SLICES-1:0]                        slc_cfg_status,
    input  lhn_ras_event_t    [NUM_SLICES-1:0][SLICE_EVT_SOURCES-1:0] slc_cfg_event,

    // Ports
    output logic                                                  cfg_port_init_done,
    input  lhn_ras_event_t [NUM_PORTS-1:0]                        port_cfg_event,
    input  logic           [NUM_PORTS-1:0][EVENT_COUNT_WIDTH-1:0] port_cfg_event_count,

    // Interrupt
    output logic hn_irq
);

  // ---------------------------------------------------------------------------
  // Register map
  // ---------------------------------------------------------------------------

  localparam int StatusBits = NUM_ERR_CLASSES + 1;
  localparam int MaintDoneBit = NUM_ERR_CLASSES;
  localparam int CounterWidth = 32;
  localparam int SliceRecords = NUM_SLICES * SLICE_EVT_SOURCES;
  localparam int RecordEventsMax = 1 << RAS_EXTRA_WIDTH;
  localparam int PortEventsMax = (1 << EVENT_COUNT_WIDTH) - 1;
  localparam int ClassIncrWidth = $clog2(
      SliceRecords * RecordEventsMax + NUM_PORTS * PortEventsMax + 1
  );
  localparam int PortIncrWidth = $clog2(SliceRecords * RecordEventsMax + PortEventsMax + 1);

  localparam logic [StatusBits-1:0] IrqEnableReset = StatusBits'((1 << ERR_SF_UNCORR)
                                                               | (1 << ERR_TAG_UNCORR));

  localparam logic [APB_DATA_WIDTH-1:0] BuildValue = {
    8'h00, 8'(NUM_ENTRIES), 8'(NUM_PORTS), 8'(NUM_SLICES)
  };

  // Array regions, by the address bits above the index
  localparam logic [APB_ADDR_WIDTH-1:6] ErrCountRegion = REG_ERR_COUNT[APB_ADDR_WIDTH-1:6];
  localparam logic [APB_ADDR_WIDTH-1:7] ProtoCountRegion = REG_PROTO_COUNT[APB_ADDR_WIDTH-1:7];
  localparam logic [APB_ADDR_WIDTH-1:8] CaptureRegion = REG_CAPTURE[APB_ADDR_WIDTH-1:8];

  localparam int InjArmBit = 0;
  localparam int InjArrayLsb = 1;
  localparam int InjDoubleBit = 3;
  localparam int InjMaskLsb = 4;
  localparam int InjPendingLsb = 8;
  localparam int MaintStartBit = 4;
  localparam int MaintRefusedBit = 2;
  localparam int MaintProgressLsb = 12;
  localparam int ProgressWidth = SLC_SET_WIDTH + 3;
  localparam logic [1:0] InjArrayReserved = 2'd3;
  localparam logic [1:0] MaintOpReserved = 2'd3;

  // ---------------------------------------------------------------------------
  // Signals
  // ---------------------------------------------------------------------------

  // APB
  logic                                                                    apb_setup;
  logic                                                                    apb_access;
  logic                                                                    apb_write;
  logic           [                APB_ADDR_WIDTH-1:0]                     apb_addr;
  logic           [                APB_DATA_WIDTH-1:0]                     apb_wdata;
  logic                                                                    addr_mapped;
  logic                                                                    write_refused;
  logic           [                APB_DATA_WIDTH-1:0]                     read_data;
  logic                                                                    rdata_en;
  logic           [                APB_DATA_WIDTH-1:0]                     rdata_q;
  logic                                                                    slverr_q;
  logic                                                                    pready_q;
  logic                                                                    apb_done;
  logic                                                                    write_en;
  logic                                                                    unused_apb;

  // Decoded write strobes
  logic                                                                    write_ctrl;
  logic                                                                    write_err_status;
  logic                                                                    write_irq_enable;
  logic                                                                    write_inj_ctrl;
  logic                                                                    write_maint_ctrl;
  logic                                                                    write_base_lo;
  logic                                                                    write_base_hi;
  logic                                                                    write_lim_lo;
  logic                                                                    write_lim_hi;
  logic           [               NUM_ERR_CLASSES-1:0]                     write_err_count;
  logic           [                     NUM_PORTS-1:0]                     write_proto_count;

  // Control and status
  logic                                                                    irq_en_q;
  logic           [                    StatusBits-1:0]                     status_q;
  logic           [                    StatusBits-1:0]                     status_set;
  logic           [                    StatusBits-1:0]                     status_clear;
  logic           [                    StatusBits-1:0]                     irq_enable_q;
  logic                                                                    irq_q;
  logic           [                    NUM_SLICES-1:0]                     init_done_q;
  logic                                                                    all_init_done_q;

  // Injection
  logic           [                               1:0]                     inj_array_q;
  logic                                                                    inj_double_q;
  logic           [                    NUM_SLICES-1:0]                     inj_mask_q;
  logic           [                    NUM_SLICES-1:0]                     inj_pending_q;
  logic           [                    NUM_SLICES-1:0]                     inj_done_q;
  logic                                                                    inj_load_q;
  logic                                                                    inj_load_late_q;
  logic                                                                    inj_done_stale;

  // Maintenance
  logic           [                               1:0]                     maint_op_q;
  logic                                                                    maint_start;
  logic                                                                    maint_start_q;
  logic                                                                    maint_guard_q;
  logic           [                    NUM_SLICES-1:0]                     maint_busy_q;
  logic           [                    NUM_SLICES-1:0]                     maint_done_q;
  logic           [                    NUM_SLICES-1:0]                     slice_busy_q;
  logic           [                    NUM_SLICES-1:0]                     slice_done_q;
  logic           [                    NUM_SLICES-1:0]                     slice_finish;
  logic                                                                    all_done_q;
  logic                                                                    maint_busy;
  logic                                                                    busy_start_q;
  logic                                                                    maint_refused_q;
  logic           [                    NUM_SLICES-1:0][   SLC_SET_WIDTH:0] maint_walked_q;
  logic           [                 ProgressWidth-1:0]                     maint_progress;
  logic           [APB_DATA_WIDTH-1:LINE_OFFSET_WIDTH]                     base_lo_q;
  logic           [       PA_WIDTH-APB_DATA_WIDTH-1:0]                     base_hi_q;
  logic           [APB_DATA_WIDTH-1:LINE_OFFSET_WIDTH]                     lim_lo_q;
  logic           [       PA_WIDTH-APB_DATA_WIDTH-1:0]                     lim_hi_q;

  // Events
  logic           [               NUM_ERR_CLASSES-1:0][ClassIncrWidth-1:0] class_incr;
  logic           [               NUM_ERR_CLASSES-1:0]                     class_hit;
  lhn_ras_event_t [               NUM_ERR_CLASSES-1:0]                     class_first;
  logic           [                     NUM_PORTS-1:0][ PortIncrWidth-1:0] port_incr;
  logic           [               NUM_ERR_CLASSES-1:0][  CounterWidth-1:0] err_count_q;
  logic           [                     NUM_PORTS-1:0][  CounterWidth-1:0] proto_count_q;
  lhn_ras_event_t [               NUM_ERR_CLASSES-1:0]                     capture_q;
  lhn_ras_event_t [               NUM_ERR_CLASSES-1:0]                     capture_d;
  logic           [               NUM_ERR_CLASSES-1:0]                     capture_en;

  // ---------------------------------------------------------------------------
  // APB access
  // ---------------------------------------------------------------------------

  // Decode and read data are taken in the setup phase and held in flops for
  // the access phase, so the outputs leave the block from flops. A setup
  // phase that fell while the block was still in reset is decoded in its
  // access phase instead, which then takes one wait state.
  assign apb_setup  = apb_hn_psel && !apb_hn_penable;
  assign apb_access = apb_hn_psel && apb_hn_penable;
  assign apb_write  = apb_hn_pwrite;
  assign apb_addr   = apb_hn_paddr;
  assign apb_wdata  = apb_hn_pwdata;
  assign unused_apb = ^{apb_hn_pstrb, apb_hn_pprot};

  always_comb begin
    addr_mapped = 1'b0;
    if (apb_addr[1:0] == '0) begin
      case (apb_addr)
        REG_ID, REG_BUILD, REG_CTRL, REG_INIT_STATUS, REG_ERR_STATUS, REG_IRQ_ENABLE,
        REG_IRQ_STATUS, REG_INJ_CTRL, REG_MAINT_CTRL, REG_MAINT_STATUS, REG_MAINT_BASE_LO,
        REG_MAINT_BASE_HI, REG_MAINT_LIM_LO, REG_MAINT_LIM_HI: begin
          addr_mapped = 1'b1;
        end
        default: begin
          if (apb_addr[APB_ADDR_WIDTH-1:6] == ErrCountRegion) begin
            addr_mapped = apb_addr[5:2] < 4'(NUM_ERR_CLASSES);
          end else if (apb_addr[APB_ADDR_WIDTH-1:7] == ProtoCountRegion) begin
            addr_mapped = apb_addr[6:2] < 5'(NUM_PORTS);
          end else if (apb_addr[APB_ADDR_WIDTH-1:8] == CaptureRegion) begin
            addr_mapped = apb_addr[7:4] < 4'(NUM_ERR_CLASSES);
          end
        end
      endcase
    end
  end

  always_comb begin
    write_refused = 1'b0;
    if (apb_write) begin
      case (apb_addr)
        REG_INJ_CTRL: begin
          write_refused = apb_wdata[InjArmBit] && (apb_wdata[InjArrayLsb+:2] == InjArrayReserved);
        end
        REG_MAINT_CTRL: begin
          write_refused = maint_busy
                        || (apb_wdata[MaintStartBit]
                            && ((apb_wdata[1:0] == MaintOpReserved) || !(&init_done_q)));
        end
        REG_MAINT_BASE_LO, REG_MAINT_BASE_HI, REG_MAINT_LIM_LO, REG_MAINT_LIM_HI: begin
          write_refused = maint_busy;
        end
        default: begin
        end
      endcase
    end
  end

  always_comb begin
    logic [3:0] class_index;
    logic [4:0] port_index;
    read_data   = '0;
    class_index = apb_addr[7:4];
    port_index  = apb_addr[6:2];
    case (apb_addr)
      REG_ID:            read_data = LHN_ID_VALUE;
      REG_BUILD:         read_data = BuildValue;
      REG_CTRL:          read_data = APB_DATA_WIDTH'(irq_en_q);
      REG_INIT_STATUS:   read_data = APB_DATA_WIDTH'(init_done_q);
      REG_ERR_STATUS:    read_data = APB_DATA_WIDTH'(status_q);
      REG_IRQ_ENABLE:    read_data = APB_DATA_WIDTH'(irq_enable_q);
      REG_IRQ_STATUS:    read_data = APB_DATA_WIDTH'(status_q & irq_enable_q);
      REG_INJ_CTRL: begin
        read_data[InjArmBit]                 = |inj_pending_q;
        read_data[InjArrayLsb+:2]            = inj_array_q;
        read_data[InjDoubleBit]              = inj_double_q;
        read_data[InjMaskLsb+:NUM_SLICES]    = inj_mask_q;
        read_data[InjPendingLsb+:NUM_SLICES] = inj_pending_q;
      end
      REG_MAINT_CTRL:    read_data = APB_DATA_WIDTH'(maint_op_q);
      REG_MAINT_STATUS: begin
        read_data[0]                               = maint_busy;
        read_data[1]                               = all_done_q;
        read_data[MaintRefusedBit]                 = maint_refused_q;
        read_data[4+:NUM_SLICES]                   = slice_busy_q;
        read_data[8+:NUM_SLICES]                   = slice_done_q;
        read_data[MaintProgressLsb+:ProgressWidth] = maint_progress;
      end
      REG_MAINT_BASE_LO: read_data = {base_lo_q, LINE_OFFSET_WIDTH'(0)};
      REG_MAINT_BASE_HI: read_data = APB_DATA_WIDTH'(base_hi_q);
      REG_MAINT_LIM_LO:  read_data = {lim_lo_q, LINE_OFFSET_WIDTH'(0)};
      REG_MAINT_LIM_HI:  read_data = APB_DATA_WIDTH'(lim_hi_q);
      default: begin
        // Indexes past the last class or port read zero; the address is refused anyway
        if (apb_addr[APB_ADDR_WIDTH-1:6] == ErrCountRegion) begin
          if (apb_addr[5:2] < 4'(NUM_ERR_CLASSES)) begin
            read_data = err_count_q[apb_addr[5:2]];
          end
        end else if (apb_addr[APB_ADDR_WIDTH-1:7] == ProtoCountRegion) begin
          if (port_index < 5'(NUM_PORTS)) begin
            read_data = proto_count_q[port_index];
          end
        end else if (class_index < 4'(NUM_ERR_CLASSES)) begin
          case (apb_addr[3:2])
            REG_CAPTURE_ADDR_LO[3:2]: begin
              read_data = capture_q[class_index].addr[APB_DATA_WIDTH-1:0];
            end
            REG_CAPTURE_ADDR_HI[3:2]: begin
              read_data = APB_DATA_WIDTH'(capture_q[class_index].addr[PA_WIDTH-1:APB_DATA_WIDTH]);
            end
            REG_CAPTURE_LOC[3:2]: begin
              read_data[10:0]  = capture_q[class_index].set;
              read_data[15:12] = capture_q[class_index].way;
              read_data[17:16] = capture_q[class_index].slice;
              read_data[24:20] = capture_q[class_index].port;
            end
            default: begin
              read_data[7:0]  = capture_q[class_index].syndrome;
              read_data[11:8] = capture_q[class_index].opcode;
              read_data[31]   = status_q[class_index];
            end
          endcase
        end
      end
    endcase
  end

  assign rdata_en = apb_setup || (apb_access && !pready_q);
  assign apb_done = apb_access && pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else if (rdata_en) begin
      rdata_q  <= (addr_mapped && !write_refused && !apb_write) ? read_data : '0;
      slverr_q <= !addr_mapped || write_refused;
    end
  end

  // PREADY is low in reset, so no transfer completes before the block can take it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
    end else if (rdata_en || apb_done) begin
      pready_q <= rdata_en;
    end
  end

  assign hn_apb_pready    = pready_q;
  assign hn_apb_prdata    = rdata_q;
  assign hn_apb_pslverr   = slverr_q;

  // ---------------------------------------------------------------------------
  // Write strobes
  // ---------------------------------------------------------------------------

  assign write_en         = apb_done && apb_write && !slverr_q;

  assign write_ctrl       = write_en && (apb_addr == REG_CTRL);
  assign write_err_status = write_en && (apb_addr == REG_ERR_STATUS);
  assign write_irq_enable = write_en && (apb_addr == REG_IRQ_ENABLE);
  assign write_inj_ctrl   = write_en && (apb_addr == REG_INJ_CTRL);
  assign write_maint_ctrl = write_en && (apb_addr == REG_MAINT_CTRL);
  assign write_base_lo    = write_en && (apb_addr == REG_MAINT_BASE_LO);
  assign write_base_hi    = write_en && (apb_addr == REG_MAINT_BASE_HI);
  assign write_lim_lo     = write_en && (apb_addr == REG_MAINT_LIM_LO);
  assign write_lim_hi     = write_en && (apb_addr == REG_MAINT_LIM_HI);

  always_comb begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      write_err_count[class_index] = write_en
          && (apb_addr == (REG_ERR_COUNT + APB_ADDR_WIDTH'(4 * class_index)));
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      write_proto_count[port] = write_en
          && (apb_addr == (REG_PROTO_COUNT + APB_ADDR_WIDTH'(4 * port)));
    end
  end

  // ---------------------------------------------------------------------------
  // Control registers
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_en_q     <= 1'b1;
      irq_enable_q <= IrqEnableReset;
      base_lo_q    <= '0;
      base_hi_q    <= '0;
      lim_lo_q     <= '0;
      lim_hi_q     <= '0;
    end else begin
      if (write_ctrl) begin
        irq_en_q <= apb_wdata[0];
      end
      if (write_irq_enable) begin
        irq_enable_q <= apb_wdata[StatusBits-1:0];
      end
      if (write_base_lo) begin
        base_lo_q <= apb_wdata[APB_DATA_WIDTH-1:LINE_OFFSET_WIDTH];
      end
      if (write_base_hi) begin
        base_hi_q <= apb_wdata[PA_WIDTH-APB_DATA_WIDTH-1:0];
      end
      if (write_lim_lo) begin
        lim_lo_q <= apb_wdata[APB_DATA_WIDTH-1:LINE_OFFSET_WIDTH];
      end
      if (write_lim_hi) begin
        lim_hi_q <= apb_wdata[PA_WIDTH-APB_DATA_WIDTH-1:0];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Slice status
  // ---------------------------------------------------------------------------

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q     <= '0;
      all_init_done_q <= 1'b0;
      inj_done_q      <= '0;
      maint_busy_q    <= '0;
      maint_done_q    <= '0;
      maint_walked_q  <= '0;
    end else begin
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        init_done_q[slice] <= slc_cfg_status[slice].init_done;
        inj_done_q[slice] <= slc_cfg_status[slice].inj_done;
        maint_busy_q[slice] <= slc_cfg_status[slice].maint_busy;
        maint_done_q[slice] <= slc_cfg_status[slice].maint_done;
        maint_walked_q[slice] <= slc_cfg_status[slice].maint_walked;
      end
      all_init_done_q <= &init_done_q;
    end
  end

  assign cfg_port_init_done = all_init_done_q;

  // ---------------------------------------------------------------------------
  // Error injection
  // ---------------------------------------------------------------------------

  // A done reaches this block two cycles after its injection, so one seen in
  // the two cycles after an arming belongs to an injection of the arming before.
  // It is dropped, and the slices start the new arming on inj_load.
  assign inj_done_stale = inj_load_q || inj_load_late_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inj_array_q     <= '0;
      inj_double_q    <= 1'b0;
      inj_mask_q      <= '0;
      inj_pending_q   <= '0;
      inj_load_q      <= 1'b0;
      inj_load_late_q <= 1'b0;
    end else begin
      inj_load_q      <= write_inj_ctrl && apb_wdata[InjArmBit];
      inj_load_late_q <= inj_load_q;
      if (write_inj_ctrl) begin
        inj_array_q   <= apb_wdata[InjArrayLsb+:2];
        inj_double_q  <= apb_wdata[InjDoubleBit];
        inj_mask_q    <= apb_wdata[InjMaskLsb+:NUM_SLICES];
        inj_pending_q <= apb_wdata[InjArmBit] ? apb_wdata[InjMaskLsb+:NUM_SLICES] : '0;
      end else if (!inj_done_stale) begin
        inj_pending_q <= inj_pending_q & ~inj_done_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Maintenance
  // ---------------------------------------------------------------------------

  assign maint_start = write_maint_ctrl && apb_wdata[MaintStartBit];
  assign maint_busy  = |slice_busy_q;

  // A start refused because a walk runs sets REFUSED, which the next accepted
  // start clears. The cause is taken in the setup phase, like the error.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_start_q    <= 1'b0;
      maint_refused_q <= 1'b0;
    end else begin
      if (rdata_en) begin
        busy_start_q <= apb_write && (apb_addr == REG_MAINT_CTRL) && apb_wdata[MaintStartBit] &&
                        maint_busy;
      end
      if (maint_start) begin
        maint_refused_q <= 1'b0;
      end else if (apb_access && apb_write && busy_start_q) begin
        maint_refused_q <= 1'b1;
      end
    end
  end

  // Set indices walked, summed over the slices. The counts still seen during
  // the two cycles after a start are the old walk's, so they read as zero.
  always_comb begin
    maint_progress = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      maint_progress = maint_progress + ProgressWidth'(maint_walked_q[slice]);
    end
    if (maint_start_q || maint_guard_q) begin
      maint_progress = '0;
    end
  end

  // The slice status is seen two cycles after the start pulse reaches the
  // slices, so it is ignored for those two cycles
  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      slice_finish[slice] = slice_busy_q[slice] && !maint_start_q && !maint_guard_q
                          && maint_done_q[slice] && !maint_busy_q[slice];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      maint_op_q    <= '0;
      maint_start_q <= 1'b0;
      maint_guard_q <= 1'b0;
      slice_busy_q  <= '0;
      slice_done_q  <= '0;
      all_done_q    <= 1'b0;
    end else begin
      maint_start_q <= maint_start;
      maint_guard_q <= maint_start_q;
      if (write_maint_ctrl) begin
        maint_op_q <= apb_wdata[1:0];
      end
      if (maint_start) begin
        slice_busy_q <= '1;
        slice_done_q <= '0;
      end else begin
        slice_busy_q <= slice_busy_q & ~slice_finish;
        slice_done_q <= slice_done_q | slice_finish;
      end
      all_done_q <= maint_start ? 1'b0 : &(slice_done_q | slice_finish);
    end
  end

  always_comb begin
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      cfg_slc_cfg[slice].inj_arm     = inj_pending_q[slice];
      cfg_slc_cfg[slice].inj_array   = lhn_inj_array_e'(inj_array_q);
      cfg_slc_cfg[slice].inj_double  = inj_double_q;
      cfg_slc_cfg[slice].inj_load    = inj_load_q;
      cfg_slc_cfg[slice].maint_start = maint_start_q;
      cfg_slc_cfg[slice].maint_op    = lhn_maint_op_e'(maint_op_q);
      cfg_slc_cfg[slice].maint_base  = {base_hi_q, base_lo_q};
      cfg_slc_cfg[slice].maint_limit = {lim_hi_q, lim_lo_q};
    end
  end

  // ---------------------------------------------------------------------------
  // Error status, counters and capture
  // ---------------------------------------------------------------------------

  lhn_cfg_event_merge #(
      .EVENT_COUNT_WIDTH(EVENT_COUNT_WIDTH)
  ) u_merge (
      .clk                 (clk),
      .rst_n               (rst_n),
      .slc_cfg_event       (slc_cfg_event),
      .port_cfg_event      (port_cfg_event),
      .port_cfg_event_count(port_cfg_event_count),
      .class_incr          (class_incr),
      .class_hit           (class_hit),
      .class_first         (class_first),
      .port_incr           (port_incr)
  );

  // An event in the cycle of a clearing write keeps the bit set and is captured
  always_comb begin
    status_set = '0;
    status_set[NUM_ERR_CLASSES-1:0] = class_hit;
    status_set[MaintDoneBit] = !all_done_q && (&(slice_done_q | slice_finish)) && !maint_start;
  end
  assign status_clear = write_err_status ? apb_wdata[StatusBits-1:0] : '0;

  always_comb begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      capture_en[class_index] = class_hit[class_index]
                              && (!status_q[class_index] || status_clear[class_index]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
      irq_q    <= 1'b0;
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
      irq_q    <= irq_en_q && ((status_q & irq_enable_q) != '0);
    end
  end

  // Each class keeps only the fields that it defines
  always_comb begin
    for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
      capture_d[class_index] = class_first[class_index];
      case (lhn_err_class_e'(class_index))
        ERR_MEM_READ, ERR_PROTOCOL: begin
          capture_d[class_index].set = '0;
          capture_d[class_index].way = '0;
        end
        ERR_MEM_WRITE: begin
          capture_d[class_index].set    = '0;
          capture_d[class_index].way    = '0;
          capture_d[class_index].port   = '0;
          capture_d[class_index].opcode = lhn_opcode_e'('0);
        end
        ERR_POISON_WR: begin
          capture_d[class_index].syndrome = '0;
          capture_d[class_index].set      = '0;
          capture_d[class_index].way      = '0;
          capture_d[class_index].port     = '0;
          capture_d[class_index].opcode   = lhn_opcode_e'('0);
        end
        default: begin
        end
      endcase
    end
  end

  // Clearing the status bit also clears the captured fields
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      capture_q <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
        if (capture_en[class_index]) begin
          capture_q[class_index] <= capture_d[class_index];
        end else if (status_clear[class_index]) begin
          capture_q[class_index] <= '0;
        end
      end
    end
  end

  // Counters saturate, and a clearing write counts the events of its own cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_count_q   <= '0;
      proto_count_q <= '0;
    end else begin
      for (int class_index = 0; class_index < NUM_ERR_CLASSES; class_index++) begin
        logic [CounterWidth:0] sum;
        sum = (write_err_count[class_index] ? '0 : {1'b0, err_count_q[class_index]})
            + (CounterWidth + 1)'(class_incr[class_index]);
        if (write_err_count[class_index] || (class_incr[class_index] != '0)) begin
          err_count_q[class_index] <= sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
        end
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        logic [CounterWidth:0] sum;
        sum = (write_proto_count[port] ? '0 : {1'b0, proto_count_q[port]})
            + (CounterWidth + 1)'(port_incr[port]);
        if (write_proto_count[port] || (port_incr[port] != '0)) begin
          proto_count_q[port] <= sum[CounterWidth] ? '1 : sum[CounterWidth-1:0];
        end
      end
    end
  end

  assign hn_irq = irq_q;

endmodule
