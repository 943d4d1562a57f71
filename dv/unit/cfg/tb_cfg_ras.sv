// -----------------------------------------------------------------------------
// tb_cfg_ras.sv
// Register map, error logging and maintenance control test
// -----------------------------------------------------------------------------

// Model tasks take whole records and read only the fields they need
/* verilator lint_off UNUSEDSIGNAL */

module tb_cfg_ras;
  import lhn_pkg::*;

  localparam int WatchdogCycles = 200000;

  // Arming age that opens no done window
  localparam int InjNoWindow = 3;

  // Register offsets and reset values, as the register map gives them
  localparam logic [11:0] AddrId = 12'h000;
  localparam logic [11:0] AddrBuild = 12'h004;
  localparam logic [11:0] AddrCtrl = 12'h008;
  localparam logic [11:0] AddrInitStatus = 12'h00C;
  localparam logic [11:0] AddrErrStatus = 12'h010;
  localparam logic [11:0] AddrIrqEnable = 12'h014;
  localparam logic [11:0] AddrIrqStatus = 12'h018;
  localparam logic [11:0] AddrInjCtrl = 12'h020;
  localparam logic [11:0] AddrMaintCtrl = 12'h030;
  localparam logic [11:0] AddrMaintStatus = 12'h034;
  localparam logic [11:0] AddrBaseLo = 12'h038;
  localparam logic [11:0] AddrBaseHi = 12'h03C;
  localparam logic [11:0] AddrLimLo = 12'h040;
  localparam logic [11:0] AddrLimHi = 12'h044;
  localparam logic [11:0] AddrErrCount = 12'h080;
  localparam logic [11:0] AddrProtoCount = 12'h100;
  localparam logic [11:0] AddrCapture = 12'h200;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                                                      clk;
  logic                                                      rst_n;
  logic                                                      psel;
  logic                                                      penable;
  logic                                                      pwrite;
  logic              [          11:0]                        paddr;
  logic              [          31:0]                        pwdata;
  logic                                                      pready;
  logic              [          31:0]                        prdata;
  logic                                                      pslverr;
  lhn_slice_cfg_t    [NUM_SLICES-1:0]                        slice_cfg;
  lhn_slice_status_t [NUM_SLICES-1:0]                        slice_status;
  lhn_ras_event_t    [NUM_SLICES-1:0][SLICE_EVT_SOURCES-1:0] slice_event;
  lhn_ras_event_t    [ NUM_PORTS-1:0]                        port_event;
  logic              [ NUM_PORTS-1:0][                  1:0] port_event_count;
  logic                                                      init_done;
  logic                                                      irq;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  lhn_cfg_ras u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_hn_psel         (psel),
      .apb_hn_penable      (penable),
      .apb_hn_pwrite       (pwrite),
      .apb_hn_paddr        (paddr),
      .apb_hn_pwdata       (pwdata),
      .apb_hn_pstrb        (4'hF),
      .apb_hn_pprot        (3'b000),
      .hn_apb_pready       (pready),
      .hn_apb_prdata       (prdata),
      .hn_apb_pslverr      (pslverr),
      .cfg_slc_cfg         (slice_cfg),
      .slc_cfg_status      (slice_status),
      .slc_cfg_event       (slice_event),
      .cfg_port_init_done  (init_done),
      .port_cfg_event      (port_event),
      .port_cfg_event_count(port_event_count),
      .hn_irq              (irq)
  );

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------

  int                    seed;
  string                 test_name;
  int                    errors;
  int                    accesses;
  int                    wait_states;

  logic                  model_irq_en;
  logic           [10:0] model_status;
  logic           [10:0] model_irq_enable;
  logic           [31:0] model_err_count   [NUM_ERR_CLASSES];
  logic           [31:0] model_proto_count [      NUM_PORTS];
  lhn_ras_event_t        model_capture     [NUM_ERR_CLASSES] [$];
  logic           [ 1:0] model_inj_array;
  logic                  model_inj_double;
  logic           [ 3:0] model_inj_mask;
  logic           [ 3:0] model_inj_pending;
  logic           [ 3:0] model_inj_done_seen;
  int                    model_inj_arm_age;
  logic           [ 1:0] model_maint_op;
  logic           [ 3:0] model_slice_busy;
  logic                  model_refused;
  logic           [12:0] model_progress;
  logic           [ 3:0] model_slice_done;
  logic           [31:6] model_base_lo;
  logic           [15:0] model_base_hi;
  logic           [31:6] model_lim_lo;
  logic           [15:0] model_lim_hi;
  logic           [ 3:0] slice_init;

  function automatic int urand(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic model_inj_clear();
    model_inj_array     = '0;
    model_inj_double    = 1'b0;
    model_inj_mask      = '0;
    model_inj_pending   = '0;
    model_inj_done_seen = '0;
    model_inj_arm_age   = InjNoWindow;
  endtask

  task automatic model_reset();
    model_irq_en        = 1'b1;
    model_status        = '0;
    model_irq_enable    = 11'h00A;
    model_inj_clear();
    model_maint_op      = '0;
    model_slice_busy    = '0;
    model_refused       = 1'b0;
    model_progress      = '0;
    model_slice_done    = '0;
    model_base_lo       = '0;
    model_base_hi       = '0;
    model_lim_lo        = '0;
    model_lim_hi        = '0;
    for (int index = 0; index < NUM_ERR_CLASSES; index++) begin
      model_err_count[index] = '0;
      model_capture[index].delete();
    end
    for (int index = 0; index < NUM_PORTS; index++) begin
      model_proto_count[index] = '0;
    end
  endtask

  function automatic logic mapped(input logic [11:0] addr);
    if (addr[1:0] != 0) begin
      return 1'b0;
    end
    if (addr inside {AddrId, AddrBuild, AddrCtrl, AddrInitStatus, AddrErrStatus, AddrIrqEnable,
                     AddrIrqStatus, AddrInjCtrl, AddrMaintCtrl, AddrMaintStatus, AddrBaseLo,
                     AddrBaseHi, AddrLimLo, AddrLimHi}) begin
      return 1'b1;
    end
    if ((int'(addr) >= int'(AddrErrCount))
        && (int'(addr) < int'(AddrErrCount) + 4 * NUM_ERR_CLASSES)) begin
      return 1'b1;
    end
    if ((int'(addr) >= int'(AddrProtoCount))
        && (int'(addr) < int'(AddrProtoCount) + 4 * NUM_PORTS)) begin
      return 1'b1;
    end
    if ((int'(addr) >= int'(AddrCapture))
        && (int'(addr) < int'(AddrCapture) + 16 * NUM_ERR_CLASSES)) begin
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Fields that each class captures, from the capture field table; the others read zero
  function automatic lhn_ras_event_t defined_fields(input lhn_ras_event_t record);
    lhn_ras_event_t kept;
    kept = record;
    case (record.err_class)
      ERR_MEM_READ, ERR_PROTOCOL: begin
        kept.set = '0;
        kept.way = '0;
      end
      ERR_MEM_WRITE: begin
        kept.set    = '0;
        kept.way    = '0;
        kept.port   = '0;
        kept.opcode = lhn_opcode_e'('0);
      end
      ERR_POISON_WR: begin
        kept.syndrome = '0;
        kept.set      = '0;
        kept.way      = '0;
        kept.port     = '0;
        kept.opcode   = lhn_opcode_e'('0);
      end
      default: begin
      end
    endcase
    return kept;
  endfunction

  // Expected read value; a capture block may hold any event of its first cycle
  function automatic logic read_matches(input logic [11:0] addr, input logic [31:0] value);
    logic [31:0] expected;
    logic        maint_busy;
    logic        all_done;
    maint_busy = |model_slice_busy;
    all_done   = &model_slice_done;
    expected   = '0;
    case (addr)
      AddrId: expected = 32'h4C48_4E01;
      AddrBuild: expected = 32'h0040_1104;
      AddrCtrl: expected = {31'b0, model_irq_en};
      AddrInitStatus: expected = {28'b0, slice_init};
      AddrErrStatus: expected = {21'b0, model_status};
      AddrIrqEnable: expected = {21'b0, model_irq_enable};
      AddrIrqStatus: expected = {21'b0, model_status & model_irq_enable};
      AddrInjCtrl:
      expected = {
        20'b0,
        model_inj_pending,
        model_inj_mask,
        model_inj_double,
        model_inj_array,
        |model_inj_pending
      };
      AddrMaintCtrl: expected = {30'b0, model_maint_op};
      AddrMaintStatus:
      expected = {
        7'b0, model_progress, model_slice_done, model_slice_busy, 1'b0, model_refused, all_done, maint_busy
      };
      AddrBaseLo: expected = {model_base_lo, 6'b0};
      AddrBaseHi: expected = {16'b0, model_base_hi};
      AddrLimLo: expected = {model_lim_lo, 6'b0};
      AddrLimHi: expected = {16'b0, model_lim_hi};
      default: begin
        if (addr < AddrProtoCount) begin
          expected = model_err_count[(int'(addr)-int'(AddrErrCount))/4];
        end else if (addr < AddrCapture) begin
          expected = model_proto_count[(int'(addr)-int'(AddrProtoCount))/4];
        end else begin
          int             class_index;
          logic           any;
          lhn_ras_event_t candidates  [$];
          class_index = (int'(addr) - int'(AddrCapture)) / 16;
          if (model_capture[class_index].size() == 0) begin
            return value == 0;
          end
          any        = 1'b0;
          candidates = model_capture[class_index];
          foreach (candidates[index]) begin
            lhn_ras_event_t record;
            record = defined_fields(candidates[index]);
            case (addr[3:2])
              2'd0: expected = record.addr[31:0];
              2'd1: expected = {16'b0, record.addr[47:32]};
              2'd2:
              expected = {7'b0, record.port, 2'b0, record.slice, record.way, 1'b0, record.set};
              default: expected = {1'b1, 19'b0, record.opcode, record.syndrome};
            endcase
            any = any || (value == expected);
          end
          return any;
        end
      end
    endcase
    return value == expected;
  endfunction

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------

  task automatic apb_access(input logic write, input logic [11:0] addr, input logic [31:0] data,
                            output logic [31:0] read_data, output logic error);
    // Blocking drives at the falling edge, so back-to-back accesses keep PSEL high
    if (clk) begin
      @(negedge clk);
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = write;
    paddr   = addr;
    pwdata  = data;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    while (!pready) begin
      wait_states++;
      @(posedge clk);
    end
    read_data = prdata;
    error     = pslverr;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    accesses++;
  endtask

  // An arming of the array that does not exist is refused
  function automatic logic inj_ctrl_refused(input logic [31:0] data);
    return data[0] && (data[2:1] == 2'd3);
  endfunction

  // Applies a write to the model the way the register map defines it
  function automatic logic model_write(input logic [11:0] addr, input logic [31:0] data);
    logic busy;
    busy = |model_slice_busy;
    if (!mapped(addr)) begin
      return 1'b1;
    end
    case (addr)
      AddrCtrl:      model_irq_en = data[0];
      AddrErrStatus: begin
        model_status = model_status & ~data[10:0];
        for (int index = 0; index < NUM_ERR_CLASSES; index++) begin
          if (data[index]) begin
            model_capture[index].delete();
          end
        end
      end
      AddrIrqEnable: model_irq_enable = data[10:0];
      // The injection model takes the write at its access edge
      AddrInjCtrl: return inj_ctrl_refused(data);
      AddrMaintCtrl: begin
        if (busy && data[4]) begin
          model_refused = 1'b1;
        end
        if (busy || (data[4] && ((data[1:0] == 2'd3) || (slice_init != 4'hF)))) begin
          return 1'b1;
        end
        model_maint_op = data[1:0];
        if (data[4]) begin
          model_slice_busy = 4'hF;
          model_slice_done = 4'h0;
          model_refused    = 1'b0;
          model_progress   = '0;
        end
      end
      AddrBaseLo: begin
        if (busy) begin
          return 1'b1;
        end
        model_base_lo = data[31:6];
      end
      AddrBaseHi: begin
        if (busy) begin
          return 1'b1;
        end
        model_base_hi = data[15:0];
      end
      AddrLimLo: begin
        if (busy) begin
          return 1'b1;
        end
        model_lim_lo = data[31:6];
      end
      AddrLimHi: begin
        if (busy) begin
          return 1'b1;
        end
        model_lim_hi = data[15:0];
      end
      default: begin
        if ((addr >= AddrErrCount) && (addr < AddrProtoCount)) begin
          model_err_count[(int'(addr)-int'(AddrErrCount))/4] = '0;
        end else if ((addr >= AddrProtoCount) && (addr < AddrCapture)) begin
          model_proto_count[(int'(addr)-int'(AddrProtoCount))/4] = '0;
        end
      end
    endcase
    return 1'b0;
  endfunction

  task automatic check_read(input logic [11:0] addr);
    logic [31:0] value;
    logic        error;
    apb_access(1'b0, addr, '0, value, error);
    if (error != !mapped(addr)) begin
      fail($sformatf("read of 0x%03h answered PSLVERR %0d", addr, error));
    end else if (error && (value != 0)) begin
      fail($sformatf("refused read of 0x%03h returned 0x%08h", addr, value));
    end else if (!error && !read_matches(addr, value)) begin
      fail($sformatf("read of 0x%03h returned 0x%08h", addr, value));
    end
  endtask

  task automatic check_write(input logic [11:0] addr, input logic [31:0] data);
    logic [31:0] value;
    logic        error;
    logic        expect_error;
    expect_error = model_write(addr, data);
    apb_access(1'b1, addr, data, value, error);
    if (error != expect_error) begin
      fail($sformatf("write of 0x%08h to 0x%03h answered PSLVERR %0d", data, addr, error));
    end
  endtask

  function automatic logic [11:0] every_register(input int index);
    logic [11:0] list[14] = '{
        AddrId,
        AddrBuild,
        AddrCtrl,
        AddrInitStatus,
        AddrErrStatus,
        AddrIrqEnable,
        AddrIrqStatus,
        AddrInjCtrl,
        AddrMaintCtrl,
        AddrMaintStatus,
        AddrBaseLo,
        AddrBaseHi,
        AddrLimLo,
        AddrLimHi
    };
    if (index < 14) begin
      return list[index];
    end
    index -= 14;
    if (index < NUM_ERR_CLASSES) begin
      return AddrErrCount + 12'(4 * index);
    end
    index -= NUM_ERR_CLASSES;
    if (index < NUM_PORTS) begin
      return AddrProtoCount + 12'(4 * index);
    end
    index -= NUM_PORTS;
    return AddrCapture + 12'(4 * index);
  endfunction

  localparam int RegisterCount = 14 + NUM_ERR_CLASSES + NUM_PORTS + 4 * NUM_ERR_CLASSES;

  task automatic check_all_registers();
    for (int index = 0; index < RegisterCount; index++) begin
      check_read(every_register(index));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slice and port stand-ins
  // ---------------------------------------------------------------------------

  logic       maint_level_mode;
  int         maint_delay      [NUM_SLICES];
  logic [3:0] slice_running;

  logic       inj_respond;
  int         cycle;
  int         inj_done_at      [NUM_SLICES];
  int         inj_done_cycle   [NUM_SLICES];
  int         inj_write_cycle;

  // Slices answer maintenance and injection requests after random delays, and
  // give an injection done in the cycle that inj_done_at names
  initial
    forever begin
      @(negedge clk);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        logic finished;
        finished = 1'b0;
        slice_status[slice].init_done <= slice_init[slice];
        slice_status[slice].inj_done  <= 1'b0;
        if (inj_respond && slice_cfg[slice].inj_arm && (urand(20) == 0)) begin
          slice_status[slice].inj_done <= 1'b1;
        end
        if (cycle == inj_done_at[slice]) begin
          slice_status[slice].inj_done <= 1'b1;
        end
        if (slice_cfg[slice].maint_start) begin
          slice_running[slice] = 1'b1;
          maint_delay[slice]   = 5 + urand(60);
        end else if (slice_running[slice]) begin
          maint_delay[slice]--;
          if (maint_delay[slice] == 0) begin
            slice_running[slice] = 1'b0;
            finished             = 1'b1;
          end
        end
        slice_status[slice].maint_busy <= slice_running[slice];
        if (!rst_n || slice_cfg[slice].maint_start) begin
          slice_status[slice].maint_walked <= '0;
        end else if (finished) begin
          slice_status[slice].maint_walked <= 11'(SLC_SETS);
        end
        slice_status[slice].maint_done <= maint_level_mode ? !slice_running[slice] : finished;
      end
    end

  // ---------------------------------------------------------------------------
  // Injection arming, cycle by cycle
  // ---------------------------------------------------------------------------

  // A slice's done clears its PENDING bit one cycle after the block registers
  // it, except in the first two cycles after an accepted write with ARM = 1,
  // where the done is dropped because it belongs to the earlier arming. A write
  // of INJ_CTRL wins over a done in its own access cycle.
  task automatic model_inj_cycle();
    logic        write;
    logic        accepted;
    logic [31:0] data;
    logic [ 3:0] done_now;

    // Reset
    if (!rst_n) model_inj_clear();

    // Outputs of the cycle that ends
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      if ((slice_cfg[slice].inj_arm !== model_inj_pending[slice])
          || (slice_cfg[slice].inj_load !== (model_inj_arm_age == 1))
          || (slice_cfg[slice].inj_array !== lhn_inj_array_e'(model_inj_array))
          || (slice_cfg[slice].inj_double !== model_inj_double)) begin
        fail($sformatf(
             "cycle %0d slice %0d: arm %0b load %0b array %0d double %0b, expected %0b %0b %0d %0b",
             cycle, slice, slice_cfg[slice].inj_arm, slice_cfg[slice].inj_load,
             slice_cfg[slice].inj_array, slice_cfg[slice].inj_double, model_inj_pending[slice],
             model_inj_arm_age == 1, model_inj_array, model_inj_double));
      end
    end
    if (!rst_n) begin
      return;
    end

    // Inputs of the cycle that ends
    write    = psel && penable && pready && pwrite && (paddr == AddrInjCtrl);
    data     = pwdata;
    accepted = write && !inj_ctrl_refused(data);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      done_now[slice] = slice_status[slice].inj_done;
      if (done_now[slice]) begin
        inj_done_cycle[slice] = cycle;
      end
    end
    if (write) begin
      inj_write_cycle = cycle;
    end

    // Next state
    if (accepted) begin
      model_inj_array   = data[2:1];
      model_inj_double  = data[3];
      model_inj_mask    = data[7:4];
      model_inj_pending = data[0] ? data[7:4] : 4'b0;
    end else if (!(model_inj_arm_age inside {1, 2})) begin
      model_inj_pending = model_inj_pending & ~model_inj_done_seen;
    end
    model_inj_done_seen = done_now;
    if (accepted && data[0]) begin
      model_inj_arm_age = 1;
    end else if (model_inj_arm_age < InjNoWindow) begin
      model_inj_arm_age++;
    end
  endtask

  // Checking starts at the first falling edge, once the reset has reached the block
  initial begin
    cycle           = 0;
    inj_write_cycle = -1;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      inj_done_at[slice]    = -1;
      inj_done_cycle[slice] = -1;
    end
    @(negedge clk);
    forever begin
      @(posedge clk);
      model_inj_cycle();
      cycle++;
    end
  end

  task automatic clear_events();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int source = 0; source < SLICE_EVT_SOURCES; source++) begin
        slice_event[slice][source] <= '0;
      end
    end
    port_event       <= '0;
    port_event_count <= '0;
  endtask

  function automatic lhn_ras_event_t random_record(input lhn_err_class_e err_class);
    lhn_ras_event_t record;
    record           = '0;
    record.valid     = 1'b1;
    record.err_class = err_class;
    record.syndrome  = 8'($urandom());
    record.addr      = PA_WIDTH'({$urandom(), $urandom()});
    record.set       = SF_SET_WIDTH'($urandom());
    record.way       = SF_WAY_WIDTH'($urandom());
    record.port      = PORT_ID_WIDTH'(urand(NUM_PORTS));
    record.opcode    = lhn_opcode_e'(urand(16));
    record.extra     = (urand(4) == 0) ? RAS_EXTRA_WIDTH'(urand(16)) : '0;
    return record;
  endfunction

  // Counters stop at all ones
  function automatic logic [31:0] saturating_add(input logic [31:0] count, input int unsigned add);
    logic [32:0] sum;
    sum = {1'b0, count} + 33'(add);
    return sum[32] ? 32'hFFFF_FFFF : sum[31:0];
  endfunction

  // Drives one cycle of events and updates the model as the register map says
  task automatic drive_events(input int density);
    lhn_ras_event_t first      [NUM_ERR_CLASSES] [$];
    int             class_added[NUM_ERR_CLASSES];
    int             port_added [      NUM_PORTS];
    for (int index = 0; index < NUM_ERR_CLASSES; index++) begin
      class_added[index] = 0;
    end
    for (int index = 0; index < NUM_PORTS; index++) begin
      port_added[index] = 0;
    end
    @(negedge clk);
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int source = 0; source < SLICE_EVT_SOURCES; source++) begin
        lhn_ras_event_t record;
        record = '0;
        if (urand(100) < density) begin
          record = random_record(lhn_err_class_e'(urand(NUM_ERR_CLASSES)));
          record.slice = SLICE_ID_WIDTH'(slice);
          class_added[record.err_class] += 1 + int'(record.extra);
          first[record.err_class].push_back(record);
          if (record.err_class == ERR_PROTOCOL) begin
            port_added[record.port] += 1 + int'(record.extra);
          end
        end
        slice_event[slice][source] <= record;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      lhn_ras_event_t record;
      int             count;
      record = '0;
      count  = 0;
      if (urand(100) < density) begin
        count        = 1 + urand(3);
        record       = random_record(ERR_PROTOCOL);
        record.port  = PORT_ID_WIDTH'(port);
        record.set   = '0;
        record.way   = '0;
        record.slice = '0;
        // The extra count of a port record is not read, since the port gives its own count
        class_added[ERR_PROTOCOL] += count;
        port_added[port] += count;
        first[ERR_PROTOCOL].push_back(record);
      end
      port_event[port]       <= record;
      port_event_count[port] <= 2'(count);
    end
    @(negedge clk);
    clear_events();
    // The records are in the status registers four edges after they are driven
    repeat (3) @(posedge clk);
    for (int index = 0; index < NUM_ERR_CLASSES; index++) begin
      model_err_count[index] = saturating_add(model_err_count[index], class_added[index]);
      if ((first[index].size() != 0) && !model_status[index]) begin
        model_status[index]  = 1'b1;
        model_capture[index] = first[index];
      end
    end
    for (int index = 0; index < NUM_PORTS; index++) begin
      model_proto_count[index] = saturating_add(model_proto_count[index], port_added[index]);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequences
  // ---------------------------------------------------------------------------

  task automatic reset_block();
    rst_n = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    // Reset ends at the next rising edge, and the setup phase is the cycle after it
    @(negedge clk);
  endtask

  // The setup phase falls in the last cycle of reset, as it does behind the
  // reset synchronizer of the top level. The access phase takes one wait state.
  task automatic run_setup_in_reset(input logic [11:0] addr);
    int waited;
    rst_n = 1'b0;
    model_reset();
    repeat (2) @(negedge clk);
    if (pready !== 1'b0) begin
      fail("PREADY high in reset");
    end
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    rst_n   = 1'b1;
    penable = 1'b1;
    waited  = 0;
    @(posedge clk);
    while (!pready) begin
      waited++;
      if (waited > 1) begin
        fail("access phase after a setup in reset waits more than one cycle");
        break;
      end
      @(posedge clk);
    end
    if (waited != 1) begin
      fail($sformatf("access phase after a setup in reset took %0d wait states", waited));
    end
    if (pslverr || !read_matches(addr, prdata)) begin
      fail($sformatf("access after a setup in reset read %08h, pslverr %0b", prdata, pslverr));
    end
    accesses++;
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_irq();
    logic expected;
    repeat (2) @(posedge clk);
    expected = model_irq_en && ((model_status & model_irq_enable) != 0);
    if (irq !== expected) begin
      fail($sformatf("hn_irq is %0b, expected %0b", irq, expected));
    end
  endtask

  task automatic run_register_map();
    logic [31:0] value;
    logic        error;

    // First cycle after reset: a read and a write
    check_read(AddrId);
    check_write(AddrCtrl, 32'h0);
    check_read(AddrCtrl);
    check_write(AddrCtrl, 32'h1);

    // Reset values and PSLVERR on every gap
    check_all_registers();
    for (int addr = 0; addr < 4096; addr += 1) begin
      if (!mapped(12'(addr)) && ((addr % 4 == 0) ? (urand(4) == 0) : (urand(64) == 0))) begin
        check_read(12'(addr));
        check_write(12'(addr), $urandom());
      end
    end
    check_all_registers();

    // Read-write and read-only registers
    repeat (200) begin
      logic [11:0] addr;
      addr = every_register(urand(RegisterCount));
      if (addr == AddrMaintCtrl) begin
        continue;
      end
      if ((addr == AddrInjCtrl) && (urand(2) == 0)) begin
        check_write(addr, $urandom() & ~32'h1);
      end else begin
        check_write(addr, $urandom());
      end
      check_read(addr);
    end
    check_all_registers();

    // Refused writes change nothing
    check_write(AddrInjCtrl, 32'h0000_00F7);
    check_write(AddrMaintCtrl, 32'h0000_0013);
    check_all_registers();
    apb_access(1'b0, AddrId, '0, value, error);
  endtask

  task automatic run_events();
    slice_init = 4'hF;
    repeat (4) @(posedge clk);
    check_read(AddrInitStatus);
    if (!init_done) begin
      fail("port init_done low with every slice initialized");
    end
    check_write(AddrIrqEnable, 32'h7FF);
    for (int round = 0; round < 300; round++) begin
      drive_events((round % 3 == 0) ? 40 : 5);
      check_irq();
      if (urand(3) == 0) begin
        check_write(AddrErrStatus, $urandom());
      end
      if (urand(8) == 0) begin
        check_write(every_register(14 + urand(NUM_ERR_CLASSES + NUM_PORTS)), $urandom());
      end
      if (urand(4) == 0) begin
        check_write(AddrCtrl, 32'(urand(2)));
        check_irq();
      end
      if (urand(5) == 0) begin
        check_all_registers();
      end
    end
    check_all_registers();
  endtask

  // An event that reaches the status in the cycle of its clearing write
  task automatic run_clear_race();
    for (int round = 0; round < 20; round++) begin
      lhn_ras_event_t        record;
      logic           [31:0] value;
      logic                  error;
      int                    class_index;
      class_index = urand(NUM_ERR_CLASSES - 1);
      drive_events(0);
      record = random_record(lhn_err_class_e'(class_index));
      @(negedge clk);
      // The setup phase is two cycles after the record is driven, so the merged
      // record reaches the status at the edge that ends the access phase
      record.slice = SLICE_ID_WIDTH'(urand(NUM_SLICES));
      slice_event[record.slice][urand(SLICE_EVT_SOURCES)] <= record;
      @(negedge clk);
      clear_events();
      @(negedge clk);
      psel    = 1'b1;
      penable = 1'b0;
      pwrite  = 1'b1;
      paddr   = AddrErrStatus;
      pwdata  = 32'h7FF;
      @(negedge clk);
      penable = 1'b1;
      @(negedge clk);
      psel    = 1'b0;
      penable = 1'b0;
      void'(model_write(AddrErrStatus, 32'h7FF));
      model_err_count[class_index] = saturating_add(model_err_count[class_index],
                                                    1 + int'(record.extra));
      model_status[class_index] = 1'b1;
      model_capture[class_index].push_back(record);
      repeat (2) @(posedge clk);
      check_read(AddrErrStatus);
      for (int word = 0; word < 4; word++) begin
        check_read(AddrCapture + 12'(16 * class_index + 4 * word));
      end
      check_read(AddrErrCount + 12'(4 * class_index));
      apb_access(1'b0, AddrId, '0, value, error);
    end
  endtask

  // Counters near the top take a cycle of many events and stop at all ones
  task automatic run_saturation();
    for (int round = 0; round < 8; round++) begin
      int             class_index;
      int             port;
      int             added;
      lhn_ras_event_t record;
      lhn_ras_event_t first       [$];
      class_index = (round < 4) ? urand(NUM_ERR_CLASSES) : int'(ERR_PROTOCOL);
      port        = urand(NUM_PORTS);
      drive_events(0);
      check_write(AddrErrStatus, 32'h7FF);
      @(negedge clk);
      u_dut.err_count_q[class_index] = 32'hFFFF_FFFF - 32'(urand(40));
      u_dut.proto_count_q[port]      = 32'hFFFF_FFFF - 32'(urand(40));
      model_err_count[class_index]   = u_dut.err_count_q[class_index];
      model_proto_count[port]        = u_dut.proto_count_q[port];
      @(negedge clk);
      added = 0;
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        for (int source = 0; source < 3; source++) begin
          record       = random_record(lhn_err_class_e'(class_index));
          record.slice = SLICE_ID_WIDTH'(slice);
          record.port  = PORT_ID_WIDTH'(port);
          record.extra = RAS_EXTRA_WIDTH'(urand(16));
          added += 1 + int'(record.extra);
          slice_event[slice][source] <= record;
          first.push_back(record);
        end
      end
      @(negedge clk);
      clear_events();
      repeat (3) @(posedge clk);
      model_err_count[class_index] = saturating_add(model_err_count[class_index], added);
      if (class_index == int'(ERR_PROTOCOL)) begin
        model_proto_count[port] = saturating_add(model_proto_count[port], added);
      end
      model_status[class_index]  = 1'b1;
      model_capture[class_index] = first;
      check_read(AddrErrCount + 12'(4 * class_index));
      check_read(AddrProtoCount + 12'(4 * port));
      check_read(AddrCapture + 12'(16 * class_index + 12));
      check_write(AddrErrStatus, 32'h7FF);
      check_write(AddrErrCount + 12'(4 * class_index), 32'h0);
      check_write(AddrProtoCount + 12'(4 * port), 32'h0);
    end
  endtask

  // Accepted INJ_CTRL value with random fields
  function automatic logic [31:0] random_inj_ctrl();
    logic [31:0] data;
    data = {$urandom()} & 32'hFF;
    if (data[2:1] == 2'd3) begin
      data[2:1] = 2'd2;
    end
    return data;
  endfunction

  task automatic run_injection();
    for (int round = 0; round < 40; round++) begin
      logic [31:0] data;
      int          rewrites;
      data = random_inj_ctrl();
      check_write(AddrInjCtrl, data);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if ((slice_cfg[slice].inj_arm != (data[0] && data[4+slice]))
            || (slice_cfg[slice].inj_array != lhn_inj_array_e'(data[2:1]))
            || (slice_cfg[slice].inj_double != data[3])) begin
          fail($sformatf("slice %0d injection controls do not follow INJ_CTRL", slice));
        end
      end
      check_read(AddrInjCtrl);

      // Each selected slice makes its injection, then ARM reads 0 by itself.
      // Further writes, most of them arming and some refused, land among the dones.
      inj_respond = 1'b1;
      rewrites    = urand(4);
      while (slice_status[0].inj_done || slice_status[1].inj_done || slice_status[2].inj_done
             || slice_status[3].inj_done || slice_cfg[0].inj_arm || slice_cfg[1].inj_arm
             || slice_cfg[2].inj_arm || slice_cfg[3].inj_arm || (rewrites > 0)) begin
        if ((rewrites > 0) && (urand(6) == 0)) begin
          data = random_inj_ctrl();
          data[0] = urand(4) != 0;
          if (urand(6) == 0) begin
            data[2:0] = 3'b111;
          end
          check_write(AddrInjCtrl, data);
          rewrites--;
        end else begin
          @(posedge clk);
        end
      end
      inj_respond = 1'b0;
      @(negedge clk);
      check_read(AddrInjCtrl);
    end
  endtask

  // ---------------------------------------------------------------------------
  // INJ_CTRL writes around a slice's done
  // ---------------------------------------------------------------------------

  typedef enum int {
    InjSameMask,
    InjOtherMask,
    InjMaskWithout,
    InjDisarm,
    InjRefused,
    InjPair
  } inj_write_kind_e;

  localparam int InjWriteKinds = 6;

  // Offset is the access cycle of the write minus the cycle of the slice's
  // done. Kinds: an arming with the mask already armed, with another mask
  // that keeps the slice, with a mask without the slice, a write with ARM = 0,
  // a refused arming, and two armings back to back of which the second is
  // placed and carries the mask already armed.
  task automatic run_inj_window_case(input int slice, input inj_write_kind_e kind,
                                     input int offset);
    logic [ 3:0] slice_bit;
    logic [ 3:0] old_mask;
    logic [ 3:0] expected;
    logic [31:0] first_data;
    logic [31:0] data;
    int          done_cycle;
    int          write_cycle;
    int          setup_cycle;

    // Arming in place
    slice_bit = 4'b1 << slice;
    old_mask  = 4'(urand(16)) | slice_bit;
    check_write(AddrInjCtrl, {24'b0, old_mask, 1'(urand(2)), 2'(urand(3)), 1'b1});
    repeat (4) @(negedge clk);
    check_read(AddrInjCtrl);

    // Write of this kind
    first_data = {24'b0, 4'(urand(16)), 1'(urand(2)), 2'(urand(3)), 1'b1};
    data       = {24'b0, 4'(urand(16)), 1'(urand(2)), 2'(urand(3)), 1'b1};
    case (kind)
      InjSameMask:    data[7:4] = old_mask;
      InjOtherMask:   data[7:4] = old_mask ^ (4'b1 << ((slice + 1 + urand(3)) % NUM_SLICES));
      InjMaskWithout: data[7:4] = data[7:4] & ~slice_bit;
      InjDisarm:      data[0] = 1'b0;
      InjRefused:     data[2:1] = 2'd3;
      default:        data[7:4] = old_mask;
    endcase

    // The rule, case by case, with W the access cycle of the write. A done
    // registered in W+1 or W+2 is dropped after an arming, one registered in W
    // is lost to the write, and a refused write is no write.
    if (kind == InjRefused) begin
      expected = old_mask & ~slice_bit;
    end else if (!data[0]) begin
      expected = '0;
    end else begin
      expected = data[7:4] & ((offset <= -2) ? ~slice_bit : 4'hF);
    end

    // Done and write in their cycles
    done_cycle         = cycle + 10;
    write_cycle        = done_cycle + offset;
    setup_cycle        = write_cycle - ((kind == InjPair) ? 3 : 1);
    inj_done_at[slice] = done_cycle;
    while (cycle < setup_cycle) begin
      @(negedge clk);
    end
    if (kind == InjPair) begin
      check_write(AddrInjCtrl, first_data);
    end
    check_write(AddrInjCtrl, data);

    // PENDING holds an arming's mask over the cycles of this read
    if ((kind != InjRefused) && data[0]) begin
      check_read(AddrInjCtrl);
    end
    while (cycle < ((done_cycle > write_cycle) ? done_cycle : write_cycle) + 6) begin
      @(negedge clk);
    end
    inj_done_at[slice] = -1;

    // Placement, model against the rule, block against the model
    if ((inj_write_cycle != write_cycle) || (inj_done_cycle[slice] != done_cycle)) begin
      fail($sformatf("slice %0d offset %0d: write in cycle %0d and done in %0d, placed %0d and %0d",
                     slice, offset, inj_write_cycle, inj_done_cycle[slice], write_cycle,
                     done_cycle));
    end
    if (model_inj_pending !== expected) begin
      fail($sformatf("slice %0d kind %s offset %0d: model PENDING %04b, rule gives %04b", slice,
                     kind.name(), offset, model_inj_pending, expected));
    end
    check_read(AddrInjCtrl);
    for (int index = 0; index < NUM_SLICES; index++) begin
      if (slice_cfg[index].inj_arm !== model_inj_pending[index]) begin
        fail($sformatf("slice %0d kind %s offset %0d: slice %0d inj_arm %0b, expected %0b", slice,
                       kind.name(), offset, index, slice_cfg[index].inj_arm,
                       model_inj_pending[index]));
      end
    end

    // Disarm
    check_write(AddrInjCtrl, 32'h0);
  endtask

  task automatic run_inj_window();
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int kind = 0; kind < InjWriteKinds; kind++) begin
        for (int offset = -5; offset <= 5; offset++) begin
          run_inj_window_case(slice, inj_write_kind_e'(kind), offset);
        end
      end
    end
  endtask

  task automatic run_maintenance();
    for (int round = 0; round < 30; round++) begin
      logic [31:0] op;
      maint_level_mode = round[0];
      check_write(AddrBaseLo, $urandom());
      check_write(AddrBaseHi, $urandom());
      check_write(AddrLimLo, $urandom());
      check_write(AddrLimHi, $urandom());
      op = 32'(urand(3));
      check_write(AddrMaintCtrl, op | 32'h10);
      for (int slice = 0; slice < NUM_SLICES; slice++) begin
        if (!slice_cfg[slice].maint_start || (slice_cfg[slice].maint_op != lhn_maint_op_e'(op))
            || (slice_cfg[slice].maint_base != {model_base_hi, model_base_lo})
            || (slice_cfg[slice].maint_limit != {model_lim_hi, model_lim_lo})) begin
          fail($sformatf("slice %0d maintenance controls do not follow the registers", slice));
        end
      end
      check_read(AddrMaintStatus);
      check_write(AddrBaseLo, $urandom());
      check_write(AddrMaintCtrl, 32'h10);
      while (slice_running != 0) begin
        @(posedge clk);
      end
      repeat (6) @(posedge clk);
      model_slice_busy = 4'h0;
      model_slice_done = 4'hF;
      model_progress   = 13'(NUM_SLICES * SLC_SETS);
      model_status[NUM_ERR_CLASSES] = 1'b1;
      check_read(AddrMaintStatus);
      check_read(AddrErrStatus);
      check_irq();
      check_write(AddrErrStatus, 32'h400);
    end
    // A start before the slices are initialized is refused
    slice_init = 4'h7;
    repeat (4) @(posedge clk);
    check_write(AddrMaintCtrl, 32'h11);
    check_read(AddrMaintStatus);
  endtask

  task automatic run_all();
    run_register_map();
    run_events();
    run_clear_race();
    run_saturation();
    run_injection();
    run_maintenance();

    // Reset again with the block busy, then access it in the first cycle
    drive_events(30);
    @(negedge clk);
    slice_init = '0;
    reset_block();
    check_read(AddrErrStatus);
    check_all_registers();

    // Maintenance status in the first cycle after reset
    @(negedge clk);
    reset_block();
    check_read(AddrMaintStatus);
    if (wait_states != 0) begin
      fail($sformatf("%0d wait states outside reset", wait_states));
    end

    // A setup phase while the block is still in reset
    run_setup_in_reset(AddrId);
    run_setup_in_reset(AddrIrqEnable);
    check_all_registers();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    if (!$value$plusargs("test=%s", test_name)) begin
      test_name = "all";
    end
    rst_n            = 1'b0;
    errors           = 0;
    accesses         = 0;
    wait_states      = 0;
    slice_init       = '0;
    slice_running    = '0;
    maint_level_mode = 1'b0;
    inj_respond      = 1'b0;
    psel             = 1'b0;
    penable          = 1'b0;
    pwrite           = 1'b0;
    paddr            = '0;
    pwdata           = '0;
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      slice_status[slice] = '0;
    end
    clear_events();
    @(negedge clk);
    reset_block();
    if (test_name == "inj_window") begin
      run_inj_window();
      check_all_registers();
    end else if (test_name == "all") begin
      run_all();
    end else begin
      $fatal(1, "unknown test %s", test_name);
    end

    $display("%0d APB accesses", accesses);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: test did not finish in %0d cycles", WatchdogCycles);
  end

endmodule
