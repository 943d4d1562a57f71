// -----------------------------------------------------------------------------
// lhn_top_tests_ras.svh
// Snoop answer errors and error count tests
// -----------------------------------------------------------------------------

    // -------------------------------------------------------------------------
    // Snoop answer errors
    // -------------------------------------------------------------------------

    typedef struct {
      bit [31:0] proto;
      bit [31:0] total;
      int        recorded;
    } lhn_snoop_error_base_t;

    task snoop_error_before(int port, output lhn_snoop_error_base_t base);
      bit [31:0] status;
      read_reg(REG_ERR_STATUS, status);
      check(status == 0, $sformatf("ERR_STATUS %08h before a snoop answer error", status));
      read_reg(proto_count(port), base.proto);
      read_reg(err_count(int'(ERR_PROTOCOL)), base.total);
      base.recorded = env.ref_home.snp_errors.size();
    endtask

    // The reference found exactly the given number of errors of one cause on
    // the answering port, and the counters and capture show them. Other
    // classes that the case logs are cleared with it.
    task snoop_error_after(string what, int port, int cause, int events, lhn_laddr_t line, int opcode,
                           bit [31:0] other_bits, lhn_snoop_error_base_t base, int second_cause = -1);
      lhn_capture_t exp;
      bit [31:0]    regs[4];
      bit [31:0]    count;
      bit [31:0]    proto;
      int           cls;
      cls = int'(ERR_PROTOCOL);
      await_log();

      // Reference
      check(env.ref_home.snp_errors.size() == base.recorded + events,
            $sformatf("%0s: the reference found %0d snoop answer errors, expected %0d", what,
                      env.ref_home.snp_errors.size() - base.recorded, events));
      for (int k = 0; k < events; k++) begin
        lhn_snp_error e;
        if (base.recorded + k >= env.ref_home.snp_errors.size()) break;
        e = env.ref_home.snp_errors[base.recorded + k];
        check(e.cause == ((k > 0 && second_cause >= 0) ? second_cause : cause) && e.port == port && e.line == line && e.opcode == opcode,
              $sformatf("%0s: the reference found cause %02h port %0d line %0s opcode %0h", what, e.cause, e.port,
                        lhn_addr_str(e.line), e.opcode));
      end

      // Registers
      read_reg(proto_count(port), proto);
      check(proto == base.proto + 32'(events), $sformatf("%0s: PROTO_COUNT[%0d] %0d -> %0d", what, port,
                                                                base.proto, proto));
      exp = capture_of(longint'(lhn_addr_of(line)), slice_of_l(line), 0, 1'b0, port, opcode, cause);
      expect_error(cls, exp, 1, other_bits, regs, count);
      check(count == base.total + 32'(events), $sformatf("%0s: ERR_COUNT[PROTOCOL] %0d -> %0d", what,
                                                                base.total, count));
      clear_error(cls);
      if (other_bits != 0) write_reg(REG_ERR_STATUS, other_bits);
    endtask

    // FWD_SHARED answered E by an M owner is taken as O, and INV answered
    // with state 5 by a sharer as I. The later requests check that the home
    // kept the replacement state.
    task perr_bad_snp_state();
      lhn_snoop_error_base_t base;
      lhn_laddr_t            line;
      lhn_rn_op              o;
      int                    prior;
      write_reg(REG_IRQ_ENABLE, 32'(1) << ERR_PROTOCOL);

      // FWD_SHARED, row R4
      line = fresh_line();
      setup(line, "UM");
      snoop_error_before(1, base);
      env.rn[1].bad_state_op   = SNP_FWD_SHARED;
      env.rn[1].bad_state      = 3'(CS_E);
      env.rn[1].bad_state_left = 1;
      prior = hits("R4");
      run_op(4, OP_RD_SHARED, line, o);
      check(!o.got_error && o.rstate == CS_S, $sformatf("FWD_SHARED answered E: read answered %0s", o.str()));
      expect_row("R4", prior);
      check(env.rn[1].bad_state_left == 0, "FWD_SHARED answered E: no snoop reached port 1");
      snoop_error_after("FWD_SHARED answered E", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_RD_SHARED), '0, base);
      case_row("R8", 2, OP_RD_UNIQUE, line);
      release_line(line);

      // FWD_SHARED answered with state 7
      line = fresh_line();
      setup(line, "UM");
      snoop_error_before(1, base);
      env.rn[1].bad_state_op   = SNP_FWD_SHARED;
      env.rn[1].bad_state      = 3'd7;
      env.rn[1].bad_state_left = 1;
      do_op(4, OP_RD_SHARED, line);
      snoop_error_after("FWD_SHARED answered 7", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_RD_SHARED), '0, base);
      do_op(2, OP_RD_SHARED, line);
      release_line(line);

      // INV, row R6 or R7
      line = fresh_line();
      setup(line, "S");
      snoop_error_before(2, base);
      env.rn[2].bad_state_op   = SNP_INV;
      env.rn[2].bad_state      = 3'd5;
      env.rn[2].bad_state_left = 1;
      run_op(3, OP_RD_UNIQUE, line, o);
      check(!o.got_error, $sformatf("INV answered 5: read answered %0s", o.str()));
      check(env.rn[2].bad_state_left == 0, "INV answered 5: no INV reached port 2");
      snoop_error_after("INV answered 5", 2, PERR_BAD_SNP_STATE, 1, line, int'(OP_RD_UNIQUE), '0, base);
      do_op(2, OP_RD_SHARED, line);
      release_line(line);

      // INV answered S
      line = fresh_line();
      setup(line, "S");
      snoop_error_before(1, base);
      env.rn[1].bad_state_op   = SNP_INV;
      env.rn[1].bad_state      = 3'(CS_S);
      env.rn[1].bad_state_left = 1;
      o = env.rn[4].issue_write(line, 1'b1, rng.line(), '1);
      env.wait_op(o);
      snoop_error_after("INV answered S", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_WR_UNIQUE_FULL), '0, base);
      do_op(1, OP_RD_SHARED, line);
      release_line(line);
    endtask

    // INV_DATA or CLEAN answered without data by an O owner: zero data with
    // poison stands in for the owner's, by the rows of the failed outcomes
    task perr_owner_no_data();
      lhn_snoop_error_base_t base;
      lhn_laddr_t            line;
      lhn_rn_op              o;
      bit [31:0]             count;
      int                    prior;
      write_reg(REG_IRQ_ENABLE, 32'(1) << ERR_PROTOCOL);

      // Row R8
      line = fresh_line();
      setup(line, "O");
      snoop_error_before(1, base);
      env.rn[1].owner_no_data_left = 1;
      prior = hits("R8");
      run_op(4, OP_RD_UNIQUE, line, o);
      expect_row("R8", prior);
      check(env.rn[1].owner_no_data_left == 0, "R8: no INV_DATA reached the owner");
      check(!o.got_error && o.rpoison == 2'b11 && o.rerr == 2'b00 && o.rstate == CS_M,
            $sformatf("R8: read answered poison %02b resp_err %02b state %0s", o.rpoison, o.rerr, o.rstate.name()));
      snoop_error_after("R8", 1, PERR_OWNER_NO_DATA, 1, line, int'(OP_RD_UNIQUE), '0, base);
      release_line(line);

      // Row W3: beat 0 written whole stays clean, beat 1 is stored poisoned
      line = fresh_line();
      setup(line, "O");
      snoop_error_before(1, base);
      env.rn[1].owner_no_data_left = 1;
      prior = hits("W3");
      o = env.rn[4].issue_write(line, 1'b0, {8{rng.next()}}, 64'h0000_0000_FFFF_FFFF);
      env.wait_op(o);
      expect_row("W3", prior);
      check(env.rn[1].owner_no_data_left == 0, "W3: no INV_DATA reached the owner");
      snoop_error_after("W3", 1, PERR_OWNER_NO_DATA, 1, line, int'(OP_WR_UNIQUE_PTL), '0, base);
      run_op(5, OP_RD_SHARED, line, o);
      check(o.rpoison == 2'b10, $sformatf("W3: line read back with poison %02b, expected 10", o.rpoison));
      release_line(line);

      // Row A3
      line = fresh_line();
      setup(line, "O");
      snoop_error_before(1, base);
      env.rn[1].owner_no_data_left = 1;
      prior = hits("A3");
      o = env.rn[4].issue_atomic(line, 8, ATOMIC_ADD, ATOMIC_SIZE_64, 128'h5);
      env.wait_op(o);
      expect_row("A3", prior);
      check(env.rn[1].owner_no_data_left == 0, "A3: no INV_DATA reached the owner");
      check(o.old_poison && !o.old_err, $sformatf("A3: old value poison %0b resp_err %0b", o.old_poison, o.old_err));
      snoop_error_after("A3", 1, PERR_OWNER_NO_DATA, 1, line, int'(OP_ATOMIC), '0, base);
      run_op(5, OP_RD_SHARED, line, o);
      check(o.rpoison == 2'b11, $sformatf("A3: line read back with poison %02b, expected 11", o.rpoison));
      release_line(line);

      // Row I2: the zero stand-in data is written to memory, which keeps no
      // poison. The range ends before its limit, and the walk's end sets
      // MAINT_DONE.
      line = fresh_line();
      setup(line, "O");
      snoop_error_before(1, base);
      env.rn[1].owner_no_data_left = 1;
      prior = hits("I2");
      maint(MAINT_CLEAN_INV, line, line + 1);
      expect_row("I2", prior);
      check(env.rn[1].owner_no_data_left == 0, "I2: no INV_DATA reached the owner");
      await_log();
      read_reg(err_count(int'(ERR_POISON_WR)), count);
      check(count == 1, $sformatf("I2: ERR_COUNT[POISON_WR] is %0d, expected 1", count));
      write_reg(err_count(int'(ERR_POISON_WR)), 32'h0);
      snoop_error_after("I2", 1, PERR_OWNER_NO_DATA, 1, line, int'(OP_CLEAN_INV),
                        (32'(1) << ERR_POISON_WR) | (32'(1) << NUM_ERR_CLASSES), base);
      run_op(5, OP_RD_SHARED, line, o);
      check(o.rpoison == 2'b00 && o.rdata == '0,
            $sformatf("I2: line read back from memory with poison %02b data %0s, expected zero without poison",
                      o.rpoison, lhn_line_str(o.rdata)));
      release_line(line);
    endtask

    function string answer_str(lhn_rn_op o);
      return $sformatf("%0s%0s state %0s poison %02b resp_err %02b data %0s", o.str(), o.got_error ? " with ERROR" : "",
                       o.rstate.name(), o.rpoison, o.rerr, lhn_line_str(o.rdata));
    endfunction

    // The next answer of a port to a snoop of the given opcode reports the
    // given state
    function void bad_answer(int port, lhn_snp_opcode_e op, logic [2:0] state);
      env.rn[port].bad_state_op   = op;
      env.rn[port].bad_state      = state;
      env.rn[port].bad_state_left = 1;
    endfunction

    // BAD_SNP_STATE on FWD_UNIQUE, INV_DATA, ONCE and CLEAN. Each answer is
    // taken with its replacement state, I for the first two and O for the
    // others, and a later request relies on the state the home kept.
    task perr_bad_snp_state_b();
      lhn_snoop_error_base_t base;
      lhn_laddr_t            line;
      lhn_rn_op              o;
      lhn_io_burst           b;
      lhn_line_t             owned;
      lhn_line_t             data;
      bit [63:0]             be;
      int                    prior;
      write_reg(REG_IRQ_ENABLE, 32'(1) << ERR_PROTOCOL);

      // FWD_UNIQUE answered S, row R9
      line = fresh_line();
      setup(line, "UM");
      owned = env.rn[1].cache[line].data;
      snoop_error_before(1, base);
      bad_answer(1, SNP_FWD_UNIQUE, 3'(CS_S));
      prior = hits("R9");
      run_op(4, OP_RD_UNIQUE, line, o);
      expect_row("R9", prior);
      check(env.rn[1].bad_state_left == 0, "FWD_UNIQUE answered S: no FWD_UNIQUE reached port 1");
      check(!o.got_error && o.rstate == CS_M && o.rdata == owned && o.rpoison == 0,
            $sformatf("FWD_UNIQUE answered S: read answered %0s", answer_str(o)));
      snoop_error_after("FWD_UNIQUE answered S", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_RD_UNIQUE), '0, base);
      case_row("R9", 2, OP_RD_UNIQUE, line);
      release_line(line);

      // FWD_UNIQUE answered 6, row R7
      line = fresh_line();
      setup(line, "O");
      owned = env.rn[1].cache[line].data;
      snoop_error_before(1, base);
      bad_answer(1, SNP_FWD_UNIQUE, 3'd6);
      prior = hits("R7");
      run_op(2, OP_RD_UNIQUE, line, o);
      expect_row("R7", prior);
      check(!o.got_error && o.rstate == CS_M && o.rdata == owned,
            $sformatf("FWD_UNIQUE answered 6: read answered %0s", answer_str(o)));
      snoop_error_after("FWD_UNIQUE answered 6", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_RD_UNIQUE), '0, base);
      case_row("R9", 3, OP_RD_UNIQUE, line);
      release_line(line);

      // INV_DATA answered M by the unique holder, row W4: its data is the
      // base of the partial write
      line = fresh_line();
      setup(line, "UM");
      owned = env.rn[1].cache[line].data;
      data  = rng.line();
      be    = 64'h00FF_0000_F0F0_000F;
      snoop_error_before(1, base);
      bad_answer(1, SNP_INV_DATA, 3'(CS_M));
      prior = hits("W4");
      o = env.rn[4].issue_write(line, 1'b0, data, be);
      env.wait_op(o);
      expect_row("W4", prior);
      check(!o.got_error, $sformatf("INV_DATA answered M: write answered %0s", answer_str(o)));
      check(env.rn[1].state_of(line) == CS_I, "INV_DATA answered M: the holder kept its copy");
      snoop_error_after("INV_DATA answered M", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_WR_UNIQUE_PTL), '0, base);
      prior = hits("R1");
      run_op(5, OP_RD_SHARED, line, o);
      expect_row("R1", prior);
      check(o.rdata == lhn_merge(owned, data, be) && o.rpoison == 0,
            $sformatf("INV_DATA answered M: line read back as %0s, expected %0s", lhn_line_str(o.rdata),
                      lhn_line_str(lhn_merge(owned, data, be))));
      release_line(line);

      // INV_DATA answered 7 by the owner, row R8
      line = fresh_line();
      setup(line, "O3");
      owned = env.rn[1].cache[line].data;
      snoop_error_before(1, base);
      bad_answer(1, SNP_INV_DATA, 3'd7);
      prior = hits("R8");
      run_op(2, OP_RD_UNIQUE, line, o);
      expect_row("R8", prior);
      check(!o.got_error && o.rstate == CS_M && o.rdata == owned && o.rpoison == 0,
            $sformatf("INV_DATA answered 7: read answered %0s", answer_str(o)));
      snoop_error_after("INV_DATA answered 7", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_RD_UNIQUE), '0, base);
      case_row("R9", 4, OP_RD_UNIQUE, line);
      release_line(line);

      // ONCE answered S, row O3: the I/O read still gets the holder's data,
      // and the holder is taken as O
      line = fresh_line();
      setup(line, "UM");
      owned = env.rn[1].cache[line].data;
      snoop_error_before(1, base);
      bad_answer(1, SNP_ONCE, 3'(CS_S));
      prior = hits("O3");
      b = env.io.make(1'b0, lhn_addr_of(line), AXI_BURST_INCR, 5, 1, 4);
      env.io.submit(b);
      env.wait_burst(b);
      expect_row("O3", prior);
      check(!b.slverr && b.rdata[line] == owned,
            $sformatf("ONCE answered S: I/O read returned %0s%0s, expected %0s", lhn_line_str(b.rdata[line]),
                      b.slverr ? " with SLVERR" : "", lhn_line_str(owned)));
      snoop_error_after("ONCE answered S", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_READ_ONCE), '0, base);
      run_op(2, OP_RD_SHARED, line, o);
      check(!o.got_error && o.rstate == CS_S && o.rdata == owned,
            $sformatf("ONCE answered S: later read answered %0s", answer_str(o)));
      release_line(line);

      // CLEAN answered M, row C3: the data goes to memory and the holder is
      // taken as O
      line = fresh_line();
      setup(line, "UM");
      owned = env.rn[1].cache[line].data;
      snoop_error_before(1, base);
      bad_answer(1, SNP_CLEAN, 3'(CS_M));
      prior = hits("C3");
      maint(MAINT_CLEAN, line, line + 1);
      expect_row("C3", prior);
      check(env.rn[1].bad_state_left == 0, "CLEAN answered M: no CLEAN reached port 1");
      snoop_error_after("CLEAN answered M", 1, PERR_BAD_SNP_STATE, 1, line, int'(OP_CLEAN),
                        32'(1) << NUM_ERR_CLASSES, base);
      run_op(2, OP_RD_SHARED, line, o);
      check(!o.got_error && o.rstate == CS_S && o.rdata == owned,
            $sformatf("CLEAN answered M: later read answered %0s", answer_str(o)));
      release_line(line);
    endtask

    // OWNER_NO_DATA in rows B2 and C2, and one answer with both errors
    task perr_owner_no_data_b();
      lhn_snoop_error_base_t base;
      lhn_laddr_t            lines[$];
      lhn_laddr_t            line;
      lhn_laddr_t            victim;
      lhn_rn_op              o;
      bit [31:0]             count;
      int                    victims;
      int                    prior;
      write_reg(REG_IRQ_ENABLE, 32'(1) << ERR_PROTOCOL);

      // Row B2: port 1 owns every line of a full SF set, and a seventeenth
      // read back-invalidates one of them. The SLC set is empty, so the
      // poisoned stand-in is written into the SLC and read back poisoned.
      for (int k = 0; k < SF_WAYS; k++) begin
        line = sf_set_line(1, 11'h5B1, k);
        lines.push_back(line);
        do_op(1, OP_RD_UNIQUE, line);
        store(1, line);
        do_op(2, OP_RD_SHARED, line);
      end
      snoop_error_before(1, base);
      env.rn[1].owner_no_data_left = 1;
      prior = hits("B2");
      do_op(3, OP_RD_SHARED, sf_set_line(1, 11'h5B1, SF_WAYS));
      env.wait_cycles(50);
      expect_row("B2", prior);
      check(env.rn[1].owner_no_data_left == 0, "B2: no INV_DATA reached the owner");
      victims = 0;
      victim  = lines[0];
      foreach (lines[k]) begin
        if (env.rn[1].state_of(lines[k]) == CS_I) begin
          victims++;
          victim = lines[k];
        end
      end
      check(victims == 1, $sformatf("B2: port 1 lost %0d lines of the set, expected 1", victims));
      check(env.rn[2].state_of(victim) == CS_I, "B2: the sharer kept the back-invalidated line");
      snoop_error_after("B2", 1, PERR_OWNER_NO_DATA, 1, victim, int'(OP_BINV), '0, base);
      prior = hits("R1");
      run_op(4, OP_RD_SHARED, victim, o);
      expect_row("R1", prior);
      check(!o.got_error && o.rpoison == 2'b11 && o.rerr == 2'b00,
            $sformatf("B2: line read back with poison %02b resp_err %02b, expected 11 and 00", o.rpoison, o.rerr));
      foreach (env.rn[p]) env.rn[p].evict_all();
      env.quiesce();

      // Row C2: memory takes the zero stand-in, the SLC copy is dropped, and
      // the SF keeps both holders, whose S copies keep the owner's old data
      line = fresh_line();
      setup(line, "O");
      snoop_error_before(1, base);
      env.rn[1].owner_no_data_left = 1;
      prior = hits("C2");
      maint(MAINT_CLEAN, line, line + 1);
      expect_row("C2", prior);
      check(env.rn[1].owner_no_data_left == 0, "C2: no CLEAN reached the owner");
      check(env.rn[1].state_of(line) == CS_S && env.rn[2].state_of(line) == CS_S,
            $sformatf("C2: holders in %0s and %0s, expected S and S", env.rn[1].state_of(line).name(),
                      env.rn[2].state_of(line).name()));
      await_log();
      read_reg(err_count(int'(ERR_POISON_WR)), count);
      check(count == 1, $sformatf("C2: ERR_COUNT[POISON_WR] is %0d, expected 1", count));
      write_reg(err_count(int'(ERR_POISON_WR)), 32'h0);
      snoop_error_after("C2", 1, PERR_OWNER_NO_DATA, 1, line, int'(OP_CLEAN),
                        (32'(1) << ERR_POISON_WR) | (32'(1) << NUM_ERR_CLASSES), base);
      prior = hits("R6");
      run_op(5, OP_RD_UNIQUE, line, o);
      expect_row("R6", prior);
      check(env.rn[1].state_of(line) == CS_I && env.rn[2].state_of(line) == CS_I,
            "C2: a holder kept its copy through row R6");
      check(!o.got_error && o.rdata == '0 && o.rpoison == 2'b00 && o.rerr == 2'b00 && o.rstate == CS_E,
            $sformatf("C2: line read back from memory as %0s poison %02b resp_err %02b state %0s, expected zero data without poison in E",
                      lhn_line_str(o.rdata), o.rpoison, o.rerr, o.rstate.name()));
      release_line(line);

      // Both errors in one answer, row R8: two events, captured as
      // BAD_SNP_STATE
      line = fresh_line();
      setup(line, "O3");
      snoop_error_before(1, base);
      bad_answer(1, SNP_INV_DATA, 3'(CS_S));
      env.rn[1].owner_no_data_left = 1;
      prior = hits("R8");
      run_op(2, OP_RD_UNIQUE, line, o);
      expect_row("R8", prior);
      check(!o.got_error && o.rpoison == 2'b11 && o.rerr == 2'b00 && o.rstate == CS_M,
            $sformatf("both errors: read answered poison %02b resp_err %02b state %0s", o.rpoison, o.rerr,
                      o.rstate.name()));
      snoop_error_after("both errors", 1, PERR_BAD_SNP_STATE, 2, line, int'(OP_RD_UNIQUE), '0, base,
                        PERR_OWNER_NO_DATA);
      release_line(line);
    endtask

    // -------------------------------------------------------------------------
    // Error counts
    // -------------------------------------------------------------------------

    // Reads the count of a class once every event is in, then clears the
    // class
    task take_count(int cls, output bit [31:0] count, output bit [31:0] regs[4]);
      await_log();
      read_reg(err_count(cls), count);
      read_capture(cls, regs);
      write_reg(REG_ERR_STATUS, 32'(1) << cls);
      write_reg(err_count(cls), 32'h0);
    endtask

    // Two corrected SF ways in one set. An I/O read of an absent line of the
    // set counts one event per pass with way 0 in error, and two per pass
    // once way 1 is in error too, capturing way 0.
    task err_two_sf_ways();
      lhn_laddr_t   lines[4];
      lhn_io_burst  b;
      lhn_capture_t exp;
      bit [31:0]    regs[4];
      bit [31:0]    single;
      bit [31:0]    pair;
      bit [31:0]    count;
      int           cls;
      cls = int'(ERR_SF_CORR);
      foreach (lines[k]) lines[k] = lhn_make_line(2, {3'h0, 11'h1A3}, 28'h0C40 + 28'(k));
      expect_no_error(cls);

      // Way 0 in error
      inject(0, 1'b0, 2);
      do_op(4, OP_RD_SHARED, lines[0]);
      expect_injected();
      take_count(cls, count, regs);
      b = env.io.make(1'b0, lhn_addr_of(lines[2]), AXI_BURST_INCR, 5, 1, 3);
      env.io.submit(b);
      env.wait_burst(b);
      take_count(cls, single, regs);
      check(single >= 1, "an I/O read of the set did not count the corrected way 0");

      // Ways 0 and 1 in error
      inject(0, 1'b0, 2);
      do_op(5, OP_RD_SHARED, lines[1]);
      expect_injected();
      take_count(cls, count, regs);
      b = env.io.make(1'b0, lhn_addr_of(lines[3]), AXI_BURST_INCR, 5, 1, 3);
      env.io.submit(b);
      env.wait_burst(b);
      take_count(cls, pair, regs);
      check(pair == 2 * single, $sformatf("ERR_COUNT[SF_CORR] rose by %0d with two ways in error, %0d with one",
                                            pair, single));
      exp     = capture_of(longint'(lhn_addr_of(lines[3])), 2, int'(lines[3][10:0]), 1'b1, IO_PORT_ID, int'(OP_READ_ONCE),
                           injected_syndrome(ECC_SF, 1'b0));
      exp.way = 0;
      check(regs[3][31] && int'(regs[2][15:12]) == exp.way && int'(regs[2][10:0]) == exp.set &&
            int'(regs[2][17:16]) == exp.slice && int'(regs[2][24:20]) == exp.port &&
            int'(regs[3][11:8]) == exp.opcode && int'(regs[3][7:0]) == exp.syndrome &&
            longint'({regs[1][15:0], regs[0]}) == exp.addr,
            $sformatf("two ways in error captured ADDR %012h LOC %08h INFO %08h, expected way 0 of set %03h, port %0d, READ_ONCE, syndrome %02h",
                      {regs[1][15:0], regs[0]}, regs[2], regs[3], exp.set, exp.port, exp.syndrome));
      foreach (lines[k]) release_line(lines[k]);
    endtask

    // -------------------------------------------------------------------------
    // SF way lost before the completion pass
    // -------------------------------------------------------------------------

    // The bench corrupts the line's SF way after the lookup of a partial write
    // or atomic, so the completion pass finds it uncorrectable. The completion
    // must still do the work of the lookup's row, with the base read from
    // memory as often as the row reads it and the line holding its new value.
    task err_sf_lost_completion();
      string        rows[5] = '{"W2", "W3", "A2", "W4", "A3"};
      string        states[5] = '{"S", "O", "S", "UE", "O"};
      int           base_reads[5] = '{1, 0, 1, 1, 0};
      lhn_laddr_t   line;
      lhn_rn_op     o;
      lhn_opcode_e  op;
      lhn_capture_t exp;
      bit [31:0]    regs[4];
      bit [31:0]    count;
      longint       reads;
      int           slice;
      int           prior;
      int           cls;
      cls = int'(ERR_SF_UNCORR);
      expect_no_error(cls);

      foreach (rows[k]) begin
        line  = fresh_line();
        slice = slice_of_l(line);
        setup(line, states[k]);
        prior = hits(rows[k]);
        reads = env.mem[slice].reads_done;
        sf_fault_line  = line;
        sf_fault_made  = 1'b0;
        sf_fault_armed = 1'b1;
        if (rows[k][0] == "W") begin
          op = OP_WR_UNIQUE_PTL;
          o  = env.rn[4].issue_write(line, 1'b0, rng.line(), 64'h0000_0000_00FF_FF0F);
        end else begin
          op = OP_ATOMIC;
          o  = env.rn[4].issue_atomic(line, 8, ATOMIC_ADD, ATOMIC_SIZE_64,
                                      atomic_operand(line, 8, ATOMIC_ADD, ATOMIC_SIZE_64, 1'b0));
        end
        env.wait_op(o);
        expect_row(rows[k], prior);
        check(sf_fault_made, $sformatf("row %0s: the SF fault was not made", rows[k]));
        check(env.mem[slice].reads_done - reads == longint'(base_reads[k]),
              $sformatf("row %0s: %0d memory reads of the line, expected %0d", rows[k],
                        env.mem[slice].reads_done - reads, base_reads[k]));

        // One event, from the completion pass
        await_log();
        exp = ecc_capture_of(longint'(lhn_addr_of(line)), slice, int'(line[10:0]), sf_fault_way, 4, int'(op),
                             ECC_SF, 1'b1);
        expect_error(cls, exp, 1, '0, regs, count);
        check(count == 1, $sformatf("row %0s: ERR_COUNT[SF_UNCORR] is %0d", rows[k], count));
        clear_error(cls);
        do_op(7, OP_RD_SHARED, line);
        release_line(line);
      end
      env.readback();
      reset_after_fatal(cls);
    endtask

    // -------------------------------------------------------------------------
    // Registers
    // -------------------------------------------------------------------------

    // A capture holds its first event through later events of its class and
    // writes of the other status bits and of its counter. It is loaded again
    // only after its own status bit is cleared.
    task reg_capture_hold();
      lhn_laddr_t   lines[3];
      lhn_capture_t exp;
      lhn_rn_op     o;
      bit [31:0]    first[4];
      bit [31:0]    regs[4];
      bit [31:0]    count;
      bit [31:0]    status;
      int           cls;
      cls = int'(ERR_MEM_READ);
      foreach (lines[k]) lines[k] = fresh_line();
      expect_no_error(cls);

      // First event
      env.mem[slice_of_l(lines[0])].fail_reads(lines[0], 1, AXI_RESP_SLVERR);
      run_op(4, OP_RD_SHARED, lines[0], o);
      await_log();
      exp = capture_of(longint'(lhn_addr_of(lines[0])), slice_of_l(lines[0]), 0, 1'b0, 4, int'(OP_RD_SHARED),
                       int'(AXI_RESP_SLVERR));
      expect_error(cls, exp, 1, '0, first, count);

      // Held
      env.mem[slice_of_l(lines[1])].fail_reads(lines[1], 1, AXI_RESP_DECERR);
      run_op(5, OP_RD_UNIQUE, lines[1], o);
      await_log();
      expect_capture_held(cls, first, count);
      write_reg(REG_ERR_STATUS, ~(32'(1) << cls));
      write_reg(err_count(cls), 32'h0);
      read_capture(cls, regs);
      foreach (regs[k]) check(regs[k] == first[k], $sformatf("capture word %0d changed from %08h to %08h by writes of other status bits and the counter",
                                                            k, first[k], regs[k]));
      read_reg(REG_ERR_STATUS, status);
      check(status[cls], $sformatf("ERR_STATUS %08h lost class %0d to writes of the other bits", status, cls));

      // Loaded again once cleared
      write_reg(REG_ERR_STATUS, 32'(1) << cls);
      read_capture(cls, regs);
      check(regs[3][31] == 1'b0, $sformatf("CAPTURE_INFO[%0d] %08h stays valid after the status clear", cls, regs[3]));
      env.mem[slice_of_l(lines[2])].fail_reads(lines[2], 1, AXI_RESP_DECERR);
      run_op(6, OP_RD_SHARED, lines[2], o);
      await_log();
      exp = capture_of(longint'(lhn_addr_of(lines[2])), slice_of_l(lines[2]), 0, 1'b0, 6, int'(OP_RD_SHARED),
                       int'(AXI_RESP_DECERR));
      expect_error(cls, exp, 1, '0, regs, count);
      check(count == 1, $sformatf("ERR_COUNT[MEM_READ] is %0d after one event since its clear", count));
      clear_error(cls);
      foreach (lines[k]) release_line(lines[k]);
    endtask
