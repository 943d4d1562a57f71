// -----------------------------------------------------------------------------
// lhn_env.svh
// Top-level environment with models, checkers and cycle loop
// -----------------------------------------------------------------------------

// Interfaces of the testbench top, set before the environment is built
class lhn_vifs;
  static virtual lhn_ctl_if ctl;
  static virtual lhn_rn_if  rn[NUM_REQ_PORTS];
  static virtual lhn_axi_if mem[NUM_SLICES];
  static virtual lhn_axi_if io;
  static virtual lhn_apb_if apb;
endclass

class lhn_env;

  lhn_env_cfg        cfg;
  longint unsigned   seed;
  lhn_rng            rng;
  lhn_ref_home       ref_home;
  lhn_serial_checker chk;
  lhn_monitor        mon;
  lhn_grant_checker  grant;
  lhn_rn_model       rn[NUM_REQ_PORTS];
  lhn_mem_store      store;
  lhn_mem_model      mem[NUM_SLICES];
  lhn_io_master      io;
  lhn_apb_driver     apb;
  virtual lhn_ctl_if ctl;
  lhn_laddr_t        footprint[$];

  event              cycle_ev;
  int                reset_left;
  bit                in_reset;
  longint            release_cycle;
  longint            last_progress;
  longint            progress_count;
  bit                init_checked;
  bit                check_init;
  bit                monitor_on;

  function new(lhn_env_cfg env_cfg, longint unsigned test_seed);
    cfg       = env_cfg;
    seed      = test_seed;
    rng       = new(test_seed);
    ctl       = lhn_vifs::ctl;
    store     = new();
    chk       = new();
    ref_home  = new();
    ref_home.chk   = chk;
    ref_home.store = store;
    mon       = new(ref_home);
    grant     = new(ref_home);
    foreach (rn[p]) begin
      rn[p]       = new(p, lhn_vifs::rn[p], cfg, chk, seed);
      mon.rn[p]   = lhn_vifs::rn[p];
      grant.rn[p] = lhn_vifs::rn[p];
    end
    foreach (mem[s]) mem[s] = new(s, lhn_vifs::mem[s], cfg, store, ref_home, seed);
    io  = new(lhn_vifs::io, cfg, ref_home, seed);
    apb = new(lhn_vifs::apb);
    release_cycle = -1;
    check_init    = 1'b1;
    monitor_on    = 1'b1;
  endfunction

  function void fail(string msg);
    lhn_log::error(msg);
  endfunction

  // ---------------------------------------------------------------------------
  // Footprint
  // ---------------------------------------------------------------------------

  function void make_footprint();
    lhn_rng     frng;
    lhn_laddr_t line;
    int         count;
    frng  = new(cfg.footprint_seed);
    count = int'(cfg.footprint_lines);
    footprint.delete();
    case (cfg.footprint)
      FP_ONE_LINE: footprint.push_back(lhn_make_line(0, 14'h0123, 28'h0000_040));
      FP_SMALL, FP_LARGE: begin
        bit seen[lhn_laddr_t];
        while (footprint.size() < count) begin
          line = lhn_laddr_t'(frng.next()) & ((cfg.footprint == FP_SMALL) ? 42'h0000_0003_FFF : 42'h0000_FFFF_FFF);
          if (!seen.exists(line)) begin
            seen[line] = 1'b1;
            footprint.push_back(line);
          end
        end
      end
      FP_SAME_SLC_SET: begin
        for (int i = 0; i < count; i++) begin
          footprint.push_back(lhn_make_line(1, {2'b00, 2'(i), 10'h2A5}, 28'(i >> 2) + 28'h10));
        end
      end
      default: begin
        for (int i = 0; i < count; i++) footprint.push_back(lhn_make_line(2, {2'b00, 1'(i), 11'h155}, 28'(i >> 1) + 28'h20));
      end
    endcase
    foreach (rn[p]) rn[p].footprint = footprint;
    io.footprint = footprint;
  endfunction

  // ---------------------------------------------------------------------------
  // Cycle loop
  // ---------------------------------------------------------------------------

  function void drive_all();
    foreach (rn[p]) rn[p].drive();
    foreach (mem[s]) mem[s].drive();
    io.drive();
    apb.drive();
  endfunction

  function void sample_all();
    if (lhn_clock::active && monitor_on) begin
      mon.sample();
      grant.sample();
    end
    foreach (rn[p]) if (lhn_clock::active) rn[p].sample();
    foreach (mem[s]) mem[s].sample();
    if (lhn_clock::active) io.sample();
    apb.sample();
  endfunction

  function void reset_models();
    foreach (rn[p]) begin
      rn[p].reset();
      rn[p].random_on = 1'b0;
    end
    foreach (mem[s]) mem[s].reset();
    io.reset();
    apb.reset();
    ref_home.reset();
    grant.reset();
    chk.reset();
    init_checked = 1'b0;
  endfunction

  task run();
    forever begin
      @(negedge ctl.clk);
      lhn_clock::now++;
      if (reset_left > 0) begin
        if (!in_reset) reset_models();
        in_reset   = 1'b1;
        ctl.rst_n  = 1'b0;
        reset_left--;
      end else begin
        if (in_reset) release_cycle = lhn_clock::now;
        in_reset  = 1'b0;
        ctl.rst_n = 1'b1;
      end

      // Nothing is driven in the cycle whose edge ends reset
      lhn_clock::active = !in_reset && lhn_clock::now > release_cycle;
      drive_all();
      #1;
      sample_all();
      ref_home.follow_floats();
      checks();
      ->cycle_ev;
    end
  endtask

  function int pending();
    int count;
    count = ref_home.live.size() + int'(io.n_writes + io.n_reads);
    foreach (rn[p]) count += rn[p].outstanding() + rn[p].req_q.size();
    if (!apb.idle()) count++;
    return count;
  endfunction

  function void checks();
    longint done;
    if (in_reset || !lhn_clock::active) begin
      last_progress = lhn_clock::now;
      return;
    end

    // Progress: any transaction ended anywhere
    done = ref_home.completions + io.done_writes + io.done_reads + apb.accesses;
    foreach (rn[p]) done += rn[p].completed;
    if (done != progress_count) begin
      progress_count = done;
      last_progress  = lhn_clock::now;
    end
    if (pending() > 0 && lhn_clock::now - last_progress > longint'(cfg.watchdog_cycles)) begin
      fail($sformatf("watchdog: no transaction completed for %0d cycles with %0d outstanding",
                     cfg.watchdog_cycles, pending()));
      dump_outstanding();
      $fatal(1, "watchdog");
    end
    if (lhn_clock::now > longint'(cfg.max_cycles)) begin
      fail($sformatf("run exceeded %0d cycles", cfg.max_cycles));
      $fatal(1, "cycle limit");
    end

    // Initial credits within 600 cycles of the end of reset
    if (check_init && !init_checked && lhn_clock::now > release_cycle + 600) begin
      init_checked = 1'b1;
      foreach (rn[p]) begin
        foreach (rn[p].first_credit[k]) begin
          if (rn[p].first_credit[k] < 0) begin
            fail($sformatf("port %0d link %0d: no credit 600 cycles after reset ended", p, k));
            $fatal(1, "no credits");
          end
        end
        if (rn[p].credit_gap) fail($sformatf("port %0d: initial credits are not consecutive pulses", p));
      end
    end
  endfunction

  function void dump_outstanding();
    int shown;
    shown = 0;
    foreach (ref_home.live[i]) begin
      if (shown < 8) $display("  outstanding: %0s", ref_home.live[i].str());
      shown++;
    end
    foreach (rn[p]) begin
      if (rn[p].req_q.size() > 0) $display("  port %0d holds %0d unsent requests, credits %0d",
                                           p, rn[p].req_q.size(), rn[p].req_credits);
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Test services
  // ---------------------------------------------------------------------------

  task wait_cycles(int n);
    repeat (n) @(cycle_ev);
  endtask

  task reset_dut(int cycles = 8);
    reset_left = cycles;
    wait_cycles(cycles + 2);
  endtask

  // Waits for the full credit count on every link of every port
  task wait_init();
    bit ready;
    for (int i = 0; i < 700; i++) begin
      ready = 1'b1;
      foreach (rn[p]) begin
        if (rn[p].credit_count[0] < REQ_CREDITS || rn[p].credit_count[1] < RSPI_CREDITS ||
            rn[p].credit_count[2] < DATI_CREDITS) ready = 1'b0;
      end
      if (ready) return;
      wait_cycles(1);
    end
    fail("the home did not return its initial credits");
    $fatal(1, "no credits");
  endtask

  task start();
    lhn_clock::now    = 0;
    lhn_clock::active = 1'b0;
    ctl.rst_n         = 1'b0;
    in_reset          = 1'b1;
    reset_left        = 10;
    make_footprint();
    ref_home.strict_order = cfg.strict_order;

    // Inputs of the design are defined from the start of reset
    drive_all();
    fork
      run();
    join_none
    wait_cycles(12);
  endtask

  task wait_op(lhn_rn_op o);
    if (o == null) begin
      fail("no request to wait for");
      return;
    end
    while (!o.done) wait_cycles(1);
  endtask

  task wait_burst(lhn_io_burst b);
    while (!b.done) wait_cycles(1);
  endtask

  task apb_read(bit [APB_ADDR_WIDTH-1:0] addr, output bit [APB_DATA_WIDTH-1:0] data, output bit err);
    lhn_apb_access a;
    a = apb.post(1'b0, addr, '0);
    while (!a.done) wait_cycles(1);
    data = a.rdata;
    err  = a.slverr;
  endtask

  task apb_write(bit [APB_ADDR_WIDTH-1:0] addr, bit [APB_DATA_WIDTH-1:0] data, output bit err);
    lhn_apb_access a;
    a = apb.post(1'b1, addr, data);
    while (!a.done) wait_cycles(1);
    err = a.slverr;
  endtask

  function void random_traffic(bit on);
    foreach (rn[p]) rn[p].random_on = on && cfg.rn_active[p];
    io.random_on = on && cfg.io_active;
  endfunction

  function bit all_idle();
    foreach (rn[p]) if (!rn[p].idle()) return 1'b0;
    foreach (mem[s]) if (!mem[s].idle()) return 1'b0;
    return io.idle() && apb.idle();
  endfunction

  // Stops new traffic and waits for everything in flight to end
  task quiesce();
    random_traffic(1'b0);
    while (!all_idle()) wait_cycles(1);
    wait_cycles(4);
  endtask

  // Writes every private line back, then reads each line the test touched
  // once more, so that lost writes show as a wrong fill. Each batch is
  // evicted at once to keep the SF sets below their ways.
  task readback(int limit = 256);
    lhn_laddr_t touched[$];
    foreach (rn[p]) rn[p].evict_all();
    quiesce();
    foreach (ref_home.lines[a]) touched.push_back(a);
    for (int first = 0; first < touched.size() && first < limit; first += NUM_REQ_PORTS) begin
      lhn_rn_op ops[$];
      for (int i = first; i < first + NUM_REQ_PORTS && i < touched.size() && i < limit; i++) begin
        ops.push_back(rn[i % NUM_REQ_PORTS].issue(OP_RD_SHARED, touched[i]));
      end
      foreach (ops[k]) if (ops[k] != null) wait_op(ops[k]);
      foreach (rn[p]) rn[p].evict_all();
      quiesce();
    end
  endtask

  task end_test();
    longint requests;
    quiesce();
    requests = 0;
    foreach (rn[p]) requests += rn[p].completed;
    $display("completed: %0d requester transactions, %0d I/O writes, %0d I/O reads, %0d retries, %0d credit grants",
             requests, io.done_writes, io.done_reads, ref_home.retries, ref_home.grants);
    if (cfg.final_readback) readback();
    ref_home.final_check();
    ref_home.report();
    grant.report();
    $display("requester checks: %0d fills, %0d loads, %0d stores; memory reads %0d writes %0d",
             chk.fills, chk.loads, chk.stores, mem[0].reads_done + mem[1].reads_done + mem[2].reads_done +
             mem[3].reads_done, mem[0].writes_done + mem[1].writes_done + mem[2].writes_done + mem[3].writes_done);
    if (lhn_log::errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", lhn_log::errors);
    end
  endtask

endclass
