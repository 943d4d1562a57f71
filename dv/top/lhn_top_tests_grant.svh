// -----------------------------------------------------------------------------
// lhn_top_tests_grant.svh
// Credit grant order and bound test
// -----------------------------------------------------------------------------

    // -------------------------------------------------------------------------
    // Grant bound
    // -------------------------------------------------------------------------

    // Sends the data of the oldest held write of each given port at once and
    // keeps back everything behind it
    task grant_release(int ports[$], lhn_rn_op writes[$], longint never, output bit ok);
      longint beats[$];
      bit     open[$];
      int     left;
      ok = 1'b1;
      foreach (ports[i]) begin
        beats.push_back(env.rn[ports[i]].beats_out);
        open.push_back(1'b1);
        env.rn[ports[i]].dati_hold_until = 0;
      end
      left = ports.size();
      for (int c = 0; c < 200 && left > 0; c++) begin
        env.wait_cycles(1);
        foreach (ports[i]) begin
          if (open[i] && env.rn[ports[i]].beats_out >= beats[i] + longint'(BEATS_PER_LINE)) begin
            env.rn[ports[i]].dati_hold_until = never;
            open[i] = 1'b0;
            left--;
          end
        end
      end
      foreach (ports[i]) begin
        env.rn[ports[i]].dati_hold_until = never;
        if (env.rn[ports[i]].beats_out != beats[i] + longint'(BEATS_PER_LINE)) begin
          fail($sformatf("port %0d sent %0d data beats for %0s, expected 2", ports[i],
                         env.rn[ports[i]].beats_out - beats[i], writes[i].str()));
          ok = 1'b0;
        end
      end
    endtask

    // Full-line writes hold the general entries of one slice, because each
    // entry waits for write data that the requesters keep back. Further
    // writes are retried. The test frees one entry at a time for the first
    // half of the retried writes, then two at a time, by sending held data,
    // and takes an entry as free from the cycle in which its write's COMP
    // reaches the port. The next entries are freed only after the resends
    // of the last grants have their WR_GO, so the grants on their way are
    // exactly those of the freed entries. The fixed delay from a COMP to a
    // grant at the ports is the smallest one seen with one entry freed, and
    // a cycle counts against the bound when a freed entry has waited longer
    // than that and no grant arrives. The counts are summed over the grants
    // up to each retried request and compared with 3(k + 1).
    task grant_bound();
      int        slice;
      int        writes;
      longint    never;
      lhn_rn_op  ops[$];
      int        op_port[$];
      int        order[$];
      lhn_rn_op  held[NUM_REQ_PORTS][$];
      longint    first_grant;
      int        next_port;
      int        retried;
      bit        settled;
      bit        ok;

      // Arrival cycles of each batch's COMPs and grants
      int        batch_first[$];
      int        batch_size[$];
      longint    comp_at[$];
      longint    grant_at[$];

      longint    delay;
      longint    total;
      longint    worst_total;
      longint    worst_bound;
      longint    worst_k;
      longint    worst_margin;
      longint    worst_wait;
      real       worst_ratio;

      slice  = 1;
      writes = 5 * NUM_REQ_PORTS;
      never  = 64'sh4000_0000_0000_0000;
      foreach (env.rn[p]) env.rn[p].dati_hold_until = never;

      // Writes in rounds, each port once per round in a drawn order, and up
      // to three ports accepted in one cycle
      for (int round = 0; round < writes / NUM_REQ_PORTS; round++) begin
        int ports[NUM_REQ_PORTS];
        foreach (ports[p]) ports[p] = p;
        for (int i = NUM_REQ_PORTS - 1; i > 0; i--) begin
          int j;
          int kept;
          j        = int'(rng.below(i + 1));
          kept     = ports[i];
          ports[i] = ports[j];
          ports[j] = kept;
        end
        for (int i = 0; i < NUM_REQ_PORTS; ) begin
          int group;
          group = int'(rng.range(1, 3));
          for (int g = 0; g < group && i < NUM_REQ_PORTS; g++, i++) begin
            lhn_laddr_t line;
            lhn_rn_op   o;
            line = lhn_make_line(slice, 14'(ops.size() * 8 + 3), 28'h0B00 + 28'(ops.size()));
            o    = env.rn[ports[i]].issue_write(line, 1'b1, rng.line(), '1);
            if (o == null) begin
              fail($sformatf("port %0d could not issue write %0d", ports[i], ops.size()));
              return;
            end
            ops.push_back(o);
            op_port.push_back(ports[i]);
          end
          env.wait_cycles(1);
        end
      end

      // Every write holds an entry or waits for its grant
      settled = 1'b0;
      for (int c = 0; c < 5000 && !settled; c++) begin
        settled = 1'b1;
        foreach (ops[i]) if (ops[i].phase != OPH_FINAL && ops[i].phase != OPH_RETRIED) settled = 1'b0;
        env.wait_cycles(1);
      end
      env.wait_cycles(50);
      check(settled, "the writes were neither answered nor retried within 5,000 cycles");

      // Retried writes in acceptance order, equal cycles lower port first,
      // and held writes of each port in the order of their WR_GO
      foreach (ops[i]) begin
        int at;
        if (ops[i].phase == OPH_RETRIED) begin
          at = order.size();
          while (at > 0 && (ops[order[at-1]].first_accept > ops[i].first_accept ||
                            (ops[order[at-1]].first_accept == ops[i].first_accept &&
                             op_port[order[at-1]] > op_port[i]))) begin
            at--;
          end
          order.insert(at, i);
        end else begin
          at = held[op_port[i]].size();
          while (at > 0 && held[op_port[i]][at-1].wr_go_cycle > ops[i].wr_go_cycle) at--;
          held[op_port[i]].insert(at, ops[i]);
        end
      end
      retried = order.size();
      $display("grant_bound: %0d writes to slice %0d, %0d hold entries, %0d retried", writes, slice,
               writes - retried, retried);
      check(retried > 3, "fewer than four writes were retried, so the class never filled");
      check(env.grant.grants == 0, "a credit grant arrived while every entry was held");

      // Entries freed one or two at a time
      first_grant = env.grant.grants;
      next_port   = 0;
      for (int k = 0; k < retried; ) begin
        int       size;
        int       ports[$];
        lhn_rn_op freed[$];
        int       expected[$];
        int       seen[$];
        int       c;

        size = (k < retried / 3) ? 1 : (k < 2 * retried / 3) ? 2 : 4;
        if (size > retried - k) size = retried - k;
        for (int i = 0; i < NUM_REQ_PORTS && ports.size() < size; i++) begin
          int p;
          p = (next_port + i) % NUM_REQ_PORTS;
          if (held[p].size() > 0) begin
            ports.push_back(p);
            freed.push_back(held[p].pop_front());
            next_port = p + 1;
          end
        end
        if (ports.size() < size) begin
          fail("too few held writes are left to free entries");
          break;
        end
        grant_release(ports, freed, never, ok);
        if (!ok) break;

        // The COMPs, and as many grants
        for (c = 0; c < 2000; c++) begin
          bit done;
          done = env.grant.grants >= first_grant + longint'(k) + longint'(size);
          foreach (freed[i]) done &= freed[i].done;
          if (done) break;
          env.wait_cycles(1);
        end
        if (c == 2000) begin
          fail($sformatf("no COMP or too few CRD_GRANTs within 2,000 cycles after freeing %0d entries", size));
          break;
        end
        batch_first.push_back(k);
        batch_size.push_back(size);
        foreach (freed[i]) comp_at.push_back(freed[i].done_cycle);
        for (int i = 0; i < size; i++) begin
          int g;
          g = int'(first_grant) + k + i;
          grant_at.push_back(env.grant.grant_cycle[g]);
          seen.push_back(env.grant.grant_port[g]);
          expected.push_back(op_port[order[k+i]]);
          check(env.grant.grant_slice[g] == slice && env.grant.grant_cls[g] == int'(CLASS_GENERAL),
                $sformatf("grant %0d names slice %0d class %0d", k + i, env.grant.grant_slice[g],
                          env.grant.grant_cls[g]));
        end

        // Grants of one batch may reach their ports in either order
        seen.sort();
        expected.sort();
        ok = 1'b1;
        foreach (seen[i]) ok &= seen[i] == expected[i];
        if (!ok) begin
          fail($sformatf("grant %0d went to port %0d, expected port %0d for the request accepted at cycle %0d",
                         k, seen[0], expected[0], ops[order[k]].first_accept));
          if (size > 1) fail($sformatf("grant %0d went to port %0d, expected port %0d", k + 1, seen[1], expected[1]));
          break;
        end

        // The resends take the freed entries and hold them
        for (int i = 0; i < size; i++) begin
          lhn_rn_op r;
          r = ops[order[k+i]];
          for (c = 0; c < 2000 && r.phase != OPH_FINAL; c++) env.wait_cycles(1);
          if (r.phase != OPH_FINAL) begin
            fail($sformatf("the resend of %0s had no WR_GO within 2,000 cycles", r.str()));
            ok = 1'b0;
          end
          held[op_port[order[k+i]]].push_back(r);
        end
        if (!ok) break;
        env.wait_cycles(20);
        k += size;
        check(env.grant.grants == first_grant + longint'(k),
              $sformatf("%0d credit grants for %0d freed entries", env.grant.grants - first_grant, k));
      end
      foreach (env.rn[p]) env.rn[p].dati_hold_until = 0;
      if (grant_at.size() < retried) begin
        $display("grant_bound: stopped after %0d of %0d grants, no figure", grant_at.size(), retried);
        return;
      end

      // Fixed delay, from the batches of one
      delay = never;
      foreach (batch_size[b]) begin
        if (batch_size[b] == 1 && grant_at[batch_first[b]] - comp_at[batch_first[b]] < delay) begin
          delay = grant_at[batch_first[b]] - comp_at[batch_first[b]];
        end
      end

      // Cycles in which a freed entry had waited past the fixed delay and no
      // grant arrived
      total        = 0;
      worst_total  = 0;
      worst_bound  = 3;
      worst_k      = 0;
      worst_margin = -never;
      worst_wait   = 0;
      worst_ratio  = 0.0;
      foreach (batch_size[b]) begin
        longint first;
        longint last;
        longint counted;
        first   = never;
        last    = 0;
        counted = 0;
        for (int i = batch_first[b]; i < batch_first[b] + batch_size[b]; i++) begin
          if (comp_at[i] + delay < first) first = comp_at[i] + delay;
          if (grant_at[i] > last) last = grant_at[i];
        end
        for (longint t = first; t <= last; t++) begin
          int  free_entries;
          int  grants_before;
          bit  grant_now;
          free_entries  = 0;
          grants_before = 0;
          grant_now     = 1'b0;
          for (int i = batch_first[b]; i < batch_first[b] + batch_size[b]; i++) begin
            if (comp_at[i] + delay <= t) free_entries++;
            if (grant_at[i] < t) grants_before++;
            if (grant_at[i] == t) grant_now = 1'b1;
          end
          if (free_entries > grants_before && !grant_now) counted++;
        end
        if (counted > worst_wait) worst_wait = counted;
        total += counted;
        for (int i = batch_first[b]; i < batch_first[b] + batch_size[b]; i++) begin
          longint bound;
          bound = 3 * (longint'(i) + 1);
          if (total - bound > worst_margin) begin
            worst_margin = total - bound;
            worst_total  = total;
            worst_bound  = bound;
            worst_k      = longint'(i);
          end
          if (real'(total) / real'(i + 1) > worst_ratio) worst_ratio = real'(total) / real'(i + 1);
        end
      end
      $display("grant_bound: fixed delay %0d cycles from COMP to CRD_GRANT, %0d batches, k = 0 to %0d",
               delay, batch_size.size(), grant_at.size() - 1);
      $display("grant_bound: worst %0d cycles against the bound of %0d at k = %0d, most in one batch %0d",
               worst_total, worst_bound, worst_k, worst_wait);
      target("grant_bound", worst_ratio, 3.0, 1'b0);
    endtask
