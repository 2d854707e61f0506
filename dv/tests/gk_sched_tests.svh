// Scheduler tests

  // Committed slices whose rates sum to the link, at the smallest legal depth, against a flood.
  // The full runs sum to the line rate in packet bytes, the fit runs to the packet bytes that the
  // line carries at the committed slices' shortest packet, 1,518 bytes plus the wire overhead.
  // With a low slice, one more slice is committed at the lowest rate with a full deep bucket and
  // sends only maximum packets, whose committed cost is the largest that any setting gives.
  class gk_test_guarantee_full extends gk_uc_test;
    int unsigned committed = 2;
    real link_gbps = 100.0;
    bit low_slice;
    localparam int unsigned DEEP_BYTES = 20'hF_FFFF;
    localparam longint FILL_CYCLES = 36000;

    // Committed windows of the scheduler rules alone under one limit on the cells ahead
    function void ahead_sweep(gk_ahead_rule rule, int unsigned checked[$]);
      gk_guarantee_checker alone;
      gk_gps_checker unused;
      int unsigned over;
      string text;
      longint unsigned least;
      alone = new(NUM_SLICES);
      alone.quiet = 1'b1;
      for (int unsigned s = 0; s < NUM_SLICES; s++)
        alone.set_rate(s, sb.model.history[$].slice[s].commit.rate);
      unused = rules_alone(sb, sb.model.history[$], rule.cells, real'(LINE_QBYTES_PER_CYCLE) / 4.0,
                           WIRE_OVERHEAD_BYTES, over, alone, 0, null, rule);
      alone.final_check();
      text = "";
      least = '1;
      foreach (checked[k]) begin
        int unsigned s;
        s = checked[k];
        if (!alone.least_margin.exists(s)) begin
          text = {text, $sformatf(" slice %0d no window", s)};
          continue;
        end
        text = {text, $sformatf(" slice %0d %0d against %0.0f", s, alone.least_bytes[s],
                                alone.least_need[s])};
        if ((s != 1 + committed || !low_slice) && alone.least_bytes[s] < least)
          least = alone.least_bytes[s];
      end
      progress($sformatf("AHEAD guarantee: %s: least window%s, least of the split slices %0d, %0d of %0d windows short, link idle %0d cycles while a packet waited, %0d decisions, %0d slots held",
                         rule.name(), text, least, alone.errors, alone.windows, rule.idle_cycles,
                         rule.decisions, rule.holds));
    endfunction

    virtual task body();
      real gbps;
      longint unsigned least_all;
      longint commit_cycle;
      gk_sched_replay replay;
      int unsigned low;
      int unsigned checked[$];
      int unsigned rate[int unsigned];
      max_cycles = 700000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();
      low = 1 + committed;

      // Fill the low slice's deep bucket at the line rate before any traffic, because a change
      // of rate or depth keeps the tokens and the lowest rate would take 2^28 cycles to fill it
      if (low_slice) begin
        set_commit_field(low, COMMIT_RATE_MAX, DEEP_BYTES);
        regs.commit();
        env.wait_cycles(FILL_CYCLES);
        progress($sformatf("slice %0d committed bucket filled to %0d bytes", low, DEEP_BYTES));
      end

      // Split the link among the committed slices, each with depth 0 and its own reservation.
      // The low slice's rate comes out of the others' so that the sum stays within the link.
      gbps = link_gbps / real'(committed);
      for (int unsigned k = 0; k < committed; k++) begin
        rate[1 + k] = low_slice ? (rate_field(link_gbps) - COMMIT_RATE_MIN) / committed :
                                  rate_field(gbps);
        set_commit_field(1 + k, rate[1 + k], 0);
        regs.slice_write(1 + k, S_RESERVED_CELLS, NUM_CELLS / (2 * committed));
        checked.push_back(1 + k);
      end
      if (low_slice) begin
        rate[low] = COMMIT_RATE_MIN;
        set_commit_field(low, COMMIT_RATE_MIN, DEEP_BYTES);
        regs.slice_write(low, S_RESERVED_CELLS, NUM_CELLS / 8);
        checked.push_back(low);
      end
      for (int unsigned s = 16; s < 32; s++) regs.slice_write(s, S_ALPHA_SHIFT, 3);
      regs.commit();
      commit_cycle = env.vif.cycle;
      progress($sformatf("%0d slices committed %0.2f Gb/s each with depth 0, slices 16 to 31 flood",
                         committed, real'(rate[1]) / 4096.0 / 2.5));
      if (low_slice)
        progress($sformatf("slice %0d committed at COMMIT_RATE %0d (%0.1f Mb/s) with depth %0d, maximum packets only",
                           low, COMMIT_RATE_MIN, real'(COMMIT_RATE_MIN) / 4096.0 / 2.5 * 1000.0,
                           DEEP_BYTES));

      // Offer each committed slice about 1.3 times its rate and flood the rest at 180%
      env.source.rate = 1.8;
      mix.clear();
      for (int unsigned k = 0; k < committed; k++)
        mix.add(1 + k, 0.72 / real'(committed), 1518, MAX_PKT_BYTES, 4);
      if (low_slice) mix.add(low, 0.05, MAX_PKT_BYTES, MAX_PKT_BYTES, 2);
      for (int unsigned s = 16; s < 32; s++) mix.add(s, 0.28 / 16.0, 78, MAX_PKT_BYTES, 2);
      feed_until(env.vif.cycle + 240000);
      quiet_drain();

      // Take the scoreboard's windows, which lie inside each slice's backlog
      sb.guarantee.final_check();
      least_all = '1;
      foreach (checked[k]) begin
        int unsigned s;
        s = checked[k];
        if (!sb.guarantee.least_margin.exists(s)) begin
          gk_log::error($sformatf("slice %0d: no 65,536-cycle window inside its backlog", s));
          continue;
        end
        if (s != low || !low_slice)
          if (sb.guarantee.least_bytes[s] < least_all) least_all = sb.guarantee.least_bytes[s];
        figure($sformatf("slice %0d at %0.5f Gb/s, depth %0d: least bytes in a 65,536-cycle window = %0d at cycle %0d, committed less one packet = %0.0f",
                         s, real'(rate[s]) / 4096.0 / 2.5, s == low && low_slice ? DEEP_BYTES : 0,
                         sb.guarantee.least_bytes[s], sb.guarantee.least_cycle[s],
                         sb.guarantee.least_need[s]));
      end
      figure($sformatf("%0d committed slices summing to %0.2f Gb/s, depth 0: least bytes of any slice in a window = %0d, target %0.0f, %0d windows, %0d short (target 0), %0d skipped across a change",
                       committed, real'(rate[1]) * committed / 4096.0 / 2.5, least_all,
                       real'(rate[1]) / 4096.0 / 8.0 * 65536.0 - real'(MAX_PKT_BYTES),
                       sb.guarantee.windows, sb.guarantee.errors, sb.guarantee.skipped));
      if (low_slice)
        figure($sformatf("slice %0d at the lowest rate: %0d bytes sent in all",
                         low, sb.model.counter(CNT_TX_BYTES, low, 0).at(env.vif.cycle)));
      figure($sformatf("GPS check: %s", sb.gps.summary()));
      if (sb.guarantee.windows == 0) gk_log::error("no guarantee window was checked");

      // Account for the least window and the first short ones of each slice from port events
      replay = sched_replay(probe, sb, sb.model.history[$], commit_cycle);
      progress($sformatf("replay of the scheduler rules from the commit: %s",
                         replay.kind_summary()));
      replay.print_mismatches(20, "TRACE");
      replay.print_excess_over_committed(20, "TRACE");
      foreach (checked[k]) begin
        int unsigned s;
        s = checked[k];
        if (!sb.guarantee.least_margin.exists(s)) continue;
        progress($sformatf("least window: %s", replay.account(s, sb.guarantee.least_cycle[s],
                                                              sb.guarantee.window)));
        if (!sb.guarantee.short_windows.exists(s)) continue;
        foreach (sb.guarantee.short_windows[s][i]) begin
          if (i >= 3) break;
          progress($sformatf("short window: %s", replay.account(s,
                             sb.guarantee.short_windows[s][i], sb.guarantee.window)));
        end
      end

      // Serve the same releases by the scheduler rules of the reference model alone and
      // measure the same windows, with each rule of +AHEAD_RULES when it is given
      begin
        gk_ahead_rule rules[$];
        if (gk_ahead_rule::from_plusarg(rules)) foreach (rules[i]) ahead_sweep(rules[i], checked);
      end
      begin
        gk_guarantee_checker alone;
        gk_gps_checker unused;
        int unsigned over;
        alone = new(NUM_SLICES);
        alone.quiet = 1'b1;
        for (int unsigned s = 0; s < NUM_SLICES; s++)
          alone.set_rate(s, sb.model.history[$].slice[s].commit.rate);
        unused = rules_alone(sb, sb.model.history[$], 72, real'(LINE_QBYTES_PER_CYCLE) / 4.0,
                             WIRE_OVERHEAD_BYTES, over, alone);
        alone.final_check();
        foreach (checked[k])
          if (alone.least_margin.exists(checked[k]))
            progress($sformatf("scheduler rules alone on the same releases: slice %0d least bytes in a window = %0d at cycle %0d against %0.0f, %0d of %0d windows short in all",
                               checked[k], alone.least_bytes[checked[k]],
                               alone.least_cycle[checked[k]], alone.least_need[checked[k]],
                               alone.errors, alone.windows));
      end

      // The scoreboard counts the short windows again at the end
      sb.guarantee.errors = 0;
    endtask
  endclass

  // Committed slices at the edge of the conditions of the committed guarantee, at the rates that
  // the conditions give for 30 cells decided ahead, against a flood of excess packets. With deep,
  // a slice at the lowest rate with a full deep bucket and maximum packets is added. With y4,
  // review case Y4 is run instead, which lies outside the conditions.
  class gk_test_guarantee_edge extends gk_test_guarantee_full;
    localparam int unsigned EDGE_CELLS = 30;
    int unsigned len_min = 1024;
    int unsigned len_max = 1518;
    bit deep;
    bit y4;

    // Least window of the scheduler rules alone on the same releases under one cell limit
    function void alone_figure(string text, int unsigned checked[$]);
      gk_ahead_rule rule;
      gk_guarantee_checker alone;
      gk_gps_checker unused;
      int unsigned over;
      real margin;
      int least_slice;
      rule = gk_ahead_rule::parse(text);
      alone = new(NUM_SLICES);
      alone.quiet = 1'b1;
      for (int unsigned s = 0; s < NUM_SLICES; s++)
        alone.set_rate(s, sb.model.history[$].slice[s].commit.rate);
      unused = rules_alone(sb, sb.model.history[$], rule.cells, real'(LINE_QBYTES_PER_CYCLE) / 4.0,
                           WIRE_OVERHEAD_BYTES, over, alone, 0, null, rule);
      alone.final_check();
      least_slice = -1;
      margin = 0.0;
      foreach (checked[k])
        if (alone.least_margin.exists(checked[k]) &&
            (least_slice < 0 || alone.least_margin[checked[k]] < margin)) begin
          least_slice = checked[k];
          margin = alone.least_margin[checked[k]];
        end
      if (least_slice < 0) begin
        figure($sformatf("scheduler rules alone, %s: no window", rule.name()));
        return;
      end
      figure($sformatf("scheduler rules alone, %s: least window %0d bytes on slice %0d against %0.0f (margin %0.0f), %0d of %0d windows short, link idle %0d cycles while a packet waited",
                       rule.name(), alone.least_bytes[least_slice], least_slice,
                       alone.least_need[least_slice], margin, alone.errors, alone.windows,
                       rule.idle_cycles));
    endfunction

    virtual task body();
      gk_commit_condition cond;
      int unsigned rate[int unsigned];
      int unsigned shortest[int unsigned];
      int unsigned longest[int unsigned];
      int unsigned checked[$];
      int unsigned first;
      int unsigned low;
      int unsigned flood[$];
      real offered;
      real committed_share;
      longint unsigned least_all;
      int unsigned limit;
      max_cycles = 700000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();

      // Number the committed slices from 1, or from 0 when they take every slice
      first = committed + (deep ? 1 : 0) < NUM_SLICES ? 1 : 0;
      low = first + committed;
      // The deep slice is owed 256 bytes a window, less than one packet, and drains its bucket
      // between short backlogs, so only the scoreboard checks its windows
      if (deep) begin
        set_commit_field(low, COMMIT_RATE_MAX, DEEP_BYTES);
        regs.commit();
        env.wait_cycles(FILL_CYCLES);
        progress($sformatf("slice %0d committed bucket filled to %0d bytes", low, DEEP_BYTES));
      end

      // Take the rates from the conditions, or those of review case Y4
      cond = new();
      if (y4) begin
        rate[first] = int'(0.285 * 32768.0);
        rate[first + 1] = int'((31.25 * 1518.0 / 1538.0 - 0.285 * 9236.0 / 9216.0) * 32768.0);
        shortest[first] = MAX_PKT_BYTES;
        longest[first] = MAX_PKT_BYTES;
        shortest[first + 1] = 1518;
        longest[first + 1] = 1518;
        cond.add(rate[first], MAX_PKT_BYTES, MAX_PKT_BYTES);
        cond.add(rate[first + 1], 1518, 1518);
      end else begin
        if (deep) cond.add(COMMIT_RATE_MIN, MAX_PKT_BYTES, MAX_PKT_BYTES);
        for (int unsigned k = 0; k < committed; k++) cond.add(0, len_min, len_max);

        // Take the edge rates at 30 decided cells and judge them at the scheduler's limit
        limit = cond.decided_cells;
        cond.decided_cells = EDGE_CELLS;
        void'(cond.edge_rate(deep ? 1 : 0));
        cond.decided_cells = limit;
        for (int unsigned k = 0; k < committed; k++) begin
          rate[first + k] = cond.rate[deep ? k + 1 : k];
          shortest[first + k] = len_min;
          longest[first + k] = len_max;
        end
      end
      progress($sformatf("committed settings: %s", cond.summary()));
      if (cond.holds()) figure("settings inside the conditions of the committed guarantee");
      else figure("settings outside the conditions of the committed guarantee");

      // Commit each slice with depth 0, its own reservation and weight 1, so that it takes almost
      // none of the excess while the flood, at weight 4,095 and alpha 8, takes the rest of the link
      foreach (rate[s]) begin
        set_commit_field(s, rate[s], 0);
        regs.slice_write(s, S_RESERVED_CELLS, NUM_CELLS / (2 * committed));
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(1));
        checked.push_back(s);
      end
      if (deep) begin
        set_commit_field(low, COMMIT_RATE_MIN, DEEP_BYTES);
        regs.slice_write(low, S_RESERVED_CELLS, NUM_CELLS / 8);
        regs.slice_write(low, S_INV_WEIGHT, inv_weight(1));
      end
      for (int unsigned s = low + (deep ? 1 : 0); s < NUM_SLICES && flood.size() < 16; s++) begin
        regs.slice_write(s, S_ALPHA_SHIFT, 3);
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(4095));
        flood.push_back(s);
      end
      regs.commit();
      foreach (rate[s])
        progress($sformatf("slice %0d committed %0.4f bytes per cycle (%0.3f Gb/s), %0d to %0d bytes",
                           s, real'(rate[s]) / 32768.0, real'(rate[s]) / 32768.0 * 3.2,
                           shortest[s], longest[s]));

      // Offer each committed slice 1.3 times its rate and give the rest to the flood. The slow
      // slice of review case Y4 is offered 5 times its rate, so that it stays backlogged.
      env.source.rate = flood.size() > 0 ? 1.8 : 1.35;
      offered = 31.25 * env.source.rate;
      committed_share = 0.0;
      mix.clear();
      foreach (rate[s]) begin
        real average;
        real share;
        average = real'(shortest[s] + longest[s]) / 2.0;
        share = (y4 && s == first ? 5.0 : 1.3) * real'(rate[s]) / 32768.0 * (average + 20.0) /
                average / offered;
        mix.add(s, share, shortest[s], longest[s], 4);
        committed_share += share;
      end
      if (deep) begin
        mix.add(low, 0.05, MAX_PKT_BYTES, MAX_PKT_BYTES, 2);
        committed_share += 0.05;
      end
      foreach (flood[i])
        mix.add(flood[i], (1.0 - committed_share) / real'(flood.size()), 78, MAX_PKT_BYTES, 2);
      feed_until(env.vif.cycle + 240000);
      quiet_drain();

      // Least window of each committed slice on the design
      sb.guarantee.final_check();
      least_all = '1;
      foreach (checked[k]) begin
        int unsigned s;
        s = checked[k];
        if (!sb.guarantee.least_margin.exists(s)) begin
          gk_log::error($sformatf("slice %0d: no 65,536-cycle window inside its backlog", s));
          continue;
        end
        if (sb.guarantee.least_bytes[s] < least_all && !(deep && s == low))
          least_all = sb.guarantee.least_bytes[s];
        if (k < 8 || sb.guarantee.short_windows.exists(s))
          figure($sformatf("slice %0d: least bytes in a 65,536-cycle window = %0d at cycle %0d, committed less one packet = %0.0f",
                           s, sb.guarantee.least_bytes[s], sb.guarantee.least_cycle[s],
                           sb.guarantee.least_need[s]));
      end
      figure($sformatf("%0d committed slices: least bytes of the split slices in a window = %0d, %0d windows, %0d short (target 0), %0d skipped across a change",
                       checked.size(), least_all, sb.guarantee.windows, sb.guarantee.errors,
                       sb.guarantee.skipped));
      if (deep)
        figure($sformatf("slice %0d at the lowest rate: %0d bytes sent in all", low,
                         sb.model.counter(CNT_TX_BYTES, low, 0).at(env.vif.cycle)));
      if (sb.guarantee.windows == 0) gk_log::error("no guarantee window was checked");

      // Serve the same releases by the scheduler rules of the model alone
      alone_figure("1C/1", checked);
      alone_figure("30C/34", checked);
      begin
        gk_ahead_rule rules[$];
        if (gk_ahead_rule::from_plusarg(rules)) foreach (rules[i]) ahead_sweep(rules[i], checked);
      end

      // The scoreboard counts the short windows again at the end
      sb.guarantee.errors = 0;
    endtask
  endclass

  // Excess share against fluid GPS while slices join and leave the excess set. The scoreboard
  // checks every excess first beat against the bound of 18,432 bytes, and each phase prints its
  // own worst lag.
  virtual class gk_test_weight_share extends gk_uc_test;
    // ALPHA_SHIFT of k = -3, alpha 1/8, so that the flooding slice leaves the buffer to the others
    localparam int unsigned ALPHA_EIGHTH = 3'b101;
    longint phase_start;
    longint checks_before;
    int unsigned errors_before;
    int unsigned misses_before;

    function void begin_phase();
      phase_start = env.vif.cycle;
      checks_before = sb.gps.checks;
      errors_before = sb.gps.errors;
      misses_before = sb.gps.bound_misses;
      sb.gps.worst = 0.0;
    endfunction

    // First beats of a slice on m_axis since the phase began
    function int unsigned sent_since(int unsigned s, longint from);
      int unsigned n;
      n = 0;
      foreach (probe.sent[i]) if (probe.sent[i].slice == s && probe.sent[i].first_cycle >= from) n++;
      return n;
    endfunction

    // Print the phase's GPS figures, check them under the given name and make sure each listed
    // slice was served in the phase
    function void end_phase(string check, string phase, int unsigned served[$]);
      figure($sformatf("%s: worst lag from fluid GPS = %0.0f bytes on slice %0d at cycle %0d (%s fluid), bound %0d, %0d checks, %0d errors",
                       phase, sb.gps.worst, sb.gps.worst_slice, sb.gps.worst_cycle,
                       sb.gps.worst_ahead > 0.0 ? "ahead of" : "behind", 2 * MAX_PKT_BYTES,
                       sb.gps.checks - checks_before, sb.gps.errors - errors_before));
      if (sb.gps.checks == checks_before)
        gk_log::error($sformatf("%s: no GPS check was made", phase));
      gps_check(check, phase, checks_before, misses_before);
      foreach (served[i]) begin
        int unsigned n;
        n = sent_since(served[i], phase_start);
        progress($sformatf("%s: slice %0d started %0d packets", phase, served[i], n));
        if (n == 0) gk_log::error($sformatf("%s: slice %0d sent nothing", phase, served[i]));
      end
    endfunction

    // Whole-run figures, with the rules of the reference model alone on the same releases
    function void end_run();
      figure($sformatf("GPS check: %s", sb.gps.summary()));
      rules_alone_figures("whole run", 0);
    endfunction
  endclass

  // Review case S1: a lone weight-1 slice of maximum packets, then a weight-4,095 slice joins,
  // then a second one
  class gk_test_weight_join extends gk_test_weight_share;
    localparam longint ALONE_CYCLES = 30000;
    localparam longint JOIN_CYCLES = 60000;

    virtual task body();
      int unsigned worst_errors;
      max_cycles = 900000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();

      // Weights 1, 4,095 and 4,095, with room in the buffer for the joining slices
      regs.slice_write(0, S_INV_WEIGHT, inv_weight(1));
      regs.slice_write(1, S_INV_WEIGHT, inv_weight(4095));
      regs.slice_write(2, S_INV_WEIGHT, inv_weight(4095));
      regs.slice_write(0, S_ALPHA_SHIFT, ALPHA_EIGHTH);
      regs.slice_write(1, S_RESERVED_CELLS, NUM_CELLS / 8);
      regs.slice_write(2, S_RESERVED_CELLS, NUM_CELLS / 8);
      regs.commit();
      progress($sformatf("INV_WEIGHT %0d, %0d and %0d on slices 0, 1 and 2",
                         inv_weight(1), inv_weight(4095), inv_weight(4095)));

      // Slice 0 alone with 9,216-byte packets
      begin_phase();
      mix.clear();
      mix.add(0, 1.0, MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      feed_until(env.vif.cycle + ALONE_CYCLES);
      end_phase("gps_alone", "weight 1 alone", '{0});

      // Slice 1 of weight 4,095 joins with 78 to 1,518-byte packets
      begin_phase();
      progress("slice 1 of weight 4,095 joins");
      mix.clear();
      mix.add(0, 0.1, MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      mix.add(1, 0.9, 78, 1518, 4);
      feed_until(env.vif.cycle + JOIN_CYCLES);
      end_phase("gps_join", "first weight-4,095 slice joins", '{0, 1});

      // Slice 2 of weight 4,095 joins with 78 to 9,216-byte packets
      begin_phase();
      progress("slice 2 of weight 4,095 joins");
      mix.clear();
      mix.add(0, 0.1, MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      mix.add(1, 0.45, 78, 1518, 4);
      mix.add(2, 0.45, 78, MAX_PKT_BYTES, 4);
      feed_until(env.vif.cycle + JOIN_CYCLES);
      quiet_drain();
      end_phase("gps_join_second", "second weight-4,095 slice joins", '{0, 1, 2});
      end_run();
    endtask
  endclass

  // Review case S2: weights 4,000 and 3,972 with 1,518-byte packets, slice 1 empties and
  // rejoins while slice 0 stays backlogged
  class gk_test_weight_rejoin extends gk_test_weight_share;
    localparam int unsigned ROUNDS = 16;
    localparam longint EMPTY_LIMIT = 40000;

    // Slice 1 holds nothing at the ports: none of its packets waits in the source, its last
    // tlast is past the release delay, and the model holds none of its released packets
    function bit slice_empty(int unsigned s);
      foreach (env.source.queue[i]) if (env.source.queue[i].slice == s) return 1'b0;
      if (probe.last_in.exists(s) && probe.last_in[s] + 200 > env.vif.cycle) return 1'b0;
      for (int unsigned k = 0; k < 2; k++)
        if (sb.flow_queue.exists(uc_flow(s, k)) && sb.flow_queue[uc_flow(s, k)].size() > 0)
          return 1'b0;
      return 1'b1;
    endfunction

    virtual task body();
      int unsigned empties;
      longint on_cycles;
      longint gap_cycles;
      longint waited;
      max_cycles = 1200000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();

      regs.slice_write(0, S_INV_WEIGHT, inv_weight(4000));
      regs.slice_write(1, S_INV_WEIGHT, inv_weight(3972));
      regs.slice_write(0, S_ALPHA_SHIFT, ALPHA_EIGHTH);
      regs.slice_write(1, S_RESERVED_CELLS, NUM_CELLS / 8);
      regs.commit();
      progress($sformatf("INV_WEIGHT %0d and %0d on slices 0 and 1, 1,518-byte packets",
                         inv_weight(4000), inv_weight(3972)));

      begin_phase();
      mix.clear();
      mix.add(0, 1.0, 1518, 1518, 2);
      feed_until(env.vif.cycle + 10000);

      // Slice 1 joins for 2,000 to 12,000 cycles, then stops until it has emptied and for
      // 200 to 4,000 cycles more
      empties = 0;
      for (int unsigned round = 0; round < ROUNDS; round++) begin
        on_cycles = $urandom_range(12000, 2000);
        gap_cycles = $urandom_range(4000, 200);
        mix.clear();
        mix.add(0, 0.5, 1518, 1518, 2);
        mix.add(1, 0.5, 1518, 1518, 2);
        feed_until(env.vif.cycle + on_cycles);
        mix.clear();
        mix.add(0, 1.0, 1518, 1518, 2);
        waited = 0;
        while (!slice_empty(1) && waited < EMPTY_LIMIT) begin
          feed_until(env.vif.cycle + 16);
          waited += 16;
        end
        if (slice_empty(1)) empties++;
        progress($sformatf("round %0d: slice 1 joined for %0d cycles, %s after %0d cycles, idle for %0d",
                           round, on_cycles, slice_empty(1) ? "empty" : "still backlogged",
                           waited, gap_cycles));
        feed_until(env.vif.cycle + gap_cycles);
      end
      quiet_drain();
      end_phase("gps_rejoin", "slice 1 empties and rejoins", '{0, 1});
      figure($sformatf("slice 1 emptied and rejoined in %0d of %0d rounds", empties, ROUNDS));
      if (empties < ROUNDS)
        gk_log::error($sformatf("slice 1 emptied in only %0d of %0d rounds", empties, ROUNDS));
      end_run();
    endtask
  endclass

  // Review case W4: weight-1 slice 0 of maximum packets is served ahead while weight-4,095
  // slices 1 and 2 join, and a commit raises it to weight 4,095 before it wins again
  class gk_test_weight_raise extends gk_test_weight_share;
    localparam longint ALONE_CYCLES = 20000;
    localparam longint JOIN_LIMIT = 20000;
    localparam longint RAISED_CYCLES = 60000;

    localparam int unsigned BACKLOG_PACKETS = 16;

    // First beat of the n-th packet of a slice on m_axis from a cycle on, -1 when there is none
    function longint first_start(int unsigned s, longint from, int unsigned n = 1);
      foreach (probe.sent[i])
        if (probe.sent[i].slice == s && probe.sent[i].first_cycle >= from && --n == 0)
          return probe.sent[i].first_cycle;
      return -1;
    endfunction

    // Worst lag and checks over the bound among the kept checks in [from, upto)
    static function string kept_figures(gk_gps_checker gps, longint from, longint upto);
      real worst;
      real lag;
      int unsigned worst_slice;
      int unsigned over;
      int unsigned checks;
      worst = 0.0;
      worst_slice = 0;
      over = 0;
      checks = 0;
      foreach (gps.kept_cycle[i]) begin
        if (gps.kept_cycle[i] < from || gps.kept_cycle[i] >= upto) continue;
        checks++;
        lag = gps.kept_served[i] - gps.kept_fluid[i];
        if ((lag < 0.0 ? -lag : lag) > 2.0 * MAX_PKT_BYTES) over++;
        if ((lag < 0.0 ? -lag : lag) > (worst < 0.0 ? -worst : worst)) begin
          worst = lag;
          worst_slice = gps.kept_slice[i];
        end
      end
      return $sformatf("worst %0.0f bytes on slice %0d (%s fluid), %0d of %0d checks over %0d",
                       worst < 0.0 ? -worst : worst, worst_slice,
                       worst > 0.0 ? "ahead of" : "behind", over, checks, 2 * MAX_PKT_BYTES);
    endfunction

    virtual task body();
      longint joined;
      longint won;
      longint access;
      longint switch_cycle;
      real fluid_at_switch;
      int unsigned sent_after;
      longint unsigned bytes_after;
      gk_alone_switch plan;
      max_cycles = 600000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();

      // Weights 1, 4,095 and 4,095, and a deep reservation so slice 0 stays backlogged
      regs.slice_write(0, S_INV_WEIGHT, inv_weight(1));
      regs.slice_write(1, S_INV_WEIGHT, inv_weight(4095));
      regs.slice_write(2, S_INV_WEIGHT, inv_weight(4095));
      regs.slice_write(0, S_RESERVED_CELLS, NUM_CELLS / 2);
      regs.slice_write(0, S_ALPHA_SHIFT, ALPHA_EIGHTH);
      regs.slice_write(1, S_RESERVED_CELLS, NUM_CELLS / 8);
      regs.slice_write(2, S_RESERVED_CELLS, NUM_CELLS / 8);
      regs.commit();
      progress($sformatf("INV_WEIGHT %0d, %0d and %0d on slices 0, 1 and 2",
                         inv_weight(1), inv_weight(4095), inv_weight(4095)));

      // Slice 0 alone with 9,216-byte packets
      begin_phase();
      mix.clear();
      mix.add(0, 1.0, MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      feed_until(env.vif.cycle + ALONE_CYCLES);
      end_phase("gps_alone", "weight 1 alone", '{0});

      // Stage the raise, which takes effect only at the commit below
      regs.slice_write(0, S_INV_WEIGHT, inv_weight(4095));

      // Let slices 1 and 2 join, each offered 60% of the link so that both stay backlogged
      begin_phase();
      progress("slices 1 and 2 of weight 4,095 join");
      env.source.rate = 1.5;
      mix.clear();
      mix.add(0, 0.2, MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      mix.add(1, 0.4, 78, 1518, 4);
      mix.add(2, 0.4, 78, 1518, 4);
      joined = env.vif.cycle;
      while (env.vif.cycle < joined + JOIN_LIMIT &&
             (first_start(1, joined, BACKLOG_PACKETS) < 0 ||
              first_start(2, joined, BACKLOG_PACKETS) < 0))
        feed_until(env.vif.cycle + 16);
      if (first_start(1, joined, BACKLOG_PACKETS) < 0 || first_start(2, joined, BACKLOG_PACKETS) < 0)
        gk_log::error($sformatf("slices 1 and 2 did not each start %0d packets within %0d cycles",
                                BACKLOG_PACKETS, JOIN_LIMIT));

      // Raise slice 0 to weight 4,095 with no slice 0 packet since its last win
      won = -1;
      foreach (probe.sent[i]) if (probe.sent[i].slice == 0) won = probe.sent[i].first_cycle;
      regs.commit_write(access);
      switch_cycle = switch_cycle_of(access + 1);
      fluid_at_switch = sb.gps.fluid[0];
      end_phase("gps_join", "slices 1 and 2 join", '{0, 1, 2});
      progress($sformatf("slice 0 last started a packet in cycle %0d, slices 1 and 2 started %0d each since they joined, COMMIT access in cycle %0d, switch in cycle %0d",
                         won, BACKLOG_PACKETS, access, switch_cycle));

      // Keep all three backlogged and measure from the switch on
      begin_phase();
      feed_until(env.vif.cycle + RAISED_CYCLES);
      quiet_drain();
      sent_after = 0;
      bytes_after = 0;
      foreach (probe.sent[i])
        if (probe.sent[i].slice == 0 && probe.sent[i].first_cycle > switch_cycle) begin
          sent_after++;
          bytes_after += probe.sent[i].length;
        end
      figure($sformatf("slice 0 after the raise: %0d packets, %0d bytes started, fluid GPS gave it %0.0f bytes, %0.0f bytes behind fluid at the end",
                       sent_after, bytes_after, sb.gps.fluid[0] - fluid_at_switch,
                       sb.gps.fluid[0] - sb.gps.served[0]));
      end_phase("gps_raised", "weight 4,095 after the raise", '{0, 1, 2});
      figure($sformatf("GPS check: %s", sb.gps.summary()));

      // Same releases and a switch in the same cycle by the scheduler rules of the model alone
      plan = new();
      plan.next_cfg = sb.model.history[$];
      plan.watch = 0;
      plan.after_cycle = switch_cycle;
      begin
        gk_ahead_rule rules[$];
        if (gk_ahead_rule::from_plusarg(rules))
          rules_alone_figures("whole run", 0, sb.model.history[$-1], plan);
      end
      // Print the model with S held at the switch and with S kept, as before the hold rule
      begin
        int unsigned lead[2] = '{1, 72};
        for (int hold = 1; hold >= 0; hold--) begin
          foreach (lead[i]) begin
            gk_gps_checker alone;
            int unsigned over;
            plan.hold = hold;
            plan.switch_cycle = -1;
            alone = rules_alone(sb, sb.model.history[$-1], lead[i],
                                real'(LINE_QBYTES_PER_CYCLE) / 4.0, WIRE_OVERHEAD_BYTES, over,
                                null, 0, plan);
            if (plan.switch_cycle < 0) begin
              gk_log::error($sformatf("scheduler rules alone, %0d cells ahead: no decision after cycle %0d",
                                      lead[i], switch_cycle));
              continue;
            end
            progress($sformatf("scheduler rules alone, S %s at the switch, %0d cells decided ahead: switch in cycle %0d at decision %0d with slice 0 %0.3f C ahead of V. Before the switch %s. From the switch %s",
                               hold ? "held" : "kept", lead[i], plan.switch_cycle, plan.decision,
                               plan.lead, kept_figures(alone, 0, plan.switch_cycle),
                               kept_figures(alone, plan.switch_cycle, 64'h7FFF_FFFF_FFFF_FFFF)));
          end
        end
      end
    endtask
  endclass

  // Review case W5: sixteen slices of random weights whose traffic starts and stops in random
  // phases, so slices leave and rejoin the excess set while the fluid reference still serves them
  class gk_test_weight_random16 extends gk_test_weight_share;
    localparam int unsigned SLICES = 16;
    localparam longint RUN_CYCLES = 900000;
    localparam longint PHASE_MIN = 5000;
    localparam longint PHASE_MAX = 20000;

    // Largest lead of any slice over its fluid service among the kept checks
    static function real most_ahead(gk_gps_checker gps, output int unsigned s, output longint cycle);
      real ahead;
      ahead = -1.0e18;
      s = 0;
      cycle = 0;
      foreach (gps.kept_cycle[i])
        if (gps.kept_served[i] - gps.kept_fluid[i] > ahead) begin
          ahead = gps.kept_served[i] - gps.kept_fluid[i];
          s = gps.kept_slice[i];
          cycle = gps.kept_cycle[i];
        end
      return ahead;
    endfunction

    virtual task body();
      int unsigned weights[SLICES];
      int unsigned phases;
      int unsigned s_ahead;
      longint c_ahead;
      real ahead;
      int unsigned none[$];
      string listed;
      max_cycles = 2000000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      if (NUM_SLICES < SLICES) begin
        gk_log::error($sformatf("the test needs %0d slices and this build has %0d", SLICES,
                                NUM_SLICES));
        return;
      end
      start_test();

      // Draw the weights from 1 to 4,095 on a log scale
      listed = "";
      for (int unsigned s = 0; s < SLICES; s++) begin
        weights[s] = int'($pow(4095.0, real'($urandom_range(1000)) / 1000.0));
        if (weights[s] < 1) weights[s] = 1;
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(weights[s]));
        listed = {listed, $sformatf(" %0d", weights[s])};
      end
      regs.commit();
      progress($sformatf("weights of slices 0 to %0d:%s", SLICES - 1, listed));

      // Run phases of 5,000 to 20,000 cycles, each slice on with even odds at a random share
      // and length range
      begin_phase();
      sb.gps.keep_checks = 1;
      phases = 0;
      while (env.vif.cycle < phase_start + RUN_CYCLES) begin
        string on;
        mix.clear();
        on = "";
        for (int unsigned s = 0; s < SLICES; s++) begin
          int unsigned lo;
          int unsigned hi;
          lo = $urandom_range(MAX_PKT_BYTES, 78);
          hi = $urandom_range(MAX_PKT_BYTES, lo);
          if ($urandom_range(1) == 0) continue;
          mix.add(s, real'($urandom_range(100, 1)), lo, hi, 2);
          on = {on, $sformatf(" %0d", s)};
        end
        if (mix.slices.size() == 0) mix.add($urandom_range(SLICES - 1), 1.0, 78, MAX_PKT_BYTES, 2);
        progress($sformatf("phase %0d: slices%s on", phases, on));
        feed_until(env.vif.cycle + $urandom_range(PHASE_MAX, PHASE_MIN));
        phases++;
      end
      quiet_drain();

      // Print the worst lag and the largest lead, then the model alone on the same releases
      ahead = most_ahead(sb.gps, s_ahead, c_ahead);
      end_phase("gps_random", "16 slices of random weights", none);
      figure($sformatf("largest lead over fluid GPS = %0.0f bytes on slice %0d (weight %0d) at cycle %0d, bound %0d",
                       ahead, s_ahead, weights[s_ahead], c_ahead, 2 * MAX_PKT_BYTES));
      figure($sformatf("GPS check: %s", sb.gps.summary()));
      sb.gps.keep_checks = 0;
      begin
        gk_ahead_rule rules[$];
        if (gk_ahead_rule::from_plusarg(rules)) rules_alone_figures("whole run", 0);
      end
      begin
        int unsigned lead[2] = '{1, 72};
        foreach (lead[i]) begin
          gk_gps_checker alone;
          int unsigned over;
          alone = rules_alone(sb, sb.model.history[$], lead[i], real'(LINE_QBYTES_PER_CYCLE) / 4.0,
                              WIRE_OVERHEAD_BYTES, over);
          ahead = most_ahead(alone, s_ahead, c_ahead);
          progress($sformatf("scheduler rules alone on the same releases, %0d cells decided ahead: worst lag %0.0f bytes on slice %0d (%s fluid), largest lead %0.0f bytes on slice %0d at %0d, %0d of %0d checks over %0d",
                             lead[i], alone.worst, alone.worst_slice,
                             alone.worst_ahead > 0.0 ? "ahead of" : "behind", ahead, s_ahead,
                             c_ahead, over, alone.checks, 2 * MAX_PKT_BYTES));
        end
      end
    endtask
  endclass

  // Eight slices of mixed weights and lengths under a MAC that returns each packet's units as it
  // leaves a line-rate wire. Two slices stay on, the other six switch on and off, and every
  // slice is offered a quarter of the line rate while it is on.
  class gk_test_gps_mix8 extends gk_test_weight_share;
    localparam int unsigned SLICES = 8;
    localparam int unsigned ALWAYS_ON = 2;
    localparam longint RUN_CYCLES = 300000;
    localparam longint TOGGLE_MIN = 2000;
    localparam longint TOGGLE_MAX = 6000;
    localparam real SHARE_WHILE_ON = 0.25;
    // Slice numbers of the default build, taken modulo the slices of the build
    int unsigned numbers[SLICES] = '{8, 17, 58, 27, 4, 37, 54, 47};
    int unsigned weights[SLICES] = '{1, 3118, 712, 472, 282, 1000, 17, 1593};
    int unsigned shortest[SLICES] = '{1500, 64, 64, 1500, 64, 64, 1500, 64};
    int unsigned longest[SLICES] = '{9216, 1518, 200, 9216, 1518, 200, 9216, 1518};

    virtual task body();
      bit on[SLICES];
      int unsigned slices[$];
      int unsigned phases;
      max_cycles = RUN_CYCLES + 400000;
      expect_all_delivered = 0;
      env.credit.drain = gk_credit_model::DRAIN_PACKET;
      start_test();

      // Commit the weights before any traffic
      foreach (numbers[i]) begin
        slices.push_back(numbers[i] % NUM_SLICES);
        regs.slice_write(slices[i], S_INV_WEIGHT, inv_weight(weights[i]));
        progress($sformatf("slice %0d: weight %0d, %0d to %0d bytes%s", slices[i], weights[i],
                           shortest[i], longest[i], i < ALWAYS_ON ? ", always on" : ""));
      end
      regs.commit();

      // Toggle each of the switching slices with even odds at the end of every phase
      begin_phase();
      foreach (on[i]) on[i] = i < ALWAYS_ON || $urandom_range(1) == 1;
      phases = 0;
      while (env.vif.cycle < phase_start + RUN_CYCLES) begin
        string listed;
        mix.clear();
        listed = "";
        foreach (on[i]) begin
          if (!on[i]) continue;
          mix.add(slices[i], 1.0, shortest[i], longest[i], 2);
          listed = {listed, $sformatf(" %0d", slices[i])};
        end
        env.source.rate = SHARE_WHILE_ON * real'(mix.slices.size());
        if (phases % 10 == 0) progress($sformatf("phase %0d: slices%s on", phases, listed));
        feed_until(env.vif.cycle + $urandom_range(TOGGLE_MAX, TOGGLE_MIN));
        for (int unsigned i = ALWAYS_ON; i < SLICES; i++) if ($urandom_range(1) == 1) on[i] = !on[i];
        phases++;
      end
      quiet_drain();
      end_phase("gps_mix", $sformatf("eight slices, six switching in %0d phases", phases), slices);
      end_run();
    endtask
  endclass

  // Four backlogged slices under a MAC that returns each packet's units as it leaves a
  // line-rate wire. Commits 6,000 cycles apart raise slice 0 from weight 1 to 4,095 and drop the
  // others to 1 to 50, and give every slice a random weight, in turn.
  class gk_test_gps_switch4 extends gk_test_weight_share;
    localparam int unsigned SLICES = 4;
    localparam int unsigned COMMITS = 6;
    localparam longint COMMIT_SPACING = 6000;
    localparam longint SETTLE_CYCLES = 12000;
    // Line rate offered to every slice beyond its fluid share, so that each stays backlogged
    localparam real SPARE_SHARE = 0.2;

    // Draw a weight from 1 to 4,095 on a log scale
    static function int unsigned random_weight();
      int unsigned weight;
      weight = int'($pow(4095.0, real'($urandom_range(1000)) / 1000.0));
      return weight < 1 ? 1 : weight;
    endfunction

    // Commit the weights and offer each slice its fluid share of the line and the spare share
    task set_weights(int unsigned weights[SLICES]);
      string listed;
      real total;
      listed = "";
      total = 0.0;
      foreach (weights[s]) begin
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(weights[s]));
        listed = {listed, $sformatf(" %0d", weights[s])};
        total += effective_weight(inv_weight(weights[s]));
      end
      regs.commit();
      mix.clear();
      env.source.rate = 0.0;
      foreach (weights[s]) begin
        real share;
        share = SPARE_SHARE + effective_weight(inv_weight(weights[s])) / total;
        mix.add(s, share, 64, s == 0 ? MAX_PKT_BYTES : 1518, s == 0 ? 2 : 4);
        env.source.rate += share;
      end
      progress($sformatf("weights of slices 0 to %0d:%s, %0.2f of the line rate offered",
                         SLICES - 1, listed, env.source.rate));
    endtask

    virtual task body();
      int unsigned weights[SLICES];
      int unsigned slices[$];
      max_cycles = 2000000;
      expect_all_delivered = 0;
      env.credit.drain = gk_credit_model::DRAIN_PACKET;
      start_test();
      for (int unsigned s = 0; s < SLICES; s++) slices.push_back(s);
      weights = '{1, 4095, 4095, 4095};
      set_weights(weights);
      begin_phase();
      feed_until(env.vif.cycle + COMMIT_SPACING);

      // Alternate the raise of slice 0 with random weights on every slice
      for (int unsigned k = 0; k < COMMITS; k++) begin
        if (k % 2 == 0) begin
          weights[0] = 4095;
          for (int unsigned s = 1; s < SLICES; s++) weights[s] = $urandom_range(50, 1);
        end else begin
          foreach (weights[s]) weights[s] = random_weight();
        end
        set_weights(weights);
        feed_until(env.vif.cycle + COMMIT_SPACING);
      end
      feed_until(env.vif.cycle + SETTLE_CYCLES);
      quiet_drain();
      end_phase("gps_switch", $sformatf("four backlogged slices across %0d commits", COMMITS), slices);
      end_run();
    endtask
  endclass

  // One weight-63 slice of 78-byte packets beside 63 weight-1 slices of 9,216-byte packets,
  // under a MAC that returns each packet's units as it leaves a line-rate wire. Every slice fills
  // its reservation while the credits are held, so all are backlogged from the first start.
  class gk_test_gps_light63 extends gk_test_weight_share;
    localparam int unsigned SLICES = 64;
    localparam int unsigned LIGHT_SLICE = 20;
    localparam int unsigned LIGHT_WEIGHT = 63;
    localparam int unsigned LIGHT_BYTES = 78;
    localparam int unsigned HEAVY_BACKLOG = 2;
    localparam longint RUN_CYCLES = 100000;
    localparam int unsigned MAC_POOL = 256;

    function gk_packet backlog_packet(int unsigned s, int unsigned k);
      gk_packet p;
      p = plain(uc_flow(s, s == LIGHT_SLICE ? k % 4 : 0), s,
                s == LIGHT_SLICE ? LIGHT_BYTES : MAX_PKT_BYTES);
      p.may_drop = 1;
      return p;
    endfunction

    virtual task body();
      int unsigned slices[$];
      int unsigned waiting;
      max_cycles = RUN_CYCLES + 400000;
      expect_all_delivered = 0;
      if (NUM_SLICES < SLICES) begin
        gk_log::error($sformatf("the test needs %0d slices and this build has %0d", SLICES,
                                NUM_SLICES));
        return;
      end
      env.credit.drain = gk_credit_model::DRAIN_PACKET;
      env.credit.pool = 0;
      env.source.rate = 0.0;
      start_test();

      // Reserve an equal part of the buffer for every slice and leave no shared pool, so that no
      // slice is kept out by the others while the credits are held
      for (int unsigned s = 0; s < SLICES; s++) begin
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(s == LIGHT_SLICE ? LIGHT_WEIGHT : 1));
        regs.slice_write(s, S_RESERVED_CELLS, NUM_CELLS / SLICES);
        slices.push_back(s);
      end
      regs.commit();
      progress($sformatf("slice %0d at weight %0d with %0d-byte packets, %0d slices at weight 1 with %0d-byte packets",
                         LIGHT_SLICE, LIGHT_WEIGHT, LIGHT_BYTES, SLICES - 1, MAX_PKT_BYTES));

      // Fill the reservations with the credits held
      begin_phase();
      for (int unsigned s = 0; s < SLICES; s++) begin
        int unsigned count;
        count = s == LIGHT_SLICE ? NUM_CELLS / SLICES : HEAVY_BACKLOG;
        for (int unsigned k = 0; k < count; k++) env.source.push(backlog_packet(s, k));
      end
      wait_source_idle();
      env.wait_cycles(200);
      waiting = 0;
      foreach (slices[s]) if (probe.last_in.exists(s)) waiting++;
      if (waiting < SLICES)
        gk_log::error($sformatf("only %0d of %0d slices had a packet in before the credits came",
                                waiting, SLICES));
      if (env.out_monitor.packets != 0)
        gk_log::error($sformatf("%0d packets left before any credit", env.out_monitor.packets));

      // Return the pool and keep every slice offered more than its fluid share
      progress($sformatf("every slice has its backlog in, %0d credit units returned", MAC_POOL));
      env.credit.pending += MAC_POOL;
      env.source.rate = 1.5;
      mix.clear();
      for (int unsigned s = 0; s < SLICES; s++)
        if (s == LIGHT_SLICE) mix.add(s, real'(SLICES - 1), LIGHT_BYTES, LIGHT_BYTES, 4);
        else mix.add(s, 1.0, MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      feed_until(env.vif.cycle + RUN_CYCLES);
      quiet_drain();
      end_phase("gps_light", "weight 63 of 78 bytes beside 63 slices of weight 1", slices);
      end_run();
    endtask
  endclass

  // Weighted share under a MAC that holds 144 to 300 credit units and returns each packet's
  // units once the packet has left a line-rate wire
  virtual class gk_test_gps_open extends gk_test_weight_share;
    // ALPHA_SHIFT of k = 3, alpha 8
    localparam int unsigned ALPHA_EIGHT = 3;
    localparam int unsigned POOL_MIN = 144;
    localparam int unsigned POOL_MAX = 300;
    int unsigned mac_pool;

    // Draw the pool, and hold it back from reset when asked
    function void open_mac(bit hold);
      mac_pool = $urandom_range(POOL_MAX, POOL_MIN);
      env.credit.drain = gk_credit_model::DRAIN_PACKET;
      env.credit.pool = hold ? 0 : mac_pool;
      if (hold) progress($sformatf("MAC credit pool of %0d units, held until the backlog is in", mac_pool));
      else progress($sformatf("MAC credit pool of %0d units", mac_pool));
    endfunction

    // Fail the run when the build has too few slices
    function bit enough_slices(int unsigned needed);
      if (NUM_SLICES >= needed) return 1'b1;
      gk_log::error($sformatf("the test needs %0d slices and this build has %0d", needed,
                              NUM_SLICES));
      return 1'b0;
    endfunction
  endclass

  // Eight slices of mixed weights and lengths. The first two stay on, and each of the other six
  // switches on and off on its own random spans.
  class gk_test_gps_onoff8 extends gk_test_gps_open;
    localparam int unsigned SLICES = 8;
    localparam int unsigned ALWAYS_ON = 2;
    localparam longint ON_MIN = 1500;
    localparam longint ON_MAX = 30000;
    localparam longint OFF_MIN = 1000;
    localparam longint OFF_MAX = 22500;
    localparam real SHARE_WHILE_ON = 0.25;
    localparam longint DEFAULT_RUN_CYCLES = 50000;
    localparam longint SMALL_RUN_CYCLES = 160000;
    int unsigned default_numbers[SLICES] = '{8, 17, 58, 27, 4, 37, 54, 47};
    int unsigned default_weights[SLICES] = '{1, 3118, 712, 472, 282, 1000, 17, 1593};
    int unsigned small_weights[SLICES] = '{1, 1288, 2, 1055, 63, 3264, 17, 3000};
    int unsigned shortest[SLICES] = '{1500, 64, 64, 1500, 64, 64, 1500, 64};
    int unsigned longest[SLICES] = '{9216, 1518, 200, 9216, 1518, 200, 9216, 1518};

    static function longint span(bit on);
      return on ? $urandom_range(ON_MAX, ON_MIN) : $urandom_range(OFF_MAX, OFF_MIN);
    endfunction

    virtual task body();
      int unsigned slices[$];
      int unsigned weights[SLICES];
      bit on[SLICES];
      longint switch_at[SLICES];
      longint run_cycles;
      int unsigned switches;
      max_cycles = SMALL_RUN_CYCLES + 400000;
      expect_all_delivered = 0;
      if (!enough_slices(SLICES)) return;
      open_mac(1'b0);
      start_test();

      // Take the slices and weights of the default build where it has them
      if (NUM_SLICES >= 64) begin
        foreach (default_numbers[i]) slices.push_back(default_numbers[i]);
        weights = default_weights;
        run_cycles = DEFAULT_RUN_CYCLES;
      end else begin
        for (int unsigned i = 0; i < SLICES; i++) slices.push_back(i);
        weights = small_weights;
        run_cycles = SMALL_RUN_CYCLES;
      end

      // Commit the weights before any traffic
      foreach (slices[i]) begin
        string pattern;
        pattern = "switching";
        if (i < ALWAYS_ON) pattern = "always on";
        regs.slice_write(slices[i], S_INV_WEIGHT, inv_weight(weights[i]));
        regs.slice_write(slices[i], S_ALPHA_SHIFT, ALPHA_EIGHT);
        progress($sformatf("slice %0d: weight %0d, %0d to %0d bytes, %s", slices[i], weights[i],
                           shortest[i], longest[i], pattern));
      end
      regs.commit();

      // Draw the first state and span of every switching slice
      begin_phase();
      foreach (on[i]) begin
        on[i] = i < ALWAYS_ON || $urandom_range(1) == 1;
        switch_at[i] = phase_start + span(on[i]);
      end
      switches = 0;
      while (env.vif.cycle < phase_start + run_cycles) begin
        string listed;
        longint next_switch;

        // Offer a quarter of the line rate to every slice that is on
        mix.clear();
        listed = "";
        foreach (on[i]) begin
          if (!on[i]) continue;
          mix.add(slices[i], 1.0, shortest[i], longest[i], 4);
          listed = {listed, $sformatf(" %0d", slices[i])};
        end
        env.source.rate = SHARE_WHILE_ON * real'(mix.slices.size());
        progress($sformatf("slices%s on", listed));

        // Run to the next end of a span
        next_switch = phase_start + run_cycles;
        for (int unsigned i = ALWAYS_ON; i < SLICES; i++)
          if (switch_at[i] < next_switch) next_switch = switch_at[i];
        feed_until(next_switch);

        // Switch every slice whose span has ended
        for (int unsigned i = ALWAYS_ON; i < SLICES; i++)
          if (switch_at[i] <= env.vif.cycle) begin
            on[i] = !on[i];
            switch_at[i] = env.vif.cycle + span(on[i]);
            switches++;
          end
      end
      quiet_drain();
      end_phase("gps_onoff", $sformatf("eight slices, six switching %0d times in %0d cycles",
                                       switches, run_cycles), slices);
      end_run();
    endtask
  endclass

  // Four backlogged slices, each offered half the line rate. Six commits alternately raise
  // slice 0 from weight 1 to 4,095 with the others at 1 to 50, and give every slice a random
  // weight from 1 to 4,095.
  class gk_test_gps_switch4_half extends gk_test_gps_open;
    localparam int unsigned SLICES = 4;
    localparam int unsigned COMMITS = 6;
    localparam longint DEFAULT_SPACING = 6000;
    localparam longint SMALL_SPACING = 20000;
    localparam real SHARE = 0.5;
    int unsigned slices[$];

    task set_weights(int unsigned weights[SLICES]);
      string listed;
      listed = "";
      foreach (weights[i]) begin
        regs.slice_write(slices[i], S_INV_WEIGHT, inv_weight(weights[i]));
        listed = {listed, $sformatf(" %0d", weights[i])};
      end
      regs.commit();
      progress($sformatf("weights%s committed on slices %0d, %0d, %0d and %0d", listed,
                         slices[0], slices[1], slices[2], slices[3]));
    endtask

    virtual task body();
      int unsigned weights[SLICES];
      longint spacing;
      max_cycles = SMALL_SPACING * (COMMITS + 1) + 400000;
      expect_all_delivered = 0;
      if (!enough_slices(SLICES)) return;
      open_mac(1'b0);
      start_test();

      // Spread the slices over the build
      for (int unsigned i = 0; i < SLICES; i++) slices.push_back(i * NUM_SLICES / SLICES);
      spacing = NUM_SLICES >= 64 ? DEFAULT_SPACING : SMALL_SPACING;
      foreach (slices[i]) regs.slice_write(slices[i], S_ALPHA_SHIFT, ALPHA_EIGHT);
      weights = '{1, 4095, 4095, 4095};
      set_weights(weights);

      // Offer every slice half the line rate
      mix.clear();
      foreach (slices[i]) mix.add(slices[i], SHARE, 64, i == 0 ? MAX_PKT_BYTES : 1518, 4);
      env.source.rate = SHARE * real'(SLICES);
      progress($sformatf("%0.2f of the line rate offered, commits %0d cycles apart",
                         env.source.rate, spacing));
      begin_phase();
      feed_until(env.vif.cycle + spacing);

      // Alternate the raise of slice 0 with random weights on every slice
      for (int unsigned k = 0; k < COMMITS; k++) begin
        if (k % 2 == 0) begin
          weights[0] = 4095;
          for (int unsigned i = 1; i < SLICES; i++) weights[i] = $urandom_range(50, 1);
        end else begin
          foreach (weights[i]) weights[i] = $urandom_range(4095, 1);
        end
        set_weights(weights);
        feed_until(env.vif.cycle + spacing);
      end
      quiet_drain();
      end_phase("gps_switch_half", $sformatf("four slices at half the line rate across %0d commits",
                                             COMMITS), slices);
      end_run();
    endtask
  endclass

  // One weight-63 slice of 78-byte packets beside 63 weight-1 slices of 9,216-byte packets, all
  // backlogged before the first start. With a backlog of one packet a heavy slice holds only
  // what its 40 reserved cells take.
  class gk_test_gps_light63_open extends gk_test_gps_open;
    localparam int unsigned SLICES = 64;
    localparam int unsigned LIGHT_SLICE = 20;
    localparam int unsigned LIGHT_WEIGHT = 63;
    localparam int unsigned LIGHT_BYTES = 78;
    localparam int unsigned LIGHT_RESERVED = 64;
    localparam int unsigned HEAVY_RESERVED = 40;
    localparam real LIGHT_BYTES_PER_CYCLE = 24.0;
    localparam real HEAVY_BYTES_PER_CYCLE = 40.0;
    localparam longint RUN_CYCLES = 60000;
    int unsigned heavy_backlog = 2;
    string check = "gps_light_open";

    function gk_packet backlog_packet(int unsigned s, int unsigned k);
      gk_packet p;
      p = plain(uc_flow(s, s == LIGHT_SLICE ? k % 4 : 0), s,
                s == LIGHT_SLICE ? LIGHT_BYTES : MAX_PKT_BYTES);
      p.may_drop = 1;
      return p;
    endfunction

    virtual task body();
      int unsigned slices[$];
      int unsigned waiting;
      real line;
      max_cycles = RUN_CYCLES + 400000;
      expect_all_delivered = 0;
      if (!enough_slices(SLICES)) return;
      open_mac(1'b1);
      env.source.rate = 0.0;
      start_test();

      // Commit the weights and reservations before any traffic
      for (int unsigned s = 0; s < SLICES; s++) begin
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(s == LIGHT_SLICE ? LIGHT_WEIGHT : 1));
        regs.slice_write(s, S_RESERVED_CELLS, s == LIGHT_SLICE ? LIGHT_RESERVED : HEAVY_RESERVED);
        slices.push_back(s);
      end
      regs.commit();
      progress($sformatf("slice %0d at weight %0d with %0d-byte packets and %0d reserved cells, %0d slices at weight 1 with %0d-byte packets, %0d reserved cells and a backlog of %0d",
                         LIGHT_SLICE, LIGHT_WEIGHT, LIGHT_BYTES, LIGHT_RESERVED, SLICES - 1,
                         MAX_PKT_BYTES, HEAVY_RESERVED, heavy_backlog));

      // Fill the backlog with the credits held. The light slice goes in first, so that the
      // cells decided before the other slices arrive are its 78-byte packets and no heavy slice
      // starts with a jumbo packet decided ahead.
      begin_phase();
      for (int unsigned k = 0; k < LIGHT_RESERVED; k++) env.source.push(backlog_packet(LIGHT_SLICE, k));
      for (int unsigned s = 0; s < SLICES; s++)
        if (s != LIGHT_SLICE)
          for (int unsigned k = 0; k < heavy_backlog; k++) env.source.push(backlog_packet(s, k));
      wait_source_idle();
      env.wait_cycles(200);
      waiting = 0;
      foreach (slices[s]) if (probe.last_in.exists(s)) waiting++;
      if (waiting < SLICES)
        gk_log::error($sformatf("only %0d of %0d slices had a packet in before the credits came",
                                waiting, SLICES));
      if (env.out_monitor.packets != 0)
        gk_log::error($sformatf("%0d packets left before any credit", env.out_monitor.packets));

      // Return the pool and offer 24 and 40 bytes per cycle of the 31.25-byte line.
      // Together they are above what s_axis carries in 78-byte packets, so the source runs back
      // to back and the shares set the split.
      env.credit.pending += mac_pool;
      line = real'(LINE_QBYTES_PER_CYCLE) / 4.0;
      env.source.rate = (LIGHT_BYTES_PER_CYCLE + HEAVY_BYTES_PER_CYCLE) / line;
      mix.clear();
      for (int unsigned s = 0; s < SLICES; s++)
        if (s == LIGHT_SLICE) mix.add(s, LIGHT_BYTES_PER_CYCLE, LIGHT_BYTES, LIGHT_BYTES, 4);
        else mix.add(s, HEAVY_BYTES_PER_CYCLE / real'(SLICES - 1), MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      progress($sformatf("every slice has its backlog in, %0d credit units returned, %0.2f of the line rate offered",
                         mac_pool, env.source.rate));
      feed_until(env.vif.cycle + RUN_CYCLES);
      quiet_drain();
      end_phase(check, "weight 63 of 78 bytes beside 63 slices of weight 1", slices);
      end_run();
    endtask
  endclass

  // Eight backlogged slices and many weight switches. The first test slice alternates between
  // weight 1 and 4,095, the next four take random weights from 2,048 to 4,095 and the last three
  // random weights from 1 to 4,095, at commits 2,000 to 4,000 cycles apart. A slice at weight 1
  // beside the heavy slices is served now and then, so at its raise S - V holds a lead or lag of
  // a few bytes, which the hold of S at the switch turns into up to one maximum packet.
  class gk_test_gps_switch_claim extends gk_test_gps_open;
    localparam int unsigned SLICES = 8;
    localparam int unsigned HEAVY_LAST = 4;
    localparam int unsigned COMMITS = 20;
    localparam longint SPACING_MIN = 2000;
    localparam longint SPACING_MAX = 4000;
    localparam real SHARE = 0.5;
    localparam int unsigned HEAVY_MIN = 2048;
    int unsigned slices[$];
    int unsigned weights[SLICES];
    int unsigned longest[SLICES] = '{1518, 1518, 1518, 1518, 1518, 9216, 9216, 9216};

    static function int unsigned log_weight();
      int unsigned weight;
      weight = int'($pow(4095.0, real'($urandom_range(1000)) / 1000.0));
      return weight < 1 ? 1 : weight;
    endfunction

    task set_weights();
      string listed;
      listed = "";
      foreach (weights[i]) begin
        regs.slice_write(slices[i], S_INV_WEIGHT, inv_weight(weights[i]));
        listed = {listed, $sformatf(" %0d", weights[i])};
      end
      regs.commit();
      progress($sformatf("weights%s committed", listed));
    endtask

    // Packets of a slice decided from the given decision on
    function int unsigned decided_from(int unsigned s, longint decision);
      int unsigned n;
      n = 0;
      for (longint k = decision; k < probe.sent.size(); k++) if (probe.sent[k].slice == s) n++;
      return n;
    endfunction

    // Lead of every slice over its fluid service in the reference, just before the first beat
    // of the first decision under each named switch
    function void switch_leads();
      real most_lead;
      real most_lag;
      real beyond;
      int unsigned k;
      int unsigned named;
      real lead[int unsigned];
      most_lead = 0.0;
      most_lag = 0.0;
      beyond = 0.0;
      named = 0;
      k = 0;
      foreach (sb.switches[i]) begin
        longint first;
        string listed;
        if (!sb.switches[i].named || sb.switches[i].value == 0 ||
            sb.switches[i].value >= probe.sent.size())
          continue;
        first = probe.sent[sb.switches[i].value].valid_cycle;

        // Take the last check of each slice before that first beat
        while (k < sb.gps.kept_cycle.size() && sb.gps.kept_cycle[k] < first) begin
          lead[sb.gps.kept_slice[k]] = sb.gps.kept_served[k] - sb.gps.kept_fluid[k];
          k++;
        end
        listed = "";
        foreach (slices[j]) begin
          real x;
          if (!lead.exists(slices[j])) continue;
          x = lead[slices[j]];
          listed = {listed, $sformatf(" %0.0f", x)};
          if (x > most_lead) most_lead = x;
          if (-x > most_lag) most_lag = -x;
          if (-x - real'(MAX_PKT_BYTES) > beyond) beyond = -x - real'(MAX_PKT_BYTES);
        end
        named++;
        progress($sformatf("switch in cycle %0d from decision %0d, leads over fluid GPS of slices %0d to %0d:%s",
                           sb.switches[i].cycle, sb.switches[i].value, slices[0], slices[$],
                           listed));
      end
      figure($sformatf("reference at %0d switches: largest lead %0.0f bytes, largest lag %0.0f bytes, largest lag beyond one maximum packet %0.0f bytes",
                       named, most_lead, most_lag, beyond));
    endfunction

    virtual task body();
      longint spacing;
      max_cycles = SPACING_MAX * (COMMITS + 1) + 400000;
      expect_all_delivered = 0;
      if (!enough_slices(SLICES)) return;
      open_mac(1'b0);
      start_test();

      // Spread the slices over the build
      for (int unsigned i = 0; i < SLICES; i++) slices.push_back(i * NUM_SLICES / SLICES);
      foreach (slices[i]) regs.slice_write(slices[i], S_ALPHA_SHIFT, ALPHA_EIGHT);
      foreach (weights[i]) weights[i] = i == 0 ? 1 : 4095;
      set_weights();

      // Offer every slice half the line rate on two flows
      mix.clear();
      foreach (slices[i]) mix.add(slices[i], SHARE, 64, longest[i], 2);
      env.source.rate = SHARE * real'(SLICES);
      progress($sformatf("%0.2f of the line rate offered, commits %0d to %0d cycles apart",
                         env.source.rate, SPACING_MIN, SPACING_MAX));
      begin_phase();
      sb.gps.keep_checks = 1;
      feed_until(env.vif.cycle + SPACING_MAX);

      // Toggle the first slice and draw the others at every commit
      for (int unsigned k = 0; k < COMMITS; k++) begin
        longint from;
        weights[0] = weights[0] == 1 ? 4095 : 1;
        for (int unsigned i = 1; i < SLICES; i++)
          weights[i] = i <= HEAVY_LAST ? $urandom_range(4095, HEAVY_MIN) : log_weight();
        set_weights();
        from = env.vif.cycle;
        spacing = $urandom_range(SPACING_MAX, SPACING_MIN);
        feed_until(from + spacing);

        // Report the first slice from the first decision under the new weights
        if (sb.switches.size() == 0 || !sb.switches[$].named) begin
          gk_log::error($sformatf("no COMMIT_DECISIONS value for the commit before cycle %0d", from));
          continue;
        end
        progress($sformatf("slice %0d at weight %0d: %0d packets decided from decision %0d in %0d cycles, %0.0f bytes ahead of fluid GPS",
                           slices[0], weights[0], decided_from(slices[0], sb.switches[$].value),
                           sb.switches[$].value, spacing,
                           sb.gps.served[slices[0]] - sb.gps.fluid[slices[0]]));
      end
      quiet_drain();
      end_phase("gps_switch_claim", $sformatf("eight slices across %0d commits", COMMITS), slices);
      figure($sformatf("GPS check: %s", sb.gps.summary()));
      switch_leads();
      sb.gps.keep_checks = 0;
    endtask
  endclass

  // Scheduler tests by name
  function automatic gk_test sched_test(string name);
    case (name)
      "guarantee_full_2": begin
        gk_test_guarantee_full t = new();
        t.committed = 2;
        return t;
      end
      "guarantee_full_8": begin
        gk_test_guarantee_full t = new();
        t.committed = 8;
        return t;
      end
      "guarantee_fit_2": begin
        gk_test_guarantee_full t = new();
        t.committed = 2;
        t.link_gbps = 100.0 * 1518.0 / real'(1518 + WIRE_OVERHEAD_BYTES);
        return t;
      end
      "guarantee_fit_8": begin
        gk_test_guarantee_full t = new();
        t.committed = 8;
        t.link_gbps = 100.0 * 1518.0 / real'(1518 + WIRE_OVERHEAD_BYTES);
        return t;
      end
      "guarantee_fit_low": begin
        gk_test_guarantee_full t = new();
        t.committed = 2;
        t.low_slice = 1;
        t.link_gbps = 100.0 * 1518.0 / real'(1518 + WIRE_OVERHEAD_BYTES);
        return t;
      end
      "guarantee_edge_2": begin
        gk_test_guarantee_edge t = new();
        t.committed = 2;
        t.len_min = 78;
        return t;
      end
      "guarantee_edge_8": begin
        gk_test_guarantee_edge t = new();
        t.committed = 8;
        return t;
      end
      "guarantee_edge_64": begin
        gk_test_guarantee_edge t = new();
        t.committed = NUM_SLICES;
        return t;
      end
      "guarantee_edge_deep": begin
        gk_test_guarantee_edge t = new();
        t.committed = 2;
        t.deep = 1;
        return t;
      end
      "guarantee_y4": begin
        gk_test_guarantee_edge t = new();
        t.committed = 2;
        t.y4 = 1;
        return t;
      end
      "weight_join": begin gk_test_weight_join t = new(); return t; end
      "weight_rejoin": begin gk_test_weight_rejoin t = new(); return t; end
      "weight_raise": begin gk_test_weight_raise t = new(); return t; end
      "weight_random16": begin gk_test_weight_random16 t = new(); return t; end
      "gps_mix8": begin gk_test_gps_mix8 t = new(); return t; end
      "gps_switch4": begin gk_test_gps_switch4 t = new(); return t; end
      "gps_light63": begin gk_test_gps_light63 t = new(); return t; end
      "gps_onoff8": begin gk_test_gps_onoff8 t = new(); return t; end
      "gps_switch4_half": begin gk_test_gps_switch4_half t = new(); return t; end
      "gps_light63_open": begin gk_test_gps_light63_open t = new(); return t; end
      "gps_switch_claim": begin gk_test_gps_switch_claim t = new(); return t; end
      "gps_light63_reserved": begin
        gk_test_gps_light63_open t = new();
        t.heavy_backlog = 1;
        t.check = "gps_light_reserved";
        return t;
      end
      default: return null;
    endcase
  endfunction
