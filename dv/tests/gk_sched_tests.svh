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

      // Serve the same releases by the scheduler rules of the reference model alone, with the
      // 72-cell lead, and measure the same windows
      begin
        gk_guarantee_checker alone;
        gk_gps_checker unused;
        int unsigned over;
        alone = new(NUM_SLICES);
        alone.quiet = 1'b1;
        for (int unsigned s = 0; s < NUM_SLICES; s++)
          alone.set_rate(s, sb.model.history[$].slice[s].commit.rate);
        unused = rules_alone(sb, sb.model.history[$], 72, real'(LINE_QBYTES_PER_CYCLE) / 4.0,
                             WIRE_OVERHEAD_BYTES, 1'b0, over, alone);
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
      default: return null;
    endcase
  endfunction
