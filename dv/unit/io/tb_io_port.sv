// -----------------------------------------------------------------------------
// tb_io_port.sv
// I/O port bursts, ordering and errors through the top level
// -----------------------------------------------------------------------------

// Model tasks take whole messages and read only the fields they need
/* verilator lint_off UNUSEDSIGNAL */

module tb_io_port;
  import lhn_pkg::*;

  localparam int WatchdogCycles = 20000;
  localparam int CycleLimit = 2000000;
  localparam int Streams = 8;
  localparam int ErrorStream = Streams - 1;
  localparam logic [3:0] ErrorTag = 4'hE;
  localparam logic [7:0] CauseIoBadBurst = 8'h0C;

  // ---------------------------------------------------------------------------
  // DUT
  // ---------------------------------------------------------------------------

  logic                             clk;
  logic                             rst_n;
  logic                             aw_valid;
  lhn_axi_ax_t                      aw;
  logic                             aw_ready;
  logic                             w_valid;
  lhn_axi_w_t                       w;
  logic                             w_ready;
  logic                             b_valid;
  lhn_axi_b_t                       b;
  logic                             b_ready;
  logic                             ar_valid;
  lhn_axi_ax_t                      ar;
  logic                             ar_ready;
  logic                             r_valid;
  lhn_axi_r_t                       r;
  logic                             r_ready;
  logic                             psel;
  logic                             penable;
  logic                             pwrite;
  logic        [APB_ADDR_WIDTH-1:0] paddr;
  logic        [APB_DATA_WIDTH-1:0] pwdata;
  logic                             pready;
  logic        [APB_DATA_WIDTH-1:0] prdata;
  logic                             pslverr;
  logic                             irq;

  logic        [ NUM_REQ_PORTS-1:0] hn_rn_req_credit;
  logic        [ NUM_REQ_PORTS-1:0] hn_rn_rsp_credit;
  logic        [ NUM_REQ_PORTS-1:0] hn_rn_dat_credit;
  logic        [ NUM_REQ_PORTS-1:0] hn_rn_snp_valid;
  lhn_snp_t    [ NUM_REQ_PORTS-1:0] hn_rn_snp;
  logic        [ NUM_REQ_PORTS-1:0] hn_rn_rsp_valid;
  lhn_rspo_t   [ NUM_REQ_PORTS-1:0] hn_rn_rsp;
  logic        [ NUM_REQ_PORTS-1:0] hn_rn_dat_valid;
  lhn_dat_t    [ NUM_REQ_PORTS-1:0] hn_rn_dat;
  logic        [    NUM_SLICES-1:0] hn_mem_aw_valid;
  lhn_axi_ax_t [    NUM_SLICES-1:0] hn_mem_aw;
  logic        [    NUM_SLICES-1:0] hn_mem_w_valid;
  lhn_axi_w_t  [    NUM_SLICES-1:0] hn_mem_w;
  logic        [    NUM_SLICES-1:0] hn_mem_b_ready;
  logic        [    NUM_SLICES-1:0] hn_mem_ar_valid;
  lhn_axi_ax_t [    NUM_SLICES-1:0] hn_mem_ar;
  logic        [    NUM_SLICES-1:0] hn_mem_r_ready;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  lhn_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .rn_hn_req_valid ('0),
      .rn_hn_req       ('0),
      .hn_rn_req_credit(hn_rn_req_credit),
      .rn_hn_rsp_valid ('0),
      .rn_hn_rsp       ('0),
      .hn_rn_rsp_credit(hn_rn_rsp_credit),
      .rn_hn_dat_valid ('0),
      .rn_hn_dat       ('0),
      .hn_rn_dat_credit(hn_rn_dat_credit),
      .hn_rn_snp_valid (hn_rn_snp_valid),
      .hn_rn_snp       (hn_rn_snp),
      .rn_hn_snp_ready ('1),
      .hn_rn_rsp_valid (hn_rn_rsp_valid),
      .hn_rn_rsp       (hn_rn_rsp),
      .rn_hn_rsp_ready ('1),
      .hn_rn_dat_valid (hn_rn_dat_valid),
      .hn_rn_dat       (hn_rn_dat),
      .rn_hn_dat_ready ('1),
      .io_hn_aw_valid  (aw_valid),
      .io_hn_aw        (aw),
      .hn_io_aw_ready  (aw_ready),
      .io_hn_w_valid   (w_valid),
      .io_hn_w         (w),
      .hn_io_w_ready   (w_ready),
      .hn_io_b_valid   (b_valid),
      .hn_io_b         (b),
      .io_hn_b_ready   (b_ready),
      .io_hn_ar_valid  (ar_valid),
      .io_hn_ar        (ar),
      .hn_io_ar_ready  (ar_ready),
      .hn_io_r_valid   (r_valid),
      .hn_io_r         (r),
      .io_hn_r_ready   (r_ready),
      .hn_mem_aw_valid (hn_mem_aw_valid),
      .hn_mem_aw       (hn_mem_aw),
      .mem_hn_aw_ready ('1),
      .hn_mem_w_valid  (hn_mem_w_valid),
      .hn_mem_w        (hn_mem_w),
      .mem_hn_w_ready  ('1),
      .mem_hn_b_valid  ('0),
      .mem_hn_b        ('0),
      .hn_mem_b_ready  (hn_mem_b_ready),
      .hn_mem_ar_valid (hn_mem_ar_valid),
      .hn_mem_ar       (hn_mem_ar),
      .mem_hn_ar_ready ('1),
      .mem_hn_r_valid  ('0),
      .mem_hn_r        ('0),
      .hn_mem_r_ready  (hn_mem_r_ready),
      .apb_hn_psel     (psel),
      .apb_hn_penable  (penable),
      .apb_hn_pwrite   (pwrite),
      .apb_hn_paddr    (paddr),
      .apb_hn_pwdata   (pwdata),
      .apb_hn_pstrb    (4'hF),
      .apb_hn_pprot    (3'b000),
      .hn_apb_pready   (pready),
      .hn_apb_prdata   (prdata),
      .hn_apb_pslverr  (pslverr),
      .hn_irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Reference memory and AXI arithmetic
  // ---------------------------------------------------------------------------

  typedef struct {
    lhn_axi_ax_t ax;
    logic        bad;
    logic        error;
  } burst_t;

  typedef struct {
    logic [AXI_ID_WIDTH-1:0]   id;
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [AXI_STRB_WIDTH-1:0] lanes;
    lhn_axi_resp_e             resp;
    logic                      last;
    logic                      check;
  } beat_t;

  int                seed;
  int                errors;
  int                transactions;
  logic              reset_mid;
  int                empty_beat_percent;
  int                writes_per_stream;
  int unsigned       cycle;
  int unsigned       progress_cycle;
  logic        [7:0] memory         [logic [PA_WIDTH-1:0]];

  function automatic int urand(input int limit);
    return $urandom_range(limit - 1, 0);
  endfunction

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // The stand-in slices start every line with this content
  function automatic logic [7:0] initial_byte(input logic [PA_WIDTH-1:0] addr);
    logic [               31:0] word;
    logic [LINE_ADDR_WIDTH-1:0] line;
    int                         word_index;
    line       = addr[PA_WIDTH-1:LINE_OFFSET_WIDTH];
    word_index = int'(addr[LINE_OFFSET_WIDTH-1:2]);
    word       = line[31:0] * 32'h9E37_79B1 + 32'(word_index) * 32'h0101_0101;
    return word[addr[1:0]*8+:8];
  endfunction

  function automatic logic [7:0] read_byte(input logic [PA_WIDTH-1:0] addr);
    return memory.exists(addr) ? memory[addr] : initial_byte(addr);
  endfunction

  // Beat addresses as the AXI4 specification defines them
  function automatic logic [PA_WIDTH-1:0] beat_addr(input lhn_axi_ax_t ax, input int beat);
    logic [PA_WIDTH-1:0] step;
    logic [PA_WIDTH-1:0] aligned;
    logic [PA_WIDTH-1:0] total;
    logic [PA_WIDTH-1:0] lower;
    logic [PA_WIDTH-1:0] addr;
    step    = PA_WIDTH'(1) << ax.size;
    aligned = ax.addr & ~(step - 1);
    total   = step * PA_WIDTH'(int'(ax.len) + 1);
    case (ax.burst)
      AXI_BURST_FIXED: return ax.addr;
      AXI_BURST_WRAP: begin
        lower = ax.addr & ~(total - 1);
        addr  = aligned + step * PA_WIDTH'(beat);
        if (addr >= lower + total) begin
          addr = addr - total;
        end
        return addr;
      end
      default: return (beat == 0) ? ax.addr : aligned + step * PA_WIDTH'(beat);
    endcase
  endfunction

  // Lanes that hold the bytes of one transfer
  function automatic logic [AXI_STRB_WIDTH-1:0] transfer_lanes(input lhn_axi_ax_t ax,
                                                               input int beat);
    logic [      PA_WIDTH-1:0] addr;
    logic [AXI_STRB_WIDTH-1:0] lanes;
    int                        first;
    int                        last;
    addr  = beat_addr(ax, beat);
    first = int'(addr[4:0]);
    last  = (int'(addr[4:0]) & ~((1 << ax.size) - 1)) + (1 << ax.size) - 1;
    lanes = '0;
    for (int lane = first; lane <= last; lane++) begin
      lanes[lane] = 1'b1;
    end
    return lanes;
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------

  lhn_axi_ax_t aw_queue   [      $];
  lhn_axi_w_t  w_queue    [      $];
  lhn_axi_ax_t ar_queue   [      $];
  burst_t      write_wait [Streams] [$];
  beat_t       read_expect[Streams] [$];
  int          writes_out [Streams];
  int          reads_out  [Streams];
  int          bad_bursts;
  int          issued;

  function automatic logic [PA_WIDTH-1:0] stream_base(input int stream);
    logic [PA_WIDTH-1:0] base;
    base = PA_WIDTH'(48'h0000_1000_0000) + (PA_WIDTH'(stream) << 16);
    if (stream == ErrorStream) begin
      base[PA_WIDTH-1-:4] = ErrorTag;
    end
    return base;
  endfunction

  // A random burst of every type and size, sometimes illegal
  function automatic burst_t random_burst(input int stream);
    burst_t burst;
    int     kind;
    int     variant;
    int     span;
    // Half of the bursts fall in a few hot lines, so that writes of one ID overlap
    span          = (urand(2) == 0) ? 256 : (1 << 14);
    burst.ax      = '0;
    burst.ax.id   = AXI_ID_WIDTH'(stream);
    burst.ax.size = 3'(urand(6));
    burst.bad     = 1'b0;
    burst.error   = stream == ErrorStream;
    kind          = urand(100);
    if (kind < 55) begin
      int max_beats;
      burst.ax.burst = AXI_BURST_INCR;
      burst.ax.addr = stream_base(stream) + PA_WIDTH'(urand(span));
      max_beats      = (4096 - (int'(burst.ax.addr[11:0]) & ~((1 << burst.ax.size) - 1)))
                     >> burst.ax.size;
      max_beats = (max_beats > 256) ? 256 : max_beats;
      burst.ax.len = 8'(urand((urand(4) == 0) ? max_beats : ((max_beats > 8) ? 8 : max_beats)));
    end else if (kind < 75) begin
      burst.ax.burst = AXI_BURST_WRAP;
      burst.ax.len = 8'((2 << urand(4)) - 1);
      burst.ax.addr = (stream_base(stream) +
                       PA_WIDTH'(urand(span))) & ~PA_WIDTH'((1 << burst.ax.size) - 1);
    end else if (kind < 88) begin
      burst.ax.burst = AXI_BURST_FIXED;
      burst.ax.len   = 8'(urand(16));
      burst.ax.addr  = stream_base(stream) + PA_WIDTH'(urand(span));
    end else begin
      burst.bad     = 1'b1;
      burst.ax.addr = stream_base(stream) + PA_WIDTH'(urand(span));
      burst.ax.len  = 8'(urand(16));
      variant       = urand(4);
      case (variant)
        0: burst.ax.burst = lhn_axi_burst_e'(2'b11);
        1: begin
          burst.ax.burst = AXI_BURST_WRAP;
          burst.ax.len   = 8'(2 + 2 * urand(6));
        end
        2: begin
          burst.ax.burst = AXI_BURST_INCR;
          burst.ax.size = 3'd5;
          burst.ax.len = 8'd200;
          burst.ax.addr[11:0] = 12'hF00;
        end
        default: begin
          burst.ax.burst = AXI_BURST_INCR;
          burst.ax.size  = 3'd6;
          burst.ax.len   = 8'd1;
        end
      endcase
    end
    return burst;
  endfunction

  task automatic issue_write(input int stream);
    burst_t burst;
    logic   any_strobe;
    burst      = random_burst(stream);
    any_strobe = 1'b0;
    aw_queue.push_back(burst.ax);
    for (int beat = 0; beat <= int'(burst.ax.len); beat++) begin
      lhn_axi_w_t beat_data;
      beat_data.data = {8{$urandom()}};
      beat_data.strb = burst.bad ? AXI_STRB_WIDTH'($urandom()) :
          transfer_lanes(burst.ax, beat) & AXI_STRB_WIDTH'($urandom() | $urandom());

      // Beats without strobes leave whole lines that complete without a request
      if ((empty_beat_percent > 0) && (urand(100) < empty_beat_percent)) begin
        beat_data.strb = '0;
      end
      beat_data.last = beat == int'(burst.ax.len);
      any_strobe = any_strobe || (beat_data.strb != '0);
      w_queue.push_back(beat_data);
    end
    // A write that sets no strobe issues no request, so it cannot fail
    burst.error = burst.error && any_strobe;
    write_wait[stream].push_back(burst);
    writes_out[stream]++;
    bad_bursts += int'(burst.bad);
    issued++;
  endtask

  // Expected beats are fixed now, because no write to the stream is in flight
  task automatic issue_read(input int stream);
    burst_t burst;
    burst = random_burst(stream);
    ar_queue.push_back(burst.ax);
    for (int beat = 0; beat <= int'(burst.ax.len); beat++) begin
      beat_t                expected;
      logic  [PA_WIDTH-1:0] addr;
      addr           = beat_addr(burst.ax, beat) & ~PA_WIDTH'(31);
      expected.id    = burst.ax.id;
      expected.last  = beat == int'(burst.ax.len);
      expected.resp  = (burst.bad || burst.error) ? AXI_RESP_SLVERR : AXI_RESP_OKAY;
      expected.lanes = burst.bad ? '0 : transfer_lanes(burst.ax, beat);
      expected.check = !burst.error || burst.bad;
      for (int lane = 0; lane < AXI_STRB_WIDTH; lane++) begin
        expected.data[lane*8+:8] = read_byte(addr + PA_WIDTH'(lane));
      end
      read_expect[stream].push_back(expected);
    end
    reads_out[stream]++;
    bad_bursts += int'(burst.bad);
    issued++;
  endtask

  // Written bytes enter the reference when the write is answered
  lhn_axi_w_t w_log[Streams][$];

  task automatic apply_write(input burst_t burst, input int stream);
    for (int beat = 0; beat <= int'(burst.ax.len); beat++) begin
      lhn_axi_w_t                beat_data;
      logic       [PA_WIDTH-1:0] addr;
      beat_data = w_log[stream].pop_front();
      addr      = beat_addr(burst.ax, beat) & ~PA_WIDTH'(31);
      if (!burst.bad && !burst.error) begin
        for (int lane = 0; lane < AXI_STRB_WIDTH; lane++) begin
          if (beat_data.strb[lane]) begin
            memory[addr+PA_WIDTH'(lane)] = beat_data.data[lane*8+:8];
          end
        end
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Drivers and monitors
  // ---------------------------------------------------------------------------

  logic generating;
  logic aw_hold;
  logic w_hold;
  logic ar_hold;
  lhn_axi_ax_t w_order[$];

  initial
    forever begin
      @(posedge clk);
      if (rst_n) begin
        cycle++;
        if (aw_valid && aw_ready) begin
          lhn_axi_ax_t sent;
          sent = aw_queue.pop_front();
          w_order.push_back(sent);
          progress_cycle = cycle;
        end
        if (w_valid && w_ready) begin
          lhn_axi_w_t sent;
          sent = w_queue.pop_front();
          w_log[int'(w_order[0].id)].push_back(sent);
          if (sent.last) begin
            void'(w_order.pop_front());
          end
          progress_cycle = cycle;
        end
        if (ar_valid && ar_ready) begin
          void'(ar_queue.pop_front());
          progress_cycle = cycle;
        end
        if (b_valid && b_ready) begin
          int     stream;
          burst_t burst;
          progress_cycle = cycle;
          stream = int'(b.id);
          if ((stream >= Streams) || (write_wait[stream].size() == 0)) begin
            fail($sformatf("B for ID %0d with no write outstanding", b.id));
          end else begin
            burst = write_wait[stream].pop_front();
            if (b.resp != ((burst.bad || burst.error) ? AXI_RESP_SLVERR : AXI_RESP_OKAY)) begin
              fail($sformatf("B for ID %0d answered %0d", b.id, b.resp));
            end
            apply_write(burst, stream);
            writes_out[stream]--;
          end
        end
        if (r_valid && r_ready) begin
          int    stream;
          beat_t expected;
          progress_cycle = cycle;
          stream = int'(r.id);
          if ((stream >= Streams) || (read_expect[stream].size() == 0)) begin
            fail($sformatf("R beat for ID %0d with no read outstanding", r.id));
          end else begin
            expected = read_expect[stream].pop_front();
            if ((r.resp != expected.resp) || (r.last != expected.last)) begin
              fail($sformatf(
                   "R for ID %0d: resp %0d last %0d, expected %0d %0d",
                   r.id,
                   r.resp,
                   r.last,
                   expected.resp,
                   expected.last
                   ));
            end
            // Addressed lanes carry the line's bytes and the others read zero
            for (int lane = 0; lane < AXI_STRB_WIDTH; lane++) begin
              logic [7:0] want;
              want = expected.lanes[lane] ? expected.data[lane*8+:8] : 8'h00;
              if (expected.check && (r.data[lane*8+:8] != want)) begin
                fail($sformatf(
                     "R for ID %0d: lane %0d read 0x%02h, expected 0x%02h",
                     r.id,
                     lane,
                     r.data[lane*8+:8],
                     want
                     ));
              end
            end
            if (expected.last) begin
              reads_out[stream]--;
            end
          end
        end
        aw_hold = aw_valid && !aw_ready;
        w_hold  = w_valid && !w_ready;
        ar_hold = ar_valid && !ar_ready;
      end
    end

  initial
    forever begin
      @(negedge clk);
      b_ready <= (urand(5) != 0);
      r_ready <= (urand(5) != 0);
      if (rst_n && generating && (aw_queue.size() < 4) && (ar_queue.size() < 4)) begin
        int stream;
        stream = urand(Streams);
        if (urand(2) == 0) begin
          if ((reads_out[stream] == 0) && (writes_out[stream] < writes_per_stream)) begin
            issue_write(stream);
          end
        end else if ((writes_out[stream] == 0) && (reads_out[stream] < 6)) begin
          issue_read(stream);
        end
      end
      aw_valid <= (aw_queue.size() != 0) && (aw_hold || (urand(4) != 0));
      w_valid  <= (w_queue.size() != 0) && (w_hold || (urand(4) != 0));
      ar_valid <= (ar_queue.size() != 0) && (ar_hold || (urand(4) != 0));
      if (aw_queue.size() != 0) begin
        aw <= aw_queue[0];
      end
      if (w_queue.size() != 0) begin
        w <= w_queue[0];
      end
      if (ar_queue.size() != 0) begin
        ar <= ar_queue[0];
      end
    end

  // No channel is ready while the slices initialize
  initial
    forever begin
      @(posedge clk);
      if (rst_n && !(&u_dut.slc_cfg_status[0].init_done) && (aw_ready || w_ready || ar_ready)) begin
        fail("AXI ready before the slices finished initializing");
      end
    end

  // ---------------------------------------------------------------------------
  // APB
  // ---------------------------------------------------------------------------

  task automatic apb_read(input logic [APB_ADDR_WIDTH-1:0] addr, output logic [31:0] value);
    @(negedge clk);
    psel    = 1'b1;
    penable = 1'b0;
    pwrite  = 1'b0;
    paddr   = addr;
    @(negedge clk);
    penable = 1'b1;
    @(posedge clk);
    value = prdata;
    if (pslverr) begin
      fail($sformatf("APB read of 0x%03h answered PSLVERR", addr));
    end
    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
  endtask

  task automatic check_counters();
    logic [31:0] value;
    apb_read(REG_PROTO_COUNT + APB_ADDR_WIDTH'(4 * IO_PORT_ID), value);
    if (value != 32'(bad_bursts)) begin
      fail($sformatf(
           "PROTO_COUNT of the I/O port is %0d, %0d bursts were illegal", value, bad_bursts));
    end
    apb_read(REG_ERR_COUNT + APB_ADDR_WIDTH'(4 * ERR_PROTOCOL), value);
    if (value != 32'(bad_bursts)) begin
      fail($sformatf("ERR_COUNT of PROTOCOL is %0d, %0d bursts were illegal", value, bad_bursts));
    end
    if (bad_bursts != 0) begin
      apb_read(
          REG_CAPTURE + APB_ADDR_WIDTH'(REG_CAPTURE_STRIDE * ERR_PROTOCOL)
               + APB_ADDR_WIDTH'(REG_CAPTURE_INFO),
          value);
      if ((value[7:0] != CauseIoBadBurst) || !value[31]) begin
        fail($sformatf("PROTOCOL capture info 0x%08h", value));
      end
      apb_read(
          REG_CAPTURE + APB_ADDR_WIDTH'(REG_CAPTURE_STRIDE * ERR_PROTOCOL)
               + APB_ADDR_WIDTH'(REG_CAPTURE_LOC),
          value);
      if (value[24:20] != 5'(IO_PORT_ID)) begin
        fail($sformatf("PROTOCOL capture names port %0d", value[24:20]));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  task automatic model_reset();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    w_order.delete();
    memory.delete();
    for (int stream = 0; stream < Streams; stream++) begin
      write_wait[stream].delete();
      read_expect[stream].delete();
      w_log[stream].delete();
      writes_out[stream] = 0;
      reads_out[stream]  = 0;
    end
    bad_bursts = 0;
    aw_hold    = 1'b0;
    w_hold     = 1'b0;
    ar_hold    = 1'b0;
  endtask

  function automatic logic idle();
    logic busy;
    busy = (aw_queue.size() != 0) || (w_queue.size() != 0) || (ar_queue.size() != 0);
    for (int stream = 0; stream < Streams; stream++) begin
      busy = busy || (writes_out[stream] != 0) || (reads_out[stream] != 0);
    end
    return !busy;
  endfunction

  task automatic run(input int count);
    int target;
    target     = issued + count;
    generating = 1'b1;
    while (issued < target) begin
      @(posedge clk);
    end
    generating = 1'b0;
    while (!idle()) begin
      @(posedge clk);
    end
    repeat (10) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    if (!$value$plusargs("transactions=%d", transactions)) begin
      transactions = 2000;
    end
    if (!$value$plusargs("reset_mid=%d", reset_mid)) begin
      reset_mid = 1'b0;
    end
    if (!$value$plusargs("empty_beat_percent=%d", empty_beat_percent)) begin
      empty_beat_percent = 0;
    end
    // More than the write table holds, across the streams, fills the table
    if (!$value$plusargs("writes_per_stream=%d", writes_per_stream)) begin
      writes_per_stream = 6;
    end
    void'($urandom(seed));
    rst_n          = 1'b0;
    errors         = 0;
    issued         = 0;
    cycle          = 0;
    progress_cycle = 0;
    generating     = 1'b0;
    psel           = 1'b0;
    penable        = 1'b0;
    pwrite         = 1'b0;
    paddr          = '0;
    pwdata         = '0;
    aw_valid       = 1'b0;
    w_valid        = 1'b0;
    ar_valid       = 1'b0;
    model_reset();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    // Requests wait at the AXI channels until the slices are initialized
    generating = 1'b1;
    if (reset_mid) begin
      repeat (400 + urand(400)) @(posedge clk);
      @(negedge clk);
      rst_n      = 1'b0;
      generating = 1'b0;
      aw_valid   = 1'b0;
      w_valid    = 1'b0;
      ar_valid   = 1'b0;
      repeat (3) @(negedge clk);
      model_reset();
      rst_n      = 1'b1;
      generating = 1'b1;
    end
    run(transactions);
    check_counters();

    $display("%0d AXI transactions, %0d illegal", issued, bad_bursts);
    if (errors != 0) begin
      $fatal(1, "%0d checks failed", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    forever begin
      @(posedge clk);
      if ((cycle - progress_cycle > WatchdogCycles) && rst_n) begin
        $fatal(1, "watchdog: no progress for %0d cycles", WatchdogCycles);
      end
      if (cycle > CycleLimit) begin
        $fatal(1, "watchdog: test did not finish in %0d cycles", CycleLimit);
      end
    end
  end

endmodule
