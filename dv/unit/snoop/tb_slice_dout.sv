// -----------------------------------------------------------------------------
// tb_slice_dout.sv
// Data out merge testbench, forward pass-through and fairness
// -----------------------------------------------------------------------------

// Loop integers and records index arrays and fields narrower than themselves
/* verilator lint_off UNUSEDSIGNAL */

module tb_slice_dout;
  import lhn_pkg::*;

  localparam int unsigned Sources = 4;
  localparam int unsigned FwdLatency = 2;
  localparam int unsigned WatchdogCycles = 1000;

  // ---------------------------------------------------------------------------
  // Clock, reset and settings
  // ---------------------------------------------------------------------------

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  int unsigned seed;
  int unsigned beats_total;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("beats=%d", beats_total)) beats_total = 20000;
  end

  logic [63:0] rng_q;

  function automatic logic [31:0] rand32();
    rng_q ^= rng_q << 13;
    rng_q ^= rng_q >> 7;
    rng_q ^= rng_q << 17;
    return rng_q[47:16];
  endfunction

  function automatic int unsigned below(input int unsigned limit);
    return (limit == 0) ? 0 : (rand32() % limit);
  endfunction

  function automatic bit chance(input int unsigned percent);
    return below(100) < percent;
  endfunction

  // ---------------------------------------------------------------------------
  // Design under test
  // ---------------------------------------------------------------------------

  logic                       in_valid       [Sources];
  lhn_dat_t                   in_beat        [Sources];
  logic                       in_ready       [Sources];
  logic                       dout_fab_valid;
  lhn_dat_t                   dout_fab;
  logic                       fab_dout_ready;
  logic                       da_done_valid;
  logic     [ENTRY_WIDTH-1:0] da_done_entry;

  lhn_slice_dout u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .fwd_dout_valid        (in_valid[0]),
      .fwd_dout              (in_beat[0]),
      .dout_fwd_ready        (in_ready[0]),
      .da_dout_valid         (in_valid[1]),
      .da_dout               (in_beat[1]),
      .dout_da_ready         (in_ready[1]),
      .dout_trk_da_done_valid(da_done_valid),
      .dout_trk_da_done_entry(da_done_entry),
      .mem_dout_valid        (in_valid[2]),
      .mem_dout              (in_beat[2]),
      .dout_mem_ready        (in_ready[2]),
      .trk_dout_valid        (in_valid[3]),
      .trk_dout              (in_beat[3]),
      .dout_trk_ready        (in_ready[3]),
      .dout_fab_valid        (dout_fab_valid),
      .dout_fab              (dout_fab),
      .fab_dout_ready        (fab_dout_ready)
  );

  // ---------------------------------------------------------------------------
  // Sources: lines of two beats, each source on its own entries
  // ---------------------------------------------------------------------------

  lhn_dat_t        sent          [Sources] [ $];
  longint unsigned sent_at       [Sources] [ $];
  lhn_dat_t        plan          [Sources] [ $];
  int unsigned     line_port     [Sources] [16];
  int unsigned     next_line     [Sources];
  int unsigned     taken         [Sources];
  int unsigned     source_pct    [Sources];
  int unsigned     ready_pct;
  longint unsigned cycle;
  longint unsigned last_progress;
  int unsigned     errors;
  int unsigned     delivered;
  int unsigned     fwd_late;
  int unsigned     fwd_checked;
  bit              fwd_timing;

  task automatic fail(input string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  function automatic lhn_dat_t line_beat(input int source, input int line, input int beat_index);
    lhn_dat_t beat;
    beat.opcode   = (source == 0) ? DAT_FWD : DAT_READ;
    beat.htid     = {2'd0, 2'(source), 4'(next_line[source] % 16)};
    beat.tgt_port = PORT_ID_WIDTH'(line_port[source][line%16]);
    beat.txn_id   = {2'(source), 4'(line % 16)};
    beat.state    = CS_S;
    beat.beat     = 1'(beat_index);
    beat.poison   = 1'(below(2));
    beat.resp_err = 1'b0;
    beat.be       = BE_WIDTH'(rand32());
    for (int index = 0; index < DATA_WIDTH / 32; index++) begin
      beat.data[index*32+:32] = rand32();
    end
    return beat;
  endfunction

  // The data array may interleave two lines of one HTID, as for two READ_ONCE
  // lines of a reused entry, so its plan sometimes holds two lines
  function automatic void plan_lines(input int source);
    int first;
    int lines;
    first = int'(next_line[source]);
    lines = ((source == 1) && chance(50)) ? 2 : 1;
    for (int line = first; line < first + lines; line++) begin
      line_port[source][line%16] = below(NUM_PORTS);
    end
    for (int beat_index = 0; beat_index < BEATS_PER_LINE; beat_index++) begin
      for (int line = first; line < first + lines; line++) begin
        plan[source].push_back(line_beat(source, line, beat_index));
      end
    end
    next_line[source] += lines;
  endfunction

  function automatic lhn_dat_t make_beat(input int source);
    if (plan[source].size() == 0) plan_lines(source);
    return plan[source].pop_front();
  endfunction

  // Handshakes are sampled at the falling edge, where every input and output has settled
  logic                          taken_sample      [Sources];
  lhn_dat_t                      beat_sample       [Sources];
  logic                          out_taken_sample;
  lhn_dat_t                      out_beat_sample;
  logic                          done_sample;
  logic        [ENTRY_WIDTH-1:0] done_entry_sample;
  logic                          done_due;
  logic        [ENTRY_WIDTH-1:0] done_due_entry;
  int unsigned                   done_seen;

  task automatic step();
    @(negedge clk);
    for (int source = 0; source < Sources; source++) begin
      taken_sample[source] = in_valid[source] && in_ready[source];
      beat_sample[source]  = in_beat[source];
    end
    out_taken_sample  = dout_fab_valid && fab_dout_ready;
    out_beat_sample   = dout_fab;
    done_sample       = da_done_valid;
    done_entry_sample = da_done_entry;

    // Every last beat taken from the data array names its entry in the next cycle
    if (done_sample !== done_due) begin
      fail($sformatf("direct read done %0b, expected %0b", done_sample, done_due));
    end else if (done_sample && (done_entry_sample !== done_due_entry)) begin
      fail($sformatf(
           "direct read done for entry %0d, expected %0d", done_entry_sample, done_due_entry));
    end
    if (done_sample) done_seen++;
    done_due       = taken_sample[1] && beat_sample[1].beat;
    done_due_entry = beat_sample[1].htid[ENTRY_WIDTH-1:0];

    // Inputs change a little after the edge, away from the sampling of the bound checker
    @(posedge clk);
    #1;
    cycle++;

    for (int source = 0; source < Sources; source++) begin
      if (taken_sample[source]) begin
        sent[source].push_back(beat_sample[source]);
        sent_at[source].push_back(cycle);
        taken[source]++;
      end
    end
    if (out_taken_sample) begin
      int source;
      source = int'(out_beat_sample.htid[5:4]);
      if (sent[source].size() == 0) begin
        fail($sformatf("beat from source %0d that never sent one", source));
      end else begin
        lhn_dat_t        want;
        longint unsigned when;
        want = sent[source].pop_front();
        when = sent_at[source].pop_front();
        if (out_beat_sample !== want)
          fail($sformatf("source %0d beat changed or out of order", source));
        if ((source == 0) && fwd_timing) begin
          fwd_checked++;
          if (cycle - when > 64'(FwdLatency)) begin
            fwd_late++;
            fail($sformatf("forwarded beat took %0d cycles", cycle - when));
          end
        end
      end
      delivered++;
      last_progress = cycle;
    end

    // A beat stays offered until taken
    fab_dout_ready <= chance(ready_pct);
    for (int source = 0; source < Sources; source++) begin
      if (!in_valid[source] || taken_sample[source]) begin
        if (chance(source_pct[source])) begin
          in_valid[source] <= 1'b1;
          in_beat[source]  <= make_beat(source);
        end else begin
          in_valid[source] <= 1'b0;
        end
      end
    end

    if (cycle > last_progress + 64'(WatchdogCycles)) begin
      fail("watchdog: no beat delivered");
      $fatal(1, "TEST FAILED");
    end
  endtask

  task automatic drain();
    for (int source = 0; source < Sources; source++) source_pct[source] = 0;
    ready_pct = 100;
    repeat (20) step();
    for (int source = 0; source < Sources; source++) begin
      if (sent[source].size() != 0) fail($sformatf("source %0d has beats that never left", source));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------

  initial begin
    rng_q          = 64'h2545_F491_4F6C_DD1D ^ 64'(seed);
    rst_n          = 1'b0;
    fab_dout_ready = 1'b0;
    cycle          = 0;
    last_progress  = 0;
    errors         = 0;
    delivered      = 0;
    fwd_late       = 0;
    fwd_checked    = 0;
    fwd_timing     = 1'b0;
    done_due       = 1'b0;
    done_due_entry = '0;
    done_seen      = 0;
    for (int source = 0; source < Sources; source++) begin
      in_valid[source] = 1'b0;
      in_beat[source]  = '0;
      plan[source].delete();
      next_line[source]  = 0;
      taken[source]      = 0;
      source_pct[source] = 0;
    end
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Forwards alone with the fabric ready: two cycles each
    fwd_timing    = 1'b1;
    ready_pct     = 100;
    source_pct[0] = 100;
    repeat (200) step();
    drain();
    fwd_timing = 1'b0;
    if (fwd_checked == 0) fail("no forwarded beat timed");

    // Every source saturated, the fabric always ready: equal shares
    for (int source = 0; source < Sources; source++) begin
      source_pct[source] = 100;
      taken[source]      = 0;
    end
    repeat (400) step();
    for (int source = 1; source < Sources; source++) begin
      if ((taken[source] > taken[0] + 2) || (taken[0] > taken[source] + 2)) begin
        fail($sformatf(
             "source %0d took %0d beats against %0d for source 0", source, taken[source], taken[0]
             ));
      end
    end
    drain();

    // Random offers and back-pressure
    ready_pct = 60;
    while (delivered < beats_total) begin
      for (int source = 0; source < Sources; source++) source_pct[source] = 10 + below(60);
      repeat (50) step();
    end
    drain();

    if (done_seen == 0) fail("no direct read done seen");
    $display("tb_slice_dout: %0d beats delivered, %0d forwards timed, %0d read dones", delivered,
             fwd_checked, done_seen);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
  end

endmodule
