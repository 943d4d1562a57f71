// -----------------------------------------------------------------------------
// lhn_top_tests_ports.svh
// Port rule tests of registers, initialization and I/O limits
// -----------------------------------------------------------------------------

    // -------------------------------------------------------------------------
    // Register address map
    // -------------------------------------------------------------------------

    // Word offsets of the register map, written out from the specification
    function bit reg_mapped(int addr);
      if (addr % 4 != 0) return 1'b0;
      if (addr <= 'h018) return 1'b1;
      if (addr == 'h020) return 1'b1;
      if (addr >= 'h030 && addr <= 'h044) return 1'b1;
      if (addr >= 'h080 && addr <= 'h0A4) return 1'b1;
      if (addr >= 'h100 && addr <= 'h140) return 1'b1;
      if (addr >= 'h200 && addr <= 'h29C) return 1'b1;
      return 1'b0;
    endfunction

    // Accesses posted back to back, waited for together
    task apb_batch(lhn_apb_access batch[$]);
      foreach (batch[k]) begin
        while (!batch[k].done) env.wait_cycles(1);
      end
    endtask

    // Every word of the 4 KB space is read. Mapped offsets answer without an
    // error, and every other address, unaligned ones included, answers
    // PSLVERR with zero data. Refused writes of all the other addresses must
    // then leave every register as it was.
    task reg_address_map();
      lhn_apb_access batch[$];
      bit [31:0]     reg_value[int];
      int            refused;

      // Reads of every word
      for (int addr = 0; addr < 4096; addr += 4) batch.push_back(env.apb.post(1'b0, 12'(addr), '0));
      apb_batch(batch);
      foreach (batch[k]) begin
        int addr;
        addr = int'(batch[k].addr);
        if (reg_mapped(addr)) begin
          check(!batch[k].slverr, $sformatf("read of register %03h answered PSLVERR", addr));
          reg_value[addr] = batch[k].rdata;
        end else begin
          check(batch[k].slverr && batch[k].rdata == 0,
                $sformatf("read of unmapped %03h answered pslverr %0b data %08h", addr, batch[k].slverr,
                          batch[k].rdata));
        end
      end

      // Unaligned reads of the registers
      batch.delete();
      foreach (reg_value[addr]) begin
        for (int low = 1; low < 4; low++) batch.push_back(env.apb.post(1'b0, 12'(addr + low), '0));
      end
      apb_batch(batch);
      foreach (batch[k]) begin
        check(batch[k].slverr && batch[k].rdata == 0,
              $sformatf("unaligned read of %03h answered pslverr %0b data %08h", batch[k].addr, batch[k].slverr,
                        batch[k].rdata));
      end

      // Writes of every unmapped word and of every unaligned register address
      batch.delete();
      for (int addr = 0; addr < 4096; addr++) begin
        if (reg_mapped(addr)) continue;
        if (addr % 4 == 0 || reg_mapped(addr & ~3)) batch.push_back(env.apb.post(1'b1, 12'(addr), 32'h5A5A_5A5A));
      end
      apb_batch(batch);
      refused = 0;
      foreach (batch[k]) begin
        if (batch[k].slverr) refused++;
        else fail($sformatf("write of unmapped %03h answered without PSLVERR", batch[k].addr));
      end

      // Registers unchanged
      batch.delete();
      foreach (reg_value[addr]) batch.push_back(env.apb.post(1'b0, 12'(addr), '0));
      apb_batch(batch);
      foreach (batch[k]) begin
        int addr;
        addr = int'(batch[k].addr);
        check(!batch[k].slverr && batch[k].rdata == reg_value[addr],
              $sformatf("register %03h reads %08h after refused writes, %08h before", addr, batch[k].rdata,
                        reg_value[addr]));
      end
      $display("reg_address_map: %0d registers, %0d refused writes", reg_value.size(), refused);
      reg_unlisted_fields();
    endtask

    // All ones written to each RW register, START and ARM left at 0. Only
    // the listed fields may read back, and the reset values are then put
    // back.
    task reg_unlisted_fields();
      int        addr[9]  = '{'h008, 'h014, 'h020, 'h030, 'h038, 'h03C, 'h040, 'h044, 'h010};
      bit [31:0] value[9] = '{32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFE, 32'hFFFF_FFEF, 32'hFFFF_FFFF,
                              32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF, 32'hFFFF_FFFF};
      bit [31:0] readback[9] = '{32'h0000_0001, 32'h0000_07FF, 32'h0000_00FE, 32'h0000_0003, 32'hFFFF_FFC0,
                               32'h0000_FFFF, 32'hFFFF_FFC0, 32'h0000_FFFF, 32'h0000_0000};
      bit [31:0] restore[9] = '{32'h0000_0001, 32'h0000_000A, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0, 32'h0};
      bit        err;
      foreach (addr[k]) begin
        env.apb_write(12'(addr[k]), value[k], err);
        check(!err, $sformatf("write of %08h to %03h answered PSLVERR", value[k], addr[k]));
        expect_reg(12'(addr[k]), readback[k]);
      end
      foreach (addr[k]) begin
        env.apb_write(12'(addr[k]), restore[k], err);
        expect_reg(12'(addr[k]), restore[k]);
      end
    endtask

    // -------------------------------------------------------------------------
    // Initialization
    // -------------------------------------------------------------------------

    // INIT_STATUS is read back to back from the first cycle after reset. No
    // credit and no I/O ready may show in or before a cycle whose read still
    // finds a slice initializing. INIT_STATUS must read 0xF within 600 cycles
    // of the end of reset, and the credits of all links start together within
    // 20 cycles after it. With memory_rule, the memory masters' valid, BREADY
    // and RREADY are checked against the same reads instead.
    task rst_init_quiet(bit memory_rule);
      for (int round = 0; round < 2; round++) begin
        lhn_apb_access poll;
        lhn_io_burst   write_burst;
        lhn_io_burst   read_burst;
        lhn_laddr_t    line;
        longint        last_busy;
        longint        first_done;
        longint        first_io_ready;
        longint        first_mem;
        string         first_mem_signal;
        bit [31:0]     last_busy_value;
        longint        credit_min;
        longint        credit_max;

        env.reset_left = 4 + 7 * round;
        env.wait_cycles(1);
        while (env.in_reset) env.wait_cycles(1);
        line        = fresh_line();
        write_burst = env.io.make(1'b1, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 1);
        read_burst  = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 2);
        env.io.submit(write_burst);
        env.io.submit(read_burst);
        poll           = env.apb.post(1'b0, 12'h00C, '0);
        last_busy      = -1;
        first_done     = -1;
        first_io_ready = -1;
        first_mem      = -1;

        // Watch the ports while polling
        for (int i = 0; i < 800; i++) begin
          env.wait_cycles(1);
          if (first_io_ready < 0 && (env.io.vif.aw_ready === 1'b1 || env.io.vif.w_ready === 1'b1 ||
                                     env.io.vif.ar_ready === 1'b1)) begin
            first_io_ready = lhn_clock::now;
          end
          foreach (env.mem[s]) begin
            if (first_mem < 0 && (env.mem[s].vif.aw_valid === 1'b1 || env.mem[s].vif.w_valid === 1'b1 ||
                                  env.mem[s].vif.ar_valid === 1'b1 || env.mem[s].vif.b_ready === 1'b1 ||
                                  env.mem[s].vif.r_ready === 1'b1)) begin
              first_mem        = lhn_clock::now;
              first_mem_signal = $sformatf("slice %0d AW/W/AR valid %b%b%b, BREADY %b, RREADY %b", s,
                                           env.mem[s].vif.aw_valid, env.mem[s].vif.w_valid, env.mem[s].vif.ar_valid,
                                           env.mem[s].vif.b_ready, env.mem[s].vif.r_ready);
            end
          end
          if (first_done < 0 && poll.done) begin
            if (poll.rdata == 32'hF) begin
              first_done = poll.done_cycle;
            end else begin
              last_busy       = poll.done_cycle;
              last_busy_value = poll.rdata;
            end
            if (first_done < 0) poll = env.apb.post(1'b0, 12'h00C, '0);
          end
          if (first_done >= 0 && lhn_clock::now > first_done + 40) break;
        end

        credit_min = -1;
        credit_max = -1;
        foreach (env.rn[p]) begin
          foreach (env.rn[p].first_credit[k]) begin
            longint first;
            first = env.rn[p].first_credit[k];
            if (credit_min < 0 || first < credit_min) credit_min = first;
            if (first > credit_max) credit_max = first;
          end
        end
        $display("%0s: reset ended at %0d, last INIT_STATUS read below 0xF at %0d, first 0xF at %0d,", name,
                 env.release_cycle, last_busy, first_done);
        $display("  first credit at %0d, last first credit at %0d, first I/O ready at %0d, first memory signal at %0d",
                 credit_min, credit_max, first_io_ready, first_mem);
        $display("  last INIT_STATUS read below 0xF was %08h, first memory signal %0s", last_busy_value,
                 first_mem_signal);

        check(first_done >= 0, "INIT_STATUS did not read 0xF within 800 cycles of reset");
        if (memory_rule) begin
          check(first_mem < 0 || first_mem > last_busy,
                $sformatf("memory valid or ready at %0d while INIT_STATUS read %08h at %0d", first_mem,
                          last_busy_value, last_busy));
        end else begin
          check(first_done - env.release_cycle <= 602,
                $sformatf("INIT_STATUS first read 0xF %0d cycles after reset ended", first_done - env.release_cycle));
          check(credit_min > last_busy, $sformatf("credit at %0d while INIT_STATUS read %08h at %0d", credit_min,
                                                  last_busy_value, last_busy));
          check(first_io_ready < 0 || first_io_ready > last_busy,
                $sformatf("I/O ready at %0d while INIT_STATUS read %08h at %0d", first_io_ready, last_busy_value,
                          last_busy));
          check(credit_min >= 0 && credit_max - first_done <= 20,
                $sformatf("credits start at %0d to %0d, INIT_STATUS read 0xF at %0d", credit_min, credit_max,
                          first_done));
          check(credit_min == credit_max, $sformatf("credits of the links start at %0d to %0d, not together",
                                                    credit_min, credit_max));
        end
        env.wait_burst(write_burst);
        env.wait_burst(read_burst);
      end
      do_op(2, OP_RD_SHARED, fresh_line());
    endtask

    // -------------------------------------------------------------------------
    // I/O transaction limits
    // -------------------------------------------------------------------------

    // With R (then B) held, one read (write) more than the limit is offered.
    // The port must take exactly the limit, and the I/O master fails any
    // cycle with more open. All complete once the responses are let go.
    task io_limit_case(bit is_write);
      lhn_io_burst bursts[$];
      int          limit;
      int          open;
      string       what;
      limit = is_write ? IO_WRITES_MAX : IO_READS_MAX;
      what  = is_write ? "write" : "read";
      if (is_write) env.io.hold_b = 1'b1;
      else env.io.hold_r = 1'b1;
      for (int k = 0; k <= limit; k++) begin
        lhn_io_burst one;
        one = env.io.make(is_write, lhn_addr_of(fresh_line()), AXI_BURST_INCR, 5, 0, k % 8);
        env.io.submit(one);
        bursts.push_back(one);
      end
      for (int i = 0; i < 3000; i++) begin
        open = is_write ? env.io.writes_open() : env.io.reads_open();
        if (open >= limit) break;
        env.wait_cycles(1);
      end
      env.wait_cycles(200);
      open = is_write ? env.io.writes_open() : env.io.reads_open();
      $display("io_outstanding_limit: %0d %0s transactions open with responses held", open, what);
      check(open == limit, $sformatf("%0d %0s transactions taken with responses held, expected %0d", open, what,
                                     limit));
      env.io.hold_b = 1'b0;
      env.io.hold_r = 1'b0;
      foreach (bursts[k]) env.wait_burst(bursts[k]);
    endtask

    task io_outstanding_limit();
      io_limit_case(1'b0);
      io_limit_case(1'b1);
    endtask

    // -------------------------------------------------------------------------
    // Maintenance status
    // -------------------------------------------------------------------------

    // One maintenance operation on an idle block with empty caches, its
    // MAINT_STATUS read back to back. Each slice whose walk is timed must
    // finish within its bounds after the START write, and PROGRESS must end at
    // four times the groups walked. With busy_writes, START and every
    // maintenance register are written while BUSY, and each write must be
    // refused and leave its register unchanged.
    task maint_walk_case(string what, int op, bit [PA_WIDTH-1:0] base, bit [PA_WIDTH-1:0] limit,
                         int walk_min[NUM_SLICES], int walk_max[NUM_SLICES], int progress, bit busy_writes);
      lhn_apb_access start;
      lhn_apb_access poll;
      bit [31:0]     status;
      bit [31:0]     data;
      bit            err;
      longint        slice_done[NUM_SLICES];
      int            polls;

      env.apb_write(12'h038, base[31:0], err);
      env.apb_write(12'h03C, {16'h0, base[47:32]}, err);
      env.apb_write(12'h040, limit[31:0], err);
      env.apb_write(12'h044, {16'h0, limit[47:32]}, err);
      start = env.apb.post(1'b1, 12'h030, 32'h10 | 32'(op));
      while (!start.done) env.wait_cycles(1);
      check(!start.slverr, $sformatf("%0s: START refused", what));

      // Writes while busy
      if (busy_writes) begin
        bit [PA_WIDTH-1:0] other;
        other = base ^ 48'h0000_1234_5640;
        env.apb_write(12'h030, 32'h10 | 32'(op), err);
        check(err, $sformatf("%0s: START while busy not refused", what));
        env.apb_write(12'h030, 32'h1, err);
        check(err, $sformatf("%0s: MAINT_CTRL write while busy not refused", what));
        env.apb_write(12'h038, other[31:0], err);
        check(err, $sformatf("%0s: MAINT_BASE_LO write while busy not refused", what));
        env.apb_write(12'h03C, 32'h0000_FFFF, err);
        check(err, $sformatf("%0s: MAINT_BASE_HI write while busy not refused", what));
        env.apb_write(12'h040, other[31:0], err);
        check(err, $sformatf("%0s: MAINT_LIM_LO write while busy not refused", what));
        env.apb_write(12'h044, 32'h0000_FFFF, err);
        check(err, $sformatf("%0s: MAINT_LIM_HI write while busy not refused", what));
        expect_reg(12'h030, 32'(op));
        expect_reg(12'h038, {base[31:6], 6'h00});
        expect_reg(12'h03C, {16'h0, base[47:32]});
        expect_reg(12'h040, {limit[31:6], 6'h00});
        expect_reg(12'h044, {16'h0, limit[47:32]});
        env.apb_read(12'h034, data, err);
        check(data[2] && data[0], $sformatf("%0s: MAINT_STATUS %08h after a refused START, REFUSED and BUSY expected",
                                            what, data));
      end

      // Status read back to back
      foreach (slice_done[s]) slice_done[s] = -1;
      polls = 0;
      for (int i = 0; i < 5000; i++) begin
        poll = env.apb.post(1'b0, 12'h034, '0);
        while (!poll.done) env.wait_cycles(1);
        status = poll.rdata;
        polls++;
        if (polls == 1 && !busy_writes && progress > 0) begin
          check(status[0] && !status[1] && status[11:8] == 0,
                $sformatf("%0s: MAINT_STATUS %08h right after START, BUSY without DONE expected", what, status));
        end
        foreach (slice_done[s]) begin
          if (slice_done[s] < 0 && status[8+s]) begin
            slice_done[s] = poll.done_cycle - start.done_cycle;
            check(!status[4+s], $sformatf("%0s: slice %0d busy and done at once, status %08h", what, s, status));
          end
        end
        if (status[1]) break;
      end
      $display("%0s: MAINT_STATUS %08h, slices done after %0d %0d %0d %0d cycles", what, status, slice_done[0],
               slice_done[1], slice_done[2], slice_done[3]);
      check(status[1] && !status[0] && status[7:4] == 0 && status[11:8] == 4'hF,
            $sformatf("%0s: MAINT_STATUS %08h at the end", what, status));
      check(int'(status[24:12]) == progress, $sformatf("%0s: PROGRESS %0d, expected %0d", what, status[24:12], progress));
      check(status[2] == busy_writes, $sformatf("%0s: REFUSED %0b at the end", what, status[2]));

      // Walk time of each timed slice, within the poll's own two cycles
      foreach (slice_done[s]) begin
        if (walk_min[s] < 0) continue;
        check(slice_done[s] >= longint'(walk_min[s]) && slice_done[s] <= longint'(walk_max[s]) + 2,
              $sformatf("%0s: slice %0d done %0d cycles after START, expected %0d to %0d", what, s, slice_done[s],
                        walk_min[s], walk_max[s]));
      end

      // MAINT_DONE in ERR_STATUS, then cleared
      env.apb_read(12'h010, data, err);
      check(data[10], $sformatf("%0s: ERR_STATUS %08h without MAINT_DONE", what, data));
      env.apb_write(12'h010, 32'h400, err);
      expect_reg(12'h010, 32'h0);
    endtask

    // FLUSH with refused writes while busy, then CLEAN of one 4 KB page,
    // CLEAN_INV of one line and CLEAN of an empty range
    task reg_maint_status();
      int                none[NUM_SLICES];
      int                flush_min[NUM_SLICES];
      int                flush_max[NUM_SLICES];
      int                page_min[NUM_SLICES];
      int                page_max[NUM_SLICES];
      int                line_min[NUM_SLICES];
      int                line_max[NUM_SLICES];
      bit [PA_WIDTH-1:0] page;
      lhn_laddr_t        line;
      foreach (none[s]) begin
        none[s]      = -1;
        flush_min[s] = 14 * 256;
        flush_max[s] = 14 * 256 + 100;
        page_min[s]  = 10 * 16;
        page_max[s]  = 10 * 16 + 100;
        line_min[s]  = -1;
        line_max[s]  = -1;
      end
      maint_walk_case("FLUSH", 2, '0, '0, flush_min, flush_max, 4096, 1'b1);
      page = lhn_addr_of(fresh_line()) & ~PA_WIDTH'(12'hFFF);
      maint_walk_case("CLEAN of a page", 0, page, page + PA_WIDTH'(13'h1000), page_min, page_max, 256, 1'b0);
      line = fresh_line();
      line_min[lhn_slice_of_line(line)] = 10;
      line_max[lhn_slice_of_line(line)] = 110;
      maint_walk_case("CLEAN_INV of a line", 1, lhn_addr_of(line), lhn_addr_of(line + 1), line_min, line_max, 4,
                      1'b0);
      maint_walk_case("CLEAN of an empty range", 0, lhn_addr_of(line + 1), lhn_addr_of(line), none, none, 0, 1'b0);
    endtask
