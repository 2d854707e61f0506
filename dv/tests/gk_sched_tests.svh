// Scheduler tests

  // Committed slices whose rates sum to the link, at the smallest legal depth, against a flood.
  // The full runs sum to the line rate in packet bytes, the fit runs to the packet bytes that the
  // line carries at the committed slices' shortest packet, 1,518 bytes plus the wire overhead.
  class gk_test_guarantee_full extends gk_uc_test;
    int unsigned committed = 2;
    real link_gbps = 100.0;

    virtual task body();
      real gbps;
      longint unsigned least_all;
      longint commit_cycle;
      gk_sched_replay replay;
      max_cycles = 700000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();

      // Split the link among the committed slices, each with depth 0 and its own reservation
      gbps = link_gbps / real'(committed);
      for (int unsigned k = 0; k < committed; k++) begin
        set_commit(1 + k, gbps, 0);
        regs.slice_write(1 + k, S_RESERVED_CELLS, NUM_CELLS / (2 * committed));
      end
      for (int unsigned s = 16; s < 32; s++) regs.slice_write(s, S_ALPHA_SHIFT, 3);
      regs.commit();
      commit_cycle = env.vif.cycle;
      progress($sformatf("%0d slices committed %0.2f Gb/s each with depth 0, slices 16 to 31 flood",
                         committed, gbps));

      // Offer each committed slice about 1.3 times its rate and flood the rest at 180%
      env.source.rate = 1.8;
      mix.clear();
      for (int unsigned k = 0; k < committed; k++)
        mix.add(1 + k, 0.72 / real'(committed), 1518, MAX_PKT_BYTES, 4);
      for (int unsigned s = 16; s < 32; s++) mix.add(s, 0.28 / 16.0, 78, MAX_PKT_BYTES, 2);
      feed_until(env.vif.cycle + 240000);
      quiet_drain();

      // Take the scoreboard's windows, which lie inside each slice's backlog
      sb.guarantee.final_check();
      least_all = '1;
      for (int unsigned k = 0; k < committed; k++) begin
        int unsigned s;
        s = 1 + k;
        if (!sb.guarantee.least_margin.exists(s)) begin
          gk_log::error($sformatf("slice %0d: no 65,536-cycle window inside its backlog", s));
          continue;
        end
        if (sb.guarantee.least_bytes[s] < least_all) least_all = sb.guarantee.least_bytes[s];
        figure($sformatf("slice %0d at %0.2f Gb/s, depth 0: least bytes in a 65,536-cycle window = %0d at cycle %0d, committed less one packet = %0.0f",
                         s, gbps, sb.guarantee.least_bytes[s], sb.guarantee.least_cycle[s],
                         sb.guarantee.least_need[s]));
      end
      figure($sformatf("%0d committed slices summing to %0.2f Gb/s, depth 0: least bytes of any slice in a window = %0d, target %0.0f, %0d windows, %0d short (target 0), %0d skipped across a change",
                       committed, link_gbps, least_all,
                       real'(rate_field(gbps)) / 4096.0 / 8.0 * 65536.0 - real'(MAX_PKT_BYTES),
                       sb.guarantee.windows, sb.guarantee.errors, sb.guarantee.skipped));
      figure($sformatf("GPS check: %s", sb.gps.summary()));
      if (sb.guarantee.windows == 0) gk_log::error("no guarantee window was checked");

      // Account for the least window and the first short ones of each slice from port events
      replay = sched_replay(probe, sb, sb.model.history[$], commit_cycle);
      progress($sformatf("replay of the scheduler rules from the commit: %s",
                         replay.kind_summary()));
      replay.print_mismatches(20, "TRACE");
      replay.print_excess_over_committed(20, "TRACE");
      for (int unsigned k = 0; k < committed; k++) begin
        int unsigned s;
        s = 1 + k;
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
      default: return null;
    endcase
  endfunction
