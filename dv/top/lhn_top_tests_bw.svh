// -----------------------------------------------------------------------------
// lhn_top_tests_bw.svh
// Throughput and retry tests under load
// -----------------------------------------------------------------------------

    // -------------------------------------------------------------------------
    // Load probe
    // -------------------------------------------------------------------------

    // Window of the probe's averages, in cycles of lhn_clock::now
    longint probe_start;
    longint probe_end;
    longint probe_cycles;

    // DAT out beats by the slice in their htid, and RETRY and CRD_GRANT by
    // the slice and class they name, within the window and over the run
    longint probe_beats[NUM_SLICES];
    longint probe_requests[NUM_SLICES];
    longint probe_retries[NUM_SLICES][2];
    longint probe_grants[NUM_SLICES][2];
    longint run_retries[NUM_SLICES][2];
    longint run_grants[NUM_SLICES][2];

    // Retried requests not yet granted, by slice and class, from the RETRY
    // and CRD_GRANT seen at the ports: the most at once in the window and
    // the longest run of window cycles in which some were waiting
    longint wait_run[NUM_SLICES][2];
    longint wait_longest[NUM_SLICES][2];
    longint wait_most[NUM_SLICES][2];

    // Memory reads from AR accepted to last R beat accepted, with their sum,
    // least and most over the window's cycles, and ARs accepted in the run
    longint mem_ars[NUM_SLICES];
    int     mem_reads[NUM_SLICES];
    longint mem_reads_sum[NUM_SLICES];
    int     mem_reads_least[NUM_SLICES];
    int     mem_reads_most[NUM_SLICES];

    function void probe_reset(longint start, longint cycles);
      probe_start  = start;
      probe_end    = start + cycles;
      probe_cycles = 0;
      foreach (probe_beats[s]) begin
        probe_beats[s]     = 0;
        probe_requests[s]  = 0;
        mem_reads_sum[s]   = 0;
        mem_reads_least[s] = 1 << 30;
        mem_reads_most[s]  = 0;
        foreach (probe_retries[s][c]) begin
          probe_retries[s][c] = 0;
          probe_grants[s][c]  = 0;
          wait_run[s][c]      = 0;
          wait_longest[s][c]  = 0;
          wait_most[s][c]     = 0;
        end
      end
    endfunction

    function void probe_sample();
      bit in_window;
      in_window = lhn_clock::now >= probe_start && lhn_clock::now < probe_end;
      if (in_window) probe_cycles++;

      // REQ, RSP out and DAT out at the requester ports
      foreach (env.mon.rn[p]) begin
        virtual lhn_rn_if vif;
        vif = env.mon.rn[p];
        if (in_window && vif.rn_hn_req_valid === 1'b1) probe_requests[int'(slice_of(vif.rn_hn_req.addr))]++;
        if (vif.hn_rn_rsp_valid === 1'b1 && vif.rn_hn_rsp_ready === 1'b1) begin
          lhn_rspo_t rsp;
          int        s;
          int        c;
          rsp = vif.hn_rn_rsp;
          s   = int'(rsp.slice);
          c   = int'(rsp.retry_class);
          if (rsp.opcode == RSPO_RETRY) begin
            run_retries[s][c]++;
            if (in_window) probe_retries[s][c]++;
          end
          if (rsp.opcode == RSPO_CRD_GRANT) begin
            run_grants[s][c]++;
            if (in_window) probe_grants[s][c]++;
          end
        end
        if (in_window && vif.hn_rn_dat_valid === 1'b1 && vif.rn_hn_dat_ready === 1'b1) begin
          lhn_dat_t beat;
          beat = vif.hn_rn_dat;
          probe_beats[int'(beat.htid[HTID_WIDTH-1-:SLICE_ID_WIDTH])]++;
        end
      end

      // Retried requests waiting for their grants at the end of the cycle
      if (in_window) begin
        foreach (wait_run[s, c]) begin
          longint waiting;
          waiting = run_retries[s][c] - run_grants[s][c];
          if (waiting > wait_most[s][c]) wait_most[s][c] = waiting;
          wait_run[s][c] = (waiting > 0) ? wait_run[s][c] + 1 : 0;
          if (wait_run[s][c] > wait_longest[s][c]) wait_longest[s][c] = wait_run[s][c];
        end
      end

      // Memory masters, counted as they stand at the start of the cycle
      foreach (env.mem[s]) begin
        virtual lhn_axi_if vif;
        vif = env.mem[s].vif;
        if (in_window) begin
          mem_reads_sum[s] += longint'(mem_reads[s]);
          if (mem_reads[s] < mem_reads_least[s]) mem_reads_least[s] = mem_reads[s];
          if (mem_reads[s] > mem_reads_most[s]) mem_reads_most[s] = mem_reads[s];
        end
        if (vif.ar_valid === 1'b1 && vif.ar_ready === 1'b1) begin
          mem_reads[s]++;
          mem_ars[s]++;
        end
        if (vif.r_valid === 1'b1 && vif.r_ready === 1'b1 && vif.r.last === 1'b1) mem_reads[s]--;
      end
    endfunction

    task probe_run();
      foreach (mem_reads[s]) begin
        mem_reads[s] = 0;
        mem_ars[s]   = 0;
      end
      forever begin
        env.wait_cycles(1);
        probe_sample();
      end
    endtask

    function real mem_reads_mean(int slice);
      return (probe_cycles > 0) ? real'(mem_reads_sum[slice]) / real'(probe_cycles) : 0.0;
    endfunction

    // One line per slice, then the run's totals
    function void probe_report(string tname);
      longint retries;
      longint grants;
      $display("%0s: window of %0d cycles from cycle %0d", tname, probe_cycles, probe_start);
      foreach (probe_beats[s]) begin
        string text;
        text = $sformatf("%0s slice %0d: %0.2f DAT out beats per cycle", tname, s,
                         (probe_cycles > 0) ? real'(probe_beats[s]) / real'(probe_cycles) : 0.0);
        text = {text, $sformatf(", %0.2f REQ in",
                                (probe_cycles > 0) ? real'(probe_requests[s]) / real'(probe_cycles) : 0.0)};
        text = {text, $sformatf(", RETRY general %0d evict %0d", probe_retries[s][CLASS_GENERAL],
                                probe_retries[s][CLASS_EVICT])};
        text = {text, $sformatf(", CRD_GRANT general %0d evict %0d", probe_grants[s][CLASS_GENERAL],
                                probe_grants[s][CLASS_EVICT])};
        text = {text, $sformatf(", memory reads in flight mean %0.1f least %0d most %0d", mem_reads_mean(s),
                                mem_reads_least[s], mem_reads_most[s])};
        $display("%0s", text);
      end
      retries = 0;
      grants  = 0;
      foreach (run_retries[s, c]) begin
        retries += run_retries[s][c];
        grants  += run_grants[s][c];
      end
      $display("%0s run: %0d RETRY and %0d CRD_GRANT sent", tname, retries, grants);
    endfunction

    // Requests a requester keeps outstanding, 16 unless +depth= says otherwise
    function int load_depth();
      int depth;
      if (!$value$plusargs("depth=%d", depth)) depth = 16;
      if (depth < 1 || depth > int'(NUM_TXN_IDS)) begin
        fail($sformatf("+depth=%0d is outside 1 to %0d", depth, NUM_TXN_IDS));
        depth = 16;
      end
      return depth;
    endfunction

    // -------------------------------------------------------------------------
    // SLC-hit throughput
    // -------------------------------------------------------------------------

    // Every requester reads lines of its own held by the SLC, evicting each
    // after its data, with DAT out ready 90% of cycles. Each requester holds
    // half as many lines again as its depth, and above 64 lines the sets
    // repeat with new tags.
    task bw_slc_hit();
      lhn_laddr_t own[NUM_REQ_PORTS][$];
      longint     start_beats;
      longint     window;
      int         depth;
      int         lines_per_port;
      int         batch;
      string      tname;
      depth          = load_depth();
      lines_per_port = depth * 3 / 2;
      batch          = (depth >= 16) ? depth / 16 : 1;
      tname          = (depth == 16) ? "bw_slc_hit" : $sformatf("bw_slc_hit_d%0d", depth);
      foreach (own[p]) begin
        for (int i = 0; i < lines_per_port; i++) begin
          own[p].push_back(lhn_make_line((p + i) % NUM_SLICES, 14'(p * 64 + i % 64), 28'h0700 + 28'(i)));
        end
      end

      // Fill the SLC clean, every port in parallel, batch lines at a time
      for (int first = 0; first < lines_per_port; first += batch) begin
        lhn_rn_op ops[$];
        foreach (own[p]) begin
          for (int i = first; i < first + batch && i < lines_per_port; i++) begin
            ops.push_back(env.rn[p].issue(OP_RD_SHARED, own[p][i]));
          end
        end
        foreach (ops[k]) env.wait_op(ops[k]);
        ops.delete();
        foreach (own[p]) begin
          for (int i = first; i < first + batch && i < lines_per_port; i++) begin
            ops.push_back(env.rn[p].issue(OP_WB_CLEAN, own[p][i]));
          end
        end
        foreach (ops[k]) env.wait_op(ops[k]);
      end
      env.quiesce();

      window = 4000;
      probe_reset(lhn_clock::now + 1000, window);
      fork
        probe_run();
      join_none
      for (longint cycle = 0; cycle < 1000 + window; cycle++) begin
        if (cycle == 1000) start_beats = env.mon.dato_total;
        foreach (own[p]) begin
          for (int i = 0; i < own[p].size(); i++) begin
            lhn_laddr_t line;
            line = own[p][i];
            if (env.rn[p].by_line.exists(line)) continue;
            if (env.rn[p].state_of(line) != CS_I) void'(env.rn[p].issue(OP_EVICT, line));
            else if (env.rn[p].outstanding() < depth) void'(env.rn[p].issue(OP_RD_SHARED, line));
          end
        end
        env.wait_cycles(1);
      end
      probe_report(tname);
      target(tname, real'(env.mon.dato_total - start_beats) / real'(window), 3.2, 1'b1);
    endtask

    // -------------------------------------------------------------------------
    // Memory streaming
    // -------------------------------------------------------------------------

    // Line n of port p's stream, in a region of its own. Consecutive lines
    // fold to every slice in turn, and each port starts at its own SF set.
    function lhn_laddr_t stream_line(int port, longint n);
      return ((lhn_laddr_t'(port) + 1) << 24) + lhn_laddr_t'(port * 131) + lhn_laddr_t'(n);
    endfunction

    // Without +own_lines, every requester reads lines that no cache holds in
    // sequence, keeping depth reads outstanding, and evicts each with EVICT
    // once its read has ended. The memory answers every read 72 cycles
    // (150 ns) after its AR. The window of 4,000 cycles begins 2,000 cycles
    // after the first request, and each slice must keep at least 36 memory
    // reads in flight on average in it.
    //
    // With +own_lines=n, every requester owns n lines at random addresses,
    // a quarter of them in each slice and none shared with another
    // requester. In every cycle it picks two of them at random, sends EVICT
    // for one held in E and RD_SHARED for one not held while fewer than
    // depth of its RD_SHARED are outstanding, and its resends wait behind
    // its earlier new requests. The memory answers every read 70 to 74
    // cycles after its AR. Every ready is high. The window of 2,500 cycles
    // begins 800 cycles after the first request. Each slice must keep at
    // least 24.6 memory reads in flight on average, and DAT out must carry
    // at least 2.66 beats per cycle in all. A slice passes a streamed line
    // three times at one pass per cycle, so 8/3 beats per cycle is the
    // ceiling, and the floor is that figure rounded down to two decimals
    // because the window's edges cut lines.
    //
    // +warmup=n starts the window n cycles after the first request. At depth
    // 64 every requester sends 64 of its 80 lines as reads at once, and the
    // mix of reads and EVICTs then swings for about 4,000 cycles before it
    // settles, so the window of the stated 800 cycles measures that swing.
    //
    // A class in retry must leave it once its waiting requests have been
    // granted. The requests of a class waiting for their grants are its
    // RETRY less its CRD_GRANT seen at the ports. Every slice and class must
    // have a cycle with none waiting in every span of 500 cycles of the
    // window, that is, no run of 500 or more window cycles with some
    // waiting. At 72 cycles a read, 500 cycles are about seven turns of an
    // entry, ample for a class that drains.
    task bw_mem_stream();
      int depth;
      int own_lines;
      depth = load_depth();
      if ($value$plusargs("own_lines=%d", own_lines)) bw_mem_random(depth, own_lines);
      else bw_mem_sequential(depth);
    endtask

    task bw_mem_sequential(int depth);
      lhn_rn_op   reads[NUM_REQ_PORTS][$];
      lhn_laddr_t held[NUM_REQ_PORTS][$];
      longint     next[NUM_REQ_PORTS];
      longint     warmup;
      longint     window;
      longint     start_beats;
      warmup = 2000;
      window = 4000;
      probe_reset(lhn_clock::now + warmup, window);
      fork
        probe_run();
      join_none
      foreach (next[p]) next[p] = 0;
      for (longint cycle = 0; cycle < warmup + window; cycle++) begin
        if (cycle == warmup) start_beats = env.mon.dato_total;
        foreach (reads[p]) begin
          lhn_rn_op o;

          // Ended reads leave their lines to evict
          for (int k = 0; k < reads[p].size(); ) begin
            if (reads[p][k].done) begin
              if (env.rn[p].state_of(reads[p][k].line) != CS_I) held[p].push_back(reads[p][k].line);
              reads[p].delete(k);
            end else begin
              k++;
            end
          end
          while (held[p].size() > 0) begin
            o = env.rn[p].issue(OP_EVICT, held[p][0]);
            if (o == null) break;
            void'(held[p].pop_front());
          end

          // New reads up to the depth
          while (reads[p].size() < depth) begin
            o = env.rn[p].issue(OP_RD_SHARED, stream_line(p, next[p]));
            if (o == null) break;
            next[p]++;
            reads[p].push_back(o);
          end
        end
        env.wait_cycles(1);
      end
      probe_report("bw_mem_stream");
      $display("bw_mem_stream: %0.2f DAT out beats per cycle in all", real'(env.mon.dato_total - start_beats) /
                                                                      real'(window));
      foreach (mem_reads_sum[s]) begin
        target($sformatf("bw_mem_stream_slice%0d_reads_in_flight", s), mem_reads_mean(s), 36.0, 1'b1);
      end
    endtask

    task bw_mem_random(int depth, int own_lines);
      lhn_laddr_t own[NUM_REQ_PORTS][$];
      bit         used[lhn_laddr_t];
      lhn_rn_op   reads[NUM_REQ_PORTS][$];
      longint     warmup;
      longint     window;
      longint     start_beats;
      real        beats;
      string      tname;
      string      missed[$];
      tname  = $sformatf("bw_mem_stream_d%0d", depth);
      if (!$value$plusargs("warmup=%d", warmup)) warmup = 800;
      window = 2500;
      if (own_lines < NUM_SLICES) fail($sformatf("+own_lines=%0d leaves a slice without lines", own_lines));
      if (!cfg.resend_behind_new) fail("the requesters must queue their resends behind their new requests");

      // Own lines, dealt to the slices in turn
      foreach (own[p]) begin
        for (int i = 0; i < own_lines; i++) begin
          lhn_laddr_t line;
          do begin
            line = lhn_make_line(i % NUM_SLICES, 14'(rng.below(1 << 14)), 28'h0100000 + 28'(rng.below(1 << 20)));
          end while (used.exists(line));
          used[line] = 1'b1;
          own[p].push_back(line);
        end
      end

      probe_reset(lhn_clock::now + warmup, window);
      fork
        probe_run();
      join_none
      for (longint cycle = 0; cycle < warmup + window; cycle++) begin
        if (cycle == warmup) start_beats = env.mon.dato_total;
        foreach (own[p]) begin
          for (int k = 0; k < reads[p].size(); ) begin
            if (reads[p][k].done) reads[p].delete(k);
            else k++;
          end

          // Two picks, each acting on its line's state
          for (int pick = 0; pick < 2; pick++) begin
            lhn_laddr_t  line;
            lhn_cstate_e state;
            lhn_rn_op    o;
            line = own[p][rng.below(own[p].size())];
            if (env.rn[p].by_line.exists(line)) continue;
            state = env.rn[p].state_of(line);
            if (state == CS_E) begin
              void'(env.rn[p].issue(OP_EVICT, line));
            end else if (state == CS_I && reads[p].size() < depth) begin
              o = env.rn[p].issue(OP_RD_SHARED, line);
              if (o != null) reads[p].push_back(o);
            end
          end
        end
        env.wait_cycles(1);
      end
      beats = real'(env.mon.dato_total - start_beats) / real'(window);

      // Figures
      probe_report(tname);
      foreach (wait_longest[s]) begin
        $display("%0s slice %0d: RETRY %0d CRD_GRANT %0d in the run", tname, s,
                 run_retries[s][CLASS_GENERAL] + run_retries[s][CLASS_EVICT],
                 run_grants[s][CLASS_GENERAL] + run_grants[s][CLASS_EVICT]);
        foreach (wait_longest[s][c]) begin
          $display("%0s slice %0d class %0s: at most %0d retried requests waiting, longest run with some waiting %0d cycles",
                   tname, s, (c == int'(CLASS_GENERAL)) ? "GENERAL" : "EVICT", wait_most[s][c], wait_longest[s][c]);
        end
      end
      $display("%0s: %0.4f DAT out beats per cycle in all", tname, beats);

      // Checks, every one printed before the first miss stops the run
      foreach (wait_longest[s, c]) begin
        string figure;
        figure = $sformatf("%0s_slice%0d_%0s_retry_run", tname, s, (c == int'(CLASS_GENERAL)) ? "general" : "evict");
        if (!target_met(figure, real'(wait_longest[s][c]), 499.0, 1'b0)) missed.push_back(figure);
      end
      foreach (mem_reads_sum[s]) begin
        string figure;
        figure = $sformatf("%0s_slice%0d_reads_in_flight", tname, s);
        if (!target_met(figure, mem_reads_mean(s), 24.6, 1'b1)) missed.push_back(figure);
      end
      if (!target_met({tname, "_dat_out_beats"}, beats, 2.66, 1'b1)) begin
        missed.push_back({tname, "_dat_out_beats"});
      end
      foreach (missed[k]) fail($sformatf("target %0s missed", missed[k]));
    endtask

    // -------------------------------------------------------------------------
    // Hold of a new request
    // -------------------------------------------------------------------------

    // The GENERAL class of every slice is filled with memory reads that the
    // memory answers 4,000 cycles after their AR. The reads of a slice are
    // issued one at a time, each once the slice has taken the AR of the one
    // before, so that no other request to the slice is ahead of the next.
    // The first read that the slice does not take finds its class full, and
    // it is held and then retried. With RSP out ready at every port and
    // nothing ahead of it at the slice, the specification bounds its RETRY
    // to 80 cycles after its port accepted it, the bound of a hold of the
    // full 64 cycles (Lisburn-HN Interface Specification, section 6.2).
    // With nothing freeing, a hold ends before its 64 cycles, and its RETRY
    // is held to the same bound.
    task hold_bound();
      lhn_rn_op ops[NUM_SLICES];
      int       port_of[NUM_SLICES];
      longint   ars_before[NUM_SLICES];
      int       taken[NUM_SLICES];
      longint   hold[NUM_SLICES];
      bit       open[NUM_SLICES];
      int       next_port;
      int       open_count;
      longint   longest;
      longint   shortest;
      if (cfg.rsp_ready_pct != 100) fail("RSP out ready must be high in every cycle");
      probe_reset(lhn_clock::now, 1_000_000);
      fork
        probe_run();
      join_none
      env.wait_cycles(1);
      foreach (ops[s]) begin
        ops[s]  = null;
        taken[s] = 0;
        hold[s] = -1;
        open[s] = 1'b1;
      end
      next_port  = 0;
      open_count = NUM_SLICES;
      for (int cycle = 0; cycle < 3000 && open_count > 0; cycle++) begin
        foreach (ops[s]) begin
          if (!open[s]) continue;
          if (ops[s] == null) begin
            lhn_laddr_t line;
            if (taken[s] >= int'(NUM_ENTRIES)) begin
              fail($sformatf("slice %0d took %0d reads without a RETRY", s, taken[s]));
              open[s] = 1'b0;
              open_count--;
              continue;
            end
            line          = lhn_make_line(s, 14'(taken[s] * 16 + s), 28'h0A00 + 28'(taken[s]));
            port_of[s]    = next_port;
            ars_before[s] = mem_ars[s];
            ops[s]        = env.rn[next_port].issue(OP_RD_SHARED, line);
            next_port     = (next_port + 1) % NUM_REQ_PORTS;
          end else if (ops[s].retries > 0) begin
            hold[s] = lhn_clock::now - ops[s].first_accept;
            $display("hold_bound slice %0d: read %0d from port %0d accepted at cycle %0d, RETRY at cycle %0d, %0d cycles",
                     s, taken[s], port_of[s], ops[s].first_accept, lhn_clock::now, hold[s]);
            open[s] = 1'b0;
            open_count--;
          end else if (mem_ars[s] > ars_before[s]) begin
            taken[s]++;
            ops[s] = null;
          end else if (ops[s].first_accept >= 0 && lhn_clock::now - ops[s].first_accept > 200) begin
            fail($sformatf("slice %0d: read %0d from port %0d neither taken nor retried 200 cycles after acceptance",
                           s, taken[s], port_of[s]));
            open[s] = 1'b0;
            open_count--;
          end
        end
        env.wait_cycles(1);
      end
      if (open_count > 0) fail($sformatf("%0d slices neither took nor retried their reads in 3,000 cycles", open_count));

      probe_report("hold_bound");
      longest  = -1;
      shortest = -1;
      foreach (hold[s]) begin
        if (hold[s] < 0) continue;
        if (hold[s] > longest) longest = hold[s];
        if (shortest < 0 || hold[s] < shortest) shortest = hold[s];
      end
      if (longest < 0) begin
        fail("no request was retried, so no hold was measured");
      end else begin
        $display("hold_bound: RETRY %0d to %0d cycles after acceptance", shortest, longest);
        target("hold_bound", real'(longest), 80.0, 1'b0);
      end
    endtask
