// -----------------------------------------------------------------------------
// lhn_top_tests_regs.svh
// Error injection and interrupt register tests
// -----------------------------------------------------------------------------

    // -------------------------------------------------------------------------
    // Injection register
    // -------------------------------------------------------------------------

    // Syndromes of the injected bits, the same in the three arrays
    localparam bit [7:0] InjectSingleSyndrome = 8'h07;
    localparam bit [7:0] InjectDoubleSyndrome = 8'h0C;

    // Bits of ERR_STATUS, IRQ_ENABLE and IRQ_STATUS, and their reset enables
    localparam int        StatusBits      = 11;
    localparam bit [31:0] StatusMask      = 32'h0000_07FF;
    localparam bit [31:0] IrqEnableReset  = 32'h0000_000A;
    localparam int        MaintDoneBit    = 10;

    function bit [31:0] inj_ctrl(bit arm, int array, bit double_bit, bit [3:0] mask);
      return {24'h0, mask, double_bit, 2'(array), arm};
    endfunction

    // Read value: PENDING beside the written fields, and ARM while pending
    function bit [31:0] inj_status(int array, bit double_bit, bit [3:0] mask, bit [3:0] pending);
      return {20'h0, pending, mask, double_bit, 2'(array), pending != 0};
    endfunction

    task expect_inj(bit [31:0] expected, string what);
      bit [31:0] value;
      read_reg(REG_INJ_CTRL, value);
      check(value == expected, $sformatf("%0s: INJ_CTRL reads %08h, expected %08h", what, value, expected));
    endtask

    // The injection of one slice follows the end of the requester's
    // transaction by a few cycles, so PENDING is polled for a bounded time
    task await_pending(int array, bit double_bit, bit [3:0] mask, bit [3:0] pending, string what);
      bit [31:0] value;
      for (int poll = 0; poll < 16; poll++) begin
        read_reg(REG_INJ_CTRL, value);
        if (value[11:8] == pending) break;
        env.wait_cycles(4);
      end
      check(value == inj_status(array, double_bit, mask, pending),
            $sformatf("%0s: INJ_CTRL reads %08h, expected %08h", what, value,
                      inj_status(array, double_bit, mask, pending)));
    endtask

    task settle();
      env.quiesce();
      await_log();
    endtask

    function int ecc_class(int array, bit double_bit);
      case (array)
        0:       return double_bit ? int'(ERR_SF_UNCORR) : int'(ERR_SF_CORR);
        1:       return double_bit ? int'(ERR_TAG_UNCORR) : int'(ERR_TAG_CORR);
        default: return double_bit ? int'(ERR_DATA_UNCORR) : int'(ERR_DATA_CORR);
      endcase
    endfunction

    // Line k of the SF and SLC set of one case in one slice
    function lhn_laddr_t inject_line(int index, int slice, int k);
      return lhn_make_line(slice, {3'b000, 11'h200 + 11'(index)}, 28'h1400 + 28'(4 * index + k));
    endfunction

    // Fields read back for every array, DOUBLE and mask, armed and then
    // disarmed, with no traffic to take the injection
    task inject_fields();
      bit        err;
      bit [31:0] value;
      for (int array = 0; array < 3; array++) begin
        for (int double_bit = 0; double_bit < 2; double_bit++) begin
          for (int mask = 0; mask < 16; mask++) begin
            write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, array, 1'(double_bit), 4'(mask)));
            expect_inj(inj_status(array, 1'(double_bit), 4'(mask), 4'(mask)), "armed");
            write_reg(REG_INJ_CTRL, inj_ctrl(1'b0, array, 1'(double_bit), 4'(mask)));
            expect_inj(inj_status(array, 1'(double_bit), 4'(mask), 4'h0), "disarmed");
          end
        end
      end

      // Arming again reloads PENDING, and the upper bits ignore writes
      write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, 0, 1'b0, 4'hF));
      write_reg(REG_INJ_CTRL, 32'hFFFF_F000 | inj_ctrl(1'b1, 1, 1'b1, 4'h5));
      expect_inj(inj_status(1, 1'b1, 4'h5, 4'h5), "armed again");

      // ARRAY 3 is refused only with ARM set
      env.apb_write(REG_INJ_CTRL, inj_ctrl(1'b1, 3, 1'b0, 4'hF), err);
      check(err, "INJ_CTRL with ARM 1 and ARRAY 3 not refused");
      expect_inj(inj_status(1, 1'b1, 4'h5, 4'h5), "after a refused write");
      env.apb_write(REG_INJ_CTRL, inj_ctrl(1'b0, 3, 1'b0, 4'hF), err);
      check(!err, "INJ_CTRL with ARM 0 and ARRAY 3 refused");
      expect_inj(inj_status(3, 1'b0, 4'hF, 4'h0), "ARRAY 3 disarmed");
      write_reg(REG_INJ_CTRL, 32'h0);
      read_reg(REG_INJ_CTRL, value);
      check(value == 0, $sformatf("INJ_CTRL reads %08h after a write of zero", value));
    endtask

    // Arming during initialization: the initialization writes take no
    // injection, so every PENDING bit is still set once it ends
    task inject_during_init(int array);
      env.reset_dut(6);
      write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, array, 1'b0, 4'hF));
      env.wait_init();
      env.wait_cycles(8);
      expect_inj(inj_status(array, 1'b0, 4'hF, 4'hF), $sformatf("array %0d armed during initialization", array));
    endtask

    // A disarmed injection is cancelled: the next SF writes of every slice
    // are clean
    task inject_cancel(int index);
      bit [31:0] count;
      write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, 0, 1'b1, 4'hF));
      write_reg(REG_INJ_CTRL, inj_ctrl(1'b0, 0, 1'b1, 4'hF));
      for (int s = 0; s < NUM_SLICES; s++) begin
        do_op(4, OP_RD_SHARED, inject_line(index, s, 0));
        do_op(5, OP_RD_SHARED, inject_line(index, s, 1));
      end
      settle();
      expect_inj(inj_status(0, 1'b1, 4'hF, 4'h0), "cancelled");
      expect_no_error(int'(ERR_SF_UNCORR));
      expect_no_error(int'(ERR_SF_CORR));
      for (int s = 0; s < NUM_SLICES; s++) begin
        release_line(inject_line(index, s, 0));
        release_line(inject_line(index, s, 1));
      end
      settle();
      read_reg(err_count(int'(ERR_SF_CORR)), count);
      check(count == 0, $sformatf("ERR_COUNT[SF_CORR] is %0d after a cancelled injection", count));
    endtask

    // One arming of an array for a slice mask. Each slice in turn writes one
    // code word of the array and reads it back, so that every slice of the
    // mask makes its injection and logs it, and no other slice does.
    //   SF:   RD_SHARED of line 0 writes way 0 of an empty set, and RD_SHARED
    //         of line 1 looks the set up
    //   tag:  WB_CLEAN of line 0 fills the SLC, and RD_SHARED of it hits
    //   data: WB_DIRTY of line 0 writes its beats, and RD_SHARED reads them
    task inject_case(int index, int array, bit double_bit, bit [3:0] mask, bit armed);
      lhn_laddr_t   lines[NUM_SLICES][2];
      lhn_capture_t exp;
      lhn_rn_op     o;
      bit [31:0]    regs[4];
      bit [31:0]    first[4];
      bit [31:0]    count;
      bit [31:0]    prior_count;
      bit [3:0]     pending;
      int           cls;
      int           first_slice;
      longint       reads;
      string        what;
      cls         = ecc_class(array, double_bit);
      what        = $sformatf("array %0d %0s mask %04b", array, double_bit ? "double" : "single", mask);
      first_slice = -1;
      foreach (lines[s, k]) lines[s][k] = inject_line(index, s, k);
      expect_no_error(cls);
      write_reg(REG_IRQ_ENABLE, IrqEnableReset | (32'(1) << cls));

      // Lines brought to the requester whose eviction writes the array
      if (array != 0) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          if (array == 1) begin
            do_op(1, OP_RD_SHARED, lines[s][0]);
          end else begin
            do_op(1, OP_RD_UNIQUE, lines[s][0]);
            store(1, lines[s][0]);
          end
        end
        settle();
      end

      if (!armed) write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, array, double_bit, mask));
      pending = mask;
      expect_inj(inj_status(array, double_bit, mask, pending), $sformatf("%0s: armed", what));

      for (int s = 0; s < NUM_SLICES; s++) begin
        read_reg(err_count(cls), prior_count);

        // Write
        case (array)
          0:       do_op(4, OP_RD_SHARED, lines[s][0]);
          1:       case_row("E2", 1, OP_WB_CLEAN, lines[s][0]);
          default: case_row("E1", 1, OP_WB_DIRTY, lines[s][0]);
        endcase
        if (mask[s]) pending[s] = 1'b0;
        await_pending(array, double_bit, mask, pending, $sformatf("%0s: write in slice %0d", what, s));

        // The outcome of an uncorrectable word for the reference
        if (mask[s] && double_bit) begin
          case (array)
            0:       env.ref_home.sf_lost(lines[s][0]);
            1:       env.ref_home.slc_lost(lines[s][0]);
            default: env.ref_home.poison_home(env.ref_home.get_line(lines[s][0]), 8'h01);
          endcase
        end

        // Read
        reads = env.mem[s].reads_done;
        case (array)
          0:       run_op(5, OP_RD_SHARED, lines[s][1], o);
          default: run_op(4, OP_RD_SHARED, lines[s][0], o);
        endcase
        settle();
        read_reg(err_count(cls), count);
        if (!mask[s]) begin
          check(count == prior_count, $sformatf("%0s: slice %0d outside the mask counted %0d events", what, s,
                                           count - prior_count));
        end else if (double_bit) begin
          check(count == prior_count + 1, $sformatf("%0s: slice %0d counted %0d uncorrectable events, expected 1", what, s,
                                               count - prior_count));
        end else begin
          check(count > prior_count, $sformatf("%0s: slice %0d counted no corrected event", what, s));
        end
        expect_inj(inj_status(array, double_bit, mask, pending), $sformatf("%0s: after the read in slice %0d", what, s));

        // Outcome of the read
        case (array)
          0: if (mask[s] && double_bit) begin
            longint snoops;
            snoops = env.rn[4].snoops;
            case_row("R1", 6, OP_RD_SHARED, lines[s][0]);
            check(env.rn[4].snoops == snoops, $sformatf("%0s: a line whose SF way was invalidated snooped its holder",
                                                       what));
          end
          1: begin
            longint expected;
            expected = (mask[s] && double_bit) ? 1 : 0;
            check(env.mem[s].reads_done - reads == expected,
                  $sformatf("%0s: the read in slice %0d made %0d memory reads, expected %0d", what, s,
                            env.mem[s].reads_done - reads, expected));
          end
          default: begin
            bit [1:0] poison;
            poison = (mask[s] && double_bit) ? 2'b01 : 2'b00;
            check(o.rerr == 0 && o.rpoison == poison,
                  $sformatf("%0s: the read in slice %0d returned poison %02b resp_err %02b, expected poison %02b",
                            what, s, o.rpoison, o.rerr, poison));
          end
        endcase

        // The first slice of the mask is captured and held
        if (!mask[s]) continue;
        if (first_slice < 0) begin
          first_slice = s;
          exp = ecc_capture_of(-1, s, array == 0 ? int'(lines[s][0][10:0]) : int'(lines[s][0][9:0]),
                               array == 0 ? 0 : -1, -1, int'(OP_RD_SHARED), lhn_ecc_array_e'(array), double_bit);
          exp.syndrome = double_bit ? int'(InjectDoubleSyndrome) : int'(InjectSingleSyndrome);
          case (array)
            0: begin
              expect_error(cls, exp, 1, '0, first, count);
              expect_reader(cls, first, '{4, 5}, '{lines[s][0], lines[s][1]});
            end
            1: begin
              exp.opcode = -1;
              exp.addr   = longint'(lhn_addr_of(lines[s][0]));
              expect_error(cls, exp, 1, '0, first, count);
              check((int'(first[2][24:20]) == 1 && int'(first[3][11:8]) == int'(OP_WB_CLEAN)) ||
                    (int'(first[2][24:20]) == 4 && int'(first[3][11:8]) == int'(OP_RD_SHARED)),
                    $sformatf("%0s: captured port %0d opcode %0h, expected the WB_CLEAN of port 1 or the RD_SHARED of port 4",
                              what, first[2][24:20], first[3][11:8]));
            end
            default: begin
              exp.addr = longint'(lhn_addr_of(lines[s][0]));
              exp.port = 4;
              expect_error(cls, exp, 1, '0, first, count);
            end
          endcase
        end else begin
          read_capture(cls, regs);
          foreach (regs[k]) check(regs[k] == first[k], $sformatf("%0s: capture word %0d changed from %08h to %08h in slice %0d",
                                                                what, k, first[k], regs[k], s));
        end
      end

      expect_inj(inj_status(array, double_bit, mask, 4'h0), $sformatf("%0s: every injection made", what));
      check(first_slice >= 0, $sformatf("%0s: no slice captured", what));
      read_reg(err_count(cls), count);
      $display("reg_inject: %0s at cycle %0d: %0d events, capture LOC %08h INFO %08h", what, lhn_clock::now, count,
               first[2], first[3]);

      // An uncorrectable SF or tag entry is fatal, and the block is reset
      clear_error(cls);
      if (double_bit && array != 2) begin
        reset_after_fatal(cls);
        return;
      end
      foreach (lines[s, k]) release_line(lines[s][k]);
      settle();
      write_reg(REG_ERR_STATUS, 32'(1) << cls);
      write_reg(err_count(cls), 32'h0);
    endtask

    task reg_inject();
      int index;
      index = 0;
      inject_fields();
      inject_cancel(index++);

      // Every mask in each array with one bit, and each slice and all four
      // with two. An arming made during initialization serves the first SF
      // case, and one of the tag array is checked and cancelled.
      inject_during_init(1);
      write_reg(REG_INJ_CTRL, inj_ctrl(1'b0, 1, 1'b0, 4'hF));
      expect_inj(inj_status(1, 1'b0, 4'hF, 4'h0), "tag injection cancelled after initialization");
      inject_during_init(0);
      for (int array = 0; array < 3; array++) begin
        for (int mask = 15; mask > 0; mask--) begin
          inject_case(index++, array, 1'b0, 4'(mask), array == 0 && mask == 15);
        end
      end
      for (int array = 0; array < 3; array++) begin
        bit [3:0] masks[5] = '{4'h1, 4'h2, 4'h4, 4'h8, 4'hF};
        foreach (masks[k]) inject_case(index++, array, 1'b1, masks[k], 1'b0);
      end
    endtask

    // -------------------------------------------------------------------------
    // Cancelled data injection
    // -------------------------------------------------------------------------

    // Line k of case index in one slice, lines 0 and 1 in one SF set
    function lhn_laddr_t cancel_line(int index, int slice, int k);
      return lhn_make_line(slice, {3'b000, 11'h340 + 11'(index)}, 28'h1A00 + 28'(4 * index + k));
    endfunction

    // Port 0 writes a whole line and port 1 reads it back, which must return
    // the written data without poison
    task write_read_clean(lhn_laddr_t line, string what, ref int flaws);
      lhn_rn_op  o;
      lhn_line_t data;
      data = rng.line();
      o    = env.rn[0].issue_write(line, 1'b1, data, '1);
      env.wait_op(o);
      run_op(1, OP_RD_SHARED, line, o);
      $display("%0s: %0s: read of %0s returned poison %02b resp_err %02b, data %0s", name, what, lhn_addr_str(line),
               o.rpoison, o.rerr, (o.rdata == data) ? "as written" : "not as written");
      if (o.rpoison != 0 || o.rerr != 0 || o.rdata != data) flaws++;
      release_line(line);
    endtask

    // ERR_STATUS, every ERR_COUNT and the data captures against the logged
    // classes expected, after which all of them are cleared
    task expect_logged(bit [31:0] status_expected, string what, ref int flaws);
      bit [31:0] status;
      bit [31:0] count;
      bit [31:0] regs[4];
      settle();
      read_reg(REG_ERR_STATUS, status);
      $display("%0s: %0s: ERR_STATUS %08h, expected %08h", name, what, status, status_expected);
      if (status != status_expected) flaws++;
      for (int cls = 0; cls < int'(NUM_ERR_CLASSES); cls++) begin
        read_reg(err_count(cls), count);
        if ((count != 0) != status_expected[cls]) begin
          $display("%0s: %0s: ERR_COUNT[%0d] is %0d", name, what, cls, count);
          flaws++;
        end
      end
      for (int cls = int'(ERR_DATA_CORR); cls <= int'(ERR_DATA_UNCORR); cls++) begin
        read_capture(cls, regs);
        if (regs[3][31] != status_expected[cls]) begin
          $display("%0s: %0s: CAPTURE_INFO[%0d] is %08h", name, what, cls, regs[3]);
          flaws++;
        end
      end
      write_reg(REG_ERR_STATUS, StatusMask);
      for (int cls = 0; cls < int'(NUM_ERR_CLASSES); cls++) write_reg(err_count(cls), 32'h0);
    endtask

    // A data-array injection armed and then cancelled with ARM = 0 is never
    // made: for each DOUBLE and slice, a whole-line write to the slice and a
    // read of it from another port log nothing and return the data written.
    // Then, in each slice, a cancelled data arming is followed by an SF
    // (even slices) or tag (odd slices) arming, which is made on the next
    // write of its array and logged as a corrected error with syndrome 0x07,
    // and a data write and read after it stay clean.
    task inj_cancel_data();
      bit [31:0] value;
      int        flaws;
      int        case_flaws;
      int        index;
      string     what;
      flaws = 0;
      index = 0;
      expect_logged(32'h0, "after initialization", flaws);

      for (int double_bit = 0; double_bit < 2; double_bit++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          case_flaws = 0;
          what = $sformatf("DOUBLE %0d slice %0d cancelled", double_bit, s);
          write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, 2, 1'(double_bit), 4'(1 << s)));
          expect_inj(inj_status(2, 1'(double_bit), 4'(1 << s), 4'(1 << s)), $sformatf("%0s: armed", what));
          env.wait_cycles(4);
          write_reg(REG_INJ_CTRL, inj_ctrl(1'b0, 2, 1'(double_bit), 4'(1 << s)));
          expect_inj(inj_status(2, 1'(double_bit), 4'(1 << s), 4'h0), $sformatf("%0s: cancelled", what));
          write_read_clean(cancel_line(index, s, 0), what, case_flaws);
          expect_logged(32'h0, what, case_flaws);
          expect_inj(inj_status(2, 1'(double_bit), 4'(1 << s), 4'h0), $sformatf("%0s: after the write", what));
          $display("inj_cancel_data: %0s: %0s", what, (case_flaws == 0) ? "clean" : "FLAWED");
          flaws += case_flaws;
          index++;
        end
      end

      for (int s = 0; s < NUM_SLICES; s++) begin
        lhn_laddr_t lines[2];
        lhn_laddr_t data_line;
        int         array;
        int         cls;
        bit [31:0]  regs[4];
        foreach (lines[k]) lines[k] = cancel_line(index, s, k);
        data_line  = cancel_line(index + 16, s, 0);
        array      = s % 2;
        cls        = ecc_class(array, 1'b0);
        case_flaws = 0;
        what       = $sformatf("slice %0d data cancelled then %0s armed", s, (array == 0) ? "SF" : "tag");

        // The tag case's line is read before any arming, so that only its
        // WB_CLEAN writes the tags
        if (array == 1) begin
          do_op(1, OP_RD_SHARED, lines[0]);
          settle();
        end
        write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, 2, 1'b1, 4'(1 << s)));
        env.wait_cycles(4);
        write_reg(REG_INJ_CTRL, inj_ctrl(1'b0, 2, 1'b1, 4'(1 << s)));
        expect_inj(inj_status(2, 1'b1, 4'(1 << s), 4'h0), $sformatf("%0s: data cancelled", what));
        write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, array, 1'b0, 4'(1 << s)));
        expect_inj(inj_status(array, 1'b0, 4'(1 << s), 4'(1 << s)), $sformatf("%0s: armed", what));

        // The arming is made and logged as specified. The corrected entry
        // is counted again by every later pass that reads its set, so the
        // data line lies in other sets.
        if (array == 0) begin
          do_op(4, OP_RD_SHARED, lines[0]);
          await_pending(array, 1'b0, 4'(1 << s), 4'h0, $sformatf("%0s: SF write", what));
          do_op(5, OP_RD_SHARED, lines[1]);
        end else begin
          case_row("E2", 1, OP_WB_CLEAN, lines[0]);
          await_pending(array, 1'b0, 4'(1 << s), 4'h0, $sformatf("%0s: tag write", what));
          do_op(4, OP_RD_SHARED, lines[0]);
        end
        settle();
        read_capture(cls, regs);
        $display("inj_cancel_data: %0s: capture LOC %08h INFO %08h", what, regs[2], regs[3]);
        check(regs[3][31] && int'(regs[2][17:16]) == s && regs[3][7:0] == InjectSingleSyndrome,
              $sformatf("%0s: class %0d captured LOC %08h INFO %08h, expected slice %0d syndrome %02h", what, cls,
                        regs[2], regs[3], s, InjectSingleSyndrome));
        foreach (lines[k]) release_line(lines[k]);
        expect_logged(32'(1) << cls, what, case_flaws);

        // Data stays clean
        write_read_clean(data_line, what, case_flaws);
        expect_logged(32'h0, {what, ", data"}, case_flaws);
        $display("inj_cancel_data: %0s: %0s", what, (case_flaws == 0) ? "clean" : "FLAWED");
        flaws += case_flaws;
        index++;
      end
      check(flaws == 0, $sformatf("%0d flaws after cancelled data injections", flaws));
    endtask

    // -------------------------------------------------------------------------
    // Data injection armed again
    // -------------------------------------------------------------------------

    // Port 0 writes a whole line while a data injection is pending in its
    // slice, and port 1 reads it back. Word 0 of beat 0 takes the injection.
    // An uncorrectable word is returned with poison on its beat and its data
    // bits are not checked, and every other word must read as written.
    task write_read_injected(lhn_laddr_t line, bit double_bit, string what, ref int flaws);
      lhn_rn_op  o;
      lhn_line_t data;
      lhn_line_t compared;
      bit [1:0]  poison;
      data = rng.line();
      o    = env.rn[0].issue_write(line, 1'b1, data, '1);
      env.wait_op(o);
      await_pending(2, double_bit, 4'(1 << slice_of_l(line)), 4'h0, $sformatf("%0s: after the write", what));

      // Read
      if (double_bit) env.ref_home.poison_home(env.ref_home.get_line(line), 8'h01);
      run_op(1, OP_RD_SHARED, line, o);
      compared = '1;
      if (double_bit) compared[WORD_WIDTH-1:0] = '0;
      poison = double_bit ? 2'b01 : 2'b00;
      $display("%0s: %0s: read of %0s returned poison %02b resp_err %02b, data %0s", name, what, lhn_addr_str(line),
               o.rpoison, o.rerr, (((o.rdata ^ data) & compared) == 0) ? "as written" : "not as written");
      if (o.rpoison != poison || o.rerr != 0 || ((o.rdata ^ data) & compared) != 0) flaws++;
      release_line(line);
    endtask

    // Count and capture of one data class after the read of a line by port 1
    task expect_data_capture(int cls, lhn_laddr_t line, bit [7:0] syndrome, string what);
      lhn_capture_t exp;
      bit [31:0]    regs[4];
      bit [31:0]    count;
      settle();
      exp = ecc_capture_of(longint'(lhn_addr_of(line)), slice_of_l(line), int'(line[9:0]), -1, 1, int'(OP_RD_SHARED),
                           ECC_DATA, cls == int'(ERR_DATA_UNCORR));
      exp.syndrome = int'(syndrome);
      expect_error(cls, exp, 1, '0, regs, count);
      $display("%0s: %0s: ERR_COUNT[%0d] %0d, capture ADDR %04h_%08h LOC %08h INFO %08h", name, what, cls, count,
               regs[1][15:0], regs[0], regs[2], regs[3]);
      check(count == 1, $sformatf("%0s: ERR_COUNT[%0d] is %0d, expected 1", what, cls, count));
    endtask

    // An SLC data arming loaded again with the other DOUBLE while its
    // PENDING bit is still set makes the injection of the second arming. For
    // each order and slice, a whole-line write and a read of it from another
    // port log exactly one corrected word with syndrome 0x07 and return the
    // written data, or one uncorrectable word with syndrome 0x0C and beat 0
    // poisoned.
    task inj_redouble_data();
      int    flaws;
      int    case_flaws;
      int    index;
      string what;
      flaws = 0;
      index = 0;
      expect_logged(32'h0, "after initialization", flaws);

      for (int double_bit = 0; double_bit < 2; double_bit++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          lhn_laddr_t line;
          bit [3:0]   mask;
          int         cls;
          line       = cancel_line(index, s, 0);
          mask       = 4'(1 << s);
          cls        = ecc_class(2, 1'(double_bit));
          case_flaws = 0;
          what       = $sformatf("DOUBLE %0d then %0d slice %0d", 1 - double_bit, double_bit, s);

          // Two armings with no data write between them
          write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, 2, 1'(1 - double_bit), mask));
          expect_inj(inj_status(2, 1'(1 - double_bit), mask, mask), $sformatf("%0s: first arming", what));
          env.wait_cycles(4);
          write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, 2, 1'(double_bit), mask));
          expect_inj(inj_status(2, 1'(double_bit), mask, mask), $sformatf("%0s: second arming", what));

          write_read_injected(line, 1'(double_bit), what, case_flaws);
          expect_data_capture(cls, line, (double_bit != 0) ? InjectDoubleSyndrome : InjectSingleSyndrome, what);
          expect_logged(32'(1) << cls, what, case_flaws);
          $display("%0s: %0s: %0s", name, what, (case_flaws == 0) ? "as specified" : "FLAWED");
          flaws += case_flaws;
          index++;
        end
      end
      check(flaws == 0, $sformatf("%0d flaws after data injections armed again with the other DOUBLE", flaws));
    endtask

    // -------------------------------------------------------------------------
    // Injection armed again around its code word
    // -------------------------------------------------------------------------

    // First offset of the second arming's APB setup phase from a request's
    // REQ valid cycle, and the ports of slice s (base + s)
    localparam int RearmFirstOffset = -2;
    localparam int RearmRequestPort = 12;
    localparam int RearmNextPort    = 8;
    localparam int RearmReadPort    = 5;
    localparam int RearmSlices      = int'(NUM_SLICES);

    // Lines of one step in one slice: k = 0 and 2 share one SF and SLC set,
    // k = 1 and 3 the next one
    function lhn_laddr_t rearm_line(int index, int slice, int k);
      return lhn_make_line(slice, {3'b000, 11'h500 + 11'(2 * index + k % 2)}, 28'h1E00 + 28'(4 * index + k));
    endfunction

    function int rearm_set(int array, lhn_laddr_t line);
      return (array == 0) ? int'(line[10:0]) : int'(line[9:0]);
    endfunction

    // The request that writes the array: EVICT of a held line for the SF and
    // WR_UNIQUE_FULL for the tags and the data
    function lhn_opcode_e rearm_op(int array);
      return (array == 0) ? OP_EVICT : OP_WR_UNIQUE_FULL;
    endfunction

    function lhn_rn_op rearm_issue(int port, lhn_opcode_e op, lhn_laddr_t line);
      if (op == OP_WR_UNIQUE_FULL) return env.rn[port].issue_write(line, 1'b1, rng.line(), '1);
      return env.rn[port].issue(op, line);
    endfunction

    // Status, counts and captures of the two classes of an array, read and
    // then cleared. The SF and tag captures are read without their address,
    // which names the reading pass.
    task rearm_log(int array, output bit [31:0] status, output bit [31:0] counts[2], output bit [31:0] captures[2][4]);
      settle();
      read_reg(REG_ERR_STATUS, status);
      for (int double_bit = 0; double_bit < 2; double_bit++) begin
        int cls;
        cls = ecc_class(array, 1'(double_bit));
        read_reg(err_count(cls), counts[double_bit]);
        captures[double_bit] = '{32'h0, 32'h0, 32'h0, 32'h0};
        for (int k = (array == 2) ? 0 : 2; k < 4; k++) read_reg(capture(cls, 4'(4 * k)), captures[double_bit][k]);
      end
      write_reg(REG_ERR_STATUS, StatusMask);
      for (int double_bit = 0; double_bit < 2; double_bit++) begin
        write_reg(err_count(ecc_class(array, 1'(double_bit))), 32'h0);
      end
    endtask

    // ERR_STATUS holds exactly the classes of the array that counted
    function bit rearm_status_ok(int array, bit [31:0] status, bit [31:0] counts[2]);
      bit [31:0] expected;
      expected = '0;
      for (int double_bit = 0; double_bit < 2; double_bit++) begin
        if (counts[double_bit] != 0) expected |= 32'(1) << ecc_class(array, 1'(double_bit));
      end
      return status == expected;
    endfunction

    // A capture of the slice and set with the syndrome of the injected bits
    function bit rearm_capture_ok(int array, bit [31:0] regs[4], int slice, lhn_laddr_t line, bit double_bit);
      return regs[3][31] && int'(regs[2][17:16]) == slice && int'(regs[2][10:0]) == rearm_set(array, line) &&
             regs[3][7:0] == (double_bit ? InjectDoubleSyndrome : InjectSingleSyndrome);
    endfunction

    // A data capture also names the line, the reading port and RD_SHARED
    function bit rearm_data_capture_ok(bit [31:0] regs[4], int slice, lhn_laddr_t line, int port, bit double_bit);
      return rearm_capture_ok(2, regs, slice, line, double_bit) && {regs[1][15:0], regs[0]} == lhn_addr_of(line) &&
             int'(regs[2][24:20]) == port && int'(regs[3][11:8]) == int'(OP_RD_SHARED);
    endfunction

    // Words of the beats read without poison against the data written
    function bit rearm_data_ok(lhn_rn_op read, lhn_line_t written);
      for (int b = 0; b < BEATS_PER_LINE; b++) begin
        if (!read.rpoison[b] && lhn_beat_of(read.rdata, b) != lhn_beat_of(written, b)) return 1'b0;
      end
      return read.rerr == 0;
    endfunction

    // The requests of one step, which runs offset first + s in slice s. Both
    // armings load all four slices, the first with DOUBLE 0 and the second
    // with DOUBLE 1, so the kind of an injection tells which arming made it.
    // Each slice's request of line A has its REQ valid offset cycles before
    // the second arming's APB setup phase. A request is queued in the cycle
    // before its REQ valid and the APB write in the cycle before its setup
    // phase, and the placement is checked against the cycles that the port
    // and the APB driver record. INJ_CTRL is read once every request of A
    // has ended, then each slice requests line B, after which no PENDING bit
    // may stay set.
    task rearm_requests(int array, int index, int first, output lhn_rn_op requests[NUM_SLICES][2],
                        output bit [31:0] after_first, output longint setup_cycle);
      lhn_apb_access access;
      lhn_opcode_e   op;
      longint        last_cycle;
      int            lead;
      int            offsets[NUM_SLICES];
      op = rearm_op(array);
      write_reg(REG_INJ_CTRL, inj_ctrl(1'b0, array, 1'b0, 4'hF));
      write_reg(REG_INJ_CTRL, inj_ctrl(1'b1, array, 1'b0, 4'hF));
      if (array == 2) for (int s = 0; s < NUM_SLICES; s++) void'(env.ref_home.inj_arm(s));

      foreach (offsets[s]) offsets[s] = first + s;
      lead        = (offsets[NUM_SLICES-1] > 0) ? offsets[NUM_SLICES-1] : 0;
      setup_cycle = lhn_clock::now + 1 + longint'(lead);
      last_cycle  = (first < 0) ? setup_cycle - longint'(first) : setup_cycle;
      access      = null;
      for (longint cycle = lhn_clock::now + 1; cycle <= last_cycle; cycle++) begin
        for (int s = 0; s < NUM_SLICES; s++) begin
          if (setup_cycle - longint'(offsets[s]) == cycle) begin
            requests[s][0] = rearm_issue(RearmRequestPort + s, op, rearm_line(index, s, 0));
          end
        end
        if (cycle == setup_cycle) access = env.apb.post(1'b1, REG_INJ_CTRL, inj_ctrl(1'b1, array, 1'b1, 4'hF));
        env.wait_cycles(1);
      end
      while (!access.done) env.wait_cycles(1);
      check(!access.slverr, $sformatf("offsets %0d to %0d: the second arming was answered PSLVERR", first,
                                      first + RearmSlices - 1));
      for (int s = 0; s < NUM_SLICES; s++) begin
        env.wait_op(requests[s][0]);
        check(access.setup_cycle - requests[s][0].first_accept == longint'(offsets[s]),
              $sformatf("offset %0d: APB setup in cycle %0d and REQ valid in cycle %0d", offsets[s],
                        access.setup_cycle, requests[s][0].first_accept));
      end
      settle();
      read_reg(REG_INJ_CTRL, after_first);

      // Next code word of each slice
      for (int s = 0; s < NUM_SLICES; s++) requests[s][1] = rearm_issue(RearmNextPort + s, op, rearm_line(index, s, 1));
      for (int s = 0; s < NUM_SLICES; s++) env.wait_op(requests[s][1]);
      await_pending(array, 1'b1, 4'hF, 4'h0, $sformatf("offsets %0d to %0d: after the requests of line B", first,
                                                       first + RearmSlices - 1));
    endtask

    // Data, one slice of a step: ports 5 and 6 read lines A and B. The
    // outcomes allowed are:
    //   0  second arming first: beat 0 of A double, nothing else
    //   1  first arming on beat 0 of A, second on beat 1 of A
    //   2  first arming on beat 0 of A, PENDING set after COMP, second on
    //      beat 0 of B
    // An offset up to 0 takes effect before the request arrives, so it
    // allows outcome 0 only. COMP follows the beat writes, so a setup phase
    // after it allows outcome 2 only.
    task rearm_data_slice(int index, int slice, int offset, lhn_rn_op writes[2], bit pending, longint setup_cycle,
                          output int outcome, ref int flaws);
      lhn_laddr_t lines[2];
      lhn_rn_op   reads[2];
      bit [31:0]  status;
      bit [31:0]  counts[2];
      bit [31:0]  captures[2][4];
      bit         ok;
      int         allowed_first;
      int         allowed_last;
      foreach (lines[k]) lines[k] = rearm_line(index, slice, k);
      foreach (reads[k]) reads[k] = env.rn[RearmReadPort + k].issue(OP_RD_SHARED, lines[k]);
      foreach (reads[k]) env.wait_op(reads[k]);
      rearm_log(2, status, counts, captures);

      outcome = -1;
      ok      = rearm_status_ok(2, status, counts);
      if (reads[0].rpoison == 2'b01 && reads[1].rpoison == 2'b00 && counts[0] == 0 && counts[1] == 1 && !pending) begin
        outcome = 0;
        ok &= rearm_data_capture_ok(captures[1], slice, lines[0], RearmReadPort, 1'b1);
      end else if (reads[0].rpoison == 2'b10 && reads[1].rpoison == 2'b00 && counts[0] == 1 && counts[1] == 1 &&
                   !pending) begin
        outcome = 1;
        ok &= rearm_data_capture_ok(captures[0], slice, lines[0], RearmReadPort, 1'b0);
        ok &= rearm_data_capture_ok(captures[1], slice, lines[0], RearmReadPort, 1'b1);
      end else if (reads[0].rpoison == 2'b00 && reads[1].rpoison == 2'b01 && counts[0] == 1 && counts[1] == 1 &&
                   pending) begin
        outcome = 2;
        ok &= rearm_data_capture_ok(captures[0], slice, lines[0], RearmReadPort, 1'b0);
        ok &= rearm_data_capture_ok(captures[1], slice, lines[1], RearmReadPort + 1, 1'b1);
      end
      allowed_first = (setup_cycle > writes[0].done_cycle) ? 2 : 0;
      allowed_last  = (offset <= 0) ? 0 : 2;
      ok &= outcome >= allowed_first && outcome <= allowed_last;
      foreach (reads[k]) ok &= rearm_data_ok(reads[k], writes[k].wdata);
      $display("%0s: offset %0d slice %0d: REQ valid %0d, COMP +%0d, PENDING %0d after COMP; poison A %02b B %02b, DATA_CORR %0d, DATA_UNCORR %0d; outcome %0d of %0d to %0d: %0s",
               name, offset, slice, writes[0].first_accept, writes[0].done_cycle - writes[0].first_accept, pending,
               reads[0].rpoison, reads[1].rpoison, counts[0], counts[1], outcome, allowed_first, allowed_last,
               ok ? "as specified" : "NOT AS SPECIFIED");
      if (!ok) flaws++;
    endtask

    // SF or tags, one slice of a step: a READ_ONCE of another line in the
    // set of A and one in the set of B read both sets. The second arming is
    // always made, and its uncorrectable entry is counted once, in the set of
    // A or of B. The pass that counts it can be a later pass of the requests
    // themselves, so the slice takes the location from the log of the
    // requests (found) when the reads do not count it. A corrected entry is
    // counted by every pass that reads its set, and the number of passes is
    // not specified, so corrected errors are checked for presence and
    // capture only. The outcomes allowed are:
    //   0  second arming first: A double, nothing corrected
    //   1  first arming on A, second on a later write of A's own request
    //   2  first arming on A, PENDING set after the request, second on B
    // An offset up to 0 allows outcome 0 only.
    task rearm_ecc_slice(int array, int index, int slice, int offset, lhn_rn_op requests[2], bit pending, int found,
                         ref int unplaced, output int outcome, ref int flaws);
      lhn_laddr_t  lines[4];
      lhn_io_burst reads[2];
      bit [31:0]   status;
      bit [31:0]   counts[2];
      bit [31:0]   captures[2][4];
      bit          ok;
      bit          single;
      int          location;
      foreach (lines[k]) lines[k] = rearm_line(index, slice, k);
      foreach (reads[k]) begin
        reads[k] = env.io.make(1'b0, lhn_addr_of(lines[2 + k]), AXI_BURST_INCR, 5, 1, 1 + k);
        env.io.submit(reads[k]);
      end
      foreach (reads[k]) env.wait_burst(reads[k]);
      rearm_log(array, status, counts, captures);

      ok       = rearm_status_ok(array, status, counts) && counts[1] <= 1 && !(counts[1] == 1 && found >= 0);
      single   = counts[0] != 0;
      location = found;
      if (single) ok &= rearm_capture_ok(array, captures[0], slice, lines[0], 1'b0);
      if (counts[1] == 1) begin
        location = -2;
        if (rearm_capture_ok(array, captures[1], slice, lines[0], 1'b1)) location = 0;
        if (rearm_capture_ok(array, captures[1], slice, lines[1], 1'b1)) location = 1;
      end else if (found < 0) begin
        location = (unplaced > 0) ? -1 : -3;
        if (unplaced > 0) unplaced--;
      end
      outcome = -1;
      if (!single && (location == 0 || location == -1)) outcome = 0;
      if (single && (location == 0 || (location == -1 && !pending))) outcome = 1;
      if (single && (location == 1 || location == -1) && pending) outcome = 2;
      ok &= outcome >= 0 && (offset > 0 || outcome == 0);
      $display("%0s: offset %0d slice %0d: REQ valid %0d, done +%0d, PENDING %0d after it; read of the sets: %0s_CORR %0d (%0s), %0s_UNCORR %0d, uncorrectable entry %0s; outcome %0d: %0s",
               name, offset, slice, requests[0].first_accept, requests[0].done_cycle - requests[0].first_accept,
               pending, (array == 0) ? "SF" : "TAG", counts[0], single ? "set of A" : "none",
               (array == 0) ? "SF" : "TAG", counts[1],
               (location == 0) ? "in the set of A" : (location == 1) ? "in the set of B" :
               (location == -1) ? "counted by the requests" : (location == -2) ? "outside both sets" : "not found",
               outcome, ok ? "as specified" : "NOT AS SPECIFIED");
      if (!ok) flaws++;

      // A dirty line whose tag is uncorrectable is lost, and no later step
      // uses its set. The SF entries written by the evictions are invalid.
      if (array == 1 && outcome >= 0) env.ref_home.slc_lost(lines[(outcome == 2) ? 1 : 0]);
    endtask

    // Uncorrectable entries counted by the requests of an SF or tag step.
    // The capture places one of them in its slice and set, and the others
    // (unplaced) are given to the first slices whose reads count none.
    task rearm_found(int array, int index, int first, output int found[NUM_SLICES], output int unplaced, ref int flaws);
      bit [31:0] status;
      bit [31:0] counts[2];
      bit [31:0] captures[2][4];
      bit        ok;
      rearm_log(array, status, counts, captures);
      ok       = rearm_status_ok(array, status, counts);
      unplaced = int'(counts[1]);
      foreach (found[s]) found[s] = -1;
      if (counts[0] != 0) begin
        ok &= rearm_capture_ok(array, captures[0], int'(captures[0][2][17:16]),
                               rearm_line(index, int'(captures[0][2][17:16]), 0), 1'b0);
      end
      if (counts[1] != 0) begin
        int s;
        s  = int'(captures[1][2][17:16]);
        ok = ok && (rearm_capture_ok(array, captures[1], s, rearm_line(index, s, 0), 1'b1) ||
                    rearm_capture_ok(array, captures[1], s, rearm_line(index, s, 1), 1'b1));
        found[s] = rearm_capture_ok(array, captures[1], s, rearm_line(index, s, 0), 1'b1) ? 0 : 1;
        unplaced--;
      end
      $display("%0s: offsets %0d to %0d: the requests counted %0d corrected and %0d uncorrectable entries%0s", name,
               first, first + RearmSlices - 1, counts[0], counts[1], ok ? "" : ", NOT AS SPECIFIED");
      if (!ok) flaws++;
    endtask

    // Steps of four offsets up to last_offset. The outcome of each offset
    // must be allowed, and the last step must reach past the first arming's
    // injection in every slice.
    task rearm_sweep(int array, int last_offset);
      int tally[3];
      int flaws;
      int index;
      int outcome;
      int reached;
      flaws = 0;
      index = 0;
      tally = '{0, 0, 0};

      // Lines that the SF steps evict, held by the ports that evict them
      if (array == 0) begin
        lhn_rn_op reads[$];
        for (int step = 0; step <= (last_offset - RearmFirstOffset) / RearmSlices; step++) begin
          for (int s = 0; s < NUM_SLICES; s++) begin
            reads.push_back(env.rn[RearmRequestPort + s].issue(OP_RD_SHARED, rearm_line(step, s, 0)));
            reads.push_back(env.rn[RearmNextPort + s].issue(OP_RD_SHARED, rearm_line(step, s, 1)));
          end
        end
        foreach (reads[k]) env.wait_op(reads[k]);
        settle();
      end

      for (int first = RearmFirstOffset; first <= last_offset; first += RearmSlices) begin
        lhn_rn_op  requests[NUM_SLICES][2];
        bit [31:0] after_first;
        longint    setup_cycle;
        int        found[NUM_SLICES];
        int        unplaced;
        rearm_requests(array, index, first, requests, after_first, setup_cycle);
        check(after_first == inj_status(array, 1'b1, 4'hF, after_first[11:8]),
              $sformatf("offsets %0d to %0d: INJ_CTRL reads %08h after the requests of line A", first,
                        first + RearmSlices - 1, after_first));
        if (array != 2) rearm_found(array, index, first, found, unplaced, flaws);
        reached = 0;
        for (int s = 0; s < NUM_SLICES; s++) begin
          if (array == 2) begin
            rearm_data_slice(index, s, first + s, requests[s], after_first[8 + s], setup_cycle, outcome, flaws);
          end else begin
            rearm_ecc_slice(array, index, s, first + s, requests[s], after_first[8 + s], found[s], unplaced, outcome,
                            flaws);
          end
          if (outcome >= 0) tally[outcome]++;
          if (outcome == 2) reached++;
        end
        if (array != 2) begin
          check(unplaced == 0, $sformatf("offsets %0d to %0d: %0d uncorrectable entries counted by the requests belong to no slice",
                                         first, first + RearmSlices - 1, unplaced));
        end
        index++;
      end
      $display("%0s: offsets %0d to %0d: %0d second arming first, %0d both in the first request, %0d second on the next request, %0d not as specified",
               name, RearmFirstOffset, last_offset, tally[0], tally[1], tally[2], flaws);
      check(reached == NUM_SLICES, $sformatf("the last step reached past the first injection in %0d slices", reached));
      check(flaws == 0, $sformatf("%0d offsets or steps of the second arming not as specified", flaws));
      if (array != 2) reset_after_fatal(ecc_class(array, 1'b1));
    endtask

    task inj_rearm_sf();
      rearm_sweep(0, 29);
    endtask

    task inj_rearm_tag();
      rearm_sweep(1, 41);
    endtask

    task inj_rearm_data();
      rearm_sweep(2, 45);
    endtask

    // -------------------------------------------------------------------------
    // Interrupt
    // -------------------------------------------------------------------------

    // hn_irq follows a register write by exactly one cycle: the write takes
    // effect at the edge that ends its access phase, and the flop of hn_irq
    // takes the new level at the next edge
    task write_irq(bit [APB_ADDR_WIDTH-1:0] addr, bit [31:0] value, bit old_level, bit new_level, string what);
      write_reg(addr, value);
      env.wait_cycles(1);
      check(env.apb.vif.irq === old_level, $sformatf("%0s: hn_irq is %b one cycle after the write, expected %b", what,
                                                  env.apb.vif.irq, old_level));
      env.wait_cycles(1);
      check(env.apb.vif.irq === new_level, $sformatf("%0s: hn_irq is %b two cycles after the write, expected %b", what,
                                                 env.apb.vif.irq, new_level));
    endtask

    // One event of a class, on lines of its own
    task raise_class(int cls, int index);
      lhn_laddr_t line;
      lhn_laddr_t other;
      lhn_req_t   req;
      lhn_rn_op   o;
      bit         double_bit;
      line       = inject_line(index, 1, 0);
      other      = inject_line(index, 1, 1);
      double_bit = cls inside {int'(ERR_SF_UNCORR), int'(ERR_TAG_UNCORR), int'(ERR_DATA_UNCORR)};
      case (cls)
        int'(ERR_SF_CORR), int'(ERR_SF_UNCORR): begin
          inject(0, double_bit, 1);
          do_op(4, OP_RD_SHARED, line);
          expect_injected();
          if (double_bit) env.ref_home.sf_lost(line);
          do_op(5, OP_RD_SHARED, other);
        end
        int'(ERR_TAG_CORR), int'(ERR_TAG_UNCORR): begin
          do_op(1, OP_RD_SHARED, line);
          settle();
          inject(1, double_bit, 1);
          case_row("E2", 1, OP_WB_CLEAN, line);
          expect_injected();
          if (double_bit) env.ref_home.slc_lost(line);
          do_op(4, OP_RD_SHARED, line);
        end
        int'(ERR_DATA_CORR), int'(ERR_DATA_UNCORR): begin
          do_op(1, OP_RD_UNIQUE, line);
          store(1, line);
          settle();
          inject(2, double_bit, 1);
          case_row("E1", 1, OP_WB_DIRTY, line);
          expect_injected();
          if (double_bit) env.ref_home.poison_home(env.ref_home.get_line(line), 8'h01);
          do_op(4, OP_RD_SHARED, line);
        end
        int'(ERR_MEM_READ): begin
          env.mem[1].fail_reads(line, 1, AXI_RESP_SLVERR);
          do_op(4, OP_RD_SHARED, line);
        end
        int'(ERR_MEM_WRITE): begin
          setup(line, "SLC_DIRTY");
          env.mem[1].wr_err_resp[line] = AXI_RESP_SLVERR;
          push_to_memory(line, cls, index);
          settle();
          env.mem[1].wr_err_resp.delete(line);
        end
        int'(ERR_POISON_WR): begin
          o = env.rn[4].issue_write(line, 1'b1, rng.line(), '1);
          o.wpoison = 2'b01;
          env.wait_op(o);
          push_to_memory(line, cls, index);
        end
        int'(ERR_PROTOCOL): begin
          req        = '0;
          req.addr   = lhn_addr_of(line);
          req.opcode = lhn_opcode_e'(4'hA);
          req.txn_id = 6'd52;
          o = env.rn[3].issue_raw(req, 1'b1);
          env.wait_op(o);
          check(o.got_error, "an illegal opcode was not answered ERROR");
        end
        default: maint(MAINT_CLEAN, line, line);
      endcase

      // Evictions of the lines log the same class at most, since a corrected
      // SF way is written clean by its line's eviction. A lost line stays
      // with its holder until the reset.
      if (!(cls inside {int'(ERR_SF_UNCORR), int'(ERR_TAG_UNCORR)})) begin
        release_line(line);
        release_line(other);
      end
      settle();
    endtask

    // Every enable bit and the master enable against one status bit set
    task irq_enables(int cls, bit [31:0] status);
      bit [31:0] values[$];
      bit [31:0] irq_status;
      bit [31:0] enable;
      bit        level;
      bit        expected;
      values = '{32'h0, StatusMask, StatusMask & ~(32'(1) << cls), 32'hFFFF_FFFF};
      for (int bit_index = 0; bit_index < StatusBits; bit_index++) values.push_back(32'(1) << bit_index);
      for (int ctrl = 1; ctrl >= 0; ctrl--) begin
        level = env.apb.vif.irq === 1'b1;
        expected = ctrl != 0 && (status & IrqEnableReset) != 0;
        write_irq(REG_CTRL, 32'(ctrl), level, expected, $sformatf("class %0d, CTRL %0d", cls, ctrl));
        level = expected;
        foreach (values[k]) begin
          expected = ctrl != 0 && (status & values[k]) != 0;
          write_irq(REG_IRQ_ENABLE, values[k], level, expected,
                    $sformatf("class %0d, CTRL %0d, IRQ_ENABLE %08h", cls, ctrl, values[k]));
          level = expected;
          read_reg(REG_IRQ_ENABLE, enable);
          check(enable == (values[k] & StatusMask), $sformatf("IRQ_ENABLE reads %08h after a write of %08h", enable,
                                                              values[k]));
          read_reg(REG_IRQ_STATUS, irq_status);
          check(irq_status == (status & values[k] & StatusMask),
                $sformatf("class %0d: IRQ_STATUS %08h with ERR_STATUS %08h and IRQ_ENABLE %08h", cls, irq_status,
                          status, values[k]));
        end
        write_irq(REG_IRQ_ENABLE, IrqEnableReset, level, ctrl != 0 && (status & IrqEnableReset) != 0,
                  $sformatf("class %0d, CTRL %0d, IRQ_ENABLE back to reset", cls, ctrl));
      end
      write_irq(REG_CTRL, 32'h1, 1'b0, (status & IrqEnableReset) != 0, $sformatf("class %0d, CTRL back to 1", cls));
    endtask

    // Each status bit alone: its interrupt with the reset enables, every
    // enable, then W1C writes that leave it and the one that clears it
    task irq_class(int cls, int index);
      bit [31:0] status;
      bit [31:0] info;
      bit [31:0] count;
      bit        fatal;
      fatal = cls inside {int'(ERR_SF_UNCORR), int'(ERR_TAG_UNCORR)};
      expect_reg(REG_ERR_STATUS, 32'h0);
      expect_reg(REG_IRQ_ENABLE, IrqEnableReset);
      expect_reg(REG_CTRL, 32'h1);
      check(env.apb.vif.irq === 1'b0, $sformatf("class %0d: hn_irq high before its event", cls));

      raise_class(cls, index);
      read_reg(REG_ERR_STATUS, status);
      check(status == (32'(1) << cls), $sformatf("class %0d: ERR_STATUS %08h after its event", cls, status));
      expect_reg(REG_IRQ_STATUS, status & IrqEnableReset);
      check(env.apb.vif.irq === ((status & IrqEnableReset) != 0),
            $sformatf("class %0d: hn_irq is %b with the reset enables", cls, env.apb.vif.irq));
      irq_enables(cls, status);

      // W1C: zero, and ones in every other bit, leave the bit set
      write_irq(REG_IRQ_ENABLE, 32'(1) << cls, (status & IrqEnableReset) != 0, 1'b1,
                $sformatf("class %0d enabled alone", cls));
      write_irq(REG_ERR_STATUS, 32'h0, 1'b1, 1'b1, $sformatf("class %0d, W1C of zero", cls));
      write_irq(REG_ERR_STATUS, ~(32'(1) << cls), 1'b1, 1'b1, $sformatf("class %0d, W1C of the other bits", cls));
      expect_reg(REG_ERR_STATUS, 32'(1) << cls);
      write_irq(REG_ERR_STATUS, 32'(1) << cls, 1'b1, 1'b0, $sformatf("class %0d, W1C of its bit", cls));
      expect_reg(REG_ERR_STATUS, 32'h0);
      expect_reg(REG_IRQ_STATUS, 32'h0);
      if (cls != MaintDoneBit) begin
        read_reg(capture(cls, REG_CAPTURE_INFO), info);
        check(info[31] == 1'b0, $sformatf("class %0d: CAPTURE_INFO %08h stays valid after the W1C", cls, info));
        read_reg(err_count(cls), count);
        check(count > 0, $sformatf("class %0d: ERR_COUNT is zero after its event", cls));
        write_reg(err_count(cls), 32'h0);
      end
      write_irq(REG_IRQ_ENABLE, IrqEnableReset, 1'b0, 1'b0, $sformatf("class %0d, enables back to reset", cls));
      $display("reg_irq: class %0d at cycle %0d", cls, lhn_clock::now);
      if (fatal) reset_after_fatal(cls);
    endtask

    task reg_irq();
      int order[StatusBits] = '{0, 2, 4, 5, 6, 7, 8, 9, 10, 1, 3};
      foreach (order[k]) irq_class(order[k], k);
    endtask
