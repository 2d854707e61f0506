// Shaper setting edges

  localparam int unsigned PEAK_RATE_TOP = 24'hFF_FFFF;
  localparam int unsigned DEPTH_TOP = 1_048_575;
  localparam int unsigned WEIGHT_TOP = 4095;

  // Shared helpers of the shaper tests
  virtual class gk_shaper_test extends gk_uc_test;
    // Link time of the cells decided ahead of a first beat, as in peak_bound
    localparam longint LEAD_CYCLES = 2000;

    // Bucket depth in bytes with its floor, from the model's shaper rules
    function longint depth_bytes(gk_cfg_snapshot cfg, int unsigned s, bit committed);
      gk_sched_model rules;
      rules = new(cfg);
      if (committed) return rules.bucket_depth(cfg.slice[s].commit, gk_sched_model::COMMIT_FLOOR_PACKETS) >> RATE_FRAC_W;
      return rules.bucket_depth(cfg.slice[s].peak) >> RATE_FRAC_W;
    endfunction

    // Bytes per cycle of a rate field
    static function real per_cycle(int unsigned rate);
      return real'(rate) / real'(1 << RATE_FRAC_W) / real'(SHAPER_PERIOD);
    endfunction

    function longint bytes_started(int unsigned s, longint from, longint upto);
      longint sum;
      sum = 0;
      foreach (probe.sent[k])
        if (probe.sent[k].slice == s && probe.sent[k].first_cycle >= from &&
            probe.sent[k].first_cycle < upto)
          sum += probe.sent[k].length;
      return sum;
    endfunction

    // Slide a window over the first beats of a slice in [from, upto). No window may start more
    // than the bucket holds, the refills over the window and the decided lead, one overdrawn
    // packet and one more for the decision in progress.
    function void peak_windows(string check, int unsigned s, longint from, longint upto,
                               int unsigned rate, longint depth, longint window);
      longint starts[$];
      int unsigned lengths[$];
      real bound;
      longint sum;
      longint most;
      int unsigned low;
      int unsigned over;
      bound = per_cycle(rate) * real'(window + LEAD_CYCLES) + 2.0 * real'(MAX_PKT_BYTES) +
              real'(depth);
      foreach (probe.sent[k])
        if (probe.sent[k].slice == s && probe.sent[k].first_cycle >= from &&
            probe.sent[k].first_cycle < upto) begin
          starts.push_back(probe.sent[k].first_cycle);
          lengths.push_back(probe.sent[k].length);
        end
      sum = 0;
      most = 0;
      low = 0;
      over = 0;
      foreach (starts[k]) begin
        sum += lengths[k];
        while (starts[k] - starts[low] >= window) begin
          sum -= lengths[low];
          low++;
        end
        if (sum > most) most = sum;
        if (real'(sum) > bound) over++;
      end
      figure($sformatf("slice %0d, rate field %0d, depth %0d, cycles %0d to %0d: at most %0d bytes started in %0d cycles against %0.0f, %0d packets",
                       s, rate, depth, from, upto, most, window, bound, starts.size()));
      gk_log::check(check, over == 0,
                    $sformatf("slice %0d started more than its peak bucket allows at %0d first beats",
                              s, over));
    endfunction

    // Longest backlogged period of a slice as the guarantee checker places it
    function longint longest_backlog(int unsigned s);
      gk_tx_record list[$];
      longint longest;
      int first;
      if (!sb.guarantee.records.exists(s)) return 0;
      list = sb.guarantee.records[s];
      list.sort(r) with (r.start_cycle);
      longest = 0;
      first = 0;
      while (first < list.size()) begin
        int last;
        longint busy_end;
        busy_end = list[first].start_cycle;
        last = first;
        while (last + 1 < list.size() && list[last+1].release_cycle <= busy_end) begin
          last++;
          if (list[last].start_cycle > busy_end) busy_end = list[last].start_cycle;
        end
        if (busy_end - list[first].release_cycle > longest) longest = busy_end - list[first].release_cycle;
        first = last + 1;
      end
      return longest;
    endfunction

    // The committed settings of every slice must meet both conditions of the guarantee, so that
    // the scoreboard's window check applies
    function void require_conditions(int unsigned rates[], int unsigned shortest[],
                                     int unsigned longest[]);
      gk_commit_condition condition;
      condition = new();
      foreach (rates[s]) if (rates[s] != 0) condition.add(rates[s], shortest[s], longest[s]);
      progress(condition.summary());
      if (!condition.holds())
        gk_log::error("the committed settings lie outside the conditions of the guarantee");
    endfunction

    // Lift every shaper so that the backlog drains
    task unshape(int unsigned weight[]);
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        regs.slice_write(s, S_COMMIT_RATE, 0);
        regs.slice_write(s, S_COMMIT_INV_RATE, 0);
        regs.slice_write(s, S_PEAK_RATE, 32'h8000_0000);
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(weight[s]));
      end
      regs.commit();
    endtask
  endclass

  // An idle slice fills committed and peak buckets of 1,048,575 bytes at the line rate, a commit
  // drops both rates to the lowest encoding with the buckets full, and the slice bursts beside
  // weight-4,095 slices. It must take every decision until it has spent its depth, and never
  // more than its peak bucket gives.
  class gk_test_shaper_deep_burst extends gk_shaper_test;
    // Cycles from the release of a packet to its head competing
    localparam longint FETCH_CYCLES = 100;

    // First beats of the slice in egress order, and the earliest release among the packets
    // from each one on
    longint burst_beats[$];
    longint release_from[$];

    function void note_releases(int unsigned s);
      longint release_of[int unsigned];
      foreach (sb.sent[i]) if (sb.sent[i].slice == s) release_of[sb.sent[i].id] = sb.sent[i].release_cycle;
      foreach (probe.sent[k])
        if (probe.sent[k].slice == s && release_of.exists(probe.sent[k].id)) begin
          burst_beats.push_back(probe.sent[k].first_cycle);
          release_from.push_back(release_of[probe.sent[k].id]);
        end
      for (int i = release_from.size() - 2; i >= 0; i--)
        if (release_from[i+1] < release_from[i]) release_from[i] = release_from[i+1];
    endfunction

    // Earliest release of the slice's packets that start after cycle t. Every such packet was
    // decided after the packet that started in t.
    function longint waiting_since(longint t);
      foreach (burst_beats[i]) if (burst_beats[i] > t) return release_from[i];
      return 64'h7FFF_FFFF_FFFF_FFFF;
    endfunction

    virtual task body();
      int unsigned burst;
      int unsigned weight[];
      longint access;
      longint rate_from;
      longint lift_at;
      longint first_start;
      longint spent_at;
      longint depth;
      longint others;
      longint total;
      longint cumulative;
      gk_cfg_snapshot cfg;
      max_cycles = 900000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();
      burst = 1;
      weight = new[NUM_SLICES];
      foreach (weight[s]) weight[s] = s == burst ? 1 : WEIGHT_TOP;

      // Configure the deep slice at the highest rates, the others at weight 4,095
      for (int unsigned s = 0; s < NUM_SLICES; s++)
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(weight[s]));
      set_commit_field(burst, COMMIT_RATE_MAX, DEPTH_TOP);
      regs.slice_write(burst, S_PEAK_RATE, COMMIT_RATE_MAX);
      regs.slice_write(burst, S_PEAK_DEPTH, DEPTH_TOP);
      regs.slice_write(burst, S_RESERVED_CELLS, NUM_CELLS / 2);
      for (int unsigned s = 0; s < NUM_SLICES; s++)
        if (s != burst) regs.slice_write(s, S_ALPHA_SHIFT, 3'b101);
      regs.commit();
      progress("slice 1 idle at COMMIT_RATE and PEAK_RATE 1,024,000 with 1,048,575-byte depths");

      // Flood the others while the idle buckets fill
      mix.clear();
      for (int unsigned s = 0; s < NUM_SLICES; s++) if (s != burst) mix.add(s, 1.0, 256, 1518);
      feed_until(env.vif.cycle + 45000);

      // Drop both rates to the lowest encoding and keep the depths
      regs.slice_write(burst, S_COMMIT_RATE, COMMIT_RATE_MIN);
      regs.slice_write(burst, S_COMMIT_INV_RATE, commit_inv_for(COMMIT_RATE_MIN));
      regs.slice_write(burst, S_PEAK_RATE, COMMIT_RATE_MIN);
      regs.commit_write(access);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
      rate_from = access + 1;
      cfg = sb.model.history[$];
      depth = depth_bytes(cfg, burst, 1'b1);
      if (depth_bytes(cfg, burst, 1'b0) != depth)
        gk_log::error("committed and peak depths of the deep slice differ in the model");
      progress($sformatf("rates at %0d with full buckets of %0d bytes, slice 1 bursts", COMMIT_RATE_MIN,
                         depth));

      // Burst above the line rate, then let the slice starve on its empty buckets
      mix.clear();
      mix.add(burst, 1.0, 1024, 1518);
      feed_until(env.vif.cycle + 45000);
      mix.clear();
      for (int unsigned s = 0; s < NUM_SLICES; s++) mix.add(s, 1.0, 256, 1518);
      feed_until(env.vif.cycle + 60000);
      lift_at = env.vif.cycle;
      wait_source_idle();
      env.wait_cycles(3000);

      // Lift the shapers so that the starved backlog drains
      unshape(weight);
      quiet_drain();
      env.drain(20000);

      // Find the first beat of the burst and that of the packet whose decision spent the depth
      first_start = -1;
      spent_at = -1;
      cumulative = 0;
      foreach (probe.sent[k]) begin
        if (probe.sent[k].slice != burst || probe.sent[k].first_cycle < rate_from) continue;
        if (first_start < 0) first_start = probe.sent[k].first_cycle;
        cumulative += probe.sent[k].length;
        if (cumulative >= depth) begin
          spent_at = probe.sent[k].first_cycle;
          break;
        end
      end
      if (first_start < 0 || spent_at < 0) begin
        gk_log::check("burst_floor", 1'b0,
                      $sformatf("slice %0d started %0d bytes, less than its depth of %0d", burst,
                                cumulative, depth));
      end else begin
        int unsigned passed;
        int unsigned checked;
        longint bytes;
        passed = 0;
        checked = 0;
        bytes = 0;
        note_releases(burst);
        foreach (probe.sent[k]) begin
          longint t;
          t = probe.sent[k].first_cycle;
          if (probe.sent[k].slice == burst || t < first_start + LEAD_CYCLES || t >= spent_at)
            continue;
          checked++;
          if (waiting_since(t) <= t - LEAD_CYCLES - FETCH_CYCLES) begin
            passed++;
            bytes += probe.sent[k].length;
          end
        end
        figure($sformatf("slice %0d spent its %0d-byte depth from cycle %0d to %0d, %0d of %0d packets of other slices started then were decided while it held tokens and a head (target 0), %0d bytes",
                         burst, depth, first_start, spent_at, passed, checked, bytes));
        gk_log::check("burst_floor", passed == 0,
                      $sformatf("%0d packets of other slices decided ahead of slice %0d while it held committed tokens and a released packet",
                                passed, burst));
      end

      // Print the burst in steps of 10,000 cycles
      for (longint step = rate_from; step < lift_at; step += 10000) begin
        longint rest;
        rest = 0;
        for (int unsigned s = 0; s < NUM_SLICES; s++)
          if (s != burst) rest += bytes_started(s, step, step + 10000);
        progress($sformatf("cycles %0d to %0d: slice %0d started %0d bytes, the others %0d", step,
                           step + 10000, burst, bytes_started(burst, step, step + 10000), rest));
      end

      // The peak bucket gives the depth, refills at the lowest rate and one overdrawn packet
      total = bytes_started(burst, rate_from, lift_at);
      peak_windows("peak_ceiling", burst, rate_from, lift_at, COMMIT_RATE_MIN, depth,
                   lift_at - rate_from);
      figure($sformatf("slice %0d started %0d bytes on its %0d-byte buckets at the lowest rate",
                       burst, total, depth));
    endtask
  endclass

  // Committed slices whose peak rate lies below, above and far above the committed rate, at the
  // lowest and highest rate encodings and depths, beside unshaped slices of weight 1 and 4,095.
  // The scoreboard checks the committed windows, and the test every limited peak bucket.
  class gk_test_shaper_peak_commit extends gk_shaper_test;
    virtual task body();
      int unsigned commit_rate[];
      int unsigned commit_depth[];
      int unsigned peak_rate[];
      int unsigned peak_depth[];
      int unsigned weight[];
      real offered[];
      int unsigned shortest[];
      int unsigned longest[];
      real shaped_offer;
      longint access;
      longint from;
      longint upto;
      gk_cfg_snapshot cfg;
      max_cycles = 900000;
      expect_all_delivered = 0;
      env.source.rate = 1.8;
      start_test();
      commit_rate = new[NUM_SLICES];
      commit_depth = new[NUM_SLICES];
      peak_rate = new[NUM_SLICES];
      peak_depth = new[NUM_SLICES];
      weight = new[NUM_SLICES];
      offered = new[NUM_SLICES];
      shortest = new[NUM_SLICES];
      longest = new[NUM_SLICES];
      foreach (weight[s]) begin
        shortest[s] = 78;
        longest[s] = 1518;
        commit_rate[s] = 0;
        commit_depth[s] = 0;
        peak_rate[s] = 32'h8000_0000;
        peak_depth[s] = 0;
        weight[s] = s % 2 == 0 ? WEIGHT_TOP : 1;
        offered[s] = 0.0;
      end

      // Peak below committed on slice 1, peak at the top encoding on slice 2, peak at the
      // lowest encoding alone on slice 3, committed at the lowest encoding under a deep peak
      // on slice 4, and peak equal to committed on slice 5
      commit_rate[1] = rate_field(4.0);
      peak_rate[1] = rate_field(2.0);
      commit_rate[2] = rate_field(2.0);
      commit_depth[2] = DEPTH_TOP;
      peak_rate[2] = PEAK_RATE_TOP;
      peak_depth[2] = DEPTH_TOP;
      peak_rate[3] = COMMIT_RATE_MIN;
      weight[3] = WEIGHT_TOP;
      commit_rate[4] = COMMIT_RATE_MIN;
      commit_depth[4] = DEPTH_TOP;
      peak_rate[4] = rate_field(2.0);
      peak_depth[4] = DEPTH_TOP;
      weight[4] = WEIGHT_TOP;
      commit_rate[5] = rate_field(10.0);
      peak_rate[5] = rate_field(10.0);
      require_conditions(commit_rate, shortest, longest);

      // Write every slice in one commit
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        set_commit_field(s, commit_rate[s], commit_depth[s]);
        regs.slice_write(s, S_PEAK_RATE, peak_rate[s]);
        regs.slice_write(s, S_PEAK_DEPTH, peak_depth[s]);
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(weight[s]));
        if (s >= 1 && s <= 5) regs.slice_write(s, S_RESERVED_CELLS, NUM_CELLS / 10);
        else regs.slice_write(s, S_ALPHA_SHIFT, 3'b101);
      end
      regs.commit_write(access);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
      cfg = sb.model.history[$];
      from = access + 1;
      progress("slices 1 to 5 shaped at the rate and depth edges, the others flood");

      // Offer each shaped slice more than it may take, the rest to the flooders
      offered[1] = 6.0;
      offered[2] = 20.0;
      offered[3] = 1.0;
      offered[4] = 8.0;
      offered[5] = 20.0;
      shaped_offer = 0.0;
      foreach (offered[s]) shaped_offer += offered[s];
      mix.clear();
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        if (offered[s] > 0.0) mix.add(s, offered[s] / 180.0, 78, 1518);
        else mix.add(s, (1.0 - shaped_offer / 180.0) / real'(NUM_SLICES - 5), 64, 3000);
      end
      feed_until(env.vif.cycle + 260000);
      upto = env.vif.cycle;
      wait_source_idle();
      env.wait_cycles(3000);
      unshape(weight);
      quiet_drain();
      env.drain(20000);

      // Windows of the limited peak buckets, and the whole run at the lowest peak rate
      peak_windows("peak_window", 1, from, upto, peak_rate[1], depth_bytes(cfg, 1, 1'b0), 65536);
      peak_windows("peak_window", 4, from, upto, peak_rate[4], depth_bytes(cfg, 4, 1'b0), 65536);
      peak_windows("peak_window", 5, from, upto, peak_rate[5], depth_bytes(cfg, 5, 1'b0), 65536);
      peak_windows("peak_window", 4, from, upto, peak_rate[4], depth_bytes(cfg, 4, 1'b0),
                   upto - from);
      peak_windows("peak_ceiling", 3, from, upto, peak_rate[3], depth_bytes(cfg, 3, 1'b0),
                   upto - from);
      if (bytes_started(3, from, upto) < depth_bytes(cfg, 3, 1'b0) - MAX_PKT_BYTES)
        gk_log::error($sformatf("slice 3 started %0d bytes, below its full peak bucket of %0d",
                                bytes_started(3, from, upto), depth_bytes(cfg, 3, 1'b0)));
      sb.guarantee.final_check();
      foreach (commit_rate[s])
        if (commit_rate[s] != 0 && sb.guarantee.least_margin.exists(s))
          figure($sformatf("slice %0d: least bytes in a committed window %0d at cycle %0d, committed less one packet %0.0f",
                           s, sb.guarantee.least_bytes[s], sb.guarantee.least_cycle[s],
                           sb.guarantee.least_need[s]));
      foreach (commit_rate[s])
        figure($sformatf("slice %0d started %0d bytes, longest backlogged period %0d cycles", s,
                         bytes_started(s, from, upto), longest_backlog(s)));
      // Slice 2 takes excess share beside its committed rate, so only slices 1 and 5, which are
      // held to their committed rate by their peak buckets, must stay backlogged for a window
      foreach (commit_rate[s])
        if ((s == 1 || s == 5) && !sb.guarantee.least_margin.exists(s))
          gk_log::error($sformatf("slice %0d: no committed window inside its backlog", s));
    endtask
  endclass

  // Every slice of the build shaped at once, and commits that change rates, depths and weights
  // between 1 and 4,095 together while buckets are part full and packets are on the ports.
  // Slice 1 keeps weight 1 and its committed rate of 1 Gb/s across every commit, so its windows span the commits. The
  // last commit lifts every shaper and swaps the weights, and the weighted share is checked
  // from its switch on.
  class gk_test_shaper_commit_all extends gk_shaper_test;
    localparam int unsigned PHASES = 5;
    localparam longint PHASE_CYCLES = 40000;

    virtual task body();
      int unsigned commit_rate[];
      int unsigned peak_rate[];
      int unsigned peak_depth[];
      int unsigned weight[];
      int unsigned shortest[];
      int unsigned longest[];
      longint phase_start[$];
      gk_cfg_snapshot phase_cfg[$];
      int unsigned mid_egress;
      int unsigned mid_ingress;
      longint accesses[$];
      max_cycles = 1500000;
      expect_all_delivered = 0;
      env.source.rate = 1.8;
      start_test();
      commit_rate = new[NUM_SLICES];
      peak_rate = new[NUM_SLICES];
      peak_depth = new[NUM_SLICES];
      weight = new[NUM_SLICES];
      shortest = new[NUM_SLICES];
      longest = new[NUM_SLICES];
      mix.clear();
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        shortest[s] = s % 3 == 0 ? 8000 : 78;
        longest[s] = s % 3 == 0 ? MAX_PKT_BYTES : 1518;
        mix.add(s, s == 1 ? 0.25 : 0.75 / real'(NUM_SLICES - 1), shortest[s], longest[s]);
      end

      for (int unsigned phase = 0; phase < PHASES; phase++) begin
        longint access;
        int unsigned flavour;

        // Pick every slice's settings from the edges of each field
        foreach (weight[s]) begin
          flavour = (s + phase) % 4;
          weight[s] = (s + phase) % 2 == 0 ? 1 : WEIGHT_TOP;
          commit_rate[s] = 0;
          peak_rate[s] = 32'h8000_0000;
          peak_depth[s] = phase % 2 == 0 ? 0 : DEPTH_TOP;
          case (flavour)
            0: commit_rate[s] = COMMIT_RATE_MIN;
            1: peak_rate[s] = rate_field(1.0 + real'(phase));
            2: peak_rate[s] = PEAK_RATE_TOP;
            default: begin
              commit_rate[s] = rate_field(0.5);
              peak_rate[s] = phase % 2 == 0 ? COMMIT_RATE_MIN : rate_field(1.5);
            end
          endcase

          // Maximum packets take only the lowest committed rate, which is owed nothing in a window
          if (longest[s] == MAX_PKT_BYTES && commit_rate[s] > COMMIT_RATE_MIN)
            commit_rate[s] = COMMIT_RATE_MIN;
        end
        commit_rate[1] = rate_field(1.0);
        weight[1] = 1;
        peak_rate[1] = phase % 2 == 0 ? 32'h8000_0000 : PEAK_RATE_TOP;
        require_conditions(commit_rate, shortest, longest);
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          set_commit_field(s, commit_rate[s], phase % 2 == 0 ? DEPTH_TOP : 0);
          regs.slice_write(s, S_PEAK_RATE, peak_rate[s]);
          regs.slice_write(s, S_PEAK_DEPTH, peak_depth[s]);
          regs.slice_write(s, S_INV_WEIGHT, inv_weight(weight[s]));
          if (phase == 0) regs.slice_write(s, S_RESERVED_CELLS, NUM_CELLS / (2 * NUM_SLICES));
        end

        // Commit under load, counted below when it falls inside a packet
        regs.commit_write(access);
        regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
        accesses.push_back(access);
        phase_start.push_back(access + 1);
        phase_cfg.push_back(sb.model.history[$]);
        progress($sformatf("phase %0d: every slice shaped, weights 1 and 4,095", phase));
        feed_until(env.vif.cycle + PHASE_CYCLES);
      end

      // Lift every shaper and swap the weights in one commit
      foreach (weight[s]) weight[s] = weight[s] == 1 ? WEIGHT_TOP : 1;
      begin
        longint access;
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          regs.slice_write(s, S_COMMIT_RATE, 0);
          regs.slice_write(s, S_COMMIT_INV_RATE, 0);
          regs.slice_write(s, S_PEAK_RATE, 32'h8000_0000);
          regs.slice_write(s, S_INV_WEIGHT, inv_weight(weight[s]));
        end
        regs.commit_write(access);
        regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
        accesses.push_back(access);
        phase_start.push_back(access + 1);
      end
      progress("shapers lifted and weights swapped, weighted share checked from the switch");
      feed_until(env.vif.cycle + PHASE_CYCLES);
      quiet_drain();
      env.drain(20000);

      // Count the commits that fell inside a packet on either port
      mid_egress = 0;
      mid_ingress = 0;
      foreach (accesses[i]) begin
        bit egress_hit;
        bit ingress_hit;
        egress_hit = 1'b0;
        ingress_hit = 1'b0;
        foreach (probe.sent[k])
          if (probe.sent[k].first_cycle < accesses[i] && probe.sent[k].last_cycle > accesses[i])
            egress_hit = 1'b1;
        foreach (probe.received[id])
          if (probe.received[id].first_cycle < accesses[i] &&
              probe.received[id].last_cycle > accesses[i])
            ingress_hit = 1'b1;
        mid_egress += egress_hit;
        mid_ingress += ingress_hit;
      end
      figure($sformatf("%0d commits, %0d inside a packet on m_axis and %0d inside one on s_axis",
                       accesses.size(), mid_egress, mid_ingress));
      if (mid_egress == 0 || mid_ingress == 0)
        gk_log::error("no commit fell inside a packet on both ports");

      // Peak windows of every limited slice in each phase, with the larger depth of the two sets
      foreach (phase_cfg[i]) begin
        gk_cfg_snapshot cfg;
        cfg = phase_cfg[i];
        for (int unsigned s = 0; s < NUM_SLICES; s++) begin
          longint depth;
          if (cfg.slice[s].peak_unlimited || per_cycle(cfg.slice[s].peak.rate) > 31.25) continue;
          depth = depth_bytes(cfg, s, 1'b0);
          if (i > 0 && depth_bytes(phase_cfg[i-1], s, 1'b0) > depth)
            depth = depth_bytes(phase_cfg[i-1], s, 1'b0);
          peak_windows("peak_window", s, phase_start[i] + LEAD_CYCLES, phase_start[i+1],
                       cfg.slice[s].peak.rate, depth, 65536);
        end
      end

      sb.guarantee.final_check();
      figure($sformatf("committed windows checked %0d, short %0d, skipped across a change %0d",
                       sb.guarantee.windows, sb.guarantee.errors, sb.guarantee.skipped));
      if (!sb.guarantee.least_margin.exists(1))
        gk_log::error("slice 1: no committed window inside its backlog");
    endtask
  endclass

  // Shaper tests by name
  function automatic gk_test shaper_test(string name);
    case (name)
      "shaper_deep_burst": begin gk_test_shaper_deep_burst t = new(); return t; end
      "shaper_peak_commit": begin gk_test_shaper_peak_commit t = new(); return t; end
      "shaper_commit_all": begin gk_test_shaper_commit_all t = new(); return t; end
      default: return null;
    endcase
  endfunction
