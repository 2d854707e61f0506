// Cost order and MAC credit tests

  // Committed inverse rates of two slices, in force from a decision on
  class gk_cost_set;
    longint access;
    longint first_decision;
    int unsigned inv[2];
  endclass

  // Two committed slices of one flow each, offered more than the link together, with lengths that
  // change on every packet and commits that change both committed rates. Both rates stay above
  // what the link gives each slice, so both slices stay in the committed tier, D only grows by the committed
  // cost of each packet served, and the winner of every decision is the slice with the smaller key
  // D + committed cost of its head. The keys at the first checked decision are not seen at the
  // ports, so the check keeps the range of their difference that every decision so far allows.
  // A decision that no difference explains is a decision the Selection rules do not give, for
  // example one served at the cost of another packet.
  class gk_test_cost_order extends gk_uc_test;
    localparam int unsigned COMMITS = 10;
    localparam longint WARM_CYCLES = 20000;
    localparam longint COMMIT_SPACING = 12000;
    localparam int unsigned LEN_MIN = 64;
    localparam int unsigned LEN_MAX = 2000;
    localparam int unsigned DEEP_BYTES = 20'hF_FFFF;
    int unsigned slices[2] = '{2, 5};
    int unsigned flows[2];
    int unsigned last_len[2];
    gk_cost_set sets[$];

    // Committed rate in bytes per cycle as a COMMIT_RATE field
    static function int unsigned bytes_field(real bytes_per_cycle);
      int unsigned field;
      field = int'(bytes_per_cycle * real'(1 << COMMIT_FRAC_BITS));
      return field > COMMIT_RATE_MAX ? COMMIT_RATE_MAX : field;
    endfunction

    function gk_packet next_packet(int unsigned k);
      int unsigned len;
      gk_packet p;
      do len = $urandom_range(LEN_MAX, LEN_MIN); while (len == last_len[k]);
      last_len[k] = len;
      p = make_packet(flows[k], slices[k], 2, len, next_id++);
      p.may_drop = 1;
      return p;
    endfunction

    // Write new committed rates, depths and weights for both slices and commit them
    task commit_rates(string why);
      gk_cost_set set;
      longint access;
      set = new();
      foreach (slices[k]) begin
        real rate;
        int unsigned field;
        do begin
          rate = real'($urandom_range(3125, 1600)) / 100.0;
          field = bytes_field(rate);
        end while (sets.size() != 0 && commit_inv_for(field) == sets[$].inv[k]);
        set_commit_field(slices[k], field, DEEP_BYTES);
        regs.slice_write(slices[k], S_INV_WEIGHT, inv_weight($urandom_range(4095, 1)));
        set.inv[k] = commit_inv_for(field);
      end
      regs.commit_write(access);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
      set.access = access;
      set.first_decision = -1;
      sets.push_back(set);
      progress($sformatf("%s: COMMIT in cycle %0d, COMMIT_INV_RATE %0d and %0d", why, access,
                         set.inv[0], set.inv[1]));
    endtask

    // Keep both flows backlogged at the offered rate until the given cycle
    task feed_pair(longint end_cycle);
      longint next_report;
      next_report = env.vif.cycle + 20000;
      while (env.vif.cycle < end_cycle) begin
        while (env.source.queue.size() < 24) env.source.push(next_packet($urandom_range(1)));
        env.wait_cycles(16);
        if (env.vif.cycle >= next_report) begin
          progress($sformatf("%0d packets in, %0d out", env.in_monitor.packets,
                             env.out_monitor.packets));
          next_report += 20000;
        end
      end
    endtask

    // Name the first decision of every set from the switches that COMMIT_DECISIONS gave
    function bit place_sets();
      foreach (sb.switches[i]) begin
        gk_commit_switch sw;
        bit found;
        sw = sb.switches[i];
        found = 1'b0;
        foreach (sets[j]) begin
          if (sets[j].access != sw.access) continue;
          found = 1'b1;
          if (!sw.named) begin
            gk_log::error($sformatf("switch of the commit in cycle %0d was not named", sw.access));
            return 1'b0;
          end
          sets[j].first_decision = sw.value;
        end
        if (!found) begin
          gk_log::error($sformatf("switch of the commit in cycle %0d has no set", sw.access));
          return 1'b0;
        end
      end
      foreach (sets[j]) begin
        if (sets[j].first_decision < 0) begin
          gk_log::error($sformatf("commit in cycle %0d has no switch", sets[j].access));
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    virtual task body();
      longint check_from;
      int first;
      int next_of[2];
      int order[2][$];
      int set_index;
      longint cost_sum[2];
      longint low;
      longint high;
      bit bounded_low;
      bit bounded_high;
      int unsigned checked;
      int unsigned narrowing;
      int unsigned mismatches;
      int unsigned wins[2];
      int unsigned sensitive;
      longint boundaries[$];
      longint shifted[2][$];
      bit first_won[$];
      max_cycles = 400000;
      expect_all_delivered = 0;
      env.source.rate = 1.8;
      start_test();
      foreach (slices[k]) begin
        flows[k] = uc_flow(slices[k], 0);
        last_len[k] = 0;
      end

      // Start both slices committed with deep buckets, then commit new rates under backlog
      commit_rates("first rates before traffic");
      feed_pair(env.vif.cycle + WARM_CYCLES);
      check_from = env.vif.cycle;
      for (int unsigned c = 0; c < COMMITS; c++) begin
        feed_pair(env.vif.cycle + COMMIT_SPACING);
        commit_rates($sformatf("commit %0d of %0d", c + 1, COMMITS));
      end
      feed_pair(env.vif.cycle + COMMIT_SPACING);
      quiet_drain();
      if (!place_sets()) return;

      // Split the decisions of the two slices, in decision order
      first = -1;
      foreach (probe.sent[k]) begin
        int which;
        which = probe.sent[k].slice == slices[0] ? 0 : (probe.sent[k].slice == slices[1] ? 1 : -1);
        if (which < 0) begin
          gk_log::error($sformatf("decision %0d sent slice %0d", k, probe.sent[k].slice));
          return;
        end
        order[which].push_back(k);
        if (first < 0 && probe.sent[k].first_cycle >= check_from) first = k;
      end
      if (first < 0) begin
        gk_log::error("no decision after the warm-up");
        return;
      end

      // Check every decision while both slices hold a next packet
      foreach (next_of[k]) begin
        next_of[k] = 0;
        while (next_of[k] < order[k].size() && order[k][next_of[k]] < first) next_of[k]++;
        cost_sum[k] = 0;
        wins[k] = 0;
      end
      set_index = 0;
      bounded_low = 0;
      bounded_high = 0;
      low = 0;
      high = 0;
      checked = 0;
      narrowing = 0;
      mismatches = 0;
      for (int k = first; k < probe.sent.size(); k++) begin
        int winner;
        longint cost[2];
        longint boundary;
        if (next_of[0] >= order[0].size() || next_of[1] >= order[1].size()) break;
        while (set_index + 1 < sets.size() && sets[set_index+1].first_decision <= k) set_index++;
        foreach (cost[j])
          cost[j] = longint'(probe.sent[order[j][next_of[j]]].length) * sets[set_index].inv[j];
        winner = order[0][next_of[0]] == k ? 0 : 1;
        if (order[winner][next_of[winner]] != k)
          gk_log::error($sformatf("decision %0d is the next packet of neither slice", k));

        // The first slice wins ties, so it wins exactly when the difference of the keys at the
        // first checked decision is at most the boundary
        boundary = cost_sum[1] + cost[1] - cost_sum[0] - cost[0];

        // Keep the boundaries with either head costed as the packet behind it, to count the
        // decisions that such an error would turn
        boundaries.push_back(boundary);
        first_won.push_back(winner == 0);
        foreach (cost[j]) begin
          longint behind;
          behind = cost[j];
          if (next_of[j] + 1 < order[j].size())
            behind = longint'(probe.sent[order[j][next_of[j]+1]].length) * sets[set_index].inv[j];
          shifted[j].push_back(j == 0 ? boundary + cost[0] - behind : boundary - cost[1] + behind);
        end
        if (winner == 0) begin
          if (!bounded_high || boundary < high) begin
            narrowing++;
            high = boundary;
            bounded_high = 1;
          end
        end else begin
          if (!bounded_low || boundary > low) begin
            narrowing++;
            low = boundary;
            bounded_low = 1;
          end
        end
        checked++;
        if (bounded_low && bounded_high && low >= high) begin
          mismatches++;
          if (mismatches <= 10)
            gk_log::error($sformatf("decision %0d to slice %0d (%0d bytes, first beat in cycle %0d) is not the smaller key: the decisions since %0d need a key difference above %0d and at most %0d units",
                                    k, slices[winner], probe.sent[k].length,
                                    probe.sent[k].first_cycle, first, low, high));

          // Start the range again from this decision, so that later decisions are still checked
          bounded_low = winner == 1;
          bounded_high = winner == 0;
          low = boundary;
          high = boundary;
        end
        cost_sum[winner] += cost[winner];
        wins[winner]++;
        next_of[winner]++;
      end

      // Take one key difference that every decision allows and count the decisions that a head
      // costed as the packet behind it would have turned
      sensitive = 0;
      if (mismatches == 0 && bounded_low && bounded_high) begin
        longint chosen;
        chosen = low + (high - low + 1) / 2;
        foreach (boundaries[i]) begin
          bit turned;
          turned = 1'b0;
          foreach (shifted[j]) if ((chosen <= shifted[j][i]) != first_won[i]) turned = 1'b1;
          if (turned) sensitive++;
        end
      end

      figure($sformatf("%0d decisions checked from decision %0d across %0d commits, %0d of them narrowed the key range, %0d not the smaller key (target 0)",
                       checked, first, sets.size() - 1, narrowing, mismatches));
      figure($sformatf("%0d of the decisions checked would have gone to the other slice with either head costed as the packet behind it",
                       sensitive));
      figure($sformatf("slice %0d won %0d and slice %0d won %0d, key difference range at the end %0.1f cycles wide",
                       slices[0], wins[0], slices[1], wins[1],
                       bounded_low && bounded_high ?
                       real'(high - low) / real'(1 << COMMIT_FRAC_BITS) : -1.0));
      figure($sformatf("departure side: %s", sb.switch_summary()));

      // The rates sum above the link, where the specification gives no committed guarantee, so
      // the scoreboard's window check is left out
      sb.guarantee.final_check();
      progress($sformatf("committed windows left out: %0d inside one set of rates (%0d short), %0d across a change",
                         sb.guarantee.windows, sb.guarantee.errors, sb.guarantee.skipped));
      sb.guarantee.reset();
      sb.guarantee.errors = 0;
      if (checked < 2000 || wins[0] == 0 || wins[1] == 0 || (mismatches == 0 && sensitive < 100))
        gk_log::error($sformatf("%0d decisions checked and %0d would turn on a cost one packet off, too few for the case",
                                checked, sensitive));
    endtask
  endclass

  // A MAC that returns all of a packet's credit units once its last byte has left the wire, with
  // jumbo packets each followed by a run of 150-byte packets. Credits that come back in one lump
  // after a jumbo must find enough read-ahead to keep every beat busy.
  class gk_test_mac_jumbo_short extends gk_test_line_rate;
    int unsigned rounds = 120;
    int unsigned shorts = 60;

    virtual task body();
      longint window_start;
      int unsigned id;
      max_cycles = 64'(rounds) * 64'(MAX_PKT_BYTES + shorts * 170) / 20 + 200000;
      env.source.rate = 1.2;
      env.credit.drain = gk_credit_model::DRAIN_PACKET;
      bring_up();
      progress($sformatf("MAC pool %0d units, returned per packet at %0.2f bytes per cycle with %0d bytes of wire overhead",
                         env.credit.pool, real'(LINE_QBYTES_PER_CYCLE) / 4.0, WIRE_OVERHEAD_BYTES));
      id = 1500000;
      for (int unsigned r = 0; r < rounds; r++) begin
        gk_packet p;
        p = make_packet(1007, 0, 2, MAX_PKT_BYTES, id++);
        p.may_drop = 1;
        env.source.push(p);
        for (int unsigned k = 0; k < shorts; k++) begin
          p = make_packet(1007, 0, 2, 150, id++);
          p.may_drop = 1;
          env.source.push(p);
        end
      end
      progress($sformatf("%0d jumbo packets queued, each followed by %0d packets of 150 bytes",
                         rounds, shorts));

      // Measure from the second jumbo out until the offered load ends
      while (env.out_monitor.packets < shorts + 2) env.wait_cycles(10);
      env.meter.start_window();
      window_start = env.vif.cycle;
      progress("measurement window opened");
      while (env.source.queue.size() > shorts) begin
        env.wait_cycles(10000);
        progress($sformatf("%0d packets offered, %0d sent, %0d packet credit returns",
                           env.in_monitor.packets, env.out_monitor.packets,
                           env.credit.packet_returns));
      end
      env.meter.stop_window();
      drain();
      $display("FIGURE %s: %0d credit returns of whole packets, %0d units returned in all", target,
               env.credit.packet_returns, env.credit.returned);
      report_figures(env.meter.window_end - window_start);
    endtask
  endclass

  // One-beat packets decided while no credit has come back, then one return of 255 units. The
  // decided packets leave back to back, and the rest follow at the decision rate.
  class gk_test_egress_head extends gk_uc_test;
    localparam int unsigned SHORT_BYTES = 60;
    localparam longint RETURN_DELAY = 300;
    localparam int unsigned RETURN_UNITS = 255;
    // One-beat packets are limited to one start every two cycles by the decisions
    localparam longint DECISION_SPACING = 2;
    int unsigned packets = 64;
    int unsigned flows = 8;

    virtual task body();
      longint last_in;
      longint returned_at;
      longint starts[$];
      longint widest;
      int unsigned back_to_back;
      max_cycles = 100000;
      expect_all_delivered = 1;
      env.ports.in_order = 1;
      env.source.rate = 0.0;
      env.credit.pool = 0;
      start_test();

      // Send every packet back to back with the credit counter at zero
      progress($sformatf("%0d packets of %0d bytes on %0d flows, no credit returned", packets,
                         SHORT_BYTES, flows));
      for (int unsigned i = 0; i < packets; i++) begin
        int unsigned flow;
        flow = i % flows;
        env.source.push(make_packet(flow, flow % NUM_SLICES, 2, SHORT_BYTES, next_id++));
      end
      wait_source_idle();
      last_in = 0;
      foreach (probe.received[id])
        if (probe.received[id].last_cycle > last_in) last_in = probe.received[id].last_cycle;
      while (env.vif.cycle < last_in + RETURN_DELAY) env.wait_cycles(1);
      if (env.out_monitor.packets != 0)
        gk_log::error($sformatf("%0d packets left with no credit returned", env.out_monitor.packets));

      // Return the units in one transfer
      env.meter.start_window();
      returned_at = env.vif.cycle;
      env.credit.pending += RETURN_UNITS;
      progress($sformatf("last packet accepted in cycle %0d, %0d units returned at once",
                         last_in, RETURN_UNITS));
      while (env.out_monitor.packets < packets && env.vif.cycle < returned_at + 4 * packets + 1000)
        env.wait_cycles(1);
      env.meter.stop_window();

      // Check the spacing of the starts after the return
      foreach (probe.sent[i]) starts.push_back(probe.sent[i].first_cycle);
      widest = 0;
      back_to_back = starts.size() > 0 ? 1 : 0;
      for (int i = 1; i < starts.size(); i++) begin
        if (starts[i] - starts[i-1] > widest) widest = starts[i] - starts[i-1];
        if (starts[i] - starts[i-1] == 1 && back_to_back == i) back_to_back++;
      end
      env.meter.evaluate();
      figure($sformatf("%0d of %0d packets left, first start %0d cycles after the return, %0d back to back, widest gap between starts %0d cycles (at most %0d), %0d idle beats counted by the meter",
                       starts.size(), packets, starts.size() > 0 ? starts[0] - returned_at : -1,
                       back_to_back, widest, DECISION_SPACING, env.meter.idle_beats()));
      if (starts.size() != packets)
        gk_log::error($sformatf("%0d of %0d packets left after the return", starts.size(), packets));
      if (widest > DECISION_SPACING)
        gk_log::error($sformatf("a gap of %0d cycles between starts while credits allowed", widest));
      drain();
    endtask
  endclass

  // One busy slice fills the buffer behind a stopped MAC wire, then keeps jumbo and 150-byte
  // packets at 120% of the line rate while a light slice on its own flow sends now and then. The
  // light slice is pending between its packets, and with a class 0 cap it stays pending while
  // its head waits for cap tokens. Every beat must stay busy while credits allow.
  class gk_test_pending_idle extends gk_test_line_rate;
    localparam int unsigned POOL_MIN = 144;
    localparam int unsigned POOL_MAX = 200;
    localparam int unsigned SHORT_BYTES = 150;
    localparam int unsigned FILL_LONG_BYTES = 257;
    localparam int unsigned SHORTS_PER_JUMBO = 400;
    localparam int unsigned BUSY_PACKETS = 3000;
    localparam real OFFERED = 1.2;
    localparam int unsigned CAPPED_MIN_BYTES = 78;
    localparam int unsigned CAPPED_MAX_BYTES = 1518;
    // CAP0_RATE of 0.2 to 1.0 bytes per cycle, Q12.12 bytes per 8 cycles
    localparam int unsigned CAP_RATE_MIN = 6554;
    localparam int unsigned CAP_RATE_MAX = 32768;
    int unsigned busy_slice = 6;
    int unsigned light_slice = 7;
    int unsigned busy_flows[2] = '{1020, 1021};
    int unsigned light_flow = 1022;
    bit capped;
    int unsigned mac_pool;
    int unsigned busy_classes[2];
    int unsigned light_class;
    int unsigned cap_rate;
    int unsigned next_packet_id = 1600000;
    int unsigned busy_offered;
    int unsigned light_offered;
    real next_busy;
    longint next_light;

    function longint light_spacing();
      return capped ? 300 : 150;
    endfunction

    // Cycles of a packet on the wire at the offered rate
    static function real busy_spacing(int unsigned length);
      return real'(length + WIRE_OVERHEAD_BYTES) * 4.0 / (real'(LINE_QBYTES_PER_CYCLE) * OFFERED);
    endfunction

    function gk_packet packet(int unsigned flow, int unsigned slice, int unsigned cls,
                              int unsigned length);
      gk_packet p;
      p = make_packet(flow, slice, cls, length, next_packet_id++);
      p.may_drop = 1;
      return p;
    endfunction

    // Queue the next busy packet, a jumbo ahead of every run of 150-byte packets
    function void offer_busy(bit fill);
      int unsigned length;
      int unsigned k;
      k = busy_offered % 2;
      if (fill) length = $urandom_range(1) ? SHORT_BYTES : FILL_LONG_BYTES;
      else length = busy_offered % (SHORTS_PER_JUMBO + 1) == 0 ? MAX_PKT_BYTES : SHORT_BYTES;
      env.source.push(packet(busy_flows[k], busy_slice, busy_classes[k], length));
      busy_offered++;
      next_busy += busy_spacing(length);
    endfunction

    function void offer_light();
      int unsigned length;
      length = capped ? $urandom_range(CAPPED_MAX_BYTES, CAPPED_MIN_BYTES) : SHORT_BYTES;
      env.source.push(packet(light_flow, light_slice, light_class, length));
      light_offered++;
      next_light += light_spacing();
    endfunction

    function int unsigned sent_by(int unsigned slice, int unsigned length = 0);
      int unsigned n;
      n = 0;
      foreach (env.ports.delivered[i])
        if (env.ports.delivered[i].slice == slice &&
            (length == 0 || env.ports.delivered[i].length == length))
          n++;
      return n;
    endfunction

    virtual task body();
      longint window_start;
      int unsigned fill_packets;
      int unsigned fill_limit;
      longint next_report;
      max_cycles = 1500000;
      expect_all_delivered = 0;
      mac_pool = $urandom_range(POOL_MAX, POOL_MIN);
      env.source.rate = 0.0;
      env.credit.drain = gk_credit_model::DRAIN_PACKET;
      env.credit.pool = mac_pool;
      env.credit.wire_stopped = 1;
      bring_up();

      // Draw the classes and commit the class 0 cap of the light slice
      foreach (busy_classes[k]) busy_classes[k] = $urandom_range(7, 2);
      light_class = capped ? 0 : $urandom_range(7, 2);
      if (capped) begin
        cap_rate = $urandom_range(CAP_RATE_MAX, CAP_RATE_MIN);
        regs.slice_write(light_slice, S_CAP0_RATE, cap_rate);
        regs.commit();
        progress($sformatf("slice %0d CAP0_RATE %0d (%0.3f bytes per cycle) committed", light_slice,
                           cap_rate, real'(cap_rate) / 4096.0 / 8.0));
      end
      progress($sformatf("MAC pool %0d units, wire stopped, slice %0d on flows %0d and %0d of classes %0d and %0d, slice %0d on flow %0d of class %0d",
                         mac_pool, busy_slice, busy_flows[0], busy_flows[1], busy_classes[0],
                         busy_classes[1], light_slice, light_flow, light_class));

      // Fill the buffer from the busy slice until the model drops a packet for want of cells
      fill_limit = 8 * NUM_CELLS;
      next_busy = real'(env.vif.cycle);
      while (sb.drop_count[DROP_BUFFER] == 0 && busy_offered < fill_limit) begin
        if (env.source.queue.size() == 0 && real'(env.vif.cycle) >= next_busy) offer_busy(1'b1);
        env.wait_cycles(1);
      end
      fill_packets = busy_offered;
      if (sb.drop_count[DROP_BUFFER] == 0) begin
        gk_log::error($sformatf("no BUFFER drop after %0d packets behind the stopped wire",
                                fill_packets));
        return;
      end
      progress($sformatf("first BUFFER drop after %0d packets of %0d and %0d bytes, %0d started on m_axis",
                         fill_packets, SHORT_BYTES, FILL_LONG_BYTES, env.out_monitor.packets));

      // Run the wire and offer both slices, measuring until the busy load ends
      env.credit.wire_stopped = 0;
      env.meter.start_window();
      window_start = env.vif.cycle;
      busy_offered = 0;
      next_busy = real'(env.vif.cycle);
      next_light = env.vif.cycle + light_spacing();
      next_report = env.vif.cycle + 4000;
      progress("wire running, measurement window opened");
      while (busy_offered < BUSY_PACKETS) begin
        if (real'(env.vif.cycle) >= next_busy) offer_busy(1'b0);
        if (env.vif.cycle >= next_light) offer_light();
        env.wait_cycles(1);
        if (env.vif.cycle >= next_report) begin
          progress($sformatf("%0d busy and %0d light packets offered, %0d sent, %0d packet credit returns",
                             busy_offered, light_offered, env.out_monitor.packets,
                             env.credit.packet_returns));
          next_report += 4000;
        end
      end
      while (!env.source.idle()) env.wait_cycles(1);
      env.meter.stop_window();
      progress($sformatf("busy load ended, %0d light packets offered", light_offered));
      drain();

      $display("FIGURE %s: MAC pool %0d units, %0d fill packets to the first BUFFER drop, %0d BUFFER drops in all",
               target, mac_pool, fill_packets, sb.drop_count[DROP_BUFFER]);
      $display("FIGURE %s: slice %0d sent %0d of %0d jumbo packets, the others dropped at admission",
               target, busy_slice, sent_by(busy_slice, MAX_PKT_BYTES),
               (BUSY_PACKETS + SHORTS_PER_JUMBO) / (SHORTS_PER_JUMBO + 1));
      $display("FIGURE %s: slice %0d sent %0d of %0d packets of class %0d%s", target, light_slice,
               sent_by(light_slice), light_offered, light_class,
               capped ? $sformatf(" under CAP0_RATE %0d", cap_rate) : "");
      report_figures(env.meter.window_end - window_start);
      if (sent_by(light_slice) == 0)
        gk_log::error($sformatf("slice %0d sent nothing, so it was never pending", light_slice));
    endtask
  endclass

  // Cost order and credit tests by name
  function automatic gk_test credit_test(string name);
    case (name)
      "cost_order": begin gk_test_cost_order t = new(); return t; end
      "egress_head": begin gk_test_egress_head t = new(); return t; end
      "egress_head_flow": begin
        gk_test_egress_head t = new();
        t.packets = 56;
        t.flows = 1;
        return t;
      end
      "mac_jumbo_short": begin
        gk_test_mac_jumbo_short t = new();
        t.target = "tb-mac_jumbo_short";
        return t;
      end
      "pending_share_idle": begin
        gk_test_pending_idle t = new();
        t.target = "tb-pending_share_idle";
        return t;
      end
      "capped_pending_idle": begin
        gk_test_pending_idle t = new();
        t.capped = 1;
        t.target = "tb-capped_pending_idle";
        return t;
      end
      default: return null;
    endcase
  endfunction
