// -----------------------------------------------------------------------------
// lhn_top_test_pkg.sv
// Top-level tests of the home node
// -----------------------------------------------------------------------------

// The tests class is named for what it holds, and tests leave unchecked the
// APB error flag of accesses that cannot fail and the upper bits of port numbers.
// verilator lint_off DECLFILENAME
// verilator lint_off UNUSEDSIGNAL

package lhn_top_test_pkg;
  import lhn_pkg::*;
  import lhn_env_pkg::*;
  import lhn_tb_secded_pkg::*;

  // An event reaches its counters, capture and status bit within this many
  // cycles of the message that reports it
  localparam int LOG_LATENCY = 16;

  // Arrays of the ECC classes, each with its own code
  typedef enum int {
    ECC_SF   = 0,
    ECC_TAG  = 1,
    ECC_DATA = 2,
    ECC_NONE = -1
  } lhn_ecc_array_e;

  // Expected first-error capture of one class. A field of -1 is not checked,
  // and a syndrome of -1 must be nonzero within syndrome_bits. An ECC class
  // names its array, whose code must produce the syndrome from one flipped
  // bit of a code word, or from two with ecc_double.
  typedef struct {
    longint         addr;
    int             slice;
    int             set;
    int             way;
    bit             located;
    int             port;
    int             opcode;
    int             syndrome;
    int             syndrome_bits;
    lhn_ecc_array_e ecc_array;
    bit             ecc_double;
  } lhn_capture_t;

  // Bench fault of a stored SF entry, made by the testbench top after the
  // armed line's next lookup that waits for a completion pass
  bit         sf_fault_armed;
  bit         sf_fault_made;
  lhn_laddr_t sf_fault_line;
  int         sf_fault_way;

  class lhn_top_tests;

    lhn_env          env;
    lhn_env_cfg      cfg;
    int unsigned     seed;
    lhn_rng          rng;
    string           name;
    int              next_index;
    lhn_tb_hsiao     codes[3];

    // Cycles at which data injections were armed, single-bit and double-bit,
    // by slice
    longint          data_armed[2][NUM_SLICES][$];

    // Code data bits: SF state, presence, owner and tag; SLC tag valid, dirty
    // and tag; a data word with its poison bit
    function new(int unsigned test_seed);
      seed           = test_seed;
      rng            = new(longint'(test_seed));
      codes[ECC_SF]   = new(2 + NUM_REQ_PORTS + 4 + SF_TAG_WIDTH, 7);
      codes[ECC_TAG]  = new(2 + SLC_TAG_WIDTH, 7);
      codes[ECC_DATA] = new(WORD_WIDTH + 1, 8);
    endfunction

    // -------------------------------------------------------------------------
    // Services
    // -------------------------------------------------------------------------

    function void fail(string msg);
      lhn_log::error($sformatf("%0s: %0s", name, msg));
    endfunction

    function void check(bit condition, string what);
      if (!condition) fail(what);
    endfunction

    // A fresh line for each directed case, spread over the slices
    function lhn_laddr_t fresh_line();
      next_index++;
      return lhn_make_line(next_index % NUM_SLICES, 14'(next_index * 37 + 5), 28'(next_index) + 28'h0100);
    endfunction

    function int hits(string row);
      return env.ref_home.row_hits.exists(row) ? env.ref_home.row_hits[row] : 0;
    endfunction

    task run_op(int port, lhn_opcode_e op, lhn_laddr_t line, output lhn_rn_op o);
      o = env.rn[port].issue(op, line);
      env.wait_op(o);
    endtask

    task do_op(int port, lhn_opcode_e op, lhn_laddr_t line);
      lhn_rn_op o;
      run_op(port, op, line, o);
    endtask

    task store(int port, lhn_laddr_t line);
      env.rn[port].store(line);
      env.wait_cycles(1);
    endtask

    // The row a directed case must reach, counted by the reference home
    task expect_row(string row, int prior);
      env.wait_cycles(2);
      check(hits(row) > prior, $sformatf("row %0s was not reached", row));
    endtask

    task case_row(string row, int port, lhn_opcode_e op, lhn_laddr_t line);
      int prior;
      prior = hits(row);
      do_op(port, op, line);
      expect_row(row, prior);
    endtask

    task evict_line(int port, lhn_laddr_t line);
      if (env.rn[port].state_of(line) != CS_I) begin
        lhn_rn_op o;
        o = env.rn[port].evict(line);
        env.wait_op(o);
      end
    endtask

    task release_line(lhn_laddr_t line);
      foreach (env.rn[p]) evict_line(p, line);
    endtask

    // Puts a line in a named SF and SLC state; port 1 is the holder or owner,
    // port 2 the sharer and port 3 a second sharer
    task setup(lhn_laddr_t line, string state);
      lhn_rn_op o;
      case (state)
        "I": ;
        "UE": do_op(1, OP_RD_SHARED, line);
        "UM": begin
          do_op(1, OP_RD_UNIQUE, line);
          store(1, line);
        end
        "S": begin
          do_op(1, OP_RD_SHARED, line);
          do_op(2, OP_RD_SHARED, line);
        end
        "O": begin
          setup(line, "UM");
          do_op(2, OP_RD_SHARED, line);
        end
        "O3": begin
          setup(line, "O");
          do_op(3, OP_RD_SHARED, line);
        end
        "SLC_DIRTY": begin
          setup(line, "UM");
          do_op(1, OP_WB_DIRTY, line);
        end
        "SLC_CLEAN": begin
          do_op(1, OP_RD_SHARED, line);
          do_op(1, OP_WB_CLEAN, line);
        end
        "S_SLC_DIRTY": begin
          setup(line, "SLC_DIRTY");
          setup(line, "S");
        end
        "S_SLC_CLEAN": begin
          setup(line, "SLC_CLEAN");
          do_op(1, OP_RD_SHARED, line);
          do_op(2, OP_RD_SHARED, line);
        end
        default: fail($sformatf("unknown state %0s", state));
      endcase
      o = null;
    endtask

    function bit target_met(string tname, real measured, real limit, bit at_least);
      bit pass;
      pass = at_least ? (measured >= limit) : (measured <= limit);
      $display("TARGET %0s measured=%0.2f limit=%0.2f %0s", tname, measured, limit, pass ? "PASS" : "FAIL");
      return pass;
    endfunction

    function void target(string tname, real measured, real limit, bit at_least);
      if (!target_met(tname, measured, limit, at_least)) begin
        fail($sformatf("target %0s missed: %0.2f against %0.2f", tname, measured, limit));
      end
    endfunction

    // -------------------------------------------------------------------------
    // Run
    // -------------------------------------------------------------------------

    function void configure(string test);
      int value;
      cfg = new();
      cfg.footprint_seed = longint'(seed);
      case (test)
        "rand_coherence": begin
          cfg.footprint       = FP_SMALL;
          cfg.footprint_lines = 12;
          cfg.cache_lines     = 4;
          cfg.issue_pct       = 30;
          cfg.atomics         = 1'b1;
          cfg.set_backpressure(80);
        end
        "rand_one_line": begin
          cfg.footprint = FP_ONE_LINE;
          cfg.issue_pct = 20;
          cfg.set_backpressure(85);
        end
        "rand_large": begin
          cfg.footprint       = FP_LARGE;
          cfg.footprint_lines = 4096;
          cfg.cache_lines     = 64;
          cfg.max_outstanding = 16;
          cfg.issue_pct       = 40;
          cfg.set_backpressure(90);
        end
        "rand_same_set", "dr5_binv_full_sets": begin
          cfg.footprint       = FP_SAME_SF_SET;
          cfg.footprint_lines = 24;
          cfg.cache_lines     = 6;
          cfg.issue_pct       = 30;
          cfg.set_backpressure(80);
        end
        "dr4_wb_victim_same_set": begin
          cfg.cache_lines       = 3;
          cfg.issue_pct         = 40;
          cfg.weight[ACT_EVICT] = 40;
          cfg.weight[ACT_STORE] = 40;
          cfg.mem_write_lat_min = 16;
          cfg.mem_write_lat_max = 240;
          cfg.set_backpressure(90);
        end
        "rand_backpressure": begin
          cfg.footprint       = FP_SMALL;
          cfg.footprint_lines = 32;
          cfg.cache_lines     = 6;
          cfg.issue_pct       = 40;
          cfg.ready_low_max   = 24;
          cfg.snp_delay_max   = 30;
          cfg.set_backpressure(50);
          cfg.mem_read_lat_min  = 20;
          cfg.mem_read_lat_max  = 300;
          cfg.mem_write_lat_min = 5;
          cfg.mem_write_lat_max = 300;
        end
        "rand_tracker_full", "dr2_fair_background": begin
          cfg.footprint       = FP_LARGE;
          cfg.footprint_lines = 2048;
          cfg.cache_lines     = 64;
          cfg.max_outstanding = 48;
          cfg.issue_pct       = 90;
          cfg.weight[ACT_LOAD]  = 0;
          cfg.weight[ACT_STORE] = 5;
          cfg.set_backpressure(85);
          cfg.rsp_ready_pct   = 70;
          cfg.mem_read_lat_min = 120;
          cfg.mem_read_lat_max = 200;
          cfg.expect_retries  = test == "rand_tracker_full";
        end
        "rand_io_mix": begin
          cfg.footprint       = FP_SMALL;
          cfg.footprint_lines = 16;
          cfg.cache_lines     = 4;
          cfg.io_active       = 1'b1;
          cfg.io_issue_pct    = 10;
          cfg.io_max_outstanding = 8;
          cfg.set_backpressure(80);
        end
        "rand_errors": begin
          cfg.footprint       = FP_SMALL;
          cfg.footprint_lines = 64;
          cfg.mem_err_pct     = 5;
          cfg.set_backpressure(80);
        end
        "rand_atomics": begin
          cfg.footprint       = FP_SMALL;
          cfg.footprint_lines = 8;
          cfg.atomics         = 1'b1;
          cfg.set_backpressure(80);
        end
        "rand_maint", "dr6_flush_full_sf", "dr7_clean_migratory": begin
          cfg.footprint       = (test == "dr6_flush_full_sf") ? FP_SAME_SF_SET : FP_SMALL;
          cfg.footprint_lines = 24;
          cfg.cache_lines     = 6;
          if (test == "rand_maint") cfg.set_backpressure(80);
        end
        "rand_reset", "rst_mid_traffic": begin
          cfg.footprint       = FP_SMALL;
          cfg.footprint_lines = 16;
          cfg.issue_pct       = 30;
          cfg.io_active       = test == "rand_reset";
          cfg.io_max_outstanding = 4;
          cfg.set_backpressure(80);
        end
        "lat_slc_hit", "lat_forward": begin
          cfg.snp_delay_max   = 0;
          cfg.final_readback  = 1'b0;
        end
        "bw_slc_hit": begin
          cfg.dat_ready_pct   = 90;
          cfg.cache_lines     = 64;
          cfg.max_outstanding = 64;
          cfg.final_readback  = 1'b0;
        end
        "bw_mem_stream": begin
          cfg.cache_lines      = 64;
          cfg.max_outstanding  = 64;
          cfg.mem_read_lat_min = 72;
          cfg.mem_read_lat_max = 72;
          cfg.mem_ready_pct    = 100;
          cfg.final_readback   = 1'b0;
          if ($value$plusargs("own_lines=%d", value)) begin
            cfg.mem_read_lat_min  = 70;
            cfg.mem_read_lat_max  = 74;
            cfg.resend_behind_new = 1'b1;
          end
        end
        "hold_bound": begin
          cfg.cache_lines      = 64;
          cfg.max_outstanding  = 64;
          cfg.mem_read_lat_min = 4000;
          cfg.mem_read_lat_max = 4000;
          cfg.final_readback   = 1'b0;
        end
        "fair_one_line", "fair_one_line_atomic": begin
          cfg.snp_delay_max   = 0;
          cfg.cache_lines     = 4;
        end
        "rand_slow_writes": begin
          cfg.footprint         = FP_LARGE;
          cfg.footprint_lines   = 2048;
          cfg.cache_lines       = 64;
          cfg.max_outstanding   = 32;
          cfg.issue_pct         = 60;
          cfg.weight[ACT_EVICT] = 30;
          cfg.weight[ACT_STORE] = 30;
          cfg.mem_write_lat_min = 350;
          cfg.mem_write_lat_max = 400;
          cfg.set_backpressure(90);
        end
        "inj_rearm_sf", "inj_rearm_tag": begin
          cfg.mem_read_lat_min = 8;
          cfg.mem_read_lat_max = 8;
        end
        "dr9_wb_reorder": begin
          cfg.mem_write_lat_min = 2;
          cfg.mem_write_lat_max = 300;
        end
        "dr10_atomic_fill_order": begin
          cfg.mem_read_lat_min = 8;
          cfg.mem_read_lat_max = 220;
        end
        default: ;
      endcase

      // Knobs a test list line may override
      if ($value$plusargs("cycles=%d", value)) cfg.run_cycles = longint'(value);
      if ($value$plusargs("ready=%d", value)) cfg.set_backpressure(value);
      if ($value$plusargs("watchdog=%d", value)) cfg.watchdog_cycles = longint'(value);
      if ($value$plusargs("lines=%d", value)) cfg.footprint_lines = value;
      if ($value$plusargs("atomics=%d", value)) cfg.atomics = value != 0;
      if ($value$plusargs("verbose=%d", value)) lhn_log::verbosity = value;
    endfunction

    task run(string test);
      name = test;
      configure(test);
      $display("test %0s seed %0d: %0s", test, seed, cfg.str());
      env = new(cfg, longint'(seed));
      env.start();
      if (test == "rst_first_cycle") begin
        rst_first_cycle();
        env.end_test();
        return;
      end
      env.wait_init();
      case (test)
        "smoke_read":             smoke_read();
        "smoke_writeback":        smoke_writeback();
        "dt_reads":               dt_reads();
        "dt_upgrades":            dt_upgrades();
        "dt_evictions":           dt_evictions();
        "dt_writes":              dt_writes();
        "dt_atomics":             dt_atomics();
        "dt_slc_cells":           dt_slc_cells();
        "dt_read_once":           dt_read_once();
        "dt_binv":                dt_binv();
        "dt_binv_pool":           dt_binv_pool(20);
        "dt_binv_pool_slow":      dt_binv_pool(100);
        "dt_maint":               dt_maint();
        "dt_failed":              dt_failed();
        "cc_racing_upgrades":     cc_racing_upgrades();
        "cc_wb_cross_fwd":        cc_wb_cross_fwd(1'b0);
        "cc_wb_cross_once_clean": cc_wb_cross_fwd(1'b1);
        "cc_binv_reader":         cc_binv_reader();
        "cc_io_ptl_dirty":        cc_io_ptl_dirty();
        "cc_cas_15_sharers":      cc_cas_15_sharers();
        "dr1_upgrade_from_owner": dr1_upgrade_from_owner();
        "dr2_fair_background":    fair(1'b0, 1'b1);
        "dr4_wb_victim_same_set": dr4_wb_victim_same_set();
        "dr5_binv_full_sets":     random_run();
        "dr6_flush_full_sf":      maint_under_traffic(MAINT_FLUSH);
        "dr7_clean_migratory":    dr7_clean_migratory();
        "dr8_mem_err_write":      dr8_mem_err_write();
        "dr9_wb_reorder":         dr9_wb_reorder();
        "dr10_atomic_fill_order": dr10_atomic_fill_order();
        "sr2_sf_claim":           sr2_sf_claim();
        "sr3_maint_drain":        sr3_maint_drain();
        "sr4_mem_err_read":       sr4_mem_err_read();
        "partial_write_over_silent_owner":    partial_write_over_silent_owner();
        "atomic_over_silent_owner":           atomic_over_silent_owner();
        "partial_write_owner_mem_err":        partial_write_owner_mem_err();
        "completion_pass_then_same_set_fill": completion_pass_then_same_set_fill();
        "err_sf_corr":            err_sf(1'b0);
        "err_sf_uncorr":          err_sf(1'b1);
        "err_tag_corr":           err_tag(1'b0);
        "err_tag_uncorr":         err_tag(1'b1);
        "err_data_corr":          err_data(1'b0);
        "err_data_uncorr":        err_data(1'b1);
        "err_mem_read":           err_mem_read();
        "err_mem_write":          err_mem_write();
        "err_poison_wr":          err_poison_wr();
        "err_protocol":           err_protocol();
        "perr_request":           perr_request();
        "perr_message":           perr_message();
        "perr_slice":             perr_slice();
        "perr_io_burst":          perr_io_burst();
        "perr_fwd_unique_no_data": perr_fwd_unique_no_data();
        "perr_once_no_data":      perr_once_no_data();
        "perr_bad_snp_state":     perr_bad_snp_state();
        "perr_owner_no_data":     perr_owner_no_data();
        "err_two_sf_ways":        err_two_sf_ways();
        "err_sf_lost_completion": err_sf_lost_completion();
        "reg_capture_hold":       reg_capture_hold();
        "reg_reset_access":       reg_reset_access();
        "reg_maint":              reg_maint();
        "reg_access_types":       reg_access_types();
        "reg_capture_clear":      reg_capture_clear();
        "reg_maint_before_init":  reg_maint_before_init();
        "reg_inject":             reg_inject();
        "inj_cancel_data":        inj_cancel_data();
        "inj_redouble_data":      inj_redouble_data();
        "inj_rearm_sf":           inj_rearm_sf();
        "inj_rearm_tag":          inj_rearm_tag();
        "inj_rearm_data":         inj_rearm_data();
        "reg_irq":                reg_irq();
        "io_bursts":              io_bursts();
        "io_page_burst":          io_page_burst();
        "io_wrap_ring":           io_wrap_ring();
        "io_ordering":            io_ordering();
        "io_outstanding":         io_outstanding();
        "io_errors":              io_errors();
        "rst_idle":               rst_idle();
        "rst_mid_traffic":        rst_mid_traffic();
        "rst_during_init":        rst_during_init();
        "rand_coherence", "rand_one_line", "rand_large", "rand_same_set", "rand_backpressure",
        "rand_tracker_full", "rand_io_mix", "rand_atomics", "rand_slow_writes":
                                  random_run();
        "rand_errors":            rand_errors();
        "rand_maint":             rand_maint();
        "rand_reset":             rand_reset();
        "lat_slc_hit":            lat_slc_hit();
        "lat_forward":            lat_forward();
        "bw_slc_hit":             bw_slc_hit();
        "bw_mem_stream":          bw_mem_stream();
        "hold_bound":             hold_bound();
        "fair_one_line":          fair(1'b0, 1'b0);
        "fair_one_line_atomic":   fair(1'b1, 1'b0);
        "err_mem_read_beat0_atomic":  err_mem_read_atomic(2'b01);
        "err_mem_read_beat1_atomic":  err_mem_read_atomic(2'b10);
        "err_mem_read_one_beat_read": err_mem_read_one_beat_read();
        "err_mem_read_one_beat_write": err_mem_read_one_beat_write();
        "err_atomic_poisoned_operand": err_atomic_poisoned_operand();
        "dt_read_once_reuse":     dt_read_once_reuse();
        "sf_free_claim_rows":     sf_free_claim_rows();
        "mem_write_full":         mem_write_full();
        "binv_pool_full":         binv_pool_full();
        "request_all_slices":     request_all_slices();
        "mem_reads_general_pool": mem_reads_general_pool();
        "clean_not_held":         clean_not_held();
        "ptl_write_early_io_read": ptl_write_early_io_read();
        "maint_held_io_read":     maint_held_io_read();
        "binv_held_io_read":      binv_held_io_read();
        "io_read_dirty_owner":    io_read_dirty_owner();
        "perr_bad_snp_state_b":   perr_bad_snp_state_b();
        "perr_owner_no_data_b":   perr_owner_no_data_b();
        "reg_address_map":        reg_address_map();
        "rst_init_quiet":         rst_init_quiet(1'b0);
        "rst_init_memory_quiet":  rst_init_quiet(1'b1);
        "io_outstanding_limit":   io_outstanding_limit();
        "reg_maint_status":       reg_maint_status();
        "grant_bound":            grant_bound();
        "evict_class_retry":      evict_class_retry();
        "evict_general_same_cycle": evict_general_same_cycle();
        default: begin
          fail($sformatf("no test named %0s", test));
          $fatal(1, "unknown test");
        end
      endcase
      env.end_test();
    endtask

    // -------------------------------------------------------------------------
    // Random traffic
    // -------------------------------------------------------------------------

    task random_run();
      env.random_traffic(1'b1);
      env.wait_cycles(int'(cfg.run_cycles));
      env.random_traffic(1'b0);
      check(env.ref_home.completions > 0, "no transaction completed");
      if (name == "dr5_binv_full_sets") begin
        check(hits("B1") + hits("B2") + hits("B3") > 0, "no back-invalidation of a full SF set");
      end
      if (name == "rand_io_mix") begin
        check(env.ref_home.io_owner_checks + env.ref_home.io_dirty_checks > 0, "no I/O read met a dirty owner");
      end
      if (cfg.expect_retries) begin
        check(env.ref_home.retries > 0 && env.ref_home.grants > 0,
              $sformatf("the tracker never filled: %0d retries, %0d credit grants", env.ref_home.retries,
                        env.ref_home.grants));
      end
    endtask

    // Memory read errors at a rate, and an injection into a random slice mask
    // every 500 cycles. The injections take the four kinds in a random order
    // in each group of four: single-bit into the SF, the tags and the data
    // array, and double-bit into the data array, the only array whose
    // uncorrectable error needs no reset. A slice
    // whose PENDING bit has cleared before the next arming made its
    // injection. Every pass reads its SF and tag sets before it writes a way,
    // and every entry written belongs to a line of the footprint, so once the
    // readback has looked up every line, each SF or tag injection made has
    // been read at least once. A data word can be overwritten whole or
    // dropped with a clean copy without a read, so the data classes are
    // bounded from below only by the double-bit injections whose poison the
    // reference home saw, and from above by the reads of the data array that
    // the transactions and memory writes of each slice can have made. No
    // error arises without an injection, so every capture holds the
    // syndrome of code data bits 0 and 1.
    task rand_errors();
      bit [31:0] status;
      bit [31:0] count;
      bit [31:0] value;
      bit [31:0] regs[4];
      longint    failed_reads;
      longint    limit;
      int        injections;
      int        array;
      int        kind;
      int        order[4];
      bit        double_bit;
      bit [3:0]  mask;
      int        made[4];
      bit [3:0]  armed[4];
      int        classes[4];
      classes = '{int'(ERR_SF_CORR), int'(ERR_TAG_CORR), int'(ERR_DATA_CORR), int'(ERR_DATA_UNCORR)};
      foreach (data_armed[d, s]) data_armed[d][s].delete();
      env.random_traffic(1'b1);
      injections = 0;
      foreach (made[k]) begin
        made[k]  = 0;
        armed[k] = '0;
      end
      for (longint cycle = 0; cycle < longint'(cfg.run_cycles); cycle += 500) begin
        if (injections % 4 == 0) begin
          order = '{0, 1, 2, 3};
          for (int i = 3; i > 0; i--) begin
            int j;
            int held;
            j        = int'(rng.below(i + 1));
            held     = order[i];
            order[i] = order[j];
            order[j] = held;
          end
        end
        kind       = order[injections % 4];
        array      = (kind == 3) ? int'(ECC_DATA) : kind;
        double_bit = kind == 3;
        mask       = 4'(rng.range(1, 15));
        if (array == int'(ECC_DATA)) begin
          for (int s = 0; s < NUM_SLICES; s++) begin
            if (!mask[s]) continue;
            data_armed[double_bit][s].push_back(lhn_clock::now);
            if (double_bit) void'(env.ref_home.inj_arm(s));
          end
        end
        write_reg(REG_INJ_CTRL, 32'h1 | (32'(array) << 1) | (32'(double_bit) << 3) | (32'(mask) << 4));
        injections++;
        armed[kind] |= mask;
        env.wait_cycles(500);
        read_reg(REG_INJ_CTRL, value);
        made[kind] += $countones(mask & ~value[11:8]);
      end
      write_reg(REG_INJ_CTRL, 32'h0);
      env.random_traffic(1'b0);
      env.quiesce();
      env.readback();
      read_reg(REG_ERR_STATUS, status);
      check(!status[int'(ERR_SF_UNCORR)] && !status[int'(ERR_TAG_UNCORR)],
            $sformatf("single-bit SF and tag injections logged uncorrectable errors, ERR_STATUS %08h", status));
      failed_reads = 0;
      foreach (env.mem[s]) failed_reads += env.mem[s].read_errors;
      read_reg(err_count(int'(ERR_MEM_READ)), count);
      check(longint'(count) == failed_reads,
            $sformatf("ERR_COUNT[MEM_READ] is %0d after %0d failed memory reads", count, failed_reads));
      foreach (classes[k]) begin
        if (k == 3) continue;
        read_reg(err_count(classes[k] + 1), count);
        if (k != int'(ECC_DATA)) begin
          check(count == 0, $sformatf("ERR_COUNT[%0d] is %0d after single-bit injections only", classes[k] + 1,
                                      count));
        end
      end
      check(failed_reads == 0 || status[int'(ERR_MEM_READ)], "failed memory reads not logged in ERR_STATUS");

      // Each class against the injections into its array
      for (int k = 0; k < 4; k++) begin
        int     cls;
        longint addr;
        bit     uncorrectable;
        cls           = classes[k];
        uncorrectable = k == 3;
        read_reg(err_count(cls), count);
        read_capture(cls, regs);
        $display("rand_errors: class %0d counted %0d events from %0d injections made into slices %04b", cls, count,
                 made[k], armed[k]);
        check(status[cls] == (count != 0) && regs[3][31] == status[cls],
              $sformatf("class %0d: ERR_STATUS bit %0b, ERR_COUNT %0d and CAPTURE_INFO %08h disagree", cls,
                        status[cls], count, regs[3]));
        check(armed[k] != 0 || count == 0, $sformatf("class %0d counted %0d events with no injection armed", cls, count));
        if (k < int'(ECC_DATA)) begin
          check(count >= 32'(made[k]), $sformatf("class %0d counted %0d events after %0d injections were made", cls,
                                                  count, made[k]));
        end else begin
          limit = data_count_limit(uncorrectable);
          $display("rand_errors: class %0d may count at most %0d events over %0d reads of the data array", cls, limit,
                   array_read_total());
          check(longint'(count) <= limit,
                $sformatf("class %0d counted %0d events, more than the %0d that the data array reads allow", cls, count,
                          limit));
        end
        if (uncorrectable) begin
          $display("rand_errors: %0d lines read with the poison of a double-bit injection", env.ref_home.inj_bound());
          check(count >= 32'(env.ref_home.inj_bound()),
                $sformatf("class %0d counted %0d events after %0d reads showed injected poison", cls, count,
                          env.ref_home.inj_bound()));
        end
        if (!regs[3][31]) continue;

        // The first event: a footprint line of an armed slice, its set, the
        // syndrome of the array's code for the injected bits
        addr = longint'({regs[1][15:0], regs[0]});
        check(addr[5:0] == 0 && int'(slice_of(PA_WIDTH'(addr))) == int'(regs[2][17:16]) && armed[k][regs[2][17:16]],
              $sformatf("class %0d captured address %012h in slice %0d, which was not armed", cls, addr,
                        regs[2][17:16]));
        check(int'(regs[2][10:0]) == (k == int'(ECC_SF) ? int'(addr[16:6]) : int'(addr[15:6])),
              $sformatf("class %0d captured set %03h for address %012h", cls, regs[2][10:0], addr));
        check(int'(regs[3][7:0]) == injected_syndrome(lhn_ecc_array_e'(k < 3 ? k : 2), uncorrectable),
              $sformatf("class %0d captured syndrome %02h, expected %02h of an injected %0s error", cls,
                        regs[3][7:0], injected_syndrome(lhn_ecc_array_e'(k < 3 ? k : 2), uncorrectable),
                        uncorrectable ? "double-bit" : "single-bit"));
        check(in_footprint(lhn_laddr_t'(addr >> LINE_OFFSET_WIDTH)),
              $sformatf("class %0d captured address %012h outside the footprint", cls, addr));
      end
      $display("rand_errors: %0d injections armed, %0d failed memory reads", injections, failed_reads);
    endtask

    // Each transaction or memory write reads at most one line of its slice's
    // data array. No more words of it are in error than the injections of
    // the kind armed in the slice before the read whose arming the line's
    // last SLC write followed, nor more than the line's 8.
    function longint data_count_limit(bit double_bit);
      longint limit;
      limit = 0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        foreach (env.ref_home.array_reads[s][r]) begin
          int words;
          words = 0;
          foreach (data_armed[double_bit][s][k]) begin
            if (inj_reaches(data_armed[double_bit][s][k], env.ref_home.array_read_written[s][r],
                            env.ref_home.array_reads[s][r])) words++;
          end
          if (words > int'(WORDS_PER_LINE)) words = int'(WORDS_PER_LINE);
          limit += longint'(words);
        end
      end
      return limit;
    endfunction

    function longint array_read_total();
      longint total;
      total = 0;
      for (int s = 0; s < NUM_SLICES; s++) total += longint'(env.ref_home.array_reads[s].size());
      return total;
    endfunction

    function bit in_footprint(lhn_laddr_t line);
      foreach (env.footprint[k]) if (env.footprint[k] == line) return 1'b1;
      return 1'b0;
    endfunction

    task rand_reset();
      for (int round = 0; round < 3; round++) begin
        env.random_traffic(1'b1);
        $display("rand_reset: reset %0d after %0d completed requests", round, env.ref_home.completions);
        env.wait_cycles(int'(cfg.run_cycles / 4) + int'(rng.below(500)));
        env.reset_dut(int'(rng.range(2, 20)));
        env.wait_init();
      end
      random_run();
    endtask

    // -------------------------------------------------------------------------
    // Bring-up
    // -------------------------------------------------------------------------

    // One RD_SHARED to a line that no cache and no SLC holds
    task smoke_read();
      lhn_laddr_t line;
      lhn_rn_op   o;
      line = fresh_line();
      run_op(4, OP_RD_SHARED, line, o);
      check(!o.got_error && o.rerr == 0, "RD_SHARED to an uncached line failed");
      check(o.rstate == CS_E, $sformatf("RD_SHARED to an uncached line granted %0s", o.rstate.name()));
      check(env.rn[4].state_of(line) == CS_E, "the line is not held in E after the read");
      check(env.mem[slice_of_l(line)].reads_done == 1, "the read did not go to memory exactly once");
      evict_line(4, line);
    endtask

    // One WB_DIRTY of a stored line, then a read that must see the stored data
    task smoke_writeback();
      lhn_laddr_t line;
      lhn_rn_op   o;
      int         prior;
      line = fresh_line();
      do_op(1, OP_RD_UNIQUE, line);
      store(1, line);
      check(env.rn[1].state_of(line) == CS_M, "the line is not held in M after the store");
      prior = hits("E1");
      run_op(1, OP_WB_DIRTY, line, o);
      check(!o.got_error, "WB_DIRTY answered ERROR");
      expect_row("E1", prior);
      check(env.rn[1].state_of(line) == CS_I, "the line is still held after WB_DIRTY");
      run_op(4, OP_RD_SHARED, line, o);
      check(!o.got_error && o.rerr == 0, "the read after WB_DIRTY failed");
      release_line(line);
    endtask

    // -------------------------------------------------------------------------
    // Outcome tables
    // -------------------------------------------------------------------------

    task dt_reads();
      lhn_laddr_t line;
      lhn_rn_op   o;
      int         prior;
      string      slc_states[3] = '{"I", "SLC_CLEAN", "SLC_DIRTY"};

      // R1 and R5 with an SLC miss, a clean hit and a dirty hit
      foreach (slc_states[k]) begin
        line = fresh_line();
        setup(line, slc_states[k]);
        case_row("R1", 4, OP_RD_SHARED, line);
        release_line(line);
        line = fresh_line();
        setup(line, slc_states[k]);
        prior = hits("R5");
        run_op(4, OP_RD_UNIQUE, line, o);
        expect_row("R5", prior);
        check(o.rstate == ((k == 2) ? CS_M : CS_E), $sformatf("R5 on %0s granted %0s", slc_states[k], o.rstate.name()));
        release_line(line);
      end

      // R2 and R6 on S, with and without an SLC copy
      foreach (slc_states[k]) begin
        string state;
        state = (k == 0) ? "S" : (k == 1) ? "S_SLC_CLEAN" : "S_SLC_DIRTY";
        line  = fresh_line();
        setup(line, state);
        case_row("R2", 4, OP_RD_SHARED, line);
        case_row("R6", 5, OP_RD_UNIQUE, line);
        release_line(line);
        line = fresh_line();
        setup(line, state);
        case_row("R6", 2, OP_RD_UNIQUE, line);
        release_line(line);
      end

      // Forwards
      line = fresh_line();
      setup(line, "O");
      case_row("R3", 4, OP_RD_SHARED, line);
      release_line(line);
      line = fresh_line();
      setup(line, "UE");
      case_row("R4", 4, OP_RD_SHARED, line);
      release_line(line);
      line = fresh_line();
      setup(line, "UM");
      case_row("R4", 4, OP_RD_SHARED, line);
      release_line(line);
      line = fresh_line();
      setup(line, "O");
      case_row("R7", 2, OP_RD_UNIQUE, line);
      release_line(line);
      line = fresh_line();
      setup(line, "O3");
      case_row("R8", 2, OP_RD_UNIQUE, line);
      release_line(line);
      line = fresh_line();
      setup(line, "O");
      case_row("R8", 4, OP_RD_UNIQUE, line);
      release_line(line);
      line = fresh_line();
      setup(line, "UE");
      case_row("R9", 4, OP_RD_UNIQUE, line);
      release_line(line);
      line = fresh_line();
      setup(line, "UM");
      case_row("R9", 4, OP_RD_UNIQUE, line);
      release_line(line);

      // R10: a read from the recorded owner, and RD_SHARED from a recorded sharer
      line = fresh_line();
      setup(line, "UM");
      perr_read_from_owner(line);
      release_line(line);
      line = fresh_line();
      setup(line, "S");
      error_case("R10S", 2, OP_RD_SHARED, line);
      release_line(line);
    endtask

    task perr_read_from_owner(lhn_laddr_t line);
      error_case("R10", 1, OP_RD_SHARED, line);
    endtask

    // A request that the outcome tables answer with ERROR, leaving the SF unchanged
    task error_case(string row, int port, lhn_opcode_e op, lhn_laddr_t line);
      lhn_req_t    req;
      lhn_rn_op    o;
      lhn_cstate_e held;
      int          prior;
      prior      = hits(row);
      held       = env.rn[port].state_of(line);
      req        = '0;
      req.addr   = lhn_addr_of(line);
      req.opcode = op;
      req.txn_id = 6'd63;
      o = env.rn[port].issue_raw(req, 1'b1);
      env.wait_op(o);
      check(o.got_error, $sformatf("%0s from port %0d was not answered RSPO_ERROR", op.name(), port));
      check(env.rn[port].state_of(line) == held, $sformatf("%0s answered ERROR changed the line at port %0d",
                                                            op.name(), port));
      expect_row(row, prior);
    endtask

    task dt_upgrades();
      lhn_laddr_t line;
      lhn_rn_op   o;
      line = fresh_line();
      setup(line, "S");
      case_row("U1", 1, OP_UPGRADE, line);
      release_line(line);
      line = fresh_line();
      setup(line, "O");
      case_row("U2", 1, OP_UPGRADE, line);
      release_line(line);
      line = fresh_line();
      setup(line, "O");
      case_row("U3", 2, OP_UPGRADE, line);
      release_line(line);
      line = fresh_line();
      setup(line, "UE");
      error_case("U4", 1, OP_UPGRADE, line);
      release_line(line);
      line = fresh_line();
      setup(line, "S");
      run_op(3, OP_UPGRADE, line, o);
      check(o.got_fail, "UPGRADE from a non-holder did not fail");
      release_line(line);
    endtask

    // Sixteen dirty lines of one SLC set, so that the next fill needs a victim
    task fill_slc_set(lhn_laddr_t line);
      for (int k = 1; k <= SLC_WAYS; k++) begin
        lhn_laddr_t other;
        other = line;
        other[LINE_ADDR_WIDTH-1:SLC_SET_WIDTH] = line[LINE_ADDR_WIDTH-1:SLC_SET_WIDTH] + (LINE_ADDR_WIDTH - SLC_SET_WIDTH)'(k * 64);
        other = lhn_make_line(lhn_slice_of_line(line), other[13:0], other[41:14]);
        do_op(5 + k % 8, OP_RD_UNIQUE, other);
        store(5 + k % 8, other);
        do_op(5 + k % 8, OP_WB_DIRTY, other);
      end
    endtask

    // As fill_slc_set, with the reads and the writebacks of all sixteen lines in flight together
    task fill_slc_set_parallel(lhn_laddr_t line, int round);
      lhn_laddr_t others[SLC_WAYS];
      lhn_rn_op   ops[$];
      foreach (others[k]) begin
        lhn_laddr_t other;
        other = line;
        other[LINE_ADDR_WIDTH-1:SLC_SET_WIDTH] = line[LINE_ADDR_WIDTH-1:SLC_SET_WIDTH] +
                                                 (LINE_ADDR_WIDTH - SLC_SET_WIDTH)'((k + 1 + round * SLC_WAYS) * 64);
        others[k] = lhn_make_line(lhn_slice_of_line(line), other[13:0], other[41:14]);
      end
      foreach (others[k]) ops.push_back(env.rn[k].issue(OP_RD_UNIQUE, others[k]));
      foreach (ops[k]) if (ops[k] != null) env.wait_op(ops[k]);
      ops.delete();
      foreach (others[k]) store(k, others[k]);
      foreach (others[k]) ops.push_back(env.rn[k].issue(OP_WB_DIRTY, others[k]));
      foreach (ops[k]) if (ops[k] != null) env.wait_op(ops[k]);
    endtask

    task dt_evictions();
      lhn_laddr_t line;
      lhn_rn_op   a;
      lhn_rn_op   b;
      for (int full = 0; full < 2; full++) begin
        line = fresh_line();
        if (full != 0) fill_slc_set(line);
        setup(line, "UM");
        case_row("E1", 1, OP_WB_DIRTY, line);
        line = fresh_line();
        if (full != 0) fill_slc_set(line);
        setup(line, "O");
        case_row("E1", 1, OP_WB_DIRTY, line);
        release_line(line);
        line = fresh_line();
        setup(line, "O");
        error_case("E1E", 1, OP_EVICT, line);
        error_case("E1E", 1, OP_WB_CLEAN, line);
        release_line(line);
        line = fresh_line();
        if (full != 0) fill_slc_set(line);
        setup(line, "UE");
        case_row("E2", 1, OP_WB_CLEAN, line);
      end
      line = fresh_line();
      setup(line, "SLC_CLEAN");
      do_op(1, OP_RD_SHARED, line);
      case_row("E3", 1, OP_WB_CLEAN, line);
      line = fresh_line();
      setup(line, "UE");
      case_row("E4", 1, OP_EVICT, line);
      line = fresh_line();
      setup(line, "S");
      case_row("E6", 2, OP_EVICT, line);
      release_line(line);
      line = fresh_line();
      setup(line, "O");
      case_row("E6", 2, OP_WB_CLEAN, line);
      release_line(line);

      // E5: the eviction is overtaken by an INV of a request accepted in the same cycle at a lower port
      line = fresh_line();
      do_op(5, OP_RD_SHARED, line);
      do_op(6, OP_RD_SHARED, line);
      a = env.rn[3].issue(OP_RD_UNIQUE, line);
      b = env.rn[5].issue(OP_EVICT, line);
      env.wait_op(a);
      env.wait_op(b);
      check(hits("E5") > 0, "row E5 was not reached");
      release_line(line);
    endtask

    task write_case(string row, string state, int port, bit full, bit [63:0] be);
      lhn_laddr_t line;
      lhn_rn_op   o;
      int         prior;
      line  = fresh_line();
      setup(line, state);
      prior = hits(row);
      o     = env.rn[port].issue_write(line, full, rng.line(), be);
      env.wait_op(o);
      expect_row(row, prior);
      do_op(7, OP_RD_SHARED, line);
      release_line(line);
    endtask

    task dt_writes();
      bit [63:0] masks[4] = '{64'h0000_0000_00FF_FF0F, 64'h0, 64'hFFFF_FFFF_FFFF_FFFF, 64'h8000_0001_0000_0000};
      foreach (masks[k]) begin
        write_case("W1", "I", 4, 1'b0, masks[k]);
        write_case("W1", "SLC_DIRTY", 4, 1'b0, masks[k]);
        write_case("W2", "S", 4, 1'b0, masks[k]);
        write_case("W3", "O", 4, 1'b0, masks[k]);
        write_case("W3", "O3", 4, 1'b0, masks[k]);
        write_case("W4", "UE", 4, 1'b0, masks[k]);
        write_case("W4", "UM", 4, 1'b0, masks[k]);
      end
      write_case("W5", "I", 4, 1'b1, '1);
      write_case("W5", "SLC_CLEAN", 4, 1'b1, '1);
      write_case("W6", "S", 4, 1'b1, '1);
      write_case("W6", "O", 4, 1'b1, '1);
      write_case("W6", "UM", 4, 1'b1, '1);
    endtask

    // Operand of an atomic chosen from the line's value at home, so that CAS
    // can be made to match
    function bit [127:0] atomic_operand(lhn_laddr_t line, int offset, lhn_atomic_op_e aop,
                                        lhn_atomic_size_e size, bit match);
      bit [63:0] current;
      bit [63:0] swap;
      current = '0;
      if (env.ref_home.lines.exists(line)) begin
        current = lhn_atomic_read(env.ref_home.lines[line].home[0].data, lhn_addr_of(line) | 48'(offset), size);
      end else begin
        current = lhn_atomic_read(env.store.read(line), lhn_addr_of(line) | 48'(offset), size);
      end
      swap = rng.next();
      if (aop != ATOMIC_CAS) return {rng.next(), rng.next()};
      if (size == ATOMIC_SIZE_32) return {64'h0, swap[31:0], match ? current[31:0] : ~current[31:0]};
      return {swap, match ? current : ~current};
    endfunction

    task atomic_case(string row, string state, lhn_atomic_op_e aop, lhn_atomic_size_e size, bit match);
      lhn_laddr_t line;
      lhn_rn_op   o;
      int         prior;
      int         offset;
      line   = fresh_line();
      setup(line, state);
      offset = int'(rng.below(LINE_BYTES / lhn_atomic_bytes(size))) * lhn_atomic_bytes(size);
      prior  = hits(row);
      o = env.rn[4].issue_atomic(line, offset, aop, size, atomic_operand(line, offset, aop, size, match));
      env.wait_op(o);
      expect_row(row, prior);
      do_op(7, OP_RD_SHARED, line);
      release_line(line);
    endtask

    task dt_atomics();
      string rows[4]   = '{"A1", "A2", "A3", "A4"};
      string states[4] = '{"I", "S", "O", "UM"};
      for (int op = 0; op <= int'(ATOMIC_CAS); op++) begin
        for (int size = 0; size < 2; size++) begin
          foreach (rows[k]) atomic_case(rows[k], states[k], lhn_atomic_op_e'(op), lhn_atomic_size_e'(size), 1'b1);
        end
      end
      atomic_case("A1", "SLC_DIRTY", ATOMIC_CAS, ATOMIC_SIZE_64, 1'b0);
      atomic_case("A2", "S", ATOMIC_CAS, ATOMIC_SIZE_32, 1'b0);
    endtask

    // Rows A1 and O1 on a clean SLC copy, and O1 on SLC copies under sharers
    task dt_slc_cells();
      string states[4] = '{"SLC_CLEAN", "SLC_DIRTY", "S_SLC_CLEAN", "S_SLC_DIRTY"};
      atomic_case("A1", "SLC_CLEAN", ATOMIC_ADD, ATOMIC_SIZE_64, 1'b0);
      atomic_case("A1", "SLC_CLEAN", ATOMIC_CAS, ATOMIC_SIZE_32, 1'b1);
      foreach (states[k]) begin
        lhn_laddr_t line;
        line = fresh_line();
        setup(line, states[k]);
        io_line(1'b0, line, k);
        release_line(line);
      end
    endtask

    // -------------------------------------------------------------------------
    // I/O port helpers
    // -------------------------------------------------------------------------

    task io_line(bit is_write, lhn_laddr_t line, int id, bit sparse = 1'b0);
      lhn_io_burst b;
      b = env.io.make(is_write, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, id, sparse);
      env.io.submit(b);
      env.wait_burst(b);
    endtask

    task dt_read_once();
      string states[5] = '{"I", "S", "O", "UE", "UM"};
      string rows[5]   = '{"O1", "O1", "O2", "O3", "O3"};
      foreach (states[k]) begin
        lhn_laddr_t line;
        line = fresh_line();
        setup(line, states[k]);
        io_line(1'b0, line, k);
        if (k >= 2) check(hits(rows[k]) > 0, $sformatf("row %0s was not reached", rows[k]));
        release_line(line);
      end
    endtask

    // A READ_ONCE whose data array read waits behind stalled DAT out beats,
    // while a new request can take a freed entry at once. The corrected error
    // in its line must be captured with the READ_ONCE's own address, port and
    // opcode.
    task dt_read_once_reuse();
      lhn_laddr_t   line;
      lhn_laddr_t   other;
      lhn_laddr_t   fillers[12];
      lhn_rn_op     filler_ops[12];
      lhn_rn_op     other_op;
      lhn_io_burst  b;
      lhn_capture_t exp;
      bit [31:0]    first[4];
      bit [31:0]    count;
      int           cls;
      int unsigned  low_max;
      cls   = int'(ERR_DATA_CORR);
      line  = lhn_make_line(3, {4'h1, 10'h0A5}, 28'h0E00);
      other = lhn_make_line(3, {4'h1, 10'h0B6}, 28'h0E01);
      foreach (fillers[k]) fillers[k] = lhn_make_line(3, {4'h2, 10'(10'h040 + k * 9)}, 28'(28'h0E10 + k));
      expect_no_error(cls);
      write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << cls));

      // Clean SLC copies for the stalled reads, and the line with its error
      foreach (fillers[k]) setup(fillers[k], "SLC_CLEAN");
      do_op(1, OP_RD_UNIQUE, line);
      store(1, line);
      inject(2, 1'b0, 3);
      do_op(1, OP_WB_DIRTY, line);
      expect_injected();

      // DAT out stalls at every requester. The SLC hits of two ports fill their
      // port and fabric buffers, the slice's fabric queue, its data out merge
      // and the data array's output FIFO, so the next direct read waits in its
      // bank queue.
      low_max               = cfg.ready_low_max;
      cfg.ready_low_max     = 100000;
      cfg.dat_ready_pct     = 0;
      foreach (fillers[k]) filler_ops[k] = env.rn[1 + k % 2].issue(OP_RD_SHARED, fillers[k]);
      env.wait_cycles(150);
      b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 3);
      env.io.submit(b);
      env.wait_cycles(80);
      other_op = env.rn[5].issue(OP_RD_SHARED, other);
      env.wait_cycles(150);
      check(!b.done, "the READ_ONCE finished while DAT out was stalled");
      cfg.dat_ready_pct = 100;
      cfg.ready_low_max = low_max;

      foreach (filler_ops[k]) env.wait_op(filler_ops[k]);
      env.wait_op(other_op);
      env.wait_burst(b);
      exp = capture_of(longint'(lhn_addr_of(line)), 3, int'(line[9:0]), 1'b1, 16, int'(OP_READ_ONCE),
                       -1, 8);
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);
      foreach (fillers[k]) release_line(fillers[k]);
      release_line(other);
      release_line(line);
    endtask

    // -------------------------------------------------------------------------
    // Back-invalidation
    // -------------------------------------------------------------------------

    // Line k of one SF set of one slice
    function lhn_laddr_t sf_set_line(int slice, bit [10:0] set, int k);
      return lhn_make_line(slice, {3'(k), set}, 28'(k >> 1) + 28'h0300);
    endfunction

    // Back-invalidations of six full SF sets at once, with snoop answers held
    // back, so that every back-invalidation entry is busy
    task dt_binv_pool(int hold);
      lhn_rn_op ops[$];
      int       prior;
      for (int set = 0; set < 6; set++) begin
        for (int i = 0; i < SF_WAYS; i++) begin
          do_op(i, OP_RD_SHARED, sf_set_line(1, 11'h1A0 + 11'(set), i));
        end
      end
      prior = hits("B3");
      foreach (env.rn[p]) env.rn[p].snoop_hold = hold;
      for (int set = 0; set < 6; set++) begin
        ops.push_back(env.rn[set].issue(OP_RD_SHARED, sf_set_line(1, 11'h1A0 + 11'(set), SF_WAYS)));
      end
      foreach (ops[k]) env.wait_op(ops[k]);
      foreach (env.rn[p]) env.rn[p].snoop_hold = 0;
      check(hits("B3") >= prior + 6, $sformatf("%0d back-invalidations of six full SF sets",
                                               hits("B3") - prior));
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();
    endtask

    task dt_binv();
      string states[3] = '{"S", "O", "UE"};
      string rows[3]   = '{"B1", "B2", "B3"};
      foreach (states[k]) begin
        int prior;
        prior = hits(rows[k]);
        for (int i = 0; i <= SF_WAYS; i++) begin
          lhn_laddr_t line;
          line = sf_set_line(k + 1, 11'h2C3 + 11'(k), i);
          case (states[k])
            "S": begin
              do_op(i % 8, OP_RD_SHARED, line);
              do_op(8 + i % 8, OP_RD_SHARED, line);
            end
            "O": begin
              do_op(i % 8, OP_RD_UNIQUE, line);
              store(i % 8, line);
              do_op(8 + i % 8, OP_RD_SHARED, line);
            end
            default: do_op(i % 16, OP_RD_SHARED, line);
          endcase
        end
        env.wait_cycles(50);
        check(hits(rows[k]) > prior, $sformatf("row %0s: no back-invalidation of a full SF set", rows[k]));
        foreach (env.rn[p]) env.rn[p].evict_all();
        env.quiesce();
      end
    endtask

    // -------------------------------------------------------------------------
    // Maintenance through the registers
    // -------------------------------------------------------------------------

    task maint(lhn_maint_op_e op, lhn_laddr_t base, lhn_laddr_t limit, bit wait_done = 1'b1);
      bit                      err;
      bit [APB_DATA_WIDTH-1:0] status;
      bit [PA_WIDTH-1:0]       base_addr;
      bit [PA_WIDTH-1:0]       limit_addr;
      base_addr  = lhn_addr_of(base);
      limit_addr = lhn_addr_of(limit);
      env.ref_home.maint_touch(base, limit, op == MAINT_FLUSH);
      env.apb_write(REG_MAINT_BASE_LO, base_addr[31:0], err);
      check(!err, "MAINT_BASE_LO write refused");
      env.apb_write(REG_MAINT_BASE_HI, {16'h0, base_addr[47:32]}, err);
      env.apb_write(REG_MAINT_LIM_LO, limit_addr[31:0], err);
      env.apb_write(REG_MAINT_LIM_HI, {16'h0, limit_addr[47:32]}, err);
      env.apb_write(REG_MAINT_CTRL, 32'h10 | 32'(op), err);
      check(!err, "maintenance start refused");
      if (!wait_done) return;
      for (int i = 0; i < 200000; i++) begin
        env.apb_read(REG_MAINT_STATUS, status, err);
        if (status[1]) break;
        env.wait_cycles(20);
      end
      check(status[1] && !status[0], $sformatf("maintenance did not finish, status %08h", status));
      env.ref_home.maint_touch(base, limit, op == MAINT_FLUSH);
    endtask

    // After a clean with no traffic, memory holds every line's value
    task check_memory_clean(lhn_laddr_t base, lhn_laddr_t limit, bit all);
      foreach (env.ref_home.lines[a]) begin
        lhn_ref_line rec;
        bit          ok;
        rec = env.ref_home.lines[a];
        if (!all && !(a >= base && a < limit)) continue;
        if (rec.view.sf == SF_U && (rec.view.hv[rec.view.owner] == HV_M || rec.view.hv[rec.view.owner] == HV_EM)) begin
          if (env.rn[rec.view.owner].state_of(a) == CS_M) begin
            fail($sformatf("line %0s still M in port %0d after the clean", lhn_addr_str(a), rec.view.owner));
            continue;
          end
        end
        ok = 1'b0;
        foreach (rec.home[i]) if (rec.home[i].matches_bytes(env.store.read(a), '1)) ok = 1'b1;
        if (!ok) fail($sformatf("memory of line %0s is %0s after the clean, the line holds %0s", lhn_addr_str(a),
                                lhn_line_str(env.store.read(a)), rec.home[0].str()));
      end
    endtask

    task dt_maint();
      lhn_laddr_t lines[8];
      string      states[8] = '{"I", "S", "O", "UE", "UM", "SLC_DIRTY", "SLC_CLEAN", "S_SLC_DIRTY"};
      foreach (lines[k]) begin
        lines[k] = lhn_make_line(k % NUM_SLICES, 14'(k * 3 + 1), 28'h0500);
        setup(lines[k], states[k]);
      end

      // CLEAN of the whole range, then CLEAN_INV of half of it
      maint(MAINT_CLEAN, 42'h0, 42'h3FF_FFFF_FFFF);
      check_memory_clean(42'h0, 42'h3FF_FFFF_FFFF, 1'b1);
      check(hits("C2") > 0 && hits("C3") > 0, "rows C2 and C3 were not reached");
      maint(MAINT_CLEAN_INV, lines[0], lines[4]);
      env.wait_cycles(10);

      // Empty range and FLUSH
      maint(MAINT_CLEAN, lines[3], lines[3]);
      foreach (lines[k]) release_line(lines[k]);
      foreach (lines[k]) setup(lines[k], "O");
      maint(MAINT_FLUSH, 0, 0);
      check_memory_clean(0, 0, 1'b1);
      foreach (lines[k]) begin
        foreach (env.rn[p]) check(env.rn[p].state_of(lines[k]) == CS_I, $sformatf("port %0d keeps a line after FLUSH", p));
      end
    endtask

    // A full clean, a range clean and invalidate over part of the footprint,
    // and a flush, each under traffic
    task rand_maint();
      lhn_laddr_t base;
      env.random_traffic(1'b1);
      env.wait_cycles(2000);
      maint(MAINT_CLEAN, 42'h0, 42'h3FF_FFFF_FFFF);
      env.wait_cycles(1000);
      base = 42'h0_0000 + 42'(rng.below(4)) * 42'h1_0000;
      maint(MAINT_CLEAN_INV, base, base + 42'h2_0000);
      env.wait_cycles(1000);
      maint(MAINT_FLUSH, 42'h0, 42'h0);
      env.wait_cycles(1000);
      env.random_traffic(1'b0);
    endtask

    task maint_under_traffic(lhn_maint_op_e op);
      int binv_prior;
      int walk_prior;
      env.random_traffic(1'b1);
      env.wait_cycles(2000);
      binv_prior = hits("B1") + hits("B2") + hits("B3");
      walk_prior = hits("I1") + hits("I2") + hits("I3");
      maint(op, 42'h0, 42'h3FF_FFFF_FFFF);
      check(hits("B1") + hits("B2") + hits("B3") > binv_prior, "no back-invalidation while the walk ran");
      check(hits("I1") + hits("I2") + hits("I3") > walk_prior, "the walk invalidated no line under traffic");
      env.wait_cycles(2000);
      env.random_traffic(1'b0);
    endtask

    // -------------------------------------------------------------------------
    // Failed transactions
    // -------------------------------------------------------------------------

    function int slice_of_l(lhn_laddr_t line);
      return lhn_slice_of_line(line);
    endfunction

    task dt_failed();
      lhn_laddr_t line;
      lhn_rn_op   o;

      // R1 and R5 with a failed memory read
      line = fresh_line();
      env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
      run_op(4, OP_RD_SHARED, line, o);
      check(o.rerr == 2'b11 && o.rstate == CS_I, "R1 with SLVERR was not failed");
      do_op(4, OP_RD_SHARED, line);
      release_line(line);
      line = fresh_line();
      env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_DECERR);
      run_op(4, OP_RD_UNIQUE, line, o);
      check(o.rerr == 2'b11 && o.rstate == CS_I, "R5 with DECERR was not failed");

      // R6 from a sharer loses its copy
      line = fresh_line();
      setup(line, "S");
      env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
      run_op(2, OP_RD_UNIQUE, line, o);
      check(o.rerr == 2'b11 && env.rn[2].state_of(line) == CS_I, "R6 with a failed read kept the copy");
      release_line(line);

      // W1 on failed base data answers RSPO_ERROR
      line = fresh_line();
      env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
      o = env.rn[4].issue_write(line, 1'b0, rng.line(), 64'h0000_0000_0000_FFFF);
      o.expect_error = 1'b1;
      env.wait_op(o);
      check(o.got_error, "W1 on a failed read was not answered RSPO_ERROR");
      do_op(5, OP_RD_SHARED, line);
      release_line(line);

      // A poisoned write beat is read back poisoned
      line = fresh_line();
      o = env.rn[4].issue_write(line, 1'b0, rng.line(), '1);
      o.wpoison = 2'b01;
      env.wait_op(o);
      run_op(5, OP_RD_SHARED, line, o);
      check(o.rpoison == 2'b01, $sformatf("poisoned beat read back with poison %02b", o.rpoison));
      release_line(line);
    endtask

    task dr8_mem_err_write();
      lhn_laddr_t line;
      lhn_rn_op   o;
      bit [63:0]  masks[3] = '{64'h0000_0000_0000_00FF, 64'h0000_0000_FFFF_FFFF, 64'h0F0F_0000_0000_0000};
      foreach (masks[k]) begin
        line = fresh_line();
        env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
        o = env.rn[4].issue_write(line, 1'b0, rng.line(), masks[k]);
        o.expect_error = 1'b1;
        env.wait_op(o);
        check(o.got_error, "partial write on a failed read was not answered RSPO_ERROR");
        run_op(5, OP_RD_SHARED, line, o);
        check(o.rpoison != 0, "merged line of a failed read is not poisoned");
        release_line(line);
      end
      if (cfg.atomics) begin
        line = fresh_line();
        env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
        o = env.rn[4].issue_atomic(line, 8, ATOMIC_ADD, ATOMIC_SIZE_64, 128'h1);
        env.wait_op(o);
        check(o.old_err && o.old_poison, "atomic on a failed read did not fail");
      end
    endtask

    task sr4_mem_err_read();
      lhn_laddr_t line;
      lhn_rn_op   o;
      string      states[3] = '{"I", "I", "S"};
      lhn_opcode_e ops[3]   = '{OP_RD_SHARED, OP_RD_UNIQUE, OP_RD_UNIQUE};
      foreach (states[k]) begin
        line = fresh_line();
        setup(line, states[k]);
        env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
        run_op(k == 2 ? 2 : 4, ops[k], line, o);
        check(o.rerr == 2'b11 && o.rpoison == 2'b11 && o.rstate == CS_I, "failed read not answered in state I");
        run_op(k == 2 ? 2 : 4, OP_RD_SHARED, line, o);
        check(o.rerr == 0, "the read after the failed one failed too");
        release_line(line);
      end
      if (cfg.io_active || $test$plusargs("io")) begin
        line = fresh_line();
        env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
        io_line(1'b0, line, 3);
      end
    endtask

    // The set's dirty lines are written back together, so that several
    // victim writes are outstanding at once and their B responses can
    // reorder. The line must reach memory more than once, with a B response
    // of one of its writes overtaking or overtaken by another write's.
    task dr9_wb_reorder();
      lhn_laddr_t line;
      int         slice;
      int         writes;
      int         reorders;
      line  = fresh_line();
      slice = slice_of_l(line);
      for (int round = 0; round < 6; round++) begin
        do_op(1, OP_RD_UNIQUE, line);
        store(1, line);
        do_op(1, OP_WB_DIRTY, line);
        fill_slc_set_parallel(line, round);
      end
      env.quiesce();
      writes   = env.mem[slice].line_writes.exists(line) ? env.mem[slice].line_writes[line] : 0;
      reorders = env.mem[slice].line_b_reorders.exists(line) ? env.mem[slice].line_b_reorders[line] : 0;
      $display("dr9_wb_reorder: %0d writes of line %0s, %0d B responses out of order beside them, %0d on the slice",
               writes, lhn_addr_str(line), reorders, env.mem[slice].b_reorders);
      check(env.mem[slice].b_reorders > 0, "the memory model never completed writes out of order");
      check(writes >= 2, $sformatf("the line reached memory %0d times, expected at least 2", writes));
      check(reorders > 0, "no B response of the line's writes was out of order");
    endtask

    // One atomic, with the cycles at which its operand and its fill reach
    // the ports: the operand beat on DAT in of port 4, and the fill as the
    // last R beat of the line's memory read or the owner's last DAT_SNOOP
    // beat. An SLC hit has no fill at the ports and gives -1.
    task atomic_order_case(string row, string state, bit fill_first, output longint operand_cycle,
                           output longint fill_cycle, output longint answer_cycle, output longint wr_go_cycle);
      lhn_laddr_t       line;
      lhn_rn_op         o;
      lhn_atomic_op_e   aop;
      lhn_atomic_size_e size;
      int               prior;
      int               offset;
      int unsigned      ready_pct;
      int unsigned      low_max;
      line = fresh_line();
      setup(line, state);
      aop    = lhn_atomic_op_e'(rng.below(10));
      size   = lhn_atomic_size_e'(rng.below(2));
      offset = int'(rng.below(LINE_BYTES / lhn_atomic_bytes(size))) * lhn_atomic_bytes(size);

      // WR_GO held back by RSP out ready with a quick fill, or a slow fill.
      // WR_GO follows the owner's SNP_RESP, so the owner's data beats are
      // held behind it for the operand to come first.
      ready_pct = cfg.rsp_ready_pct;
      low_max   = cfg.ready_low_max;
      if (fill_first) begin
        cfg.rsp_ready_pct    = 5;
        cfg.ready_low_max    = 80;
        cfg.mem_read_lat_min = 8;
        cfg.mem_read_lat_max = 12;
      end else begin
        cfg.mem_read_lat_min = 200;
        cfg.mem_read_lat_max = 220;
        env.rn[1].snoop_data_hold = 150;
      end

      prior         = hits(row);
      operand_cycle = -1;
      fill_cycle    = -1;
      answer_cycle  = -1;
      o = env.rn[4].issue_atomic(line, offset, aop, size, atomic_operand(line, offset, aop, size, 1'b1));
      while (!o.done) begin
        env.wait_cycles(1);
        if (operand_cycle < 0 && env.rn[4].vif.rn_hn_dat_valid === 1'b1 &&
            env.rn[4].vif.rn_hn_dat.opcode == DAT_WRITE) begin
          operand_cycle = lhn_clock::now;
        end
        if (env.rn[1].vif.rn_hn_dat_valid === 1'b1 && env.rn[1].vif.rn_hn_dat.opcode == DAT_SNOOP) begin
          fill_cycle = lhn_clock::now;
        end
        if (env.rn[1].vif.rn_hn_rsp_valid === 1'b1 && env.rn[1].vif.rn_hn_rsp.opcode == RSPI_SNP_RESP) begin
          answer_cycle = lhn_clock::now;
        end
      end
      wr_go_cycle = o.wr_go_cycle;
      if (state == "I" && env.mem[slice_of_l(line)].line_read_done.exists(line)) begin
        fill_cycle = env.mem[slice_of_l(line)].line_read_done[line];
      end
      cfg.rsp_ready_pct         = ready_pct;
      cfg.ready_low_max         = low_max;
      env.rn[1].snoop_data_hold = 0;
      expect_row(row, prior);
      do_op(7, OP_RD_SHARED, line);
      release_line(line);
    endtask

    // Atomics on SLC miss, SLC hit and dirty-owner lines in both timings.
    // On a miss each order of operand and fill must have occurred at the
    // ports. On an owner line WR_GO follows the owner's SNP_RESP, so the
    // operand can come first only when the owner's data beats lag its
    // SNP_RESP, which the slow timing makes them do. The order is reported,
    // and WR_GO must follow the answer. An SLC hit gives no fill at the
    // ports.
    task dr10_atomic_fill_order();
      string  states[3] = '{"I", "SLC_DIRTY", "UM"};
      string  rows[3]   = '{"A1", "A1", "A4"};
      int     operand_first[3];
      int     fill_first[3];
      longint operand_cycle;
      longint fill_cycle;
      longint answer_cycle;
      longint wr_go_cycle;
      for (int round = 0; round < 8; round++) begin
        foreach (states[k]) begin
          atomic_order_case(rows[k], states[k], 1'(round % 2), operand_cycle, fill_cycle, answer_cycle, wr_go_cycle);
          if (states[k] == "UM") begin
            check(answer_cycle >= 0 && wr_go_cycle > answer_cycle,
                  $sformatf("A4: WR_GO at cycle %0d, the owner's SNP_RESP at cycle %0d", wr_go_cycle, answer_cycle));
          end
          if (operand_cycle < 0 || fill_cycle < 0) continue;
          if (operand_cycle < fill_cycle) operand_first[k]++;
          else fill_first[k]++;
        end
      end
      foreach (states[k]) begin
        $display("dr10_atomic_fill_order: %0s %0s: operand first %0d times, fill first %0d times", rows[k], states[k],
                 operand_first[k], fill_first[k]);
      end
      check(operand_first[0] > 0, "A1 from I: the operand never reached the port before the fill");
      check(fill_first[0] > 0, "A1 from I: the fill never reached the port before the operand");
      check(fill_first[2] > 0, "A4 from UM: no owner's data reached the port");
    endtask

    // -------------------------------------------------------------------------
    // Corner cases of the requirements
    // -------------------------------------------------------------------------

    task cc_racing_upgrades();
      for (int gap = 0; gap < 3; gap++) begin
        lhn_laddr_t line;
        lhn_rn_op   a;
        lhn_rn_op   b;
        int         fails;
        line = fresh_line();
        setup(line, "S");
        a = env.rn[1].issue(OP_UPGRADE, line);
        a.store_after = 1'b1;
        env.wait_cycles(gap);
        b = env.rn[2].issue(OP_UPGRADE, line);
        b.store_after = 1'b1;
        env.wait_op(a);
        env.wait_op(b);
        fails = int'(a.got_fail) + int'(b.got_fail);
        check(fails == 1, $sformatf("racing upgrades with gap %0d: %0d failed", gap, fails));
        env.quiesce();
        check(env.rn[1].state_of(line) == CS_M || env.rn[2].state_of(line) == CS_M,
              "the loser's RD_UNIQUE did not end with a writable copy");
        release_line(line);
      end
    endtask

    task cc_wb_cross_fwd(bit with_io_maint);
      lhn_opcode_e readers[4] = '{OP_RD_SHARED, OP_RD_UNIQUE, OP_WR_UNIQUE_FULL, OP_WR_UNIQUE_PTL};
      for (int order = 0; order < 2; order++) begin
        foreach (readers[k]) begin
          lhn_laddr_t line;
          lhn_rn_op   wb;
          lhn_rn_op   rd;
          line = fresh_line();
          do_op(5, OP_RD_UNIQUE, line);
          store(5, line);
          if (order == 1) wb = env.rn[5].issue(OP_WB_DIRTY, line);
          if (readers[k] == OP_WR_UNIQUE_FULL || readers[k] == OP_WR_UNIQUE_PTL) begin
            rd = env.rn[2].issue_write(line, readers[k] == OP_WR_UNIQUE_FULL, rng.line(), 64'h00FF_00FF_00FF_00FF);
          end else begin
            rd = env.rn[2].issue(readers[k], line);
          end
          if (order == 0) wb = env.rn[5].issue(OP_WB_DIRTY, line);
          env.wait_op(wb);
          env.wait_op(rd);
          do_op(7, OP_RD_SHARED, line);
          release_line(line);
        end
      end
      if (with_io_maint) begin
        lhn_laddr_t line;
        lhn_rn_op   wb;
        lhn_io_burst b;
        line = fresh_line();
        setup(line, "UM");
        b  = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 2);
        env.io.submit(b);
        wb = env.rn[1].issue(OP_WB_DIRTY, line);
        env.wait_op(wb);
        env.wait_burst(b);
        line = fresh_line();
        setup(line, "UM");
        maint(MAINT_CLEAN, line, line + 1, 1'b0);
        wb = env.rn[1].issue(OP_WB_DIRTY, line);
        env.wait_op(wb);
        env.wait_cycles(2000);
      end
    endtask

    task cc_binv_reader();
      lhn_laddr_t lines[SF_WAYS+1];
      lhn_rn_op   ops[$];
      cfg.cache_lines = 8;
      foreach (lines[i]) lines[i] = sf_set_line(1, 11'h1A7, i);

      // Sixteen lines in S, each read from memory by a third port so that
      // every way has a live entry when the seventeenth line looks up
      for (int i = 0; i < SF_WAYS; i++) begin
        do_op(i, OP_RD_SHARED, lines[i]);
        do_op((i + 1) % NUM_REQ_PORTS, OP_RD_SHARED, lines[i]);
      end
      for (int round = 0; round < 4; round++) begin
        for (int i = 0; i < SF_WAYS; i++) ops.push_back(env.rn[(i + 2 + round) % NUM_REQ_PORTS].issue(OP_RD_SHARED, lines[i]));
        ops.push_back(env.rn[(round * 5) % NUM_REQ_PORTS].issue(OP_RD_SHARED, lines[SF_WAYS]));
        foreach (ops[k]) if (ops[k] != null) env.wait_op(ops[k]);
        ops.delete();
        env.quiesce();
        foreach (env.rn[p]) env.rn[p].evict_all();
        env.quiesce();
        for (int i = 0; i < SF_WAYS; i++) do_op(i, OP_RD_SHARED, lines[i]);
      end
      check(hits("B1") + hits("B3") > 0, "no back-invalidation happened");
    endtask

    task cc_io_ptl_dirty();
      string states[2] = '{"UM", "O3"};
      foreach (states[k]) begin
        lhn_laddr_t line;
        line = fresh_line();
        setup(line, states[k]);
        io_line(1'b1, line, 1, 1'b1);
        check(env.rn[1].state_of(line) == CS_I, "the dirty owner kept its copy");
        do_op(6, OP_RD_SHARED, line);
        release_line(line);
      end
    endtask

    // I/O reads of a line that a core holds dirty, with a first read made
    // before the core took the line, so that memory keeps the stale value.
    // Rows O3 (M) and O2 (O with a sharer) must return the owner's data, and
    // the owner keeps its copy and state.
    task io_read_dirty_owner();
      string       states[2] = '{"UM", "O"};
      string       rows[2]   = '{"O3", "O2"};
      lhn_cstate_e kept[2]   = '{CS_M, CS_O};
      foreach (states[k]) begin
        lhn_laddr_t  line;
        lhn_io_burst b;
        lhn_line_t   owned;
        longint      checks;
        int          prior;
        line = fresh_line();
        io_line(1'b0, line, 2);
        setup(line, states[k]);
        if (states[k] == "UM") begin
          env.rn[1].store_value(line, 0, 64'h0D17_7E00_0000_0000 | 64'(k));
          env.rn[1].store_value(line, 7, 64'h0D17_7E00_0000_0070 | 64'(k));
        end
        owned  = env.rn[1].cache[line].data;
        prior  = hits(rows[k]);
        checks = env.ref_home.io_owner_checks;
        b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 3);
        env.io.submit(b);
        env.wait_burst(b);
        expect_row(rows[k], prior);
        check(!b.slverr && b.rmask[line] == '1 && b.rdata[line] == owned,
              $sformatf("row %0s: I/O read returned %0s%0s, expected the owner's %0s", rows[k],
                        lhn_line_str(b.rdata[line]), b.slverr ? " with SLVERR" : "", lhn_line_str(owned)));
        check(env.ref_home.io_owner_checks == checks + 2,
              $sformatf("row %0s: the reference checked %0d beats against the owner, expected 2", rows[k],
                        env.ref_home.io_owner_checks - checks));
        check(env.rn[1].state_of(line) == kept[k] && env.rn[1].cache[line].data == owned,
              $sformatf("row %0s: the owner holds the line in %0s after the read", rows[k],
                        env.rn[1].state_of(line).name()));
        release_line(line);
      end
    endtask

    task cc_cas_15_sharers();
      lhn_laddr_t line;
      lhn_rn_op   o;
      int         prior;
      line = fresh_line();
      for (int p = 1; p < NUM_REQ_PORTS; p++) do_op(p, OP_RD_SHARED, line);
      prior = hits("A2");
      o = env.rn[0].issue_atomic(line, 16, ATOMIC_CAS, ATOMIC_SIZE_64,
                                 atomic_operand(line, 16, ATOMIC_CAS, ATOMIC_SIZE_64, 1'b1));
      env.wait_op(o);
      expect_row("A2", prior);
      for (int p = 1; p < NUM_REQ_PORTS; p++) check(env.rn[p].state_of(line) == CS_I, $sformatf("sharer %0d kept its copy", p));
      do_op(3, OP_RD_SHARED, line);
    endtask

    task dr1_upgrade_from_owner();
      lhn_laddr_t line;
      int         prior;
      line  = fresh_line();
      prior = hits("U2");
      do_op(1, OP_RD_UNIQUE, line);
      store(1, line);
      for (int i = 0; i < 20; i++) begin
        do_op(2, OP_RD_SHARED, line);
        env.rn[2].load(line);
        do_op(1, OP_UPGRADE, line);
        store(1, line);
      end
      check(hits("U2") - prior == 20, $sformatf("%0d UPGRADE from O of 20 reached row U2", hits("U2") - prior));
    endtask

    task dr7_clean_migratory();
      int owner_prior;
      cfg.weight[ACT_RD_SHARED] = 5;
      cfg.weight[ACT_RD_UNIQUE] = 40;
      cfg.weight[ACT_STORE]     = 40;
      env.random_traffic(1'b1);
      env.wait_cycles(1500);
      owner_prior = hits("C2") + hits("C3");
      maint(MAINT_CLEAN, 42'h0, 42'h3FF_FFFF_FFFF);
      check(hits("C2") + hits("C3") > owner_prior, "the clean under traffic took no owner's data");
      env.quiesce();
      maint(MAINT_CLEAN, 42'h0, 42'h3FF_FFFF_FFFF);
      check_memory_clean(42'h0, 42'h3FF_FFFF_FFFF, 1'b1);
    endtask

    task sr3_maint_drain();
      lhn_laddr_t              lines[8];
      bit [APB_DATA_WIDTH-1:0] status;
      bit                      err;
      int                      held;
      foreach (lines[k]) begin
        lines[k] = fresh_line();
        setup(lines[k], "SLC_DIRTY");
      end
      foreach (env.mem[s]) env.mem[s].hold_b = 1'b1;
      maint(MAINT_FLUSH, 0, 0, 1'b0);
      env.wait_cycles(3000);
      held = 0;
      foreach (env.mem[s]) held += env.mem[s].writes.size();
      check(held > 0, "no memory write was waiting for its B response");
      env.apb_read(REG_MAINT_STATUS, status, err);
      check(!status[1], "DONE before the held B responses");
      foreach (env.mem[s]) env.mem[s].hold_b = 1'b0;
      for (int i = 0; i < 2000 && !status[1]; i++) begin
        env.apb_read(REG_MAINT_STATUS, status, err);
        env.wait_cycles(10);
      end
      check(status[1], "DONE never set after the B responses");
      env.ref_home.maint_touch(0, 0, 1'b1);
      check_memory_clean(0, 0, 1'b1);
    endtask

    // -------------------------------------------------------------------------
    // SLC victims of lines whose writebacks are in flight
    // -------------------------------------------------------------------------

    // Memory writes of the watched lines. A line's last written-back value is
    // held in the SLC until it shows in memory, and a victim write carries the
    // value the line held before its writeback of the current round.
    lhn_laddr_t watch_lines[$];
    int         watch_slice;
    bit         watch_on;
    lhn_line_t  written_back[lhn_laddr_t];
    lhn_line_t  slc_value[lhn_laddr_t];
    bit         writeback_issued[lhn_laddr_t];
    int         memory_writes;
    int         victim_writes;
    int         racing_victims;
    longint     last_memory_write;

    // Slice by the address map, XOR of PA[7+2k:6+2k] for k = 0 to 20
    function int map_slice(lhn_laddr_t line);
      bit [1:0] fold;
      fold = '0;
      for (int k = 0; k < LINE_ADDR_WIDTH / 2; k++) fold ^= line[2*k+:2];
      return int'(fold);
    endfunction

    // Line index of one SLC set of one slice. PA[16] (index bit 0) picks one
    // of the set's two SF sets, and PA[19:18] makes up the slice.
    function lhn_laddr_t set_line(int slice, bit [SLC_SET_WIDTH-1:0] set, int index);
      lhn_laddr_t line;
      line                       = '0;
      line[SLC_SET_WIDTH-1:0]    = set;
      line[11:10]                = 2'(index);
      line[LINE_ADDR_WIDTH-1:14] = 28'(index >> 2) + 28'h0_0D40;
      line[13:12]                = 2'(map_slice(line) ^ slice);
      return line;
    endfunction

    function int sf_half(lhn_laddr_t line);
      return int'(line[SLC_SET_WIDTH]);
    endfunction

    function void shuffle_lines(ref lhn_laddr_t lines[$]);
      for (int i = lines.size() - 1; i > 0; i--) begin
        int         k;
        lhn_laddr_t swap;
        k        = int'(rng.below(i + 1));
        swap     = lines[i];
        lines[i] = lines[k];
        lines[k] = swap;
      end
    endfunction

    function bit held_in_slc(lhn_laddr_t line);
      return written_back.exists(line) && env.store.read(line) != written_back[line];
    endfunction

    task watch_memory();
      int        outstanding[lhn_laddr_t];
      lhn_line_t seen[lhn_laddr_t];
      foreach (watch_lines[i]) begin
        outstanding[watch_lines[i]] = 0;
        seen[watch_lines[i]]        = env.store.read(watch_lines[i]);
      end
      while (watch_on) begin
        env.wait_cycles(1);
        foreach (watch_lines[i]) begin
          lhn_laddr_t line;
          int         count;
          lhn_line_t  data;
          line  = watch_lines[i];
          count = env.mem[watch_slice].wr_line.exists(line) ? env.mem[watch_slice].wr_line[line] : 0;
          if (count > outstanding[line]) begin
            memory_writes++;
            last_memory_write = lhn_clock::now;
          end
          outstanding[line] = count;

          // Data that the line held in the SLC before this round's writeback
          data = env.store.read(line);
          if (data != seen[line]) begin
            seen[line]        = data;
            last_memory_write = lhn_clock::now;
            if (writeback_issued.exists(line)) begin
              if (slc_value.exists(line) && data == slc_value[line]) begin
                victim_writes++;
                racing_victims++;
              end
            end else if (written_back.exists(line) && data == written_back[line]) begin
              victim_writes++;
            end
          end
        end
      end
    endtask

    // Waits until the slice's memory port has been quiet for a while, so
    // that every victim in the write-back buffer has reached memory
    task settle_memory();
      env.quiesce();
      while (lhn_clock::now - last_memory_write < 300 || !env.mem[watch_slice].idle()) env.wait_cycles(1);
    endtask

    // One round: every line the SLC holds dirty is read shared (the SLC keeps
    // it), further lines are read from memory up to the SF ways of each half,
    // every line is stored to, and all are written back at once in random
    // order. The fills of the new lines then pick victims among lines whose
    // own writebacks are arriving.
    task victim_round(int round, lhn_laddr_t pool[$]);
      lhn_laddr_t lines[$];
      lhn_laddr_t fresh[2][$];
      int         count[2];
      int         resident;
      int         gap;
      lhn_rn_op   ops[$];
      int         port_of[lhn_laddr_t];
      int         victims_before;
      int         racing_before;

      // Lines for the round
      count    = '{0, 0};
      resident = 0;
      foreach (pool[i]) begin
        if (held_in_slc(pool[i])) begin
          lines.push_back(pool[i]);
          count[sf_half(pool[i])]++;
          resident++;
        end else begin
          fresh[sf_half(pool[i])].push_back(pool[i]);
        end
      end
      check(resident <= SLC_WAYS, $sformatf("round %0d: %0d lines of the set hold written-back data that is not in memory",
                                            round, resident));
      for (int h = 0; h < 2; h++) begin
        shuffle_lines(fresh[h]);
        while (count[h] < SF_WAYS && fresh[h].size() > 0) begin
          lines.push_back(fresh[h].pop_front());
          count[h]++;
        end
      end
      shuffle_lines(lines);
      foreach (lines[i]) port_of[lines[i]] = i % NUM_REQ_PORTS;

      // Reads
      foreach (lines[i]) begin
        lhn_opcode_e op;
        op = (!held_in_slc(lines[i]) && rng.chance(50)) ? OP_RD_UNIQUE : OP_RD_SHARED;
        ops.push_back(env.rn[port_of[lines[i]]].issue(op, lines[i]));
      end
      foreach (ops[k]) begin
        check(ops[k] != null, "a read could not be issued");
        if (ops[k] == null) return;
        env.wait_op(ops[k]);
        check(ops[k].rstate == CS_E || ops[k].rstate == CS_M,
              $sformatf("round %0d: %0s of line %0s, alone in the caches, granted %0s", round, ops[k].op.name(),
                        lhn_addr_str(ops[k].line), ops[k].rstate.name()));
      end
      foreach (lines[i]) env.rn[port_of[lines[i]]].store(lines[i]);
      env.wait_cycles(1);

      // Writebacks, issued together or a few cycles apart
      slc_value.delete();
      writeback_issued.delete();
      victims_before = victim_writes;
      racing_before  = racing_victims;
      gap            = int'(rng.below(4));
      ops.delete();
      shuffle_lines(lines);
      foreach (lines[i]) begin
        lhn_laddr_t line;
        int         port;
        line = lines[i];
        port = port_of[line];
        if (written_back.exists(line)) slc_value[line] = written_back[line];
        written_back[line]     = env.rn[port].cache[line].data;
        writeback_issued[line] = 1'b1;
        ops.push_back(env.rn[port].issue(OP_WB_DIRTY, line));
        if (gap > 0) env.wait_cycles(int'(rng.below(gap + 1)));
      end
      foreach (ops[k]) begin
        check(ops[k] != null, "a writeback could not be issued");
        if (ops[k] == null) return;
        env.wait_op(ops[k]);
        check(!ops[k].got_error, $sformatf("round %0d: WB_DIRTY of line %0s answered ERROR", round,
                                           lhn_addr_str(ops[k].line)));
      end
      settle_memory();
      $display("round %0d: %0d lines (%0d from the SLC), gap %0d, %0d victims, %0d with their writeback issued",
               round, lines.size(), resident, gap, victim_writes - victims_before, racing_victims - racing_before);
    endtask

    task dr4_wb_victim_same_set();
      lhn_laddr_t              pool[$];
      bit [SLC_SET_WIDTH-1:0]  set;
      int                      rounds;
      int                      resident;

      // Three lines per SF way of one SLC set in one slice
      watch_slice = int'(rng.below(NUM_SLICES));
      set         = SLC_SET_WIDTH'(rng.below(SLC_SETS));
      for (int i = 0; i < 3 * SLC_WAYS; i++) begin
        lhn_laddr_t line;
        line = set_line(watch_slice, set, i);
        check(lhn_slice_of_line(line) == watch_slice,
              $sformatf("line %0s is in slice %0d by the address map and %0d by the package", lhn_addr_str(line),
                        watch_slice, lhn_slice_of_line(line)));
        pool.push_back(line);
      end
      $display("slice %0d SLC set %03h, %0d lines", watch_slice, set, pool.size());
      watch_lines = pool;
      watch_on    = 1'b1;
      fork
        watch_memory();
      join_none

      rounds = 12;
      for (int round = 0; round < rounds; round++) victim_round(round, pool);
      resident = 0;
      foreach (pool[i]) if (held_in_slc(pool[i])) resident++;
      check(resident <= SLC_WAYS, $sformatf("%0d lines of the set hold written-back data that is not in memory",
                                            resident));
      watch_on = 1'b0;
      env.wait_cycles(2);
      $display("%0d memory writes of the set, %0d dirty victims, %0d with their own writeback issued", memory_writes,
               victim_writes, racing_victims);
      check(victim_writes > 0, "no dirty victim reached memory");
      check(racing_victims > 0, "no dirty victim was a line whose own writeback had been issued");

      // Random traffic on the set's lines
      foreach (env.rn[p]) env.rn[p].footprint = pool;
      env.footprint = pool;
      env.random_traffic(1'b1);
      env.wait_cycles(int'(cfg.run_cycles));
      env.random_traffic(1'b0);
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();

      // Memory holds every line's value after a flush
      maint(MAINT_FLUSH, 0, 0);
      check_memory_clean(0, 0, 1'b1);
    endtask

    // -------------------------------------------------------------------------
    // Model counterexamples
    // -------------------------------------------------------------------------

    // Memory answers reads of the line at once, so that the base data from
    // memory arrives long before the owner's data
    function void fast_memory(bit on);
      cfg.mem_read_lat_min = on ? 1 : 64;
      cfg.mem_read_lat_max = on ? 1 : 80;
    endfunction

    // A partial write of a line whose E copy was written silently, from the
    // I/O port and from a requester port
    task partial_write_over_silent_owner();
      for (int variant = 0; variant < 2; variant++) begin
        lhn_laddr_t  line;
        lhn_line_t   expected;
        lhn_rn_op    o;
        lhn_io_burst w;
        bit [63:0]   owner_value;
        bit [63:0]   write_value;
        longint      go_cycle;
        longint      answer_cycle;
        int          prior;
        line     = fresh_line();
        expected = env.store.read(line);
        fast_memory(1'b1);
        run_op(1, OP_RD_SHARED, line, o);
        check(o.rstate == CS_E, $sformatf("RD_SHARED of an uncached line granted %0s", o.rstate.name()));
        owner_value = rng.next();
        write_value = rng.next();
        env.rn[1].store_value(line, 0, owner_value);
        env.rn[1].snoop_hold = 40;
        prior = hits("W4");
        if (variant == 0) begin
          w = env.io.make(1'b1, lhn_addr_of(line) | 48'd32, AXI_BURST_INCR, 3, 0, 1);
          w.wdata[0][63:0] = write_value;
          env.io.submit(w);
          env.wait_burst(w);
          check(!w.slverr, "I/O partial write answered SLVERR");
          go_cycle = w.done_cycle;
        end else begin
          lhn_line_t data;
          data          = rng.line();
          data[256+:64] = write_value;
          o = env.rn[3].issue_write(line, 1'b0, data, 64'h0000_00FF_0000_0000);
          env.wait_op(o);
          check(!o.got_error, "WR_UNIQUE_PTL answered ERROR");
          go_cycle = o.wr_go_cycle;
        end
        answer_cycle = env.rn[1].last_snp_resp_cycle;
        expect_row("W4", prior);
        check(env.rn[1].state_of(line) == CS_I, "the silent owner kept its copy after the write");
        check(go_cycle > answer_cycle, $sformatf("%0s at cycle %0d, before the owner's SNP_RESP at cycle %0d",
                                                 variant == 0 ? "B response" : "WR_GO", go_cycle, answer_cycle));
        env.rn[1].snoop_hold = 0;
        fast_memory(1'b0);
        run_op(2, OP_RD_SHARED, line, o);
        expected[63:0]    = owner_value;
        expected[256+:64] = write_value;
        check(o.rerr == 0 && o.rdata == expected,
              $sformatf("read after the partial write returned %0s, expected %0s", lhn_line_str(o.rdata),
                        lhn_line_str(expected)));
        release_line(line);
      end
    endtask

    task atomic_over_silent_owner();
      lhn_laddr_t line;
      lhn_line_t  expected;
      lhn_rn_op   o;
      int         prior;
      line     = fresh_line();
      expected = env.store.read(line);
      fast_memory(1'b1);
      run_op(1, OP_RD_SHARED, line, o);
      check(o.rstate == CS_E, $sformatf("RD_SHARED of an uncached line granted %0s", o.rstate.name()));
      env.rn[1].store_value(line, 0, 64'd5);
      env.rn[1].snoop_hold = 40;
      prior = hits("A4");
      o = env.rn[2].issue_atomic(line, 0, ATOMIC_ADD, ATOMIC_SIZE_64, 128'd1);
      env.wait_op(o);
      expect_row("A4", prior);
      check(o.old_value == 64'd5 && !o.old_poison && !o.old_err,
            $sformatf("ATOMIC ADD returned old value %0h poison %0b resp_err %0b, expected 5", o.old_value,
                      o.old_poison, o.old_err));
      env.rn[1].snoop_hold = 0;
      fast_memory(1'b0);
      run_op(3, OP_RD_SHARED, line, o);
      expected[63:0] = 64'd6;
      check(o.rerr == 0 && o.rdata == expected,
            $sformatf("read after the atomic returned %0s, expected %0s", lhn_line_str(o.rdata),
                      lhn_line_str(expected)));
      release_line(line);
    endtask

    // A partial write over a unique holder with the line's next memory read
    // failing. A dirty holder supplies the base, so memory is not read and the
    // write completes. A clean holder answers without data, so the base comes
    // from memory, and the words not written whole are poisoned.
    task partial_write_owner_mem_err();
      string     states[2] = '{"UM", "UE"};
      bit [63:0] be        = 64'h0000_0000_0000_0FFF;
      foreach (states[k]) begin
        lhn_laddr_t line;
        lhn_rn_op   o;
        bit         dirty;
        int         prior;
        dirty = (states[k] == "UM");
        line  = fresh_line();
        setup(line, states[k]);
        env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
        prior = hits("W4");
        o = env.rn[4].issue_write(line, 1'b0, rng.line(), be);
        o.expect_error = !dirty;
        env.wait_op(o);
        expect_row("W4", prior);
        if (dirty) begin
          check(!o.got_error, "partial write over a dirty holder answered ERROR");
        end else begin
          check(o.got_error, "partial write over a clean holder on a failed read not answered ERROR");
        end
        run_op(5, OP_RD_SHARED, line, o);
        if (dirty) begin
          check(o.rerr == 0 && o.rpoison == 0,
                $sformatf("line written over a dirty holder read back with resp_err %02b poison %02b",
                          o.rerr, o.rpoison));
        end else begin
          check(o.rerr == 0 && o.rpoison == 2'b11,
                $sformatf("line written on a failed base read back with resp_err %02b poison %02b",
                          o.rerr, o.rpoison));
        end
        env.mem[slice_of_l(line)].fail_reads(line, 0, AXI_RESP_SLVERR);
        release_line(line);
      end
    endtask

    // Two writebacks into one empty SLC set, the second arriving 0 to 8
    // cycles after the first one's last data beat
    task completion_pass_then_same_set_fill();
      for (int delay = 0; delay <= 8; delay++) begin
        lhn_laddr_t x;
        lhn_laddr_t y;
        lhn_line_t  data_x;
        lhn_line_t  data_y;
        lhn_rn_op   wb_x;
        lhn_rn_op   wb_y;
        lhn_rn_op   o;
        longint     beats;
        bit [9:0]   set;
        set = 10'h0C3 + 10'(delay * 5);
        x   = lhn_make_line(1, {4'h0, set}, 28'h0A00);
        y   = lhn_make_line(1, {4'h1, set}, 28'h0A00);
        do_op(1, OP_RD_UNIQUE, x);
        store(1, x);
        do_op(2, OP_RD_UNIQUE, y);
        store(2, y);
        data_x = env.rn[1].cache[x].data;
        data_y = env.rn[2].cache[y].data;

        // B's request follows A's second data beat by the delay
        beats = env.rn[1].beats_out;
        wb_x  = env.rn[1].issue(OP_WB_DIRTY, x);
        while (env.rn[1].beats_out == beats) env.wait_cycles(1);
        if (delay > 0) begin
          env.wait_op(wb_x);
          env.wait_cycles(delay - 1);
        end
        wb_y = env.rn[2].issue(OP_WB_DIRTY, y);
        env.wait_op(wb_x);
        env.wait_op(wb_y);
        check(!wb_x.got_error && !wb_y.got_error, "a writeback was answered ERROR");

        run_op(3, OP_RD_SHARED, x, o);
        check(o.rdata == data_x, $sformatf("delay %0d: line X read %0s, written %0s", delay,
                                           lhn_line_str(o.rdata), lhn_line_str(data_x)));
        run_op(3, OP_RD_SHARED, y, o);
        check(o.rdata == data_y, $sformatf("delay %0d: line Y read %0s, written %0s", delay,
                                           lhn_line_str(o.rdata), lhn_line_str(data_y)));
        release_line(x);
        release_line(y);

        // Dirty fills of the set push both lines out to memory
        for (int round = 0; round < 3; round++) begin
          if (env.store.read(x) == data_x && env.store.read(y) == data_y) break;
          fill_slc_set_parallel(x, round + 4 * delay);
          env.quiesce();
        end
        check(env.store.read(x) == data_x, $sformatf("delay %0d: memory of line X holds %0s, written %0s", delay,
                                                     lhn_line_str(env.store.read(x)), lhn_line_str(data_x)));
        check(env.store.read(y) == data_y, $sformatf("delay %0d: memory of line Y holds %0s, written %0s", delay,
                                                     lhn_line_str(env.store.read(y)), lhn_line_str(data_y)));
        foreach (env.rn[p]) env.rn[p].evict_all();
        env.quiesce();
      end
    endtask

    // -------------------------------------------------------------------------
    // Error logging per class
    // -------------------------------------------------------------------------

    function lhn_capture_t capture_of(longint addr, int slice, int set, bit located, int port, int opcode,
                                      int syndrome, int syndrome_bits = 8);
      lhn_capture_t c;
      c.addr          = addr;
      c.slice         = slice;
      c.set           = set;
      c.way           = -1;
      c.located       = located;
      c.port          = port;
      c.opcode        = opcode;
      c.syndrome      = syndrome;
      c.syndrome_bits = syndrome_bits;
      c.ecc_array     = ECC_NONE;
      c.ecc_double    = 1'b0;
      return c;
    endfunction

    // Capture of an ECC class: set and way of the entry or word in error
    function lhn_capture_t ecc_capture_of(longint addr, int slice, int set, int way, int port, int opcode,
                                          lhn_ecc_array_e array, bit uncorrectable);
      lhn_capture_t c;
      c            = capture_of(addr, slice, set, 1'b1, port, opcode, -1, codes[array].check_bits);
      c.way        = way;
      c.ecc_array  = array;
      c.ecc_double = uncorrectable;
      c.syndrome   = injected_syndrome(array, uncorrectable);
      return c;
    endfunction

    // An injection inverts code data bit 0, and bit 1 as well when double
    function int injected_syndrome(lhn_ecc_array_e array, bit uncorrectable);
      lhn_tb_column_t value;
      value = codes[array].column[0];
      if (uncorrectable) value ^= codes[array].column[1];
      return int'(value);
    endfunction

    // The syndrome of one or two flipped bits of a code word of the array
    function bit ecc_syndrome_ok(lhn_ecc_array_e array, bit uncorrectable, bit [7:0] syndrome);
      if (int'(syndrome) >= (1 << codes[array].check_bits)) return 1'b0;
      return uncorrectable ? codes[array].double_syndrome(syndrome) : codes[array].single_syndrome(syndrome);
    endfunction

    function bit [APB_ADDR_WIDTH-1:0] err_count(int cls);
      return REG_ERR_COUNT + APB_ADDR_WIDTH'(4 * cls);
    endfunction

    task read_reg(bit [APB_ADDR_WIDTH-1:0] addr, output bit [31:0] value);
      bit err;
      env.apb_read(addr, value, err);
      check(!err, $sformatf("read of register %03h answered PSLVERR", addr));
    endtask

    task write_reg(bit [APB_ADDR_WIDTH-1:0] addr, bit [31:0] value);
      bit err;
      env.apb_write(addr, value, err);
      check(!err, $sformatf("write of %08h to register %03h answered PSLVERR", value, addr));
    endtask

    task read_capture(int cls, output bit [31:0] regs[4]);
      for (int k = 0; k < 4; k++) read_reg(capture(cls, 4'(4 * k)), regs[k]);
    endtask

    // The interrupt follows IRQ_STATUS and CTRL.IRQ_EN one cycle later
    task expect_irq_level();
      bit [31:0] ctrl;
      bit [31:0] status;
      bit [31:0] enable;
      bit [31:0] irq_status;
      bit        expected;
      read_reg(REG_CTRL, ctrl);
      read_reg(REG_ERR_STATUS, status);
      read_reg(REG_IRQ_ENABLE, enable);
      read_reg(REG_IRQ_STATUS, irq_status);
      check(irq_status == (status & enable), $sformatf("IRQ_STATUS %08h with ERR_STATUS %08h and IRQ_ENABLE %08h",
                                                       irq_status, status, enable));
      expected = ctrl[0] && irq_status != 0;
      env.wait_cycles(2);
      check(env.apb.vif.irq === expected, $sformatf("hn_irq is %b with CTRL %08h and IRQ_STATUS %08h",
                                                     env.apb.vif.irq, ctrl, irq_status));
    endtask

    // Nothing logged for the class, and the interrupt low
    task expect_no_error(int cls);
      bit [31:0] status;
      bit [31:0] count;
      bit [31:0] regs[4];
      read_reg(REG_ERR_STATUS, status);
      check(status[cls] == 1'b0, $sformatf("ERR_STATUS %08h has class %0d set before its event", status, cls));
      read_reg(err_count(cls), count);
      check(count == 0, $sformatf("ERR_COUNT[%0d] is %0d before its event", cls, count));
      read_capture(cls, regs);
      check(regs[3][31] == 1'b0, $sformatf("CAPTURE_INFO[%0d] is %08h before its event", cls, regs[3]));
    endtask

    // Status bit, interrupt, counter and capture of a class after its event
    task expect_error(int cls, lhn_capture_t exp, int count_min, bit [31:0] other_bits, output bit [31:0] regs[4],
                      output bit [31:0] count);
      bit [31:0] status;
      longint    addr;
      read_reg(REG_ERR_STATUS, status);
      check(status[cls], $sformatf("ERR_STATUS %08h lacks class %0d after its event", status, cls));
      check((status & ~(32'(1) << cls) & ~other_bits) == 0,
            $sformatf("ERR_STATUS %08h has other classes set beside class %0d", status, cls));
      expect_irq_level();
      read_reg(err_count(cls), count);
      check(int'(count) >= count_min, $sformatf("ERR_COUNT[%0d] is %0d, expected at least %0d", cls, count, count_min));
      read_capture(cls, regs);
      addr = longint'({regs[1][15:0], regs[0]});
      check(regs[3][31], $sformatf("CAPTURE_INFO[%0d] %08h is not valid", cls, regs[3]));
      check(exp.addr < 0 || addr == exp.addr, $sformatf("class %0d captured address %012h, expected %012h", cls, addr,
                                                        exp.addr));
      check(regs[1][31:16] == 0 && regs[2][11] == 1'b0 && regs[2][19:18] == 0 && regs[2][31:25] == 0 &&
            regs[3][30:12] == 0, $sformatf("class %0d capture has reserved bits set: LOC %08h INFO %08h ADDR_HI %08h",
                                           cls, regs[2], regs[3], regs[1]));
      check(exp.slice < 0 || int'(regs[2][17:16]) == exp.slice,
            $sformatf("class %0d captured slice %0d, expected %0d", cls, regs[2][17:16], exp.slice));
      if (exp.located) begin
        check(exp.set < 0 || int'(regs[2][10:0]) == exp.set,
              $sformatf("class %0d captured set %03h, expected %03h", cls, regs[2][10:0], exp.set));
        check(exp.way < 0 || int'(regs[2][15:12]) == exp.way,
              $sformatf("class %0d captured way %0d, expected %0d", cls, regs[2][15:12], exp.way));
      end else begin
        check(regs[2][15:0] == 0, $sformatf("class %0d captured set and way %04h, expected zero", cls, regs[2][15:0]));
      end
      check(exp.port < 0 || int'(regs[2][24:20]) == exp.port,
            $sformatf("class %0d captured port %0d, expected %0d", cls, regs[2][24:20], exp.port));
      check(exp.opcode < 0 || int'(regs[3][11:8]) == exp.opcode,
            $sformatf("class %0d captured opcode %0h, expected %0h", cls, regs[3][11:8], exp.opcode));
      if (exp.ecc_array != ECC_NONE) begin
        check(ecc_syndrome_ok(exp.ecc_array, exp.ecc_double, regs[3][7:0]),
              $sformatf("class %0d captured syndrome %02h, which no %0s error of the %0d-bit %0s code gives", cls,
                        regs[3][7:0], exp.ecc_double ? "double-bit" : "single-bit", codes[exp.ecc_array].width(),
                        exp.ecc_array.name()));
        check(exp.syndrome < 0 || int'(regs[3][7:0]) == exp.syndrome,
              $sformatf("class %0d captured syndrome %02h, the injected bits give %02h", cls, regs[3][7:0],
                        exp.syndrome));
      end else if (exp.syndrome >= 0) begin
        check(int'(regs[3][7:0]) == exp.syndrome,
              $sformatf("class %0d captured syndrome %02h, expected %02h", cls, regs[3][7:0], exp.syndrome));
      end else begin
        check(regs[3][7:0] != 0 && int'(regs[3][7:0]) < (1 << exp.syndrome_bits),
              $sformatf("class %0d captured syndrome %02h, expected a nonzero %0d-bit syndrome", cls, regs[3][7:0],
                        exp.syndrome_bits));
      end
    endtask

    // The first pass to read a corrupted entry may be a later pass of the
    // transaction that wrote it, so the capture names one of the given
    // readers with its line
    task expect_reader(int cls, bit [31:0] regs[4], int ports[2], lhn_laddr_t lines[2]);
      bit found;
      found = 1'b0;
      foreach (ports[k]) begin
        if (int'(regs[2][24:20]) == ports[k] && {regs[1][15:0], regs[0]} == lhn_addr_of(lines[k])) found = 1'b1;
      end
      check(found, $sformatf("class %0d captured port %0d and address %012h, expected port %0d with %0s or port %0d with %0s",
                             cls, regs[2][24:20], {regs[1][15:0], regs[0]}, ports[0], lhn_addr_str(lines[0]),
                             ports[1], lhn_addr_str(lines[1])));
    endtask

    // A later event of the class leaves the capture alone and is counted
    task expect_capture_held(int cls, bit [31:0] first[4], bit [31:0] first_count);
      bit [31:0] regs[4];
      bit [31:0] count;
      read_capture(cls, regs);
      foreach (regs[k]) check(regs[k] == first[k], $sformatf("class %0d capture word %0d changed from %08h to %08h",
                                                            cls, k, first[k], regs[k]));
      read_reg(err_count(cls), count);
      check(count > first_count, $sformatf("ERR_COUNT[%0d] stayed at %0d after a second event", cls, count));
    endtask

    // Master enable, then the clearing writes of status and counter
    task clear_error(int cls);
      bit [31:0] status;
      bit [31:0] regs[4];
      bit [31:0] count;
      bit [31:0] enable;
      read_reg(REG_IRQ_ENABLE, enable);
      if (enable[cls]) begin
        write_reg(REG_CTRL, 32'h0);
        env.wait_cycles(2);
        check(env.apb.vif.irq === 1'b0, "hn_irq stays high with CTRL.IRQ_EN 0");
        write_reg(REG_CTRL, 32'h1);
        env.wait_cycles(2);
        check(env.apb.vif.irq === 1'b1, "hn_irq does not return with CTRL.IRQ_EN 1");
      end
      write_reg(REG_ERR_STATUS, 32'(1) << cls);
      read_reg(REG_ERR_STATUS, status);
      check(status[cls] == 1'b0, $sformatf("ERR_STATUS %08h keeps class %0d after its clearing write", status, cls));
      read_capture(cls, regs);
      check(regs[3][31] == 1'b0, $sformatf("CAPTURE_INFO[%0d] %08h stays valid after the status clear", cls, regs[3]));
      expect_irq_level();
      write_reg(err_count(cls), 32'h1234);
      read_reg(err_count(cls), count);
      check(count == 0, $sformatf("ERR_COUNT[%0d] reads %0d after its clearing write", cls, count));
    endtask

    // Arms an injection and checks that it is pending
    task inject(int array, bit uncorrectable, int slice);
      bit [31:0] value;
      write_reg(REG_INJ_CTRL, 32'h1 | (32'(array) << 1) | (32'(uncorrectable) << 3) | (32'(1) << (4 + slice)));
      read_reg(REG_INJ_CTRL, value);
      check(value[0] && value[11:8] == 4'(1 << slice), $sformatf("INJ_CTRL reads %08h after arming", value));
    endtask

    // The array write that carries the injection can follow the requester's
    // completion by a few cycles, so PENDING is polled for a bounded time
    task expect_injected();
      bit [31:0] value;
      for (int poll = 0; poll < 16; poll++) begin
        read_reg(REG_INJ_CTRL, value);
        if (!value[0] && value[11:8] == 0) break;
        env.wait_cycles(4);
      end
      check(!value[0] && value[11:8] == 0, $sformatf("INJ_CTRL reads %08h, the injection was not made", value));
    endtask

    // Reset after a fatal error, which leaves no register state behind
    task reset_after_fatal(int cls);
      bit [31:0] regs[4];
      env.reset_dut(6);
      env.wait_init();
      expect_reg(REG_ERR_STATUS, 32'h0);
      expect_reg(err_count(cls), 32'h0);
      read_capture(cls, regs);
      foreach (regs[k]) check(regs[k] == 0, $sformatf("capture word %0d of class %0d is %08h after reset", k, cls,
                                                      regs[k]));
      check(env.apb.vif.irq === 1'b0, "hn_irq high after reset");
    endtask

    // The status bit is cleared and the entry or word in error is read again
    // by the given request, which must log it again with the same slice, set,
    // way and syndrome, because nothing has written it since
    task expect_recapture(int cls, bit [31:0] first[4], int port, lhn_opcode_e op, lhn_laddr_t line,
                          output bit [31:0] regs[4], output bit [31:0] count);
      bit [31:0] status;
      lhn_rn_op  o;
      write_reg(REG_ERR_STATUS, 32'(1) << cls);
      read_capture(cls, regs);
      check(regs[3][31] == 1'b0, $sformatf("CAPTURE_INFO[%0d] %08h stays valid after the status clear", cls, regs[3]));
      run_op(port, op, line, o);
      read_reg(REG_ERR_STATUS, status);
      check(status[cls], $sformatf("class %0d not logged again by a second read of the entry in error", cls));
      read_capture(cls, regs);
      read_reg(err_count(cls), count);
      check(regs[3][31] && regs[2][17:0] == first[2][17:0] && regs[3][7:0] == first[3][7:0],
            $sformatf("class %0d captured LOC %08h INFO %08h on a second read, first LOC %08h INFO %08h", cls,
                      regs[2], regs[3], first[2], first[3]));
      check(int'(regs[2][24:20]) == port && {regs[1][15:0], regs[0]} == lhn_addr_of(line),
            $sformatf("class %0d captured port %0d address %012h on a second read, expected port %0d with %0s", cls,
                      regs[2][24:20], {regs[1][15:0], regs[0]}, port, lhn_addr_str(line)));
    endtask

    // Snoop filter entry: a lookup of its set after the entry was written with
    // the injection. A line takes the lowest invalid way of its SF set, so the
    // first line of an empty set is in way 0. An uncorrectable entry loses its
    // line: the holder keeps a copy that the SF no longer records, a later
    // request for the line proceeds as in state I, and the holder's eviction
    // is answered as from a non-holder.
    task err_sf(bit uncorrectable);
      lhn_laddr_t   lines[7];
      lhn_capture_t exp;
      bit [31:0]    first[4];
      bit [31:0]    count;
      int           cls;
      int           prior;
      cls = uncorrectable ? int'(ERR_SF_UNCORR) : int'(ERR_SF_CORR);
      foreach (lines[k]) lines[k] = lhn_make_line(1, {3'h0, 11'h2D1}, 28'h0B00 + 28'(k));
      expect_no_error(cls);
      if (!uncorrectable) write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << cls));

      // First event, in way 0
      inject(0, uncorrectable, 1);
      do_op(4, OP_RD_SHARED, lines[0]);
      expect_injected();
      if (uncorrectable) env.ref_home.sf_lost(lines[0]);
      do_op(5, OP_RD_SHARED, lines[uncorrectable ? 1 : 0]);
      exp = ecc_capture_of(-1, 1, int'(lines[0][10:0]), 0, -1, int'(OP_RD_SHARED), ECC_SF, uncorrectable);
      expect_error(cls, exp, 1, '0, first, count);
      expect_reader(cls, first, '{4, 5}, '{lines[0], lines[uncorrectable ? 1 : 0]});

      // Second event. An uncorrectable one is found by a request for the
      // line itself, which proceeds as in state I without a snoop.
      inject(0, uncorrectable, 1);
      do_op(6, OP_RD_SHARED, lines[2]);
      expect_injected();
      if (uncorrectable) begin
        env.ref_home.sf_lost(lines[2]);
        prior = hits("R1");
        do_op(7, OP_RD_SHARED, lines[2]);
        expect_row("R1", prior);
      end else begin
        do_op(7, OP_RD_SHARED, lines[2]);
      end
      expect_capture_held(cls, first, count);
      clear_error(cls);

      if (!uncorrectable) begin
        // An entry in way 2 that no later request writes is logged by every
        // lookup of its set
        inject(0, 1'b0, 1);
        do_op(8, OP_RD_SHARED, lines[3]);
        expect_injected();
        do_op(9, OP_RD_SHARED, lines[4]);
        exp = ecc_capture_of(-1, 1, int'(lines[0][10:0]), 2, -1, int'(OP_RD_SHARED), ECC_SF, 1'b0);
        expect_error(cls, exp, 1, '0, first, count);
        expect_reader(cls, first, '{8, 9}, '{lines[3], lines[4]});
        expect_recapture(cls, first, 10, OP_RD_SHARED, lines[5], first, count);
        clear_error(cls);
        foreach (lines[k]) release_line(lines[k]);
        return;
      end

      // The holders of the lost lines evict them as non-holders, a new
      // request for a lost line proceeds as in state I, and the invalidated
      // ways log nothing more
      prior = hits("E5");
      evict_line(4, lines[0]);
      evict_line(6, lines[2]);
      check(hits("E5") >= prior + 2, $sformatf("evictions of lost lines reached row E5 %0d times, expected 2",
                                               hits("E5") - prior));
      case_row("R1", 8, OP_RD_SHARED, lines[0]);
      do_op(9, OP_RD_SHARED, lines[3]);
      do_op(10, OP_RD_UNIQUE, lines[2]);
      foreach (lines[k]) release_line(lines[k]);
      expect_no_error(cls);
      env.readback();
      reset_after_fatal(cls);
    endtask

    // SLC tag: a clean writeback fills a way with the injection, and a read
    // of the line looks the set up. An uncorrectable tag turns the read into
    // a miss, which returns the same clean data from memory, and a dirty line
    // whose tag is lost returns to the value in memory.
    task err_tag(bit uncorrectable);
      lhn_laddr_t   lines[4];
      lhn_capture_t exp;
      lhn_rn_op     o;
      bit [31:0]    first[4];
      bit [31:0]    count;
      int           cls;
      int           prior;
      cls = uncorrectable ? int'(ERR_TAG_UNCORR) : int'(ERR_TAG_CORR);
      foreach (lines[k]) lines[k] = lhn_make_line(2, {4'h0, 10'h1B4}, 28'h0C00 + 28'(k));
      expect_no_error(cls);
      if (!uncorrectable) write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << cls));

      for (int k = 0; k < 2; k++) begin
        do_op(1, OP_RD_SHARED, lines[k]);
        inject(1, uncorrectable, 2);
        prior = hits("E2");
        do_op(1, OP_WB_CLEAN, lines[k]);
        expect_row("E2", prior);
        expect_injected();
        if (uncorrectable) env.ref_home.slc_lost(lines[k]);
        run_op(4 + k, OP_RD_SHARED, lines[k], o);
        check(o.rerr == 0 && o.rpoison == 0, "read after a tag error failed");
        if (k == 0) begin
          exp = ecc_capture_of(longint'(lhn_addr_of(lines[0])), 2, int'(lines[0][9:0]), -1, 4, int'(OP_RD_SHARED),
                               ECC_TAG, uncorrectable);
          expect_error(cls, exp, 1, '0, first, count);

          // A corrected tag stays in error, so a miss in its set logs it again
          if (!uncorrectable) expect_recapture(cls, first, 8, OP_RD_SHARED, lines[3], first, count);
        end else begin
          expect_capture_held(cls, first, count);
        end
      end

      if (uncorrectable) begin
        // Dirty data under a lost tag is lost
        do_op(1, OP_RD_UNIQUE, lines[2]);
        store(1, lines[2]);
        inject(1, 1'b1, 2);
        prior = hits("E1");
        do_op(1, OP_WB_DIRTY, lines[2]);
        expect_row("E1", prior);
        expect_injected();
        env.ref_home.slc_lost(lines[2]);
        run_op(6, OP_RD_SHARED, lines[2], o);
        check(o.rerr == 0 && o.rpoison == 0, "read after a lost dirty tag failed");
      end
      clear_error(cls);
      if (!uncorrectable) begin
        // A dirty writeback that hits the SLC is written into the hit way, so
        // a data word corrupted by it is in the way of the line's tag
        store(4, lines[0]);
        inject(2, 1'b0, 2);
        prior = hits("E1");
        do_op(4, OP_WB_DIRTY, lines[0]);
        expect_row("E1", prior);
        expect_injected();
        run_op(9, OP_RD_SHARED, lines[0], o);
        exp = ecc_capture_of(longint'(lhn_addr_of(lines[0])), 2, int'(lines[0][9:0]), int'(first[2][15:12]), 9,
                             int'(OP_RD_SHARED), ECC_DATA, 1'b0);
        expect_error(int'(ERR_DATA_CORR), exp, 1, 32'(1) << cls, first, count);
        foreach (lines[k]) release_line(lines[k]);
        return;
      end

      // The set takes a clean line again, and the invalidated ways log nothing more
      foreach (lines[k]) release_line(lines[k]);
      do_op(8, OP_RD_SHARED, lines[3]);
      case_row("E2", 8, OP_WB_CLEAN, lines[3]);
      do_op(9, OP_RD_SHARED, lines[3]);
      do_op(10, OP_RD_SHARED, lines[0]);
      foreach (lines[k]) release_line(lines[k]);
      expect_no_error(cls);
      env.readback();
      reset_after_fatal(cls);
    endtask

    // SLC data: a dirty writeback stores the line with its lowest word
    // corrupted. An uncorrectable word is returned poisoned on every read.
    task err_data(bit uncorrectable);
      lhn_laddr_t   line;
      lhn_capture_t exp;
      lhn_rn_op     o;
      bit [31:0]    first[4];
      bit [31:0]    count;
      int           cls;
      int           prior;
      cls  = uncorrectable ? int'(ERR_DATA_UNCORR) : int'(ERR_DATA_CORR);
      line = lhn_make_line(3, {4'h0, 10'h0E7}, 28'h0D00);
      expect_no_error(cls);
      write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << cls));

      do_op(1, OP_RD_UNIQUE, line);
      store(1, line);
      inject(2, uncorrectable, 3);
      prior = hits("E1");
      do_op(1, OP_WB_DIRTY, line);
      expect_row("E1", prior);
      expect_injected();

      // RD_UNIQUE makes the captured opcode nonzero; RD_SHARED keeps the
      // poisoned word in the SLC for a second read
      if (uncorrectable) env.ref_home.poison_home(env.ref_home.get_line(line), 8'h01);
      run_op(4, uncorrectable ? OP_RD_SHARED : OP_RD_UNIQUE, line, o);
      check(o.rerr == 0 && o.rpoison == (uncorrectable ? 2'b01 : 2'b00),
            $sformatf("read of the corrupted line returned poison %02b resp_err %02b", o.rpoison, o.rerr));
      exp = ecc_capture_of(longint'(lhn_addr_of(line)), 3, int'(line[9:0]), -1, 4,
                           uncorrectable ? int'(OP_RD_SHARED) : int'(OP_RD_UNIQUE), ECC_DATA, uncorrectable);
      expect_error(cls, exp, 1, '0, first, count);
      release_line(line);

      // An uncorrectable word stays in error until it is written, so every
      // read logs the same word again
      if (uncorrectable) begin
        run_op(5, OP_RD_SHARED, line, o);
        check(o.rpoison == 2'b01, $sformatf("second read of the poisoned word returned poison %02b", o.rpoison));
        expect_capture_held(cls, first, count);
        release_line(line);
        expect_recapture(cls, first, 6, OP_RD_SHARED, line, first, count);
        release_line(line);
      end
      clear_error(cls);
    endtask

    // Memory read errors, SLVERR then DECERR, from reads and I/O traffic
    task err_mem_read();
      lhn_laddr_t   lines[4];
      lhn_capture_t exp;
      lhn_rn_op     o;
      lhn_io_burst  b;
      bit [31:0]    first[4];
      bit [31:0]    count;
      int           cls;
      cls = int'(ERR_MEM_READ);
      foreach (lines[k]) lines[k] = fresh_line();
      expect_no_error(cls);
      write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << cls));

      env.mem[slice_of_l(lines[0])].fail_reads(lines[0], 1, AXI_RESP_SLVERR);
      run_op(4, OP_RD_SHARED, lines[0], o);
      check(o.rerr == 2'b11, "read with a failed memory read did not fail");
      exp = capture_of(longint'(lhn_addr_of(lines[0])), slice_of_l(lines[0]), 0, 1'b0, 4, int'(OP_RD_SHARED),
                       int'(AXI_RESP_SLVERR));
      expect_error(cls, exp, 1, '0, first, count);
      check(count == 1, $sformatf("ERR_COUNT[MEM_READ] is %0d after one line failed on both beats", count));
      env.mem[slice_of_l(lines[1])].fail_reads(lines[1], 1, AXI_RESP_DECERR);
      run_op(5, OP_RD_UNIQUE, lines[1], o);
      await_log();
      expect_capture_held(cls, first, count);
      read_reg(err_count(cls), count);
      check(count == 2, $sformatf("ERR_COUNT[MEM_READ] is %0d after two lines failed", count));
      clear_error(cls);

      // DECERR on a read of the I/O port
      env.mem[slice_of_l(lines[2])].fail_reads(lines[2], 1, AXI_RESP_DECERR);
      b = env.io.make(1'b0, lhn_addr_of(lines[2]), AXI_BURST_INCR, 5, 1, 3);
      env.io.submit(b);
      env.wait_burst(b);
      check(b.slverr, "I/O read of a failed line not answered SLVERR");
      exp = capture_of(longint'(lhn_addr_of(lines[2])), slice_of_l(lines[2]), 0, 1'b0, IO_PORT_ID, int'(OP_READ_ONCE),
                       int'(AXI_RESP_DECERR));
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);

      // SLVERR under an I/O partial write
      env.mem[slice_of_l(lines[3])].fail_reads(lines[3], 1, AXI_RESP_SLVERR);
      b = env.io.make(1'b1, lhn_addr_of(lines[3]) | 48'h8, AXI_BURST_INCR, 2, 0, 1);
      env.io.submit(b);
      env.wait_burst(b);
      check(b.slverr, "I/O partial write on a failed read not answered SLVERR");
      exp = capture_of(longint'(lhn_addr_of(lines[3])), slice_of_l(lines[3]), 0, 1'b0, IO_PORT_ID, int'(OP_WR_UNIQUE_PTL),
                       int'(AXI_RESP_SLVERR));
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);
      foreach (lines[k]) release_line(lines[k]);
    endtask

    // Dirty fills of a line's SLC set until the victim write of the line
    // logs the class. The class's counter shows it, because the status bit
    // may still hold an earlier event.
    task push_to_memory(lhn_laddr_t line, int cls, int salt);
      bit [31:0] start_count;
      bit [31:0] count;
      read_reg(err_count(cls), start_count);
      for (int round = 0; round < 3; round++) begin
        fill_slc_set_parallel(line, round + 3 * salt);
        env.quiesce();
        await_log();
        read_reg(err_count(cls), count);
        if (count != start_count) return;
      end
    endtask

    // Memory write errors on the victim writes of dirty SLC lines
    task err_mem_write();
      lhn_laddr_t   lines[3];
      lhn_capture_t exp;
      bit [31:0]    first[4];
      bit [31:0]    count;
      int           cls;
      lhn_axi_resp_e resp[3] = '{AXI_RESP_SLVERR, AXI_RESP_DECERR, AXI_RESP_DECERR};
      cls = int'(ERR_MEM_WRITE);
      foreach (lines[k]) lines[k] = lhn_make_line(k + 1, 14'h0311 + 14'(k * 8), 28'h0E00);
      expect_no_error(cls);
      write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << cls));
      foreach (lines[k]) begin
        setup(lines[k], "SLC_DIRTY");
        env.mem[slice_of_l(lines[k])].wr_err_resp[lines[k]] = resp[k];
      end

      push_to_memory(lines[0], cls, 0);
      exp = capture_of(longint'(lhn_addr_of(lines[0])), slice_of_l(lines[0]), 0, 1'b0, 0, 0, int'(AXI_RESP_SLVERR));
      expect_error(cls, exp, 1, '0, first, count);
      push_to_memory(lines[1], cls, 1);
      expect_capture_held(cls, first, count);
      clear_error(cls);
      push_to_memory(lines[2], cls, 2);
      exp = capture_of(longint'(lhn_addr_of(lines[2])), slice_of_l(lines[2]), 0, 1'b0, 0, 0, int'(AXI_RESP_DECERR));
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);
      foreach (lines[k]) env.mem[slice_of_l(lines[k])].wr_err_resp.delete(lines[k]);
    endtask

    // Poisoned data reaches memory as the victim write of a poisoned SLC line
    task err_poison_wr();
      lhn_laddr_t   lines[2];
      lhn_capture_t exp;
      lhn_rn_op     o;
      bit [31:0]    first[4];
      bit [31:0]    count;
      int           cls;
      cls = int'(ERR_POISON_WR);
      foreach (lines[k]) lines[k] = lhn_make_line(2 * k, 14'h0122 + 14'(k * 16), 28'h0F00);
      expect_no_error(cls);
      write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << cls));
      foreach (lines[k]) begin
        o = env.rn[4].issue_write(lines[k], 1'b1, rng.line(), '1);
        o.wpoison = 2'b01;
        env.wait_op(o);
      end
      push_to_memory(lines[0], cls, 0);
      exp = capture_of(longint'(lhn_addr_of(lines[0])), slice_of_l(lines[0]), 0, 1'b0, 0, 0, 0);
      expect_error(cls, exp, 1, '0, first, count);
      check(count == 1, $sformatf("ERR_COUNT[POISON_WR] is %0d after one line with four poisoned words", count));
      push_to_memory(lines[1], cls, 1);
      await_log();
      expect_capture_held(cls, first, count);
      read_reg(err_count(cls), count);
      check(count == 2, $sformatf("ERR_COUNT[POISON_WR] is %0d after two poisoned lines", count));
      clear_error(cls);
    endtask

    // Protocol errors detected by a port and by a slice, and on the I/O port
    task err_protocol();
      lhn_laddr_t   line;
      lhn_capture_t exp;
      lhn_req_t     req;
      lhn_rn_op     o;
      lhn_rspi_t    rsp;
      lhn_io_burst  b;
      bit [31:0]    first[4];
      bit [31:0]    count;
      bit [31:0]    earlier;
      bit [31:0]    later;
      int           cls;
      cls  = int'(ERR_PROTOCOL);
      line = fresh_line();
      expect_no_error(cls);
      write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << cls));

      // Port-detected: the byte address of the request
      req        = '0;
      req.addr   = lhn_addr_of(line) | 48'h24;
      req.opcode = lhn_opcode_e'(4'hB);
      req.txn_id = 6'd50;
      read_reg(proto_count(4), earlier);
      o = env.rn[4].issue_raw(req, 1'b1);
      env.wait_op(o);
      check(o.got_error, "opcode 4'hB not answered ERROR");
      await_log();
      read_reg(proto_count(4), later);
      check(later == earlier + 1, $sformatf("PROTO_COUNT[4] %0d -> %0d", earlier, later));
      exp = capture_of(longint'(req.addr), 0, 0, 1'b0, 4, 'hB, 'h01);
      expect_error(cls, exp, 1, '0, first, count);

      // A dropped RSP in message while the capture is held
      rsp        = '0;
      rsp.opcode = RSPI_SNP_RESP;
      rsp.htid   = 8'hBD;
      env.ref_home.allow_snp_resp[3]++;
      env.rn[3].rspi_q.push_back(rsp);
      env.rn[3].rspi_end.push_back(null);
      env.wait_cycles(50);
      expect_capture_held(cls, first, count);
      clear_error(cls);

      // Slice-detected: RD_SHARED from the unique holder
      setup(line, "UM");
      read_reg(proto_count(1), earlier);
      perr_read_from_owner(line);
      await_log();
      read_reg(proto_count(1), later);
      check(later == earlier + 1, $sformatf("PROTO_COUNT[1] %0d -> %0d", earlier, later));
      exp = capture_of(longint'(lhn_addr_of(line)), slice_of_l(line), 0, 1'b0, 1, int'(OP_RD_SHARED), 'h09);
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);
      release_line(line);

      // Slice-detected on a message: the HTID names slice 2
      env.ref_home.allow_snp_resp[3]++;
      env.rn[3].rspi_q.push_back(rsp);
      env.rn[3].rspi_end.push_back(null);
      env.wait_cycles(50);
      exp = capture_of(0, 2, 0, 1'b0, 3, 0, 'h0B);
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);

      // Illegal burst on the I/O port, counted on port 16
      read_reg(proto_count(IO_PORT_ID), earlier);
      b = env.io.make(1'b1, lhn_addr_of(fresh_line()) | 48'h10, AXI_BURST_WRAP, 2, 2, 1);
      b.illegal = 1'b1;
      env.io.submit(b);
      env.wait_burst(b);
      check(b.slverr, "illegal I/O burst not answered SLVERR");
      await_log();
      read_reg(proto_count(IO_PORT_ID), later);
      check(later == earlier + 1, $sformatf("PROTO_COUNT[16] %0d -> %0d", earlier, later));
      exp = capture_of(longint'(b.addr), 0, 0, 1'b0, IO_PORT_ID, int'(OP_WR_UNIQUE_PTL), 'h0C);
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);

      // Illegal read burst, captured as READ_ONCE of AxADDR
      b = env.io.make(1'b0, lhn_addr_of(fresh_line()) | 48'h20, AXI_BURST_WRAP, 2, 2, 2);
      b.illegal = 1'b1;
      env.io.submit(b);
      env.wait_burst(b);
      check(b.slverr, "illegal I/O read burst not answered SLVERR");
      await_log();
      exp = capture_of(longint'(b.addr), 0, 0, 1'b0, IO_PORT_ID, int'(OP_READ_ONCE), 'h0C);
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);
    endtask

    // -------------------------------------------------------------------------
    // Protocol errors
    // -------------------------------------------------------------------------

    task await_log();
      env.wait_cycles(LOG_LATENCY);
    endtask

    task read_counter(bit [APB_ADDR_WIDTH-1:0] addr, output bit [31:0] value);
      bit err;
      env.apb_read(addr, value, err);
      check(!err, $sformatf("register %03h refused", addr));
    endtask

    function bit [APB_ADDR_WIDTH-1:0] proto_count(int port);
      return REG_PROTO_COUNT + APB_ADDR_WIDTH'(4 * port);
    endfunction

    function bit [APB_ADDR_WIDTH-1:0] capture(int cls, bit [3:0] field);
      return REG_CAPTURE + APB_ADDR_WIDTH'(REG_CAPTURE_STRIDE * cls) + APB_ADDR_WIDTH'(field);
    endfunction

    // One illegal request, answered RSPO_ERROR and counted on its port
    task bad_request(int port, lhn_req_t req, int cause);
      lhn_rn_op   o;
      bit [31:0]  before_count;
      bit [31:0]  after_count;
      bit [31:0]  info;
      bit         err;
      read_counter(proto_count(port), before_count);
      o = env.rn[port].issue_raw(req, 1'b1);
      if (o.raw && env.rn[port].by_id[req.txn_id] != o) begin
        env.wait_cycles(200);
      end else begin
        env.wait_op(o);
        check(o.got_error, $sformatf("cause %02h: no RSPO_ERROR", cause));
      end
      await_log();
      read_counter(proto_count(port), after_count);
      check(after_count == before_count + 1, $sformatf("cause %02h: PROTO_COUNT[%0d] %0d -> %0d", cause, port,
                                                       before_count, after_count));
      read_counter(capture(int'(ERR_PROTOCOL), REG_CAPTURE_INFO), info);
      check(info[31] && int'(info[7:0]) == cause, $sformatf("cause %02h: capture info %08h", cause, info));
      env.apb_write(REG_ERR_STATUS, 32'(1) << ERR_PROTOCOL, err);
    endtask

    task perr_request();
      lhn_laddr_t line;
      lhn_req_t   req;
      lhn_rn_op   held;
      line = fresh_line();
      setup(line, "S");
      for (int code = 'hA; code <= 'hF; code++) begin
        req        = '0;
        req.addr   = lhn_addr_of(line);
        req.opcode = lhn_opcode_e'(code);
        req.txn_id = 6'(40 + code);
        bad_request(4, req, 'h01);
      end
      req        = '0;
      req.addr   = lhn_addr_of(line);
      req.opcode = OP_READ_ONCE;
      req.txn_id = 6'd30;
      bad_request(4, req, 'h02);
      req.opcode    = OP_ATOMIC;
      req.atomic_op = lhn_atomic_op_e'(4'hC);
      bad_request(4, req, 'h03);
      req.atomic_op   = ATOMIC_ADD;
      req.atomic_size = ATOMIC_SIZE_64;
      req.addr        = lhn_addr_of(line) | 48'h4;
      bad_request(4, req, 'h04);
      req.atomic_size = ATOMIC_SIZE_32;
      req.addr        = lhn_addr_of(line) | 48'h2;
      bad_request(4, req, 'h04);

      // A txn_id still in use, while its request waits on a slow snoop
      cfg.snp_delay_max = 300;
      held = env.rn[5].issue(OP_RD_UNIQUE, line);
      env.wait_cycles(30);
      req        = '0;
      req.addr   = lhn_addr_of(fresh_line());
      req.opcode = OP_RD_SHARED;
      req.txn_id = 6'(held.txn_id);
      bad_request(5, req, 'h05);
      env.wait_op(held);
      cfg.snp_delay_max = 4;

      req        = '0;
      req.addr   = lhn_addr_of(line);
      req.opcode = OP_RD_SHARED;
      req.txn_id = 6'd31;
      req.resend = 1'b1;
      bad_request(6, req, 'h06);
      do_op(6, OP_RD_SHARED, line);
    endtask

    // Checks the protocol capture of a dropped message, then clears it
    task expect_cause(int cause);
      bit [31:0] info;
      bit        err;
      read_counter(capture(int'(ERR_PROTOCOL), REG_CAPTURE_INFO), info);
      check(info[31] && int'(info[7:0]) == cause, $sformatf("cause %02h: capture info %08h", cause, info));
      env.apb_write(REG_ERR_STATUS, 32'(1) << ERR_PROTOCOL, err);
    endtask

    task perr_message();
      bit [31:0] before_count;
      bit [31:0] after_count;
      lhn_dat_t  beat;
      lhn_rspi_t rsp;
      bit        err;

      read_counter(proto_count(3), before_count);
      beat        = '0;
      beat.opcode = DAT_WRITE;
      beat.htid   = 8'h3F;
      beat.be     = '1;
      env.ref_home.allow_dat[3]++;
      env.rn[3].dati_q.push_back(beat);
      env.rn[3].dati_fwd_snoop.push_back(-1);
      env.wait_cycles(50);
      read_counter(proto_count(3), after_count);
      check(after_count == before_count + 1, "DAT_UNEXPECTED not counted");
      expect_cause('h07);

      rsp        = '0;
      rsp.opcode = RSPI_COMP_ACK;
      rsp.htid   = 8'h3E;
      env.ref_home.allow_ack[3]++;
      env.rn[3].rspi_q.push_back(rsp);
      env.wait_cycles(50);
      read_counter(proto_count(3), after_count);
      check(after_count == before_count + 2, "ACK_UNEXPECTED not counted");
      expect_cause('h08);

      rsp        = '0;
      rsp.opcode = RSPI_SNP_RESP;
      rsp.htid   = 8'h3D;
      env.ref_home.allow_snp_resp[3]++;
      env.rn[3].rspi_q.push_back(rsp);
      env.wait_cycles(50);
      read_counter(proto_count(3), after_count);
      check(after_count == before_count + 3, "SNP_RESP_UNEXP not counted");
      expect_cause('h0B);

      // The dropped messages changed no line and returned their credits
      random_run();
    endtask

    task perr_slice();
      lhn_laddr_t line;
      lhn_rn_op   o;
      bit [31:0]  before_count;
      bit [31:0]  after_count;
      bit [31:0]  reader_before;
      bit [31:0]  reader_after;
      line = fresh_line();
      setup(line, "UM");
      read_counter(proto_count(1), before_count);
      perr_read_from_owner(line);
      read_counter(proto_count(1), after_count);
      check(after_count == before_count + 1, "READ_FROM_OWNER not counted");

      // A forward answered without data
      read_counter(proto_count(4), reader_before);
      env.rn[1].snoop_no_data = 1'b1;
      o = env.rn[4].issue(OP_RD_SHARED, line);
      o.expect_error = 1'b1;
      env.wait_op(o);
      check(o.got_error, "forward without data was not answered RSPO_ERROR");
      env.rn[1].snoop_no_data = 1'b0;
      read_counter(proto_count(1), after_count);
      read_counter(proto_count(4), reader_after);
      check(after_count == before_count + 2 && reader_after == reader_before,
            $sformatf("FWD_NO_DATA not counted on the snooped port: port 1 %0d -> %0d, port 4 %0d -> %0d",
                      before_count, after_count, reader_before, reader_after));
    endtask

    // FWD_UNIQUE answered without data, which perr_slice leaves out
    task perr_fwd_unique_no_data();
      lhn_laddr_t line;
      lhn_rn_op   o;
      bit [31:0]  before_count;
      bit [31:0]  after_count;
      line = fresh_line();
      setup(line, "UM");
      read_counter(proto_count(1), before_count);
      env.rn[1].snoop_no_data = 1'b1;
      o = env.rn[4].issue(OP_RD_UNIQUE, line);
      o.expect_error = 1'b1;
      env.wait_op(o);
      env.rn[1].snoop_no_data = 1'b0;
      check(o.got_error, "FWD_UNIQUE without data was not answered RSPO_ERROR");
      read_counter(proto_count(1), after_count);
      check(after_count == before_count + 1, $sformatf("FWD_UNIQUE without data: PROTO_COUNT[1] %0d -> %0d",
                                                       before_count, after_count));
    endtask

    // ONCE of an I/O read answered without data, which perr_slice leaves out
    task perr_once_no_data();
      lhn_laddr_t  line;
      lhn_io_burst b;
      bit [31:0]   before_count;
      bit [31:0]   after_count;
      line = fresh_line();
      setup(line, "UM");
      read_counter(proto_count(1), before_count);
      env.rn[1].snoop_no_data = 1'b1;
      b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 3);
      env.io.submit(b);
      env.wait_burst(b);
      env.rn[1].snoop_no_data = 1'b0;
      check(b.slverr, "ONCE without data: the I/O read was not answered SLVERR");
      read_counter(proto_count(1), after_count);
      check(after_count == before_count + 1, $sformatf("ONCE without data: PROTO_COUNT[1] %0d -> %0d",
                                                       before_count, after_count));
    endtask

    task perr_io_burst();
      lhn_io_burst b;
      lhn_laddr_t  line;
      line = fresh_line();
      b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 6, 1, 1);
      b.illegal = 1'b1;
      env.io.submit(b);
      env.wait_burst(b);
      b = env.io.make(1'b1, lhn_addr_of(line), AXI_BURST_WRAP, 2, 2, 1);
      b.illegal = 1'b1;
      env.io.submit(b);
      env.wait_burst(b);
      b = env.io.make(1'b0, 48'h0000_0010_0FE0, AXI_BURST_INCR, 5, 0, 1);
      b.len = 8'd3;
      b.illegal = 1'b1;
      b.plan(rng);
      env.io.submit(b);
      env.wait_burst(b);
      b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_FIXED, 2, 16, 1);
      b.illegal = 1'b1;
      env.io.submit(b);
      env.wait_burst(b);
    endtask

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------

    task expect_reg(bit [APB_ADDR_WIDTH-1:0] addr, bit [31:0] value);
      bit [31:0] data;
      bit        err;
      env.apb_read(addr, data, err);
      check(!err && data == value, $sformatf("register %03h reads %08h, expected %08h", addr, data, value));
    endtask

    task reg_reset_access();
      bit [31:0] data;
      bit        err;
      expect_reg(REG_ID, LHN_ID_VALUE);
      expect_reg(REG_BUILD, 32'h0040_1104);
      expect_reg(REG_CTRL, 32'h0000_0001);
      expect_reg(REG_INIT_STATUS, 32'h0000_000F);
      expect_reg(REG_ERR_STATUS, 32'h0);
      expect_reg(REG_IRQ_ENABLE, 32'h0000_000A);
      expect_reg(REG_IRQ_STATUS, 32'h0);
      env.apb_write(REG_ID, 32'h0, err);
      check(!err, "write to a read-only register answered with an error");
      expect_reg(REG_ID, LHN_ID_VALUE);
      env.apb_read(12'h7FC, data, err);
      check(err && data == 0, "read of an unmapped address not refused");
      env.apb_read(12'h001, data, err);
      check(err && data == 0, "unaligned read not refused");
      env.apb_write(REG_INJ_CTRL, 32'h0000_0007, err);
      check(err, "INJ_CTRL with ARRAY 3 not refused");
      env.apb_write(REG_CTRL, 32'h0, err);
      expect_reg(REG_CTRL, 32'h0);
      check(env.apb.accesses > 0, "no APB access completed");
    endtask

    task reg_maint();
      bit [31:0] data;
      bit        err;
      env.apb_write(REG_MAINT_CTRL, 32'h13, err);
      check(err, "OP 3 not refused");
      maint(MAINT_CLEAN, 42'h10, 42'h10);
      env.apb_write(REG_MAINT_CTRL, 32'h12, err);
      env.apb_write(REG_MAINT_BASE_LO, 32'h40, err);
      check(err, "MAINT_BASE_LO write while busy not refused");
      for (int i = 0; i < 100000; i++) begin
        env.apb_read(REG_MAINT_STATUS, data, err);
        if (data[1]) break;
        env.wait_cycles(20);
      end
      check(data[1], "FLUSH did not finish");
      expect_reg(REG_ERR_STATUS, 32'(1) << 10);
    endtask

    // Access types of the registers that the other register tests leave out
    task reg_access_types();
      lhn_req_t  req;
      bit [31:0] data;
      bit        err;

      // Read-only registers ignore writes and answer without an error
      env.apb_write(REG_BUILD, 32'hFFFF_FFFF, err);
      check(!err, "write to BUILD answered with an error");
      expect_reg(REG_BUILD, 32'h0040_1104);
      env.apb_write(REG_INIT_STATUS, 32'h0, err);
      check(!err, "write to INIT_STATUS answered with an error");
      expect_reg(REG_INIT_STATUS, 32'h0000_000F);
      env.apb_write(REG_IRQ_STATUS, 32'hFFFF_FFFF, err);
      check(!err, "write to IRQ_STATUS answered with an error");
      expect_reg(REG_IRQ_STATUS, 32'h0);
      env.apb_write(REG_MAINT_STATUS, 32'hFFFF_FFFF, err);
      check(!err, "write to MAINT_STATUS answered with an error");
      expect_reg(REG_MAINT_STATUS, 32'h0);
      env.apb_write(capture(int'(ERR_PROTOCOL), REG_CAPTURE_INFO), 32'hFFFF_FFFF, err);
      check(!err, "write to CAPTURE_INFO answered with an error");
      expect_reg(capture(int'(ERR_PROTOCOL), REG_CAPTURE_INFO), 32'h0);

      // Maintenance registers keep their fields, and START reads 0
      expect_reg(REG_MAINT_CTRL, 32'h0);
      env.apb_write(REG_MAINT_CTRL, 32'h0000_0002, err);
      expect_reg(REG_MAINT_CTRL, 32'h0000_0002);
      env.apb_write(REG_MAINT_BASE_LO, 32'h1234_567F, err);
      expect_reg(REG_MAINT_BASE_LO, 32'h1234_5640);
      env.apb_write(REG_MAINT_BASE_HI, 32'h0000_BEEF, err);
      expect_reg(REG_MAINT_BASE_HI, 32'h0000_BEEF);
      env.apb_write(REG_MAINT_LIM_LO, 32'h2345_67C1, err);
      expect_reg(REG_MAINT_LIM_LO, 32'h2345_67C0);
      env.apb_write(REG_MAINT_LIM_HI, 32'h0000_CAFE, err);
      expect_reg(REG_MAINT_LIM_HI, 32'h0000_CAFE);
      env.apb_write(REG_MAINT_CTRL, 32'h0, err);
      env.apb_write(REG_MAINT_BASE_LO, 32'h0, err);
      env.apb_write(REG_MAINT_BASE_HI, 32'h0, err);
      env.apb_write(REG_MAINT_LIM_LO, 32'h0, err);
      env.apb_write(REG_MAINT_LIM_HI, 32'h0, err);
      expect_reg(REG_MAINT_LIM_HI, 32'h0);

      // Any write clears a protocol counter
      req        = '0;
      req.addr   = lhn_addr_of(fresh_line());
      req.opcode = lhn_opcode_e'(4'hA);
      req.txn_id = 6'd50;
      bad_request(3, req, 'h01);
      read_counter(proto_count(3), data);
      check(data == 32'd1, $sformatf("PROTO_COUNT[3] is %0d after one error", data));
      env.apb_write(proto_count(3), 32'h5A5A_5A5A, err);
      check(!err, "write to PROTO_COUNT answered with an error");
      expect_reg(proto_count(3), 32'h0);
    endtask

    // Clearing writes swept across the cycle of a protocol error, so that one
    // falls in the event's cycle. The bit then stays set with the new capture.
    task reg_capture_clear();
      lhn_req_t  req;
      lhn_rn_op  o;
      bit [31:0] before_count;
      bit [31:0] after_count;
      bit [31:0] status;
      bit [31:0] info;
      bit        err;
      int        kept;
      int        cleared;
      kept    = 0;
      cleared = 0;
      req        = '0;
      req.addr   = lhn_addr_of(fresh_line());
      req.opcode = lhn_opcode_e'(4'hB);
      req.txn_id = 6'd51;
      for (int delay = 0; delay < 48; delay++) begin
        read_counter(proto_count(2), before_count);
        o = env.rn[2].issue_raw(req, 1'b1);
        env.wait_cycles(delay);
        env.apb_write(REG_ERR_STATUS, 32'(1) << ERR_PROTOCOL, err);
        env.wait_op(o);
        check(o.got_error, $sformatf("delay %0d: no RSPO_ERROR", delay));
        await_log();
        read_counter(proto_count(2), after_count);
        check(after_count == before_count + 1, $sformatf("delay %0d: PROTO_COUNT[2] %0d -> %0d", delay,
                                                         before_count, after_count));
        env.apb_read(REG_ERR_STATUS, status, err);
        if (status[5'(ERR_PROTOCOL)]) begin
          kept++;
          read_counter(capture(int'(ERR_PROTOCOL), REG_CAPTURE_INFO), info);
          check(info[31] && info[7:0] == 8'h01, $sformatf("delay %0d: capture info %08h", delay, info));
          env.apb_write(REG_ERR_STATUS, 32'(1) << ERR_PROTOCOL, err);
        end else begin
          cleared++;
        end
      end
      check(kept > 0 && cleared > 0, $sformatf("the clearing writes did not cross the event: %0d kept, %0d cleared",
                                               kept, cleared));
    endtask

    // START during initialization is refused, and no operation runs
    task reg_maint_before_init();
      bit err;
      env.reset_dut(4);
      env.apb_write(REG_MAINT_CTRL, 32'h0000_0010, err);
      check(err, "START before initialization not refused");
      env.wait_init();
      expect_reg(REG_MAINT_STATUS, 32'h0);
      expect_reg(REG_ERR_STATUS, 32'h0);
      random_run();
    endtask

    // -------------------------------------------------------------------------
    // I/O port
    // -------------------------------------------------------------------------

    task io_bursts();
      lhn_io_burst b;
      lhn_laddr_t  line;
      for (int size = 0; size <= 5; size++) begin
        line = fresh_line();
        for (int kind = 0; kind < 3; kind++) begin
          int len;
          len = (kind == 2) ? 3 : int'(rng.range(0, 15));
          b = env.io.make(1'b1, lhn_addr_of(line) | 48'(rng.below(64)) & ~((48'h1 << size) - 1),
                          lhn_axi_burst_e'(kind), size, len, kind, 1'b1);
          env.io.submit(b);
          env.wait_burst(b);
          b = env.io.make(1'b0, lhn_addr_of(line) | 48'(rng.below(64)) & ~((48'h1 << size) - 1),
                          lhn_axi_burst_e'(kind), size, len, kind);
          env.io.submit(b);
          env.wait_burst(b);
        end
      end
      b = env.io.make(1'b1, lhn_addr_of(fresh_line()), AXI_BURST_INCR, 5, 127, 2);
      env.io.submit(b);
      env.wait_burst(b);
      b = env.io.make(1'b0, b.addr, AXI_BURST_INCR, 5, 127, 2);
      env.io.submit(b);
      env.wait_burst(b);
      cfg.io_active = 1'b1;
      cfg.io_issue_pct = 30;
      cfg.io_max_outstanding = 16;
      env.io.random_on = 1'b1;
      env.wait_cycles(int'(cfg.run_cycles / 2));
      env.io.random_on = 1'b0;
    endtask

    // INCR bursts over one whole 4 KB page, 64 lines each
    task io_page_burst();
      lhn_io_burst       b;
      bit [PA_WIDTH-1:0] page;
      page = lhn_addr_of(fresh_line()) & ~PA_WIDTH'(12'hFFF);
      b = env.io.make(1'b1, page, AXI_BURST_INCR, 5, 127, 2);
      check(b.len == 8'd127, "the page write was cut at the page boundary");
      env.io.submit(b);
      env.wait_burst(b);
      b = env.io.make(1'b0, page, AXI_BURST_INCR, 5, 127, 3);
      env.io.submit(b);
      env.wait_burst(b);
      b = env.io.make(1'b1, page, AXI_BURST_INCR, 4, 255, 4, 1'b1);
      env.io.submit(b);
      env.wait_burst(b);
      b = env.io.make(1'b0, page, AXI_BURST_INCR, 4, 255, 5);
      env.io.submit(b);
      env.wait_burst(b);
    endtask

    // One-line writes take every write slot but the last three, so the
    // wrapping write after them takes slots 29 to 31 and 0. Its lines are
    // read back.
    task io_wrap_ring();
      lhn_io_burst       singles[$];
      lhn_io_burst       b;
      bit [PA_WIDTH-1:0] block;
      for (int k = 0; k < int'(lhn_io_pkg::IO_SLOTS) - 3; k++) begin
        b = env.io.make(1'b1, lhn_addr_of(fresh_line()), AXI_BURST_INCR, 5, 1, k % 8);
        env.io.submit(b);
        singles.push_back(b);
      end
      foreach (singles[k]) env.wait_burst(singles[k]);
      block = lhn_addr_of(fresh_line()) & ~PA_WIDTH'(8'hFF);
      b = env.io.make(1'b1, block | PA_WIDTH'(8'h20), AXI_BURST_WRAP, 5, 7, 1);
      env.io.submit(b);
      env.wait_burst(b);
      b = env.io.make(1'b0, block, AXI_BURST_INCR, 5, 7, 2);
      env.io.submit(b);
      env.wait_burst(b);
    endtask

    task io_ordering();
      lhn_io_burst writes[4];
      lhn_io_burst reads[4];
      lhn_laddr_t  line;
      line = fresh_line();
      foreach (writes[k]) begin
        writes[k] = env.io.make(1'b1, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 5);
        env.io.submit(writes[k]);
      end
      foreach (writes[k]) env.wait_burst(writes[k]);
      for (int k = 1; k < 4; k++) check(writes[k].done_cycle >= writes[k-1].done_cycle, "same-ID B responses out of order");
      io_line(1'b0, line, 6);
      foreach (reads[k]) begin
        reads[k] = env.io.make(1'b0, lhn_addr_of(fresh_line()), AXI_BURST_INCR, 5, 3, 7);
        env.io.submit(reads[k]);
      end
      foreach (reads[k]) env.wait_burst(reads[k]);
      for (int k = 1; k < 4; k++) check(reads[k].done_cycle > reads[k-1].done_cycle, "same-ID reads out of order");
    endtask

    task io_outstanding();
      lhn_io_burst b[$];
      for (int k = 0; k < 2 * IO_READS_MAX; k++) begin
        lhn_io_burst one;
        one = env.io.make(k % 2 == 0, lhn_addr_of(fresh_line()), AXI_BURST_INCR, 5, 1, k % 8);
        env.io.submit(one);
        b.push_back(one);
      end
      foreach (b[k]) env.wait_burst(b[k]);
    endtask

    task io_errors();
      lhn_laddr_t  line;
      lhn_io_burst b;
      line = fresh_line();
      env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
      b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 1);
      env.io.submit(b);
      env.wait_burst(b);
      check(b.slverr, "I/O read of a failed line not answered SLVERR");
      line = fresh_line();
      env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR);
      b = env.io.make(1'b1, lhn_addr_of(line) | 48'h4, AXI_BURST_INCR, 2, 0, 1);
      env.io.submit(b);
      env.wait_burst(b);
      check(b.slverr, "I/O partial write on a failed read not answered SLVERR");
      line = fresh_line();
      b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 1);
      b.lock = 1'b1;
      env.io.submit(b);
      env.wait_burst(b);
      check(!b.slverr, "exclusive read answered with an error");
    endtask

    // -------------------------------------------------------------------------
    // Reset
    // -------------------------------------------------------------------------

    task rst_idle();
      for (int round = 0; round < 2; round++) begin
        env.reset_dut(5 + round * 20);
        env.wait_init();
        foreach (env.rn[p]) begin
          check(env.rn[p].first_credit[0] - env.release_cycle <= 600,
                $sformatf("port %0d: first credit %0d cycles after reset", p, env.rn[p].first_credit[0] - env.release_cycle));
          check(!env.rn[p].credit_gap, $sformatf("port %0d: initial credits not consecutive", p));
        end
        expect_reg(REG_INIT_STATUS, 32'hF);
      end
      random_run();
    endtask

    task rst_mid_traffic();
      env.random_traffic(1'b1);
      env.wait_cycles(3000);
      env.reset_dut(4);
      env.wait_init();
      random_run();
    endtask

    task rst_during_init();
      env.reset_dut(4);
      env.wait_cycles(100);
      env.reset_dut(4);
      env.wait_init();
      random_run();
    endtask

    // An APB access and I/O requests from the first cycle after reset, and
    // no credit or I/O ready before initialization has finished
    task rst_first_cycle();
      lhn_apb_access a;
      lhn_io_burst   w;
      lhn_io_burst   r;
      longint        first_ready;
      lhn_laddr_t    line;
      bit [31:0]     status;
      bit            err;
      for (int round = 0; round < 2; round++) begin
        env.reset_left = 6;
        env.wait_cycles(1);
        while (env.in_reset) env.wait_cycles(1);
        line = fresh_line();
        a = env.apb.post(1'b0, REG_ID, 0);
        w = env.io.make(1'b1, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 1);
        r = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 2);
        env.io.submit(w);
        env.io.submit(r);
        while (!a.done) env.wait_cycles(1);
        check(a.setup_cycle == env.release_cycle + 1, $sformatf("APB setup at %0d, reset ended at %0d",
                                                                a.setup_cycle, env.release_cycle));
        check(a.rdata == LHN_ID_VALUE && !a.slverr, $sformatf("first APB access after reset read %08h, pslverr %0b",
                                                             a.rdata, a.slverr));
        first_ready = -1;
        for (int i = 0; i < 700 && first_ready < 0; i++) begin
          if (env.io.vif.aw_ready === 1'b1 || env.io.vif.ar_ready === 1'b1) first_ready = lhn_clock::now;
          env.wait_cycles(1);
        end
        env.apb_read(REG_INIT_STATUS, status, err);
        check(status == 32'hF, "initialization not finished 700 cycles after reset");
        foreach (env.rn[p]) begin
          check(env.rn[p].first_credit[0] >= 0 && env.rn[p].first_credit[0] - env.release_cycle <= 600,
                $sformatf("port %0d: no credit within 600 cycles", p));
        end
        env.wait_burst(w);
        env.wait_burst(r);
      end
      env.wait_init();
      do_op(1, OP_RD_SHARED, line);
    endtask

    // -------------------------------------------------------------------------
    // Targets
    // -------------------------------------------------------------------------

    task lat_slc_hit();
      longint worst;
      worst = 0;
      for (int k = 0; k < 8; k++) begin
        lhn_laddr_t line;
        lhn_rn_op   o;
        longint     reads;
        line = fresh_line();
        setup(line, (k % 2 == 0) ? "SLC_CLEAN" : "S_SLC_CLEAN");
        env.wait_cycles(100);
        reads = env.mem[slice_of_l(line)].reads_done;
        run_op(4, OP_RD_SHARED, line, o);
        check(env.mem[slice_of_l(line)].reads_done == reads, "the measured read went to memory");
        if (o.first_beat_cycle - o.accept_cycle > worst) worst = o.first_beat_cycle - o.accept_cycle;
        release_line(line);
        env.wait_cycles(100);
      end
      target("lat_slc_hit", real'(worst), 18.0, 1'b0);
    endtask

    task lat_forward();
      longint worst_port;
      longint worst_total;
      longint worst_margin;
      longint owner_time;
      worst_port   = 0;
      worst_total  = 0;
      worst_margin = -1000;
      owner_time   = 0;
      for (int k = 0; k < 8; k++) begin
        lhn_laddr_t line;
        lhn_rn_op   o;
        longint     port_time;
        longint     total;
        line = fresh_line();
        setup(line, (k % 2 == 0) ? "UM" : "UE");
        env.wait_cycles(100);
        run_op(4, OP_RD_SHARED, line, o);
        owner_time = env.rn[1].last_fwd_beat_cycle - env.rn[1].last_fwd_snoop_cycle;
        port_time  = o.first_beat_cycle - env.rn[1].last_fwd_beat_cycle;
        total      = o.first_beat_cycle - o.accept_cycle;
        if (port_time > worst_port) worst_port = port_time;
        if (total - owner_time > worst_margin) begin
          worst_margin = total - owner_time;
          worst_total  = total;
        end
        release_line(line);
        env.wait_cycles(100);
      end
      target("lat_forward", real'(worst_port), 8.0, 1'b0);
      target("lat_forward_total", real'(worst_margin), 26.0, 1'b0);
      $display("lat_forward: worst read %0d cycles including the owner's response time", worst_total);
    endtask

    // Sixteen RD_UNIQUE (or ATOMIC) to one line, port p arriving at t0 + p
    task fair(bit atomic, bit background);
      lhn_laddr_t line;
      lhn_rn_op   ops[NUM_REQ_PORTS];
      int         inversions;
      int         most_retries;
      line = lhn_make_line(2, 14'h0ABC, 28'h0900);
      if (background) begin
        env.random_traffic(1'b1);
        env.wait_cycles(3000);
        check(env.ref_home.retries > 0, "the background traffic never filled the tracker");
      end
      foreach (ops[p]) begin
        if (atomic) ops[p] = env.rn[p].issue_atomic(line, 8, ATOMIC_ADD, ATOMIC_SIZE_64, 128'(p + 1));
        else ops[p] = env.rn[p].issue(OP_RD_UNIQUE, line);
        env.wait_cycles(1);
      end
      foreach (ops[p]) env.wait_op(ops[p]);
      // Completions against first acceptance, equal cycles lower port first;
      // background traffic can delay a port's request behind its own
      inversions   = 0;
      most_retries = 0;
      foreach (ops[p]) begin
        foreach (ops[q]) begin
          bit earlier;
          earlier = ops[q].first_accept < ops[p].first_accept ||
                    (ops[q].first_accept == ops[p].first_accept && q < p);
          if (earlier && ops[p].first_beat_cycle <= ops[q].first_beat_cycle) inversions++;
        end
        if (ops[p].retries > most_retries) most_retries = ops[p].retries;
        if (p > 0 && ops[p].first_accept != ops[p-1].first_accept + 1 && !background) begin
          fail($sformatf("arrivals not one cycle apart: port %0d at %0d, port %0d at %0d", p - 1,
                         ops[p-1].first_accept, p, ops[p].first_accept));
        end
      end
      if (background) env.random_traffic(1'b0);
      target(atomic ? "fair_one_line_atomic" : "fair_one_line", real'(inversions), 0.0, 1'b0);
      target(atomic ? "fair_one_line_atomic_retries" : "fair_one_line_retries", real'(most_retries), 1.0, 1'b0);
    endtask

    // -------------------------------------------------------------------------
    // Memory reads failed on one beat, and poisoned atomic operands
    // -------------------------------------------------------------------------

    // A failed read is logged with the response of its failed beat
    task expect_mem_read_error(lhn_laddr_t line, int port, lhn_opcode_e op, lhn_axi_resp_e resp);
      lhn_capture_t exp;
      bit [31:0]    first[4];
      bit [31:0]    count;
      int           cls;
      cls = int'(ERR_MEM_READ);
      exp = capture_of(longint'(lhn_addr_of(line)), slice_of_l(line), 0, 1'b0, port, int'(op), int'(resp));
      expect_error(cls, exp, 1, '0, first, count);
      clear_error(cls);
    endtask

    function bit [1:0] beat_of_offset(int offset);
      return (offset < LINE_BYTES / BEATS_PER_LINE) ? 2'b01 : 2'b10;
    endfunction

    // Atomics on lines whose memory read fails on the given beat only, with
    // the target word in the failed beat and in the other one
    task err_mem_read_atomic(bit [1:0] beats);
      lhn_rn_op         o;
      lhn_laddr_t       line;
      int               offsets[4] = '{8, 44, 40, 4};
      lhn_atomic_op_e   aops[4]    = '{ATOMIC_ADD, ATOMIC_CAS, ATOMIC_SWAP, ATOMIC_UMAX};
      lhn_atomic_size_e sizes[4]   = '{ATOMIC_SIZE_64, ATOMIC_SIZE_32, ATOMIC_SIZE_64, ATOMIC_SIZE_32};
      lhn_axi_resp_e    resps[2]   = '{AXI_RESP_SLVERR, AXI_RESP_DECERR};
      expect_no_error(int'(ERR_MEM_READ));
      write_reg(REG_IRQ_ENABLE, 32'h0000_000A | (32'(1) << int'(ERR_MEM_READ)));
      foreach (offsets[k]) begin
        line = fresh_line();
        env.mem[slice_of_l(line)].fail_reads(line, 1, resps[k % 2], beats);
        o = env.rn[4].issue_atomic(line, offsets[k], aops[k], sizes[k],
                                   atomic_operand(line, offsets[k], aops[k], sizes[k], 1'b0));
        env.wait_op(o);
        check(o.old_err && o.old_poison,
              $sformatf("atomic at offset %0d on a read failed on beats %02b returned resp_err %0b poison %0b",
                        offsets[k], beats, o.old_err, o.old_poison));
        expect_mem_read_error(line, 4, OP_ATOMIC, resps[k % 2]);

        // Every word of the stored line is poisoned, whichever beat failed
        run_op(5, OP_RD_SHARED, line, o);
        check(o.rerr == 2'b00 && o.rpoison == 2'b11,
              $sformatf("line of an atomic on a read failed on beats %02b read back with resp_err %02b poison %02b, expected poison on both beats",
                        beats, o.rerr, o.rpoison));
        release_line(line);
      end
    endtask

    // Atomics whose operand beat is poisoned, over a clean line in several
    // SF and SLC states, then a clean atomic on the poisoned word
    task err_atomic_poisoned_operand();
      lhn_rn_op         o;
      lhn_laddr_t       line;
      string            states[5]  = '{"I", "SLC_DIRTY", "S", "UM", "O"};
      string            rows[5]    = '{"A1", "A1", "A2", "A4", "A3"};
      int               offsets[5] = '{0, 40, 16, 60, 24};
      lhn_atomic_op_e   aops[5]    = '{ATOMIC_ADD, ATOMIC_CAS, ATOMIC_SWAP, ATOMIC_XOR, ATOMIC_CAS};
      lhn_atomic_size_e sizes[5]   = '{ATOMIC_SIZE_64, ATOMIC_SIZE_64, ATOMIC_SIZE_32, ATOMIC_SIZE_32, ATOMIC_SIZE_32};
      bit               match[5]   = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1};
      foreach (states[k]) begin
        int prior;
        line = fresh_line();
        setup(line, states[k]);
        prior = hits(rows[k]);
        o = env.rn[4].issue_atomic(line, offsets[k], aops[k], sizes[k],
                                   atomic_operand(line, offsets[k], aops[k], sizes[k], match[k]));
        o.wpoison = 2'b01;
        env.wait_op(o);
        expect_row(rows[k], prior);
        check(!o.old_err && o.old_poison,
              $sformatf("atomic with a poisoned operand in state %0s returned resp_err %0b poison %0b, expected 0 1",
                        states[k], o.old_err, o.old_poison));

        // Only the beat that holds the target word reads back poisoned
        run_op(5, OP_RD_SHARED, line, o);
        check(o.rerr == 2'b00 && o.rpoison == beat_of_offset(offsets[k]),
              $sformatf("line of an atomic with a poisoned operand at offset %0d read back with resp_err %02b poison %02b",
                        offsets[k], o.rerr, o.rpoison));

        // The poisoned word stays poisoned under a clean atomic
        o = env.rn[6].issue_atomic(line, offsets[k], ATOMIC_ADD, sizes[k], 128'h1);
        env.wait_op(o);
        check(!o.old_err && o.old_poison,
              $sformatf("atomic on a poisoned word returned resp_err %0b poison %0b, expected 0 1", o.old_err,
                        o.old_poison));
        run_op(7, OP_RD_SHARED, line, o);
        check(o.rpoison == beat_of_offset(offsets[k]),
              $sformatf("poisoned word read back with poison %02b after a clean atomic", o.rpoison));
        release_line(line);
      end
    endtask

    // Reads of lines whose memory read fails on one beat only, straight to
    // the requester and through the line buffer
    task err_mem_read_one_beat_read();
      lhn_rn_op   o;
      lhn_laddr_t line;
      bit [1:0]   beats[2] = '{2'b01, 2'b10};
      foreach (beats[k]) begin
        line = fresh_line();
        env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_DECERR, beats[k]);
        run_op(4, OP_RD_SHARED, line, o);
        check(o.rerr == 2'b11 && o.rpoison == 2'b11 && o.rstate == CS_I,
              $sformatf("RD_SHARED on a read failed on beats %02b answered resp_err %02b poison %02b state %0s",
                        beats[k], o.rerr, o.rpoison, o.rstate.name()));
        expect_mem_read_error(line, 4, OP_RD_SHARED, AXI_RESP_DECERR);
        run_op(4, OP_RD_SHARED, line, o);
        check(o.rerr == 2'b00 && o.rpoison == 2'b00, "the read after the failed one failed too");
        release_line(line);

        // Row R6 invalidates the sharers first, so its data waits in the line buffer
        line = fresh_line();
        setup(line, "S");
        env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR, beats[k]);
        run_op(4, OP_RD_UNIQUE, line, o);
        check(o.rerr == 2'b11 && o.rpoison == 2'b11 && o.rstate == CS_I,
              $sformatf("RD_UNIQUE over sharers on a read failed on beats %02b answered resp_err %02b poison %02b state %0s",
                        beats[k], o.rerr, o.rpoison, o.rstate.name()));
        expect_mem_read_error(line, 4, OP_RD_UNIQUE, AXI_RESP_SLVERR);
        release_line(line);
      end
    endtask

    // Partial writes over a base read failed on one beat only. Beat 1 is
    // written whole, so only beat 0 reads back poisoned.
    task err_mem_read_one_beat_write();
      lhn_rn_op   o;
      lhn_laddr_t line;
      bit [1:0]   beats[2] = '{2'b01, 2'b10};
      foreach (beats[k]) begin
        line = fresh_line();
        env.mem[slice_of_l(line)].fail_reads(line, 1, AXI_RESP_SLVERR, beats[k]);
        o = env.rn[4].issue_write(line, 1'b0, rng.line(), 64'hFFFF_FFFF_0000_00FF);
        o.expect_error = 1'b1;
        env.wait_op(o);
        check(o.got_error, $sformatf("partial write on a read failed on beats %02b was not answered RSPO_ERROR",
                                     beats[k]));
        expect_mem_read_error(line, 4, OP_WR_UNIQUE_PTL, AXI_RESP_SLVERR);
        run_op(5, OP_RD_SHARED, line, o);
        check(o.rerr == 2'b00 && o.rpoison == 2'b01,
              $sformatf("partial write on a read failed on beats %02b read back with resp_err %02b poison %02b, expected poison on beat 0",
                        beats[k], o.rerr, o.rpoison));
        release_line(line);
      end
    endtask

    `include "lhn_top_tests_cover.svh"
    `include "lhn_top_tests_ras.svh"
    `include "lhn_top_tests_regs.svh"
    `include "lhn_top_tests_ports.svh"
    `include "lhn_top_tests_grant.svh"
    `include "lhn_top_tests_bw.svh"

  endclass

endpackage

// verilator lint_on DECLFILENAME
// verilator lint_on UNUSEDSIGNAL
