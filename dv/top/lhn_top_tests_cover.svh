// -----------------------------------------------------------------------------
// lhn_top_tests_cover.svh
// Directed tests of claims, full buffers and pools
// -----------------------------------------------------------------------------

    // -------------------------------------------------------------------------
    // Contended SF sets
    // -------------------------------------------------------------------------

    int contenders;
    bit contention_on;

    // Snoop answers are held for this many cycles while a set is contended
    localparam int ContendHold = 60;

    // Keeps two RD_UNIQUE requests in flight on one line from three ports.
    // A port issues only while it neither holds the line nor waits on it,
    // because two requests in flight can be served in either order.
    task contend_line(lhn_laddr_t line, int first_port);
      lhn_rn_op last;
      lhn_rn_op next;
      int       ports[3];
      int       pick;
      ports[0] = first_port;
      ports[1] = (first_port + 5) % NUM_REQ_PORTS;
      ports[2] = (first_port + 10) % NUM_REQ_PORTS;
      last     = null;
      while (contention_on) begin
        pick = -1;
        while (pick < 0) begin
          foreach (ports[k]) begin
            if (pick < 0 && env.rn[ports[k]].state_of(line) == CS_I && !env.rn[ports[k]].by_line.exists(line)) begin
              pick = ports[k];
            end
          end
          if (pick < 0) env.wait_cycles(4);
        end
        next = env.rn[pick].issue(OP_RD_UNIQUE, line);
        if (last != null) env.wait_op(last);
        last = next;
      end
      if (last != null) env.wait_op(last);
      contenders--;
    endtask

    // Starts the contention of a group of lines, each first held by its own port
    task start_contention(lhn_laddr_t lines[$], int first_port);
      contention_on = 1'b1;
      foreach (lines[i]) begin
        automatic lhn_laddr_t line = lines[i];
        automatic int         port = (first_port + i) % NUM_REQ_PORTS;
        contenders++;
        fork
          contend_line(line, port);
        join_none
      end
    endtask

    task stop_contention();
      contention_on = 1'b0;
      while (contenders > 0) env.wait_cycles(1);
    endtask

    // Waits for requests made under contention, which the watchdog does not
    // bound because the contending requests keep completing
    task wait_bounded(lhn_rn_op ops[$], int limit, string what);
      bit pending;
      for (int i = 0; i < limit; i++) begin
        pending = 1'b0;
        foreach (ops[k]) if (ops[k] != null && !ops[k].done) pending = 1'b1;
        if (!pending) return;
        env.wait_cycles(1);
      end
      fail($sformatf("%0s: requests still outstanding %0d cycles into the contention", what, limit));
    endtask

    task hold_snoops(int cycles);
      foreach (env.rn[p]) env.rn[p].snoop_hold = cycles;
    endtask

    // Waits until a snoop of a line has reached a port and is being held there
    task wait_snoop(int port, lhn_laddr_t line, string what);
      for (int i = 0; i < 20000; i++) begin
        foreach (env.rn[port].snp_q[k]) if (env.rn[port].snp_q[k].msg.line_addr == line) return;
        env.wait_cycles(1);
      end
      fail($sformatf("%0s: no snoop of %0s reached port %0d", what, lhn_addr_str(line), port));
    endtask

    // A later RD_UNIQUE by a port outside the line must invalidate every
    // other holder, which shows that the SF still records each of them
    task check_presence(lhn_laddr_t lines[$], int reader, string what);
      lhn_laddr_t held[$];
      lhn_rn_op   ops[$];
      foreach (lines[i]) begin
        bit other;
        other = 1'b0;
        foreach (env.rn[p]) if (p != reader && env.rn[p].state_of(lines[i]) != CS_I) other = 1'b1;
        if (other) held.push_back(lines[i]);
      end
      foreach (held[i]) if (env.rn[reader].state_of(held[i]) != CS_I) ops.push_back(env.rn[reader].evict(held[i]));
      foreach (ops[k]) env.wait_op(ops[k]);
      ops.delete();
      foreach (held[i]) ops.push_back(env.rn[reader].issue(OP_RD_UNIQUE, held[i]));
      foreach (ops[k]) env.wait_op(ops[k]);
      foreach (held[i]) begin
        foreach (env.rn[p]) begin
          if (p != reader && env.rn[p].state_of(held[i]) != CS_I) begin
            fail($sformatf("%0s: port %0d kept %0s in %0s after a RD_UNIQUE by port %0d", what, p,
                           lhn_addr_str(held[i]), env.rn[p].state_of(held[i]).name(), reader));
          end
        end
      end
    endtask

    // Sixteen lines read at once, line i by port first_port + i
    task hold_lines(lhn_laddr_t lines[$], int first_port);
      lhn_rn_op ops[$];
      foreach (lines[i]) ops.push_back(env.rn[(first_port + i) % NUM_REQ_PORTS].issue(OP_RD_UNIQUE, lines[i]));
      foreach (ops[k]) env.wait_op(ops[k]);
    endtask

    // A seventeenth line of a full SF set is read while every way's line
    // keeps two requests in flight. The read must claim a way and complete
    // within the bound of the test plan while the contention lasts.
    task sr2_sf_claim();
      lhn_laddr_t lines[$];
      lhn_laddr_t extra;
      lhn_rn_op   o;
      int         prior;
      longint     bound;
      longint     took;
      for (int i = 0; i < SF_WAYS; i++) lines.push_back(sf_set_line(2, 11'h3E1, i));
      extra = sf_set_line(2, 11'h3E1, SF_WAYS);
      bound = longint'(6 * ContendHold + 300);

      hold_lines(lines, 0);
      cfg.snp_delay_max = 0;
      hold_snoops(ContendHold);
      start_contention(lines, 0);
      env.wait_cycles(3 * ContendHold);

      // The read is given four times its bound before the contention stops
      prior = int'(lhn_cover_count_pkg::sf_claims);
      o     = env.rn[3].issue(OP_RD_SHARED, extra);
      for (longint i = 0; i < 4 * bound && !o.done; i++) env.wait_cycles(1);
      if (!o.done) begin
        fail($sformatf("the read did not complete in %0d cycles while the set stayed contended", 4 * bound));
        stop_contention();
        env.wait_op(o);
      end
      took = o.done_cycle - o.first_accept;
      $display("sr2_sf_claim: the read completed %0d cycles after acceptance, %0d claims, %0d lines contended",
               took, lhn_cover_count_pkg::sf_claims - prior, contenders);
      check(contenders == SF_WAYS, "the contention ended before the read completed");
      check(took <= bound, $sformatf("the read took %0d cycles, over the bound of %0d", took, bound));
      check(int'(lhn_cover_count_pkg::sf_claims) > prior, "no lookup claimed a way");

      stop_contention();
      hold_snoops(0);
      cfg.snp_delay_max = 4;
      lines.push_back(extra);
      check_presence(lines, 15, "sr2_sf_claim");
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();
    endtask

    // -------------------------------------------------------------------------
    // Claims beside rows that free their way at lookup
    // -------------------------------------------------------------------------

    int set_held_max;
    bit set_watch_on;

    // Most lines of one SF set held in private caches at once, sampled every
    // four cycles. The SF is inclusive, so more than its ways breaks the
    // presence invariant.
    task watch_set(lhn_laddr_t lines[$]);
      set_held_max = 0;
      while (set_watch_on) begin
        int held;
        held = 0;
        foreach (lines[i]) begin
          bit any;
          any = 1'b0;
          foreach (env.rn[p]) if (env.rn[p].state_of(lines[i]) != CS_I) any = 1'b1;
          if (any) held++;
        end
        if (held > set_held_max) set_held_max = held;
        env.wait_cycles(4);
      end
    endtask

    // One row of the table is in flight on a line of a full, contended SF
    // set, with its snoops held, when a seventeenth line is read and a later
    // read of the row's line waits behind it. Both lines are then contended
    // too, so once the row frees its way in its completion pass, the lookup
    // that does not get that way finds every way's line live and must claim
    // one. No line of the set may be back-invalidated without a claim, and
    // every holder must still be recorded at the end.
    task free_claim_case(int index, string row, string state, int kind);
      lhn_laddr_t lines[$];
      lhn_laddr_t others[$];
      lhn_laddr_t row_line;
      lhn_laddr_t extra;
      lhn_rn_op   ops[$];
      int         slice;
      bit [10:0]  set;
      int         prior_claims;
      int         prior_victims;
      int         claims;
      int         victims;
      int         prior_row;
      int         holder;
      slice = index % NUM_SLICES;
      set   = 11'h520 + 11'(index);
      for (int i = 0; i < SF_WAYS; i++) lines.push_back(sf_set_line(slice, set, i));
      extra  = sf_set_line(slice, set, SF_WAYS);
      row_line = lines[SF_WAYS-1];
      for (int i = 0; i < SF_WAYS - 1; i++) others.push_back(lines[i]);

      // Fifteen lines each held by one port, and the row's line in its state
      hold_lines(others, 8);
      setup(row_line, state);
      holder = 1;
      cfg.snp_delay_max = 0;
      hold_snoops(3 * ContendHold);

      // The row, whose snoop is held while the other lines become contended,
      // then the claim and a read queued behind the row
      lines.push_back(extra);
      set_watch_on = 1'b1;
      fork
        watch_set(lines);
      join_none
      prior_claims  = int'(lhn_cover_count_pkg::sf_claims);
      prior_victims = int'(lhn_cover_count_pkg::sf_victims);
      prior_row     = hits(row);
      case (kind)
        0: ops.push_back(env.rn[4].issue_write(row_line, 1'b0, rng.line(), 64'h0000_00FF_FF00_F00F));
        1: ops.push_back(env.rn[4].issue_write(row_line, 1'b1, rng.line(), '1));
        2: ops.push_back(env.rn[4].issue_atomic(row_line, 8, ATOMIC_ADD, ATOMIC_SIZE_64,
                                                atomic_operand(row_line, 8, ATOMIC_ADD, ATOMIC_SIZE_64, 1'b1)));
        default: maint(MAINT_CLEAN_INV, row_line, row_line + 1, 1'b0);
      endcase
      wait_snoop(holder, row_line, row);
      start_contention(others, 8);
      env.wait_cycles(30);
      ops.push_back(env.rn[6].issue(OP_RD_SHARED, extra));
      ops.push_back(env.rn[7].issue(OP_RD_SHARED, row_line));
      start_contention('{extra, row_line}, 0);
      wait_bounded(ops, 8000, row);

      // A line left without requests once the contention stops can be a plain victim
      claims  = int'(lhn_cover_count_pkg::sf_claims) - prior_claims;
      victims = int'(lhn_cover_count_pkg::sf_victims) - prior_victims;
      set_watch_on = 1'b0;
      env.wait_cycles(2);
      check(set_held_max <= SF_WAYS, $sformatf("%0s: %0d lines of one SF set were held in private caches at once", row,
                                               set_held_max));
      stop_contention();
      foreach (ops[k]) env.wait_op(ops[k]);
      hold_snoops(0);
      cfg.snp_delay_max = 4;
      if (kind == 3) begin
        bit [APB_DATA_WIDTH-1:0] status;
        bit                      err;
        for (int i = 0; i < 5000; i++) begin
          env.apb_read(REG_MAINT_STATUS, status, err);
          if (status[1]) break;
          env.wait_cycles(10);
        end
        check(status[1], $sformatf("%0s: the maintenance walk did not finish", row));
        env.ref_home.maint_touch(row_line, row_line + 1, 1'b0);
      end
      env.wait_cycles(4);
      check(hits(row) > prior_row, $sformatf("%0s: the row was not reached", row));
      check(claims > 0, $sformatf("%0s: no lookup claimed a way under contention", row));
      check(victims == 0, $sformatf("%0s: %0d lines were back-invalidated without a claim under contention", row,
                                    victims));

      check_presence(lines, 0, row);
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();
    endtask

    task sf_free_claim_rows();
      string rows[9]   = '{"W2", "W3", "W4", "W6", "A2", "A3", "A4", "I1", "I2"};
      string states[9] = '{"S", "O", "UM", "S", "S", "O", "UM", "S", "O"};
      int    kinds[9]  = '{0, 0, 0, 1, 2, 2, 2, 3, 3};
      foreach (rows[k]) free_claim_case(k, rows[k], states[k], kinds[k]);
    endtask

    // -------------------------------------------------------------------------
    // Full buffers and pools
    // -------------------------------------------------------------------------

    // Line i of SLC set 0x2A5 of slice 1
    function lhn_laddr_t slc_set_line(int i);
      return lhn_make_line(1, {2'b00, 2'(i), 10'h2A5}, 28'(i >> 2) + 28'h10);
    endfunction

    task wait_count(ref int unsigned count, input int unsigned prior, input int limit);
      for (int i = 0; i < limit && count == prior; i++) env.wait_cycles(1);
    endtask

    // Full writes to one SLC set evict dirty victims or, with every way
    // locked, go to memory. With AWREADY held low
    // the write-back buffer fills, and with B held the write table fills.
    task mem_write_full();
      lhn_rn_op    ops[$];
      int unsigned prior_wbb;
      int unsigned prior_table;
      prior_wbb   = lhn_cover_count_pkg::wbb_full_cycles;
      prior_table = lhn_cover_count_pkg::write_table_full_cycles;
      env.mem[1].hold_aw = 1'b1;
      env.mem[1].hold_b  = 1'b1;
      for (int i = 0; i < 8 * SLC_WAYS; i++) ops.push_back(env.rn[i % NUM_REQ_PORTS].issue_write(slc_set_line(i), 1'b1, rng.line(), '1));
      wait_count(lhn_cover_count_pkg::wbb_full_cycles, prior_wbb, 4000);
      env.wait_cycles(20);
      env.mem[1].hold_aw = 1'b0;
      wait_count(lhn_cover_count_pkg::write_table_full_cycles, prior_table, 4000);
      env.wait_cycles(20);
      $display("mem_write_full: %0d AW accepted and %0d writes with data wait for B, %0d cycles of a full write-back buffer, %0d of a full write table",
               env.mem[1].writes_out, env.mem[1].writes.size(), lhn_cover_count_pkg::wbb_full_cycles - prior_wbb,
               lhn_cover_count_pkg::write_table_full_cycles - prior_table);
      env.mem[1].hold_b = 1'b0;
      foreach (ops[k]) env.wait_op(ops[k]);
      check(lhn_cover_count_pkg::wbb_full_cycles > prior_wbb, "the write-back buffer never filled");
      check(lhn_cover_count_pkg::write_table_full_cycles > prior_table, "the write table never filled");
      for (int i = 0; i < 8 * SLC_WAYS; i += 17) do_op(5, OP_RD_SHARED, slc_set_line(i));
    endtask

    // Reads of the seventeenth lines of eight full SF sets of one slice at
    // once, with snoop answers held, need more back-invalidations than the
    // pool holds
    task binv_pool_full();
      lhn_rn_op    ops[$];
      int unsigned prior;
      for (int set = 0; set < 8; set++) begin
        for (int i = 0; i < SF_WAYS; i++) ops.push_back(env.rn[i].issue(OP_RD_SHARED, sf_set_line(3, 11'h640 + 11'(set), i)));
        foreach (ops[k]) env.wait_op(ops[k]);
        ops.delete();
      end
      prior = lhn_cover_count_pkg::binv_pool_full_cycles;
      hold_snoops(200);
      for (int set = 0; set < 8; set++) begin
        ops.push_back(env.rn[set].issue(OP_RD_SHARED, sf_set_line(3, 11'h640 + 11'(set), SF_WAYS)));
      end
      foreach (ops[k]) env.wait_op(ops[k]);
      hold_snoops(0);
      check(lhn_cover_count_pkg::binv_pool_full_cycles > prior, "the back-invalidation pool never filled");
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();
    endtask

    // Only general entries read memory, 50 per slice
    localparam int GeneralEntries = 50;

    // Reads of 64 lines of slice 0 while memory answers after 1,500 cycles,
    // so that every general entry waits on a memory read at once and the
    // rest are retried
    task mem_reads_general_pool();
      lhn_rn_op ops[$];
      cfg.mem_read_lat_min = 1500;
      cfg.mem_read_lat_max = 1600;
      for (int i = 0; i < 64; i++) begin
        ops.push_back(env.rn[i % NUM_REQ_PORTS].issue(OP_RD_SHARED, lhn_make_line(0, 14'h0400 + 14'(i), 28'h2200)));
      end
      foreach (ops[k]) env.wait_op(ops[k]);
      cfg.mem_read_lat_min = 64;
      cfg.mem_read_lat_max = 80;
      $display("mem_reads_general_pool: %0d memory reads outstanding at most on slice 0, %0d retries",
               env.mem[0].max_reads, env.ref_home.retries);
      check(env.mem[0].max_reads >= GeneralEntries, $sformatf("at most %0d memory reads were outstanding on slice 0",
                                                              env.mem[0].max_reads));
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();
    endtask

    // A port's request reaches the slice's arbiter through a head register
    // and a spare entry, so its four slice queues all hold a request only
    // while two more of its requests wait at each slice. Ports 1 to 15 send
    // per_port requests to each slice in turns, slice after slice, and in
    // the last turn only 15 - skew * s of them go to slice s, so that the
    // slices, which start one cycle apart, can end their backlogs together.
    // Port 0 then sends three requests to each slice behind them, whose
    // third ones wait in its four queues until the backlogs end.
    task request_round(int round, int per_port, int skew, int delay, ref int index);
      lhn_rn_op ops[$];
      for (int turn = 0; turn < per_port; turn++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          for (int p = 1; p < NUM_REQ_PORTS; p++) begin
            if (turn < per_port - 1 || p <= NUM_REQ_PORTS - 1 - skew * s) begin
              index++;
              ops.push_back(env.rn[p].issue(OP_RD_SHARED, lhn_make_line(s, 14'(index), 28'h0A00 + 28'(round))));
            end
          end
          env.wait_cycles(1);
        end
      end
      env.wait_cycles(delay);
      for (int turn = 0; turn < 3; turn++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          index++;
          ops.push_back(env.rn[0].issue(OP_RD_SHARED, lhn_make_line(s, 14'(index), 28'h0A00 + 28'(round))));
        end
      end
      foreach (ops[k]) env.wait_op(ops[k]);
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();
    endtask

    // The rounds sweep the backlog, its skew and the delay of port 0 until
    // one port has requests to all four slices taken in one cycle
    task request_all_slices();
      int index;
      int round;
      index = 0;
      round = 0;
      for (int per_port = 2; per_port > 0; per_port--) begin
        for (int skew = 0; skew < 4; skew++) begin
          for (int delay = 0; delay < 8; delay += 4) begin
            if (lhn_cover_count_pkg::request_all_slices_cycles > 0) break;
            request_round(round++, per_port, skew, delay, index);
          end
        end
      end
      $display("request_all_slices: %0d rounds, %0d cycles with a port's four slice queues valid, %0d with all four taken",
               round, lhn_cover_count_pkg::request_all_slices_valid_cycles,
               lhn_cover_count_pkg::request_all_slices_cycles);
      check(lhn_cover_count_pkg::request_all_slices_cycles > 0,
            "no port had requests to all four slices taken in one cycle");
    endtask

    // -------------------------------------------------------------------------
    // CLEAN answered from I
    // -------------------------------------------------------------------------

    // A requester that drops an E line silently, against obligation 7,
    // answers the CLEAN of row C3 with I and no data. The row then writes the
    // dirty SLC copy to memory and logs nothing. The line is in both the SLC
    // and the SF, so the walk makes two transactions, and since the SF still
    // records the port, the second snoops it again. The block is reset after
    // the case.
    task clean_not_held();
      lhn_laddr_t line;
      bit [31:0]  status;
      longint     snoops;
      int         prior;
      line = fresh_line();
      setup(line, "SLC_DIRTY");
      case_row("R1", 1, OP_RD_SHARED, line);
      check(env.rn[1].state_of(line) == CS_E, $sformatf("port 1 holds the line in %0s, expected E",
                                                        env.rn[1].state_of(line).name()));
      env.rn[1].drop_silently(line);
      env.ref_home.dropped(1, line);
      env.rn[1].allow_stray_snoops = 1'b1;
      snoops = env.rn[1].stray_snoops;
      prior  = hits("C3");
      maint(MAINT_CLEAN, line, line + 1);
      expect_row("C3", prior);
      check(env.rn[1].stray_snoops > snoops, "no CLEAN reached port 1 after it dropped the line");
      check_memory_clean(line, line + 1, 1'b0);
      await_log();
      read_reg(REG_ERR_STATUS, status);
      check(status == (32'(1) << 10), $sformatf("ERR_STATUS %08h after the CLEAN, expected MAINT_DONE alone", status));
      env.rn[1].allow_stray_snoops = 1'b0;
      env.reset_dut(6);
      env.wait_init();
    endtask

    // -------------------------------------------------------------------------
    // Requester writes seen early by the I/O port
    // -------------------------------------------------------------------------

    // A partial write over an owner completes when its data is written, and
    // its COMP is held back by RSP out ready, so that an I/O read of the line
    // issued after WR_GO can return the written bytes before the COMP arrives
    task ptl_write_early_io_read();
      int          early;
      int unsigned ready_pct;
      int unsigned low_max;
      early     = 0;
      ready_pct = cfg.rsp_ready_pct;
      low_max   = cfg.ready_low_max;
      for (int round = 0; round < 8; round++) begin
        lhn_laddr_t  line;
        lhn_rn_op    o;
        lhn_io_burst b;
        line = fresh_line();
        setup(line, "UM");
        cfg.rsp_ready_pct = 5;
        cfg.ready_low_max = 80;
        o = env.rn[4].issue_write(line, 1'b0, rng.line(), 64'h00FF_0000_F0F0_00FF);
        while (o.wr_go_cycle == 0) env.wait_cycles(1);
        b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, round);
        env.io.submit(b);
        env.wait_op(o);
        env.wait_burst(b);
        cfg.rsp_ready_pct = ready_pct;
        cfg.ready_low_max = low_max;
        if (b.done_cycle < o.done_cycle) early++;
        do_op(7, OP_RD_SHARED, line);
        release_line(line);
      end
      $display("ptl_write_early_io_read: %0d of 8 I/O reads ended before the write's COMP", early);
      check(early > 0, "no I/O read ended before the write's COMP");
    endtask

    // -------------------------------------------------------------------------
    // Internal transaction held open in the reference
    // -------------------------------------------------------------------------

    bit held_walk_done;

    // A sharer's EVICT is served and its COMP held back by RSP out ready, then
    // a CLEAN_INV takes the owner's dirty line to memory (row I2). Until the
    // COMP arrives the reference cannot rule out an INV to the sharer, so it
    // keeps the walk's transaction open while an I/O read of the line ends.
    task maint_held_io_read();
      lhn_laddr_t  line;
      lhn_line_t   owner_data;
      lhn_rn_op    evict;
      lhn_io_burst b;
      int unsigned ready_pct;
      int unsigned low_max;
      int          prior;
      int          count;
      bit          held;
      line       = fresh_line();
      setup(line, "O");
      owner_data = env.rn[1].cache[line].data;
      prior      = hits("I2");

      // EVICT answered, its COMP waiting at the port
      ready_pct         = cfg.rsp_ready_pct;
      low_max           = cfg.ready_low_max;
      cfg.rsp_ready_pct = 0;
      cfg.ready_low_max = 4000;
      evict = env.rn[2].issue(OP_EVICT, line);
      for (count = 0; count < 500 && env.rn[2].vif.hn_rn_rsp_valid !== 1'b1; count++) env.wait_cycles(1);
      check(env.rn[2].vif.hn_rn_rsp_valid === 1'b1, "the EVICT was not answered within 500 cycles");

      // CLEAN_INV of the line, and an I/O read once the owner has answered
      held_walk_done = 1'b0;
      fork
        begin
          maint(MAINT_CLEAN_INV, line, line + 1);
          held_walk_done = 1'b1;
        end
      join_none
      for (count = 0; count < 2000 && env.rn[1].state_of(line) != CS_I; count++) env.wait_cycles(1);
      b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 5);
      env.io.submit(b);
      env.wait_burst(b);
      held = !evict.done && env.rn[2].state_of(line) == CS_S;

      // Release the COMP and let the walk finish
      cfg.rsp_ready_pct = ready_pct;
      cfg.ready_low_max = low_max;
      env.wait_op(evict);
      while (!held_walk_done) env.wait_cycles(10);

      $display("maint_held_io_read: I/O read ended %0s the EVICT's COMP, sharer %0s snooped",
               held ? "before" : "after", held ? "not" : "possibly");
      check(held, "the I/O read did not end while the EVICT's COMP was held and the sharer unsnooped");
      check(b.rmask.exists(line) && b.rmask[line] == '1 && b.rdata[line] == owner_data,
            "the I/O read did not return the owner's data that the CLEAN_INV took home");

      // The next request on the line closes the walk's transaction in the reference
      do_op(3, OP_RD_SHARED, line);
      check(hits("I2") > prior, "row I2 was not reached");
      release_line(line);
    endtask

    // The same window for a back-invalidation (row B2). Every line of a full
    // SF set is O with a sharer whose EVICT waits for its COMP, so that any
    // victim of the seventeenth line's lookup is held open in the reference.
    task binv_held_io_read();
      lhn_laddr_t  lines[SF_WAYS];
      lhn_line_t   owner_data[SF_WAYS];
      lhn_rn_op    evicts[SF_WAYS];
      lhn_rn_op    read;
      lhn_io_burst b;
      int unsigned ready_pct;
      int unsigned low_max;
      int          prior;
      int          victim;
      int          count;
      bit          held;
      for (int i = 0; i < SF_WAYS; i++) begin
        lines[i] = sf_set_line(2, 11'h1A7, i);
        do_op(i % 8, OP_RD_UNIQUE, lines[i]);
        store(i % 8, lines[i]);
        do_op(8 + i % 8, OP_RD_SHARED, lines[i]);
        owner_data[i] = env.rn[i % 8].cache[lines[i]].data;
      end
      prior = hits("B2");

      // EVICTs answered, their COMPs waiting at the ports
      ready_pct         = cfg.rsp_ready_pct;
      low_max           = cfg.ready_low_max;
      cfg.rsp_ready_pct = 0;
      cfg.ready_low_max = 4000;
      foreach (lines[i]) evicts[i] = env.rn[8 + i % 8].issue(OP_EVICT, lines[i]);
      env.wait_cycles(300);

      // The seventeenth line's read back-invalidates one of them
      read   = env.rn[0].issue(OP_RD_SHARED, sf_set_line(2, 11'h1A7, SF_WAYS));
      victim = -1;
      for (count = 0; count < 2000 && victim < 0; count++) begin
        foreach (lines[i]) if (victim < 0 && env.rn[i % 8].state_of(lines[i]) == CS_I) victim = i;
        if (victim < 0) env.wait_cycles(1);
      end
      check(victim >= 0, "no owner of the full set was invalidated within 2,000 cycles");
      if (victim < 0) victim = 0;
      b = env.io.make(1'b0, lhn_addr_of(lines[victim]), AXI_BURST_INCR, 5, 1, 6);
      env.io.submit(b);
      env.wait_burst(b);
      held = !evicts[victim].done && env.rn[8 + victim % 8].state_of(lines[victim]) == CS_S;

      // Release the COMPs
      cfg.rsp_ready_pct = ready_pct;
      cfg.ready_low_max = low_max;
      env.wait_op(read);
      foreach (evicts[i]) env.wait_op(evicts[i]);

      $display("binv_held_io_read: line %0d back-invalidated, I/O read ended %0s the EVICT's COMP", victim,
               held ? "before" : "after");
      check(held, "the I/O read did not end while the EVICT's COMP was held and the sharer unsnooped");
      check(b.rmask.exists(lines[victim]) && b.rmask[lines[victim]] == '1 &&
            b.rdata[lines[victim]] == owner_data[victim],
            "the I/O read did not return the owner's data that the back-invalidation took home");
      do_op(3, OP_RD_SHARED, lines[victim]);
      check(hits("B2") > prior, "row B2 was not reached");
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();
    endtask

    // -------------------------------------------------------------------------
    // Eviction class in retry
    // -------------------------------------------------------------------------

    localparam int EvictEntries = 8;

    // Waits until every request of a list has its WR_GO or its RETRY
    task settle_writes(lhn_rn_op ops[$], string what);
      bit settled;
      settled = 1'b0;
      for (int c = 0; c < 4000 && !settled; c++) begin
        settled = 1'b1;
        foreach (ops[i]) if (ops[i].phase != OPH_FINAL && ops[i].phase != OPH_RETRIED) settled = 1'b0;
        env.wait_cycles(1);
      end
      check(settled, $sformatf("%0s were neither answered nor retried within 4,000 cycles", what));
    endtask

    function int grants_of(int slice, lhn_retry_class_e cls, int first);
      int count;
      count = 0;
      for (int g = first; g < env.grant.grant_cls.size(); g++) begin
        if (env.grant.grant_slice[g] == slice && env.grant.grant_cls[g] == int'(cls)) count++;
      end
      return count;
    endfunction

    // Writes whose data the ports keep back hold the general entries of one
    // slice and evictions held the same way hold its eviction entries, so
    // that the writes and evictions sent next are retried. Freeing one
    // eviction entry grants the eviction class its own entry. The writes
    // and three more eviction entries are freed next in one cycle, so that
    // both classes have free entries at once. Once the retried writes are
    // granted, the freed general entries go to the retried evictions while
    // every eviction entry is held again.
    task evict_class_retry();
      int         slice;
      longint     never;
      lhn_rn_op   writes[$];
      lhn_rn_op   first_evicts[$];
      lhn_rn_op   second_evicts[$];
      lhn_laddr_t evict_lines[2][$];
      int         write_ports;
      int         retried_writes;
      int         first_grant;
      int         c;
      bit         ok;

      slice       = 2;
      write_ports = NUM_REQ_PORTS - EvictEntries;
      never       = 64'sh4000_0000_0000_0000;

      // Two dirty lines of the slice in each of ports 8 to 15
      for (int p = write_ports; p < NUM_REQ_PORTS; p++) begin
        for (int k = 0; k < 2; k++) begin
          lhn_laddr_t line;
          line = lhn_make_line(slice, 14'h0200 + 14'(p * 2 + k), 28'h0C10);
          do_op(p, OP_RD_UNIQUE, line);
          store(p, line);
          evict_lines[k].push_back(line);
        end
      end
      foreach (env.rn[p]) env.rn[p].dati_hold_until = never;
      first_grant = int'(env.grant.grants);

      // General entries full, the rest of the writes retried
      for (int i = 0; i < write_ports * 10; i++) begin
        lhn_rn_op o;
        o = env.rn[i % write_ports].issue_write(lhn_make_line(slice, 14'h0100 + 14'(i), 28'h0C00), 1'b1, rng.line(), '1);
        if (o == null) begin
          fail($sformatf("write %0d could not be issued", i));
          return;
        end
        writes.push_back(o);
      end
      settle_writes(writes, "the writes");
      env.wait_cycles(20);
      retried_writes = 0;
      foreach (writes[i]) begin
        if (writes[i].phase == OPH_RETRIED) begin
          retried_writes++;
          check(writes[i] inside {env.rn[i % write_ports].retry_q[slice][int'(CLASS_GENERAL)]},
                $sformatf("%0s was not retried in class GENERAL of slice %0d", writes[i].str(), slice));
        end
      end
      check(retried_writes == writes.size() - GeneralEntries,
            $sformatf("%0d of %0d writes retried, expected %0d with %0d general entries", retried_writes,
                      writes.size(), writes.size() - GeneralEntries, GeneralEntries));

      // Eviction entries full, then eight more evictions retried
      for (int p = write_ports; p < NUM_REQ_PORTS; p++) first_evicts.push_back(env.rn[p].evict(evict_lines[0][p-write_ports]));
      settle_writes(first_evicts, "the first evictions");
      env.wait_cycles(20);
      foreach (first_evicts[i]) begin
        check(first_evicts[i].phase == OPH_FINAL && first_evicts[i].retries == 0,
              $sformatf("%0s was not given an eviction entry", first_evicts[i].str()));
      end
      for (int p = write_ports; p < NUM_REQ_PORTS; p++) second_evicts.push_back(env.rn[p].evict(evict_lines[1][p-write_ports]));
      settle_writes(second_evicts, "the second evictions");
      env.wait_cycles(20);
      foreach (second_evicts[i]) begin
        check(second_evicts[i].phase == OPH_RETRIED &&
              second_evicts[i] inside {env.rn[write_ports+i].retry_q[slice][int'(CLASS_EVICT)]},
              $sformatf("%0s was not retried in class EVICT of slice %0d", second_evicts[i].str(), slice));
      end
      check(int'(env.grant.grants) == first_grant, "a credit grant arrived while every entry was held");
      $display("evict_class_retry: %0d writes retried, %0d evictions held, %0d retried", retried_writes,
               first_evicts.size(), second_evicts.size());

      // One eviction entry freed
      grant_release('{write_ports}, '{first_evicts[0]}, never, ok);
      for (c = 0; c < 2000 && !(first_evicts[0].done && int'(env.grant.grants) > first_grant); c++) env.wait_cycles(1);
      env.wait_cycles(50);
      check(first_evicts[0].done, "the released eviction did not complete");
      check(grants_of(slice, CLASS_EVICT, first_grant) == 1 && int'(env.grant.grants) == first_grant + 1,
            $sformatf("%0d credit grants of class EVICT, %0d in all, after one eviction entry was freed, expected 1",
                      grants_of(slice, CLASS_EVICT, first_grant), int'(env.grant.grants) - first_grant));

      // Writes and three more eviction entries freed in one cycle
      for (int p = 0; p < write_ports; p++) env.rn[p].dati_hold_until = 0;
      grant_release('{write_ports + 1, write_ports + 2, write_ports + 3},
                    '{first_evicts[1], first_evicts[2], first_evicts[3]}, never, ok);
      for (c = 0; c < 2000 && grants_of(slice, CLASS_EVICT, first_grant) < 4; c++) env.wait_cycles(1);
      check(grants_of(slice, CLASS_GENERAL, first_grant) < retried_writes,
            "the freed eviction entries were granted only after every retried write");

      // The retried writes granted, then the retried evictions granted
      // general entries, while four evictions keep their eviction entries
      for (c = 0; c < 4000; c++) begin
        bit all_final;
        all_final = 1'b1;
        foreach (second_evicts[i]) if (second_evicts[i].phase != OPH_FINAL) all_final = 1'b0;
        if (all_final) break;
        env.wait_cycles(1);
      end
      check(c < 4000, "the retried evictions did not all have their WR_GO within 4,000 cycles");
      for (int i = 4; i < first_evicts.size(); i++) begin
        check(!first_evicts[i].done, $sformatf("%0s completed with its data held", first_evicts[i].str()));
      end
      check(grants_of(slice, CLASS_GENERAL, first_grant) == retried_writes,
            $sformatf("%0d credit grants of class GENERAL for %0d retried writes",
                      grants_of(slice, CLASS_GENERAL, first_grant), retried_writes));
      check(grants_of(slice, CLASS_EVICT, first_grant) == second_evicts.size(),
            $sformatf("%0d credit grants of class EVICT for %0d retried evictions",
                      grants_of(slice, CLASS_EVICT, first_grant), second_evicts.size()));

      // Everything completes
      foreach (env.rn[p]) env.rn[p].dati_hold_until = 0;
      foreach (writes[i]) env.wait_op(writes[i]);
      foreach (first_evicts[i]) env.wait_op(first_evicts[i]);
      foreach (second_evicts[i]) env.wait_op(second_evicts[i]);
      foreach (writes[i]) check(writes[i].retries <= 1, $sformatf("%0s retried %0d times", writes[i].str(), writes[i].retries));
      foreach (second_evicts[i]) begin
        check(second_evicts[i].retries == 1, $sformatf("%0s retried %0d times", second_evicts[i].str(),
                                                        second_evicts[i].retries));
      end
      $display("evict_class_retry: %0d credit grants of class GENERAL, %0d of class EVICT",
               grants_of(slice, CLASS_GENERAL, first_grant), grants_of(slice, CLASS_EVICT, first_grant));
      env.quiesce();
    endtask

    // Sends one held line of data from a port at a given cycle, then holds
    // the port again
    task release_line_at(int port, longint at, longint never);
      longint beats;
      beats = env.rn[port].beats_out;
      env.rn[port].dati_hold_until = at;
      for (int c = 0; c < 400 && env.rn[port].beats_out < beats + longint'(BEATS_PER_LINE); c++) env.wait_cycles(1);
      env.rn[port].dati_hold_until = never;
      check(env.rn[port].beats_out == beats + longint'(BEATS_PER_LINE),
            $sformatf("port %0d sent %0d data beats, expected 2", port, env.rn[port].beats_out - beats));
    endtask

    // Writes hold the general entries of one slice and WB_DIRTY evictions
    // its eviction entries, with their data kept back, and more of both are
    // retried. Each round sends one held write's data and one held
    // eviction's data with an offset from -8 to +8 cycles, so that one
    // general entry and one eviction entry free in the same cycle for one
    // offset while both classes have retried requests waiting. Each round
    // must bring one CRD_GRANT of each class.
    task evict_general_same_cycle();
      int         slice;
      longint     never;
      lhn_rn_op   writes[$];
      lhn_rn_op   evicts[$];
      lhn_line_t  evict_data[$];
      lhn_laddr_t evict_lines[$];
      int         write_ports;
      int         retried_writes;
      int         retried_evicts;
      int         first_grant;
      int         round;
      int         c;

      slice       = 2;
      write_ports = NUM_REQ_PORTS - EvictEntries;
      never       = 64'sh4000_0000_0000_0000;

      // Four dirty lines of the slice in each of ports 8 to 15
      for (int k = 0; k < 4; k++) begin
        for (int p = write_ports; p < NUM_REQ_PORTS; p++) begin
          lhn_laddr_t line;
          line = lhn_make_line(slice, 14'h0300 + 14'(p * 4 + k), 28'h0C20);
          do_op(p, OP_RD_UNIQUE, line);
          store(p, line);
          evict_lines.push_back(line);
        end
      end
      foreach (env.rn[p]) env.rn[p].dati_hold_until = never;
      first_grant = int'(env.grant.grants);

      // General entries full, the rest of the writes retried
      for (int i = 0; i < write_ports * 10; i++) begin
        lhn_rn_op o;
        o = env.rn[i % write_ports].issue_write(lhn_make_line(slice, 14'h0100 + 14'(i), 28'h0C01), 1'b1, rng.line(), '1);
        if (o == null) begin
          fail($sformatf("write %0d could not be issued", i));
          return;
        end
        writes.push_back(o);
      end
      settle_writes(writes, "the writes");
      env.wait_cycles(20);
      retried_writes = 0;
      foreach (writes[i]) if (writes[i].phase == OPH_RETRIED) retried_writes++;
      check(retried_writes == writes.size() - GeneralEntries,
            $sformatf("%0d of %0d writes retried, expected %0d with %0d general entries", retried_writes,
                      writes.size(), writes.size() - GeneralEntries, GeneralEntries));

      // Eviction entries full, then 24 more evictions retried
      for (int i = 0; i < EvictEntries; i++) begin
        evict_data.push_back(env.rn[write_ports + i].cache[evict_lines[i]].data);
        evicts.push_back(env.rn[write_ports + i].evict(evict_lines[i]));
      end
      settle_writes(evicts, "the first evictions");
      env.wait_cycles(20);
      foreach (evicts[i]) begin
        check(evicts[i].phase == OPH_FINAL && evicts[i].retries == 0,
              $sformatf("%0s was not given an eviction entry", evicts[i].str()));
      end
      for (int i = EvictEntries; i < evict_lines.size(); i++) begin
        evict_data.push_back(env.rn[write_ports + i % EvictEntries].cache[evict_lines[i]].data);
        evicts.push_back(env.rn[write_ports + i % EvictEntries].evict(evict_lines[i]));
      end
      settle_writes(evicts, "the evictions");
      env.wait_cycles(20);
      retried_evicts = 0;
      for (int i = EvictEntries; i < evicts.size(); i++) begin
        check(evicts[i].phase == OPH_RETRIED &&
              evicts[i] inside {env.rn[write_ports + i % EvictEntries].retry_q[slice][int'(CLASS_EVICT)]},
              $sformatf("%0s was not retried in class EVICT of slice %0d", evicts[i].str(), slice));
        if (evicts[i].phase == OPH_RETRIED) retried_evicts++;
      end
      check(int'(env.grant.grants) == first_grant, "a credit grant arrived while every entry was held");
      $display("evict_general_same_cycle: %0d writes retried, %0d evictions retried", retried_writes, retried_evicts);

      // One write's data and one eviction's data per round, offset d
      round = 0;
      for (int d = -8; d <= 8; d++) begin
        int     gen;
        int     evi;
        int     done_w;
        int     done_e;
        longint at_w;
        longint at_e;
        gen    = grants_of(slice, CLASS_GENERAL, first_grant);
        evi    = grants_of(slice, CLASS_EVICT, first_grant);
        done_w = 0;
        done_e = 0;
        foreach (writes[i]) if (writes[i].done) done_w++;
        foreach (evicts[i]) if (evicts[i].done) done_e++;
        at_w = lhn_clock::now + 10;
        at_e = at_w;
        if (d < 0) at_w -= longint'(d);
        else       at_e += longint'(d);
        fork
          release_line_at(round % write_ports, at_w, never);
          release_line_at(write_ports + round % EvictEntries, at_e, never);
        join
        for (c = 0; c < 2000 && !(grants_of(slice, CLASS_GENERAL, first_grant) > gen &&
                                  grants_of(slice, CLASS_EVICT, first_grant) > evi); c++) env.wait_cycles(1);
        env.wait_cycles(100);
        begin
          longint cyc[2];
          cyc = '{0, 0};
          for (int g = first_grant; g < env.grant.grant_cls.size(); g++) begin
            if (env.grant.grant_slice[g] == slice) cyc[env.grant.grant_cls[g]] = env.grant.grant_cycle[g];
          end
          $display("evict_general_same_cycle: offset %0d, grant of class EVICT %0d cycles after class GENERAL", d,
                   cyc[int'(CLASS_EVICT)] - cyc[int'(CLASS_GENERAL)]);
        end
        check(grants_of(slice, CLASS_GENERAL, first_grant) == gen + 1 &&
              grants_of(slice, CLASS_EVICT, first_grant) == evi + 1,
              $sformatf("offset %0d: %0d credit grants of class GENERAL and %0d of class EVICT, expected 1 each", d,
                        grants_of(slice, CLASS_GENERAL, first_grant) - gen,
                        grants_of(slice, CLASS_EVICT, first_grant) - evi));
        foreach (writes[i]) if (writes[i].done) done_w--;
        foreach (evicts[i]) if (evicts[i].done) done_e--;
        check(-done_w == 1 && -done_e == 1,
              $sformatf("offset %0d: %0d writes and %0d evictions completed, expected 1 each", d, -done_w, -done_e));
        round++;
      end

      // Everything completes
      foreach (env.rn[p]) env.rn[p].dati_hold_until = 0;
      foreach (writes[i]) env.wait_op(writes[i]);
      foreach (evicts[i]) env.wait_op(evicts[i]);
      env.wait_cycles(50);
      foreach (writes[i]) check(writes[i].retries <= 1, $sformatf("%0s retried %0d times", writes[i].str(), writes[i].retries));
      foreach (evicts[i]) check(evicts[i].retries <= 1, $sformatf("%0s retried %0d times", evicts[i].str(), evicts[i].retries));
      check(grants_of(slice, CLASS_GENERAL, first_grant) == retried_writes,
            $sformatf("%0d credit grants of class GENERAL for %0d retried writes",
                      grants_of(slice, CLASS_GENERAL, first_grant), retried_writes));
      check(grants_of(slice, CLASS_EVICT, first_grant) == retried_evicts,
            $sformatf("%0d credit grants of class EVICT for %0d retried evictions",
                      grants_of(slice, CLASS_EVICT, first_grant), retried_evicts));

      // Data read back
      foreach (writes[i]) begin
        lhn_rn_op o;
        run_op(NUM_REQ_PORTS - 1 - i % write_ports, OP_RD_SHARED, writes[i].line, o);
        check(o.rdata == writes[i].wdata, $sformatf("%0s read back other data", writes[i].str()));
      end
      foreach (evicts[i]) begin
        lhn_rn_op o;
        run_op(i % write_ports, OP_RD_SHARED, evicts[i].line, o);
        check(o.rdata == evict_data[i], $sformatf("%0s read back other data", evicts[i].str()));
      end
      $display("evict_general_same_cycle: %0d credit grants of class GENERAL, %0d of class EVICT",
               grants_of(slice, CLASS_GENERAL, first_grant), grants_of(slice, CLASS_EVICT, first_grant));
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();
    endtask
