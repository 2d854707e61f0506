// Use-case and corner tests

  localparam bit [15:0] S_COMMIT_INV_RATE = 16'h04;
  localparam bit [15:0] S_COMMIT_DEPTH = 16'h0C;
  localparam bit [15:0] S_PEAK_DEPTH = 16'h14;
  localparam int unsigned INT_TIMEOUT_SKIP = 11;
  localparam int unsigned UC_ID_BASE = 1000000;

  // Egress record with the cycle of its first beat
  class gk_uc_beat;
    int unsigned id;
    int unsigned slice;
    int unsigned flow;
    int unsigned length;
    longint first_cycle;
    longint valid_cycle;
    longint last_cycle;
  endclass

  // Port records kept for the use-case figures
  class gk_uc_probe extends gk_observer;
    gk_uc_beat sent[$];
    gk_packet received[int unsigned];
    longint last_in[int unsigned];
    longint credit_cycle[$];
    int unsigned credit_units[$];

    function void on_reset(longint cycle);
      sent.delete();
      received.delete();
      last_in.delete();
      credit_cycle.delete();
      credit_units.delete();
    endfunction

    function void on_ingress(gk_packet p);
      received[p.id] = p;
      last_in[p.slice] = p.last_cycle;
    endfunction

    // The port checker runs first and has put the stimulus id on the packet
    function void on_egress(gk_packet p);
      gk_uc_beat b;
      b = new();
      b.id = p.id;
      b.slice = p.slice;
      b.flow = p.flow;
      b.length = p.length;
      b.first_cycle = p.first_cycle;
      b.valid_cycle = p.valid_cycle;
      b.last_cycle = p.last_cycle;
      sent.push_back(b);
    endfunction

    function void on_apb(gk_apb_txn t);
    endfunction

    function void on_credit(gk_credit_txn t);
      credit_cycle.push_back(t.cycle);
      credit_units.push_back(t.units);
    endfunction

    function void final_check();
    endfunction

    function int unsigned error_count();
      return 0;
    endfunction
  endclass

  // Replay the scheduler rules over the packets sent from one cycle on, from port records
  function automatic gk_sched_replay sched_replay(gk_uc_probe probe, gk_scoreboard sb,
                                                  gk_cfg_snapshot cfg, longint from,
                                                  int watch = -1);
    gk_sched_replay replay;
    longint release_at[int unsigned];
    replay = new(NUM_SLICES, cfg);
    replay.watch = watch;
    replay.line_bytes_per_cycle = real'(LINE_QBYTES_PER_CYCLE) / 4.0;
    replay.wire_overhead = WIRE_OVERHEAD_BYTES;
    foreach (sb.sent[i]) release_at[sb.sent[i].id] = sb.sent[i].release_cycle;
    foreach (probe.sent[i]) begin
      gk_uc_beat b;
      b = probe.sent[i];
      replay.add(b.id, b.slice, b.length,
                 release_at.exists(b.id) ? release_at[b.id] : b.first_cycle - 1, b.first_cycle,
                 b.last_cycle);
    end
    foreach (probe.credit_cycle[i]) replay.add_credit(probe.credit_cycle[i], probe.credit_units[i]);
    replay.run(from);
    return replay;
  endfunction

  // Commit applied to the scheduler rules of the model alone, between the last decision that
  // starts in or before after_cycle and the next one
  class gk_alone_switch;
    gk_cfg_snapshot next_cfg;
    longint after_cycle;
    bit hold = 1'b1;
    int unsigned watch;
    longint switch_cycle = -1;
    longint decision = -1;
    // S - V of the watched slice at the switch, before the hold, in units of C
    real lead;
    // Commit applied after this one
    gk_alone_switch next;

    function bit due(longint cycle);
      return switch_cycle < 0 && cycle > after_cycle;
    endfunction
  endclass

  // Serve the packets the block sent, at their release cycles, with the scheduler rules of the
  // reference model alone and measure the lag from fluid GPS. A decision starts when fewer than
  // lead_cells are decided ahead of the link, at most one every two cycles, and its packet starts
  // when the link has sent the ones before it at the given rate.
  function automatic gk_gps_checker rules_alone(gk_scoreboard sb, gk_cfg_snapshot cfg,
                                                int unsigned lead_cells, real bytes_per_cycle,
                                                int unsigned overhead, output int unsigned over,
                                                input gk_guarantee_checker guarantee = null,
                                                input longint from = 0,
                                                input gk_alone_switch plan = null,
                                                input gk_ahead_rule rule = null);
    gk_sched_model sched;
    gk_gps_checker gps;
    gk_model_pkt order[$];
    real ends[$];
    int unsigned cells[$];
    int unsigned queued;
    int oldest;
    int next;
    real decided;
    real link_free;
    int unsigned idle_slots;
    bit to_first;
    real start_delay;
    longint pending[longint];
    int fetched;
    longint fetch_delay;
    sched = new(cfg);
    to_first = 1'b0;
    start_delay = 1.0;
    fetch_delay = 0;
    if (rule != null) begin
      lead_cells = rule.cells;
      to_first = rule.to_first;
      start_delay = real'(rule.start_delay);
      fetch_delay = rule.fetch_delay;
      sched.pending_rules = rule.pending;
      sched.hold_rule = rule.pending && rule.hold;
      sched.hold_count = rule.hold_count;
      sched.skip_pending_weights = rule.skip_weights;
      sched.skip_pending_join = rule.skip_join;
      sched.immediate_update = rule.immediate_update;
      sched.pending_min_start = rule.pending_min_start;
      sched.fluid_weights = rule.fluid_weights;
      sched.fetch_hold = rule.fetch_hold;
      sched.trace_slice = rule.trace_slice;
      sched.trace_from = rule.trace_from;
      sched.trace_to = rule.trace_to;
      rule.idle_cycles = 0;
      rule.decisions = 0;
    end
    gps = new(NUM_SLICES);
    for (int unsigned s = 0; s < NUM_SLICES; s++) gps.set_inv_weight(s, cfg.inv_weight[s]);
    // count the checks over the bound here, so the diagnostic prints no checker errors
    gps.bound = 1.0e18;
    gps.keep_checks = 1;
    foreach (sb.sent[i]) if (sb.sent[i].release_cycle >= from) order.push_back(sb.sent[i]);
    order.sort(p) with (p.release_cycle);
    next = 0;
    fetched = 0;
    oldest = 0;
    queued = 0;
    decided = -2.0;
    link_free = 0.0;
    idle_slots = 0;
    while (fetched < order.size() || queued > 0) begin
      real t;
      int unsigned held;
      gk_sched_pkt p;
      real begin_at;

      // wait for the spacing and for the decided cells to fall below the limit
      t = decided + 2.0;
      while (oldest < ends.size() && ends[oldest] <= t) oldest++;
      held = 0;
      for (int j = oldest; j < ends.size(); j++) held += cells[j];
      while (held >= lead_cells && oldest < ends.size()) begin
        t = ends[oldest];
        held -= cells[oldest];
        oldest++;
      end
      if (queued == 0 && real'(order[fetched].release_cycle + fetch_delay) > t)
        t = real'(order[fetched].release_cycle + fetch_delay);

      // take every arrival at the reference up to the decision
      while (next < order.size() && real'(order[next].release_cycle) <= t) begin
        gps.arrive(order[next].release_cycle, order[next].slice, order[next].pkt.length);
        next++;
      end

      // enqueue each packet in the model fetch_delay cycles after its arrival
      while (fetched < order.size() && real'(order[fetched].release_cycle + fetch_delay) <= t) begin
        gk_sched_pkt q;
        q = new();
        q.slice = order[fetched].slice;
        q.cls = order[fetched].pkt.cls;
        q.flow = order[fetched].flow;
        q.bytes = order[fetched].pkt.length;
        q.release_cycle = order[fetched].release_cycle + fetch_delay;
        sched.enqueue(q);
        if (pending.exists(q.release_cycle)) pending[q.release_cycle]++;
        else pending[q.release_cycle] = 1;
        queued++;
        fetched++;
      end
      gps.advance(longint'(t));

      // switch between two decisions, the fluid reference from the same decision
      if (plan != null && plan.due(longint'(t))) begin
        int unsigned inv[];
        inv = new[NUM_SLICES];
        foreach (inv[s]) inv[s] = plan.next_cfg.inv_weight[s];
        sched.hold_at_switch = plan.hold;
        if (rule != null) rule.switch_model(sched, plan.next_cfg, longint'(t) - 1);
        else sched.switch_set(plan.next_cfg, longint'(t) - 1);
        gps.settle(gps.decisions, inv, 1'b0);
        plan.switch_cycle = longint'(t);
        plan.decision = gps.decisions;
        plan.lead = real'(sched.switch_offset[plan.watch]) / real'(WEIGHT_COST_MAX);
        if (plan.next != null) plan = plan.next;
      end
      sched.decided_count = held;
      p = sched.decide(longint'(t));
      if (rule != null) rule.after_decision(sched, longint'(t) + 1, p);
      decided = t;
      // a head at an empty slice competes one slot later, so an empty slot can still leave
      // packets queued
      if (p == null) begin
        if (queued == 0 && fetched >= order.size()) break;
        if (++idle_slots > 1_000_000) begin
          gk_log::error($sformatf("scheduler rules alone served none of %0d queued packets in a million slots",
                                  queued));
          break;
        end
        continue;
      end
      idle_slots = 0;
      queued--;
      begin_at = link_free > t + start_delay ? link_free : t + start_delay;

      // count the link idle while the oldest waiting packet had been released
      if (rule != null) begin
        longint oldest_release;
        real waited_from;
        void'(pending.first(oldest_release));
        waited_from = real'(oldest_release) > link_free ? real'(oldest_release) : link_free;
        if (begin_at > waited_from) rule.idle_cycles += longint'(begin_at - waited_from);
        rule.decisions++;
      end
      if (--pending[p.release_cycle] == 0) pending.delete(p.release_cycle);

      link_free = begin_at + real'(p.bytes + overhead) / bytes_per_cycle;
      sched.note_start(p.slice, longint'(begin_at));
      if (rule != null && rule.per_beat) begin
        int unsigned n;
        n = beats_for_len(LEN_W'(p.bytes));
        for (int unsigned b = 1; b <= n; b++) begin
          real beat_end;
          beat_end = begin_at + real'(b * BEAT_BYTES) / bytes_per_cycle;
          ends.push_back(beat_end < link_free ? beat_end : link_free);
          cells.push_back(1);
        end
      end else if (rule != null && rule.per_cell) begin
        int unsigned n;
        n = cells_for_len(LEN_W'(p.bytes));
        for (int unsigned c = 1; c <= n; c++) begin
          real cell_end;
          cell_end = begin_at + real'(c * CELL_BYTES) / bytes_per_cycle;
          ends.push_back(cell_end < link_free ? cell_end : link_free);
          cells.push_back(1);
        end
      end else begin
        ends.push_back(rule != null ? rule.counted_until(begin_at, link_free) : link_free);
        cells.push_back(cells_for_len(LEN_W'(p.bytes)));
      end
      gps.dequeue(longint'(begin_at), p.slice, p.bytes);
      if (guarantee != null) guarantee.add(p.slice, p.release_cycle, longint'(begin_at), p.bytes);
    end
    gps.advance(longint'(link_free) + 2);
    if (rule != null) rule.holds = sched.pending_holds;
    over = 0;
    foreach (gps.kept_cycle[i])
      if (gps.kept_served[i] - gps.kept_fluid[i] > 2.0 * MAX_PKT_BYTES ||
          gps.kept_fluid[i] - gps.kept_served[i] > 2.0 * MAX_PKT_BYTES)
        over++;
    return gps;
  endfunction

  // Offered traffic as byte shares per slice
  class gk_uc_mix;
    int unsigned slices[$];
    real shares[$];
    int unsigned len_min[$];
    int unsigned len_max[$];
    int unsigned flows[$];
    real picks[$];

    function void clear();
      slices.delete();
      shares.delete();
      len_min.delete();
      len_max.delete();
      flows.delete();
      picks.delete();
    endfunction

    function void add(int unsigned s, real share, int unsigned lo, int unsigned hi,
                      int unsigned num_flows = 4);
      slices.push_back(s);
      shares.push_back(share);
      len_min.push_back(lo);
      len_max.push_back(hi);
      flows.push_back(num_flows);
      picks.push_back(share / (real'(lo + hi) / 2.0 + real'(WIRE_OVERHEAD_BYTES)));
    endfunction

    // Pick a slice by packet rate, so that shares hold in bytes
    function int unsigned pick();
      real total;
      real point;
      total = 0.0;
      foreach (picks[i]) total += picks[i];
      point = total * real'($urandom) / 4294967296.0;
      foreach (picks[i]) begin
        if (point < picks[i]) return i;
        point -= picks[i];
      end
      return picks.size() - 1;
    endfunction
  endclass

  // Shared helpers of the use-case tests
  virtual class gk_uc_test extends gk_test;
    gk_uc_probe probe;
    gk_uc_mix mix;
    int unsigned next_id = UC_ID_BASE;
    string target;

    // Add the probe and bring the block up
    task start_test();
      probe = new();
      env.add_observer(probe);
      mix = new();
      target = {"tb-", name};
      bring_up();
    endtask

    function void figure(string msg);
      $display("FIGURE %s: %s", target, msg);
    endfunction

    // Serve the releases from a cycle on by the scheduler rules of the model alone, with one
    // cell and with 72 cells decided ahead, and print the lag from fluid GPS as a diagnostic
    function void rules_alone_figures(string phase, longint from, gk_cfg_snapshot cfg = null,
                                      gk_alone_switch plan = null);
      int unsigned lead[2] = '{1, 72};
      gk_ahead_rule rules[$];
      gk_alone_switch later[$];
      if (cfg == null) cfg = sb.model.history[$];

      // Sweep the rules of +AHEAD_RULES instead when it is given
      if (gk_ahead_rule::from_plusarg(rules)) begin
        // Without a plan, start from the set in force at the first release and apply every
        // later commit at its switch
        if (plan == null) begin
          longint first;
          first = -1;
          foreach (sb.sent[i])
            if (sb.sent[i].release_cycle >= from &&
                (first < 0 || sb.sent[i].release_cycle < first))
              first = sb.sent[i].release_cycle;
          cfg = sb.model.cfg_at(first);
          foreach (sb.model.history[i]) begin
            gk_alone_switch step;
            if (i == 0 || sb.model.history[i].effective <= first) continue;
            step = new();
            step.next_cfg = sb.model.history[i];
            // switch in the first odd cycle at or after a + NUM_SLICES + 5 of the COMMIT write
            step.after_cycle = (sb.model.history[i].effective - sb.model.commit_delay +
                                NUM_SLICES + 5) | 1;
            if (later.size() > 0) later[$].next = step;
            later.push_back(step);
          end
          if (later.size() > 0) plan = later[0];
          progress($sformatf("AHEAD %s: replay from the set in force at cycle %0d with %0d later commits",
                             phase, first, later.size()));
        end
        foreach (rules[i]) begin
          gk_gps_checker alone;
          int unsigned over;
          foreach (later[j]) later[j].switch_cycle = -1;
          if (plan != null) plan.switch_cycle = -1;
          alone = rules_alone(sb, cfg, rules[i].cells, real'(LINE_QBYTES_PER_CYCLE) / 4.0,
                              WIRE_OVERHEAD_BYTES, over, null, from, plan, rules[i]);
          progress($sformatf("AHEAD %s: %s: worst lag %0.0f bytes on slice %0d at %0d (%s fluid), %0d of %0d checks over %0d, %s, link idle %0d cycles while a packet waited, %0d decisions, %0d slots held",
                             phase, rules[i].name(), alone.worst, alone.worst_slice,
                             alone.worst_cycle, alone.worst_ahead > 0.0 ? "ahead of" : "behind",
                             over, alone.checks, 2 * MAX_PKT_BYTES, alone.kept_extremes(),
                             rules[i].idle_cycles, rules[i].decisions, rules[i].holds));
          if (rules[i].trace_slice >= 0)
            alone.print_kept(rules[i].trace_slice, rules[i].trace_from, rules[i].trace_to,
                             "RULES");
        end
        return;
      end
      foreach (lead[i]) begin
        gk_gps_checker alone;
        int unsigned over;
        alone = rules_alone(sb, sb.model.history[$], lead[i], real'(LINE_QBYTES_PER_CYCLE) / 4.0,
                            WIRE_OVERHEAD_BYTES, over, null, from);
        progress($sformatf("%s: scheduler rules alone on the same releases, %0d cells decided ahead: worst lag %0.0f bytes on slice %0d at %0d (%s fluid), %0d of %0d checks over %0d",
                           phase, lead[i], alone.worst, alone.worst_slice, alone.worst_cycle,
                           alone.worst_ahead > 0.0 ? "ahead of" : "behind", over, alone.checks,
                           2 * MAX_PKT_BYTES));
      end
    endfunction

    static function int unsigned uc_flow(int unsigned s, int unsigned k);
      return (s * 16 + k) % NUM_FLOWS;
    endfunction

    // Committed rate register for a rate in Gb/s, bytes per 8 cycles in Q12.12
    static function int unsigned rate_field(real gbps);
      return int'(gbps * 2.5 * 4096.0);
    endfunction

    static function int unsigned inv_weight(int unsigned weight);
      return inv_for_weight(weight);
    endfunction

    task set_commit(int unsigned s, real gbps, int unsigned depth);
      set_commit_field(s, rate_field(gbps), depth);
    endtask

    task set_commit_field(int unsigned s, int unsigned rate, int unsigned depth);
      regs.slice_write(s, S_COMMIT_RATE, rate);
      regs.slice_write(s, S_COMMIT_INV_RATE, commit_inv_for(rate));
      regs.slice_write(s, S_COMMIT_DEPTH, depth);
    endtask

    function gk_packet plain(int unsigned flow, int unsigned slice, int unsigned length);
      gk_packet p;
      p = make_packet(flow, slice, 2 + flow % 6, length, next_id++);
      p.ctx = TU_CTX_W'($urandom);
      return p;
    endfunction

    function gk_packet sequenced(int unsigned flow, int unsigned slice, int unsigned ctx,
                                 int unsigned seq, int unsigned length, bit enable = 1);
      gk_packet p;
      gk_gtpu gtpu;
      p = new();
      gtpu = new();
      gtpu.has_seq = 1;
      gtpu.seq = SEQ_W'(seq);
      gtpu.teid = 32'h3000_0000 + flow;
      gtpu.build(p, length, next_id++);
      p.flow = TU_FLOW_W'(flow);
      p.slice = TU_SLICE_W'(slice);
      p.cls = CLASS_W'(2 + flow % 6);
      p.ctx = TU_CTX_W'(ctx);
      p.reorder_en = enable;
      return p;
    endfunction

    // Next packet of the mix, may be dropped by admission
    function gk_packet mixed();
      int unsigned i;
      int unsigned s;
      gk_packet p;
      i = mix.pick();
      s = mix.slices[i];
      p = plain(uc_flow(s, $urandom_range(mix.flows[i] - 1)), s,
                $urandom_range(mix.len_max[i], mix.len_min[i]));
      p.may_drop = 1;
      return p;
    endfunction

    // Keep the source topped up from the mix until the given cycle
    task feed_until(longint end_cycle);
      longint next_report;
      next_report = env.vif.cycle + 20000;
      while (env.vif.cycle < end_cycle) begin
        while (env.source.queue.size() < 24) env.source.push(mixed());
        env.wait_cycles(16);
        if (env.vif.cycle >= next_report) begin
          progress($sformatf("%0d packets in, %0d out", env.in_monitor.packets,
                             env.out_monitor.packets));
          next_report += 20000;
        end
      end
    endtask

    task wait_source_idle();
      while (!env.source.idle()) env.wait_cycles(8);
    endtask

    task quiet_drain();
      wait_source_idle();
      env.drain(3000);
    endtask

    // Stimulus records of one flow in egress order
    function void flow_order(int unsigned flow, ref gk_packet out[$]);
      out.delete();
      foreach (env.ports.delivered[i])
        if (env.ports.delivered[i].flow == flow) out.push_back(env.ports.delivered[i]);
    endfunction

    function int unsigned delivered_ids(int unsigned first, int unsigned last);
      int unsigned n;
      n = 0;
      foreach (env.ports.delivered[i])
        if (env.ports.delivered[i].id >= first && env.ports.delivered[i].id <= last) n++;
      return n;
    endfunction

    // Sequence numbers of a flow must leave in serial order, starting at first
    function void check_sequence(int unsigned flow, int unsigned first, int unsigned count,
                                 string what);
      gk_packet out[$];
      bit [SEQ_W-1:0] want;
      flow_order(flow, out);
      want = SEQ_W'(first);
      foreach (out[i]) begin
        if (out[i].seq != want) begin
          gk_log::error($sformatf("%s: flow %0d packet %0d left with sequence %0d, expected %0d",
                                  what, flow, i, out[i].seq, want));
          return;
        end
        want++;
      end
      if (out.size() != count)
        gk_log::error($sformatf("%s: flow %0d delivered %0d of %0d packets", what, flow,
                                out.size(), count));
    endfunction

    // Block-shuffled sequence numbers, so no packet is more than block - 1 ahead of E
    static function void shuffled(int unsigned first, int unsigned count, int unsigned block,
                                  ref int unsigned order[$]);
      order.delete();
      for (int unsigned b = 0; b < count; b += block) begin
        int unsigned chunk[$];
        for (int unsigned i = b; i < b + block && i < count; i++) chunk.push_back(first + i);
        chunk.shuffle();
        foreach (chunk[i]) order.push_back(chunk[i] % 65536);
      end

      // Send the lowest number first, because the first arrival syncs the context
      foreach (order[i])
        if (order[i] == first % 65536) begin
          order[i] = order[0];
          order[0] = first % 65536;
          break;
        end
    endfunction
  endclass

  // Committed rates against a flood, and an idle slice's reservation
  class gk_test_uc2_guarantee extends gk_uc_test;
    virtual task body();
      longint phase_end;
      longint burst_start;
      longint burst_end;
      int unsigned burst_first;
      int unsigned burst_count;
      int unsigned burst_drops;
      int unsigned flood_drops;
      max_cycles = 900000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();

      // Configure the 40 Gb/s slice with a small depth, flooders at alpha 8
      set_commit(1, 40.0, 2000);
      regs.slice_write(1, S_INV_WEIGHT, inv_weight(1));
      regs.slice_write(1, S_RESERVED_CELLS, 256);
      regs.slice_write(4, S_RESERVED_CELLS, 64);
      for (int unsigned s = 8; s < 24; s++) regs.slice_write(s, S_ALPHA_SHIFT, 3);
      regs.commit();
      progress("slice 1 committed 40 Gb/s with a 2,000-byte depth, slices 8 to 23 flood");

      // Run the flood at 180% of line rate with slice 1 offered 45% of the bytes, so the
      // shared pool fills and refuses flood packets
      env.source.rate = 1.8;
      mix.clear();
      mix.add(1, 0.45, 78, 1518);
      for (int unsigned s = 8; s < 24; s++) mix.add(s, 0.55 / 16.0, 256, MAX_PKT_BYTES);
      phase_end = env.vif.cycle + 170000;
      feed_until(env.vif.cycle + 120000);

      // Burst the idle slice onto its 64 reserved cells while the flood goes on
      burst_start = env.vif.cycle;
      burst_first = next_id;
      burst_count = 32;
      for (int unsigned i = 0; i < burst_count; i++) env.source.push(plain(uc_flow(4, 0), 4, 512));
      progress($sformatf("idle slice 4 bursts %0d packets of 2 cells", burst_count));
      feed_until(phase_end);
      burst_end = env.vif.cycle;
      quiet_drain();

      // Check every burst packet came out and that the pool was refusing others meanwhile
      burst_drops = burst_count - delivered_ids(burst_first, burst_first + burst_count - 1);
      flood_drops = 0;
      foreach (sb.dropped[i])
        if (sb.dropped[i].drop == DROP_BUFFER && sb.dropped[i].adm_cycle >= burst_start &&
            sb.dropped[i].adm_cycle <= burst_start + 20000)
          flood_drops++;
      figure($sformatf("idle slice burst of %0d packets on 64 reserved cells: %0d dropped (target 0), %0d BUFFER drops of other slices in the 20,000 cycles after it",
                       burst_count, burst_drops, flood_drops));
      if (burst_drops != 0)
        gk_log::error($sformatf("idle slice lost %0d burst packets on its reservation", burst_drops));
      if (flood_drops == 0) gk_log::error("the shared pool never refused a flood packet during the burst");

      // Let slice 2 burst alone with a deep bucket, then slice 3 arrives with a full one
      env.source.rate = 1.2;
      set_commit(2, 30.0, 400000);
      set_commit(3, 30.0, 400000);
      regs.commit();
      progress("slice 2 bursts alone, committed 30 Gb/s with a 400,000-byte depth");
      mix.clear();
      mix.add(2, 1.0, 78, 1518);
      feed_until(env.vif.cycle + 25000);
      progress("slice 3 and the flood join");
      mix.clear();
      mix.add(2, 0.35, 78, 1518);
      mix.add(3, 0.35, 78, 1518);
      for (int unsigned s = 8; s < 24; s++) mix.add(s, 0.30 / 16.0, 256, MAX_PKT_BYTES);
      feed_until(env.vif.cycle + 160000);
      quiet_drain();

      // The guarantee checker runs at the end, take its figures here
      sb.guarantee.final_check();
      report_slice(1, 40.0);
      report_slice(2, 30.0);
      report_slice(3, 30.0);
      figure($sformatf("guarantee windows checked = %0d, short windows = %0d (target 0), skipped across a change = %0d",
                       sb.guarantee.windows, sb.guarantee.errors, sb.guarantee.skipped));
      if (sb.guarantee.windows == 0) gk_log::error("no guarantee window was checked");
      sb.guarantee.errors = 0;
      sb.guarantee.windows = 0;
    endtask

    // Smallest byte count of the slice in any window inside its backlog, from the checker
    function void report_slice(int unsigned s, real gbps);
      if (!sb.guarantee.least_margin.exists(s)) begin
        gk_log::error($sformatf("slice %0d: no 65,536-cycle window inside its backlog", s));
        return;
      end
      figure($sformatf("slice %0d at %0.0f Gb/s: least bytes in a 65,536-cycle window = %0d at cycle %0d, committed less one packet = %0.0f",
                       s, gbps, sb.guarantee.least_bytes[s], sb.guarantee.least_cycle[s],
                       sb.guarantee.least_need[s]));
    endfunction
  endclass

  // Weighted sharing against fluid GPS
  class gk_test_uc3_share extends gk_uc_test;
    virtual task body();
      int unsigned weights[NUM_SLICES];
      longint unsigned weight_sum;
      max_cycles = 1200000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();

      // Spread weights from 1 to 4,095 on a log scale
      weight_sum = 0;
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        weights[s] = int'($pow(4095.0, real'(s) / real'(NUM_SLICES - 1)));
        if (weights[s] < 1) weights[s] = 1;
        weight_sum += weights[s];
        regs.slice_write(s, S_INV_WEIGHT, inv_weight(weights[s]));
      end
      regs.commit();
      progress($sformatf("weights 1 to %0d on %0d slices, sum %0d", weights[NUM_SLICES-1],
                         NUM_SLICES, weight_sum));
      mix.clear();
      for (int unsigned s = 0; s < NUM_SLICES; s++) mix.add(s, 1.0, 78, MAX_PKT_BYTES, 2);
      sb.gps.worst = 0.0;
      sb.gps.keep_checks = 1;
      feed_until(env.vif.cycle + 150000);
      quiet_drain();
      gps_check("gps_weights", "weights 1 to 4,095", 0, 0);
      trace_worst();
      figure($sformatf("weights 1 to 4,095: worst lag from fluid GPS = %0.0f bytes on slice %0d at cycle %0d (%s fluid), bound %0d, %0d checks, %0d errors, skipped %0d shaped and %0d open",
                       sb.gps.worst, sb.gps.worst_slice, sb.gps.worst_cycle,
                       sb.gps.worst_ahead > 0.0 ? "ahead of" : "behind",
                       2 * MAX_PKT_BYTES, sb.gps.checks, sb.gps.errors, sb.gps.skipped_shaped,
                       sb.gps.skipped_open));

      // Set one weight-63 slice of 78-byte packets against weight-1 slices of 9,216 bytes
      for (int unsigned s = 0; s < NUM_SLICES; s++) regs.slice_write(s, S_INV_WEIGHT, INV_WEIGHT_RESET);
      regs.slice_write(0, S_INV_WEIGHT, inv_weight(63));
      regs.slice_write(1, S_INV_WEIGHT, inv_weight(1));
      regs.slice_write(2, S_INV_WEIGHT, inv_weight(1));
      regs.commit();
      progress("weight 63 with 78-byte packets against two weight-1 slices of 9,216 bytes");
      mix.clear();
      mix.add(0, 1.0, 78, 78, 4);
      mix.add(1, 0.05, MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      mix.add(2, 0.05, MAX_PKT_BYTES, MAX_PKT_BYTES, 1);
      begin
        longint checks_before;
        int unsigned errors_before;
        int unsigned misses_before;
        longint phase_start;
        phase_start = env.vif.cycle;
        checks_before = sb.gps.checks;
        errors_before = sb.gps.errors;
        misses_before = sb.gps.bound_misses;
        sb.gps.worst = 0.0;
        feed_until(env.vif.cycle + 120000);
        quiet_drain();
        gps_check("gps_sizes", "weight 63 at 78 bytes against weight 1 at 9,216 bytes",
                  checks_before, misses_before);
        figure($sformatf("weight 63 at 78 bytes against weight 1 at 9,216 bytes: worst lag = %0.0f bytes on slice %0d, bound %0d, %0d checks, %0d errors, skipped %0d shaped and %0d open in all",
                         sb.gps.worst, sb.gps.worst_slice, 2 * MAX_PKT_BYTES,
                         sb.gps.checks - checks_before, sb.gps.errors - errors_before,
                         sb.gps.skipped_shaped, sb.gps.skipped_open));
        rules_alone_figures("weight 63 against weight 1", phase_start);
      end
      tier_handover();
    endtask

    // Print the decisions and the checks of the worst slice before its worst check
    function void trace_worst();
      gk_sched_replay replay;
      longint from;
      int unsigned lead[2] = '{1, 72};
      from = sb.gps.worst_cycle - 4000;
      replay = sched_replay(probe, sb, sb.model.history[$], 0, sb.gps.worst_slice);
      progress($sformatf("replay of the scheduler rules: %s", replay.kind_summary()));
      replay.print_mismatches(20, "TRACE");
      replay.print_trace(from, sb.gps.worst_cycle, "TRACE");
      sb.gps.print_kept(sb.gps.worst_slice, from, sb.gps.worst_cycle, "TRACE");
      sb.gps.keep_checks = 0;

      rules_alone_figures("weights 1 to 4,095", 0);
    endfunction

    // A committed slice moves between the tiers while all four slices stay backlogged.
    // The scoreboard leaves GPS out once a committed rate is set, so the excess share is
    // checked here with a mirror of the committed bucket taken from the egress order.
    task tier_handover();
      gk_gps_checker gps;
      int unsigned weight[4];
      int unsigned inv[4];
      real rate;
      real depth;
      real tokens;
      longint last_cycle;
      longint commit_cycle;
      longint measure_start;
      longint measure_end;
      int unsigned committed;
      int unsigned excess;
      longint release_at[int unsigned];
      weight = '{500, 4095, 1, 300};
      foreach (weight[s]) begin
        inv[s] = inv_weight(weight[s]);
        regs.slice_write(s, S_INV_WEIGHT, inv[s]);
      end
      set_commit(0, 10.0, 0);
      regs.commit();
      commit_cycle = env.vif.cycle;
      progress("slice 0 committed 10 Gb/s with weights 500, 4,095, 1 and 300");
      mix.clear();
      mix.add(0, 0.25, 512, 512, 2);
      mix.add(1, 0.80, 78, MAX_PKT_BYTES, 4);
      mix.add(2, 0.05, 78, MAX_PKT_BYTES, 2);
      mix.add(3, 0.10, 78, MAX_PKT_BYTES, 2);
      measure_start = env.vif.cycle + 30000;
      measure_end = env.vif.cycle + 130000;
      feed_until(measure_end + 2000);
      quiet_drain();

      // Replay the egress order through the bucket mirror into a fluid GPS reference. Packets
      // arrive when the model released them, and those released earlier at the start.
      gps = new(NUM_SLICES);
      foreach (inv[s]) gps.set_inv_weight(s, inv[s]);
      foreach (sb.sent[i]) release_at[sb.sent[i].id] = sb.sent[i].release_cycle;
      foreach (probe.sent[i]) begin
        gk_uc_beat b;
        b = probe.sent[i];
        if (b.slice > 3 || b.first_cycle < measure_start) continue;
        if (!release_at.exists(b.id)) continue;
        gps.arrive(release_at[b.id] < measure_start ? measure_start - 1 : release_at[b.id], b.slice,
                   b.length);
      end
      rate = real'(rate_field(10.0)) / 4096.0;
      depth = rate + 4.0 * real'(MAX_PKT_BYTES);
      tokens = 4.0 * real'(MAX_PKT_BYTES);
      last_cycle = commit_cycle;
      committed = 0;
      excess = 0;
      foreach (probe.sent[i]) begin
        gk_uc_beat b;
        bit is_committed;
        b = probe.sent[i];
        if (b.first_cycle < commit_cycle) continue;
        // refills fall in every cycle that is a multiple of 8
        tokens += rate * real'(b.first_cycle / 8 - last_cycle / 8);
        last_cycle = b.first_cycle;
        if (tokens > depth) tokens = depth;
        is_committed = 0;
        if (b.slice == 0) begin
          is_committed = tokens > 0.0;
          if (is_committed) tokens -= real'(b.length);
        end
        if (b.first_cycle < measure_start || b.first_cycle > measure_end) continue;
        if (b.slice > 3) continue;
        if (is_committed) begin
          gps.dequeue(b.valid_cycle, b.slice, b.length, 1'b0, 1'b1);
          committed++;
        end else begin
          gps.dequeue(b.valid_cycle, b.slice, b.length);
          excess++;
        end
      end
      gps.advance(measure_end + 1);
      figure($sformatf("tier hand-over: %0d committed dequeues of slice 0 (%0d at its rate), %0d excess dequeues, worst excess lag from fluid GPS = %0.0f bytes on slice %0d, bound %0d, %0d checks",
                       committed, int'(rate / 8.0 * real'(measure_end - measure_start) / 512.0),
                       excess, gps.worst, gps.worst_slice, 2 * MAX_PKT_BYTES,
                       gps.checks));
      gk_log::check("gps_tiers", gps.errors == 0,
                    $sformatf("tier hand-over: excess share left fluid GPS by more than two packets %0d times",
                              gps.errors));
      if (committed == 0 || excess == 0) gk_log::error("slice 0 never changed tier");
      for (int unsigned s = 0; s < 4; s++)
        figure($sformatf("tier hand-over: slice %0d weight %0d: excess service %0.0f bytes, fluid GPS %0.0f bytes",
                         s, weight[s], gps.served[s], gps.fluid[s]));
    endtask
  endclass

  // GTP-U reordering, duplicates, hole timeout, latency and the sequence wrap
  class gk_test_uc4_reorder extends gk_uc_test;
    virtual task body();
      max_cycles = 900000;
      expect_all_delivered = 1;
      env.source.rate = 0.8;
      start_test();
      displaced();
      wrap();
      duplicates();
      regs.write(REG_TICK_FACTOR, 1);
      regs.write(REG_TIMEOUT_TICKS, 4);
      regs.commit();
      hole_timeout();
      latency();
      regs.write(REG_TIMEOUT_TICKS, 2);
      regs.commit();
      timeout_race();
    endtask

    // Eight contexts, each packet at most 63 places ahead of its turn
    task displaced();
      int unsigned order[8][$];
      int unsigned next[8];
      int unsigned left;
      progress("eight contexts with packets displaced by up to 63 places");
      foreach (order[c]) shuffled(1000 * c + 17, 320, 64, order[c]);
      left = 8 * 320;
      next = '{default: 0};
      while (left != 0) begin
        int unsigned c;
        c = $urandom_range(7);
        if (next[c] == order[c].size()) continue;
        env.source.push(sequenced(uc_flow(2, c), 2, 100 + c, order[c][next[c]],
                                  $urandom_range(600, 100)));
        next[c]++;
        left--;
      end
      quiet_drain();
      for (int unsigned c = 0; c < 8; c++)
        check_sequence(uc_flow(2, c), 1000 * c + 17, 320, "displaced");
      figure($sformatf("%0d packets on 8 contexts displaced by up to 63 places left in sequence order",
                       8 * 320));
    endtask

    // Sequence numbers 65,500 to 100 cross the wrap inside the window
    task wrap();
      int unsigned order[$];
      progress("sequence wrap from 65,535 to 0 inside the window");
      shuffled(65500, 137, 48, order);
      foreach (order[i]) env.source.push(sequenced(uc_flow(3, 0), 3, 120, order[i], 200));
      quiet_drain();
      check_sequence(uc_flow(3, 0), 65500, 137, "wrap");
    endtask

    // A duplicate of a released number and one of a held number
    task duplicates();
      gk_packet p;
      longint unsigned count;
      int unsigned flow;
      flow = uc_flow(5, 0);
      progress("duplicates of a released and of a held number");
      for (int unsigned q = 10; q <= 20; q++) env.source.push(sequenced(flow, 5, 130, q, 300));
      p = sequenced(flow, 5, 130, 15, 300);
      p.expected_drop = DROP_DUPLICATE;
      env.source.push(p);
      env.source.push(sequenced(flow, 5, 130, 22, 300));
      p = sequenced(flow, 5, 130, 22, 300);
      p.expected_drop = DROP_DUPLICATE;
      env.source.push(p);
      env.source.push(sequenced(flow, 5, 130, 21, 300));
      quiet_drain();
      check_sequence(flow, 10, 13, "duplicates");
      env.wait_cycles(200);
      regs.read_counter(DROP_BASE + 16'(5 * 'h80 + DROP_DUPLICATE * 8), count);
      figure($sformatf("DUPLICATE counter of slice 5 = %0d (expected 2)", count));
      if (count != 2) gk_log::error($sformatf("DUPLICATE counter reads %0d, expected 2", count));
    endtask

    // A hole that never fills is skipped after 4 to 5 ticks of 256 cycles
    task hole_timeout();
      int unsigned flow;
      gk_packet late;
      longint armed;
      longint out_first;
      longint delay;
      bit [31:0] status;
      flow = uc_flow(6, 0);
      progress("hole at 1,001 left open, timeout 4 ticks of 256 cycles");
      regs.write(REG_INT_STATUS, 32'hffff_ffff);
      env.source.push(sequenced(flow, 6, 140, 1000, 300));
      for (int unsigned q = 1002; q <= 1009; q++) env.source.push(sequenced(flow, 6, 140, q, 300));
      wait_source_idle();
      env.wait_cycles(4000);
      regs.read(REG_INT_STATUS, status);
      late = sequenced(flow, 6, 140, 1001, 300);
      late.expected_drop = DROP_LATE;
      env.source.push(late);
      env.source.push(sequenced(flow, 6, 140, 1010, 300));
      quiet_drain();
      begin
        gk_packet out[$];
        flow_order(flow, out);
        foreach (out[i])
          if (out[i].seq != (i == 0 ? 1000 : 1001 + i))
            gk_log::error($sformatf("hole timeout: packet %0d left with sequence %0d", i,
                                    out[i].seq));
        if (out.size() != 10)
          gk_log::error($sformatf("hole timeout: %0d of 10 packets left", out.size()));
      end

      // Time from the arming arrival to the first packet behind the hole
      armed = -1;
      out_first = -1;
      foreach (probe.received[id])
        if (probe.received[id].flow == flow && probe.received[id].seq == 1002)
          armed = probe.received[id].last_cycle;
      foreach (probe.sent[i]) begin
        if (probe.sent[i].flow == flow && probe.received.exists(probe.sent[i].id) &&
            probe.received[probe.sent[i].id].seq == 1002)
          out_first = probe.sent[i].first_cycle;
      end
      delay = out_first - armed;
      figure($sformatf("hole skipped %0d cycles after the tlast of the first held packet (timeout 1,024 to 1,280 cycles after classification)",
                       delay));
      if (delay < 26 + 4 * 256 || delay > 26 + 70 + 5 * 256 + 200)
        gk_log::error($sformatf("hole skipped %0d cycles after arming", delay));
      if (!status[INT_TIMEOUT_SKIP]) gk_log::error("TIMEOUT_SKIP not set after the hole timeout");
    endtask

    // In-order packets alone in the block, with and without reordering
    task latency();
      longint on[$];
      longint off[$];
      longint worst;
      real mean_on;
      real mean_off;
      int unsigned flow_on;
      int unsigned flow_off;
      flow_on = uc_flow(7, 0);
      flow_off = uc_flow(7, 1);
      progress("in-order latency with reordering on and off");
      for (int unsigned i = 0; i < 40; i++) begin
        gk_packet p;
        p = i % 2 == 0 ? sequenced(flow_on, 7, 150, 300 + i / 2, 256) :
            sequenced(flow_off, 7, 151, 300 + i / 2, 256, 0);
        env.source.push(p);
        wait_source_idle();
        env.wait_cycles(600);
      end
      quiet_drain();
      foreach (probe.sent[i]) begin
        gk_packet q;
        if (!probe.received.exists(probe.sent[i].id)) continue;
        q = probe.received[probe.sent[i].id];
        if (q.flow == flow_on) on.push_back(probe.sent[i].first_cycle - q.last_cycle);
        if (q.flow == flow_off) off.push_back(probe.sent[i].first_cycle - q.last_cycle);
      end
      worst = -1000;
      mean_on = 0.0;
      mean_off = 0.0;
      foreach (on[i]) begin
        if (i < off.size() && on[i] - off[i] > worst) worst = on[i] - off[i];
        mean_on += real'(on[i]) / real'(on.size());
      end
      foreach (off[i]) mean_off += real'(off[i]) / real'(off.size());
      figure($sformatf("in-order latency: %0.1f cycles with reordering, %0.1f without, worst pair gain %0d cycles (target at most 4)",
                       mean_on, mean_off, worst));
      if (on.size() != 20 || off.size() != 20)
        gk_log::error($sformatf("latency: %0d and %0d of 20 samples", on.size(), off.size()));
      gk_log::check("latency_gain", worst <= 4,
                    $sformatf("in-order packet gained %0d cycles with reordering", worst));
    endtask

    // A packet 64 ahead whose classification falls on the timer event of its context. The
    // timer issue is inside the block, so the arrival is swept around the predicted cycle.
    task timeout_race();
      string offsets;
      offsets = "";
      progress("packet exactly 64 ahead against the timeout of its context");
      for (int off = -6; off <= 6; off++) begin
        int unsigned flow;
        int unsigned ctx;
        gk_packet armer;
        gk_packet ahead;
        longint class_cycle;
        longint deadline;
        longint target_last;
        flow = uc_flow(9, 8 + off);
        ctx = 200 + 8 + off;
        env.source.push(sequenced(flow, 9, ctx, 0, 120));
        armer = sequenced(flow, 9, ctx, 2, 120);
        env.source.push(armer);
        wait_source_idle();
        env.wait_cycles(4);
        class_cycle = probe.received[armer.id].last_cycle + 27;
        deadline = (class_cycle / 256 + 2 + 1) * 256;
        target_last = deadline + 4 - 27 + off;
        while (env.vif.cycle < target_last - 2) env.wait_cycles(1);
        ahead = sequenced(flow, 9, ctx, 65, 60);
        env.source.push(ahead);
        wait_source_idle();
        env.wait_cycles(4);
        offsets = {offsets, $sformatf(" %0d", probe.received[ahead.id].last_cycle + 27 - deadline - 4)};
        env.wait_cycles(1200);
      end
      quiet_drain();
      for (int off = -6; off <= 6; off++) begin
        gk_packet out[$];
        flow_order(uc_flow(9, 8 + off), out);
        if (out.size() != 3 || out[0].seq != 0 || out[1].seq != 2 || out[2].seq != 65)
          gk_log::error($sformatf("timeout race at offset %0d: %0d packets out", off, out.size()));
      end
      figure($sformatf("64-ahead arrivals classified at these cycles from the predicted timer issue:%s", offsets));
    endtask
  endclass

  // Configuration changes on backlogged queues
  class gk_test_uc5_reconfig extends gk_uc_test;
    int unsigned ctx_seq[int unsigned];

    // Mix with two sequenced flows on slice 2
    function gk_packet reorder_or_mixed();
      int unsigned c;
      if ($urandom_range(99) >= 15) return mixed();
      c = $urandom_range(1);
      if (!ctx_seq.exists(c)) ctx_seq[c] = 40000;
      ctx_seq[c]++;
      return sequenced(uc_flow(2, 8 + c), 2, 32 + c, ctx_seq[c], $urandom_range(400, 80));
    endfunction

    task feed(longint cycles);
      longint end_cycle;
      end_cycle = env.vif.cycle + cycles;
      while (env.vif.cycle < end_cycle) begin
        while (env.source.queue.size() < 24) env.source.push(reorder_or_mixed());
        env.wait_cycles(16);
      end
    endtask

    // Commit with s_axis idle for 120 cycles either side
    task quiet_commit();
      wait_source_idle();
      env.wait_cycles(120);
      regs.commit();
      env.wait_cycles(120);
    endtask

    // Commit once a packet has been requested at admission and before its descriptor reaches the
    // reorder engine, so it keeps the old settings while it waits for classification
    task commit_behind(gk_packet marker, int unsigned delay = 8);
      longint access;
      wait (probe.received.exists(marker.id));
      env.wait_cycles(delay);
      regs.commit_write(access);
      progress($sformatf("commit %0d cycles after the tlast of packet %0d",
                         env.vif.cycle - probe.received[marker.id].last_cycle, marker.id));
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
    endtask

    // Cut the peak rate of slice 3 to 1 Gb/s while one-cell packets of it are decided behind a
    // stalled link. The 72-cell limit lets at most 72 of them be decided ahead of the switch, and
    // from the decision it names on the slice may send no more than the new bucket holds plus its
    // refills and one packet.
    task peak_cut();
      int unsigned slice;
      int unsigned flow;
      longint access;
      longint opened;
      longint started;
      gk_commit_switch sw;
      real depth;
      real rate;
      longint bytes;
      int unsigned after;
      int unsigned over;
      slice = 3;
      flow = uc_flow(slice, 12);
      progress("peak rate of slice 3 cut with 72 cells decided behind a stalled link");
      regs.slice_write(slice, S_PEAK_RATE, 32'h8000_0000);
      regs.slice_write(slice, S_PEAK_DEPTH, 0);
      quiet_commit();
      quiet_drain();

      // Queue 160 packets of 256 bytes on a stalled link
      env.sink.ready_pct = 0;
      env.source.rate = 0.0;
      for (int unsigned i = 0; i < 160; i++) env.source.push(plain(flow, slice, 256));
      wait_source_idle();
      env.wait_cycles(600);

      // Commit the cut, let its switch pass, then open the link
      rate = real'(rate_field(1.0)) / 4096.0;
      depth = rate + real'(MAX_PKT_BYTES);
      regs.slice_write(slice, S_PEAK_RATE, rate_field(1.0));
      regs.commit_write(access);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
      while (env.vif.cycle < switch_cycle_of(access + 1) + 60) env.wait_cycles(1);
      env.sink.ready_pct = 100;
      opened = env.vif.cycle;
      env.wait_cycles(8000);

      // Find the named switch of the commit
      sw = null;
      foreach (sb.switches[i]) if (sb.switches[i].access == access) sw = sb.switches[i];
      if (sw == null || !sw.named) begin
        gk_log::error("the switch of the peak rate cut was not named by COMMIT_DECISIONS");
      end else begin
        started = sb.started_by(access);
        if (sw.value < started || sw.value > started + 72)
          gk_log::error($sformatf("peak cut: COMMIT_DECISIONS = %0d, expected %0d started plus at most 72 decided one-cell packets",
                                  sw.value, started));

        // Bytes of the slice from the named decision on against the new bucket
        bytes = 0;
        after = 0;
        over = 0;
        for (longint j = sw.value; j < probe.sent.size(); j++) begin
          real allowed;
          if (probe.sent[j].first_cycle > opened + 8000) break;
          if (probe.sent[j].slice != slice) continue;
          bytes += probe.sent[j].length;
          after++;
          allowed = depth + rate * real'((probe.sent[j].first_cycle - sw.cycle) / 8 + 1) + 256.0;
          if (real'(bytes) > allowed) over++;
        end
        figure($sformatf("peak cut under a stalled link: COMMIT_DECISIONS = %0d, %0d started before the commit, %0d packets of 256 bytes decided with the old set and %0d (%0d bytes) with the new one in 8,000 cycles, %0d over the new bucket (target 0)",
                         sw.value, started, sw.value - started, after, bytes, over));
        if (after == 0) gk_log::error("peak cut: the slice sent nothing with the new set");
        if (over != 0)
          gk_log::error($sformatf("peak cut: slice %0d sent more than its new peak bucket allows on %0d first beats",
                                  slice, over));
        if (sw.value - started + after >= 160)
          gk_log::error("peak cut: every queued packet left, so the new peak rate never held the slice");
      end

      // Lift the cut and let the queue drain
      regs.slice_write(slice, S_PEAK_RATE, 32'h8000_0000);
      regs.commit();
      env.source.rate = 1.2;
      quiet_drain();
    endtask

    // Cells the model holds in reorder contexts, over every slice
    function int unsigned model_held_cells();
      int unsigned total;
      total = 0;
      foreach (sb.model.held_cells[s]) total += sb.model.held_cells[s];
      return total;
    endfunction

    // List the contexts that the model says hold packets
    function void report_held();
      foreach (sb.model.contexts[c]) begin
        gk_ctx x;
        string numbers;
        int unsigned cells;
        x = sb.model.contexts[c];
        if (x.held_count == 0) continue;
        numbers = "";
        cells = 0;
        foreach (x.held[i])
          if (x.held[i] != null) begin
            numbers = {numbers, $sformatf(" %0d", x.held[i].seq)};
            cells += x.held[i].ncells;
          end
        progress($sformatf("context %0d of slice %0d holds %0d packets (%0d cells) at E = %0d:%s, armed %0d at cycle %0d for %0d ticks, deadline %0d",
                           c, x.hold_slice, x.held_count, cells, x.expected, numbers, x.armed,
                           x.arm_cycle, x.timeout_ticks, x.deadline));
      end
    endfunction

    // Send every number missing below the furthest packet that a context holds, as a short
    // packet of the held flow
    function int unsigned fill_holes();
      int unsigned sent;
      sent = 0;
      foreach (sb.model.contexts[c]) begin
        gk_ctx x;
        gk_model_pkt top;
        bit [SEQ_W-1:0] n;
        x = sb.model.contexts[c];
        if (x.held_count == 0) continue;
        top = null;
        foreach (x.held[i])
          if (x.held[i] != null &&
              (top == null || SEQ_W'(x.held[i].seq - x.expected) > SEQ_W'(top.seq - x.expected)))
            top = x.held[i];
        for (n = x.expected; n != top.seq; n++) begin
          gk_model_pkt mp;
          mp = x.held[sb.model.slot_of(n)];
          if (mp != null && mp.seq == n) continue;
          env.source.push(sequenced(top.flow, top.slice, c, n, 80));
          sent++;
        end
      end
      return sent;
    endfunction

    // Buffer drops of earlier phases leave holes, and the packets held behind them stay charged
    // to their slice until the hole timeouts, one per hole, release them. Fill the holes instead,
    // so the next phase starts from an empty buffer without waiting about 17,000 cycles per hole.
    task release_held();
      int unsigned held;
      int unsigned sent;
      longint start;
      held = model_held_cells();
      if (held == 0) return;
      start = env.vif.cycle;
      sent = 0;
      for (int round = 0; round < 3 && model_held_cells() != 0; round++) begin
        sent += fill_holes();
        wait_source_idle();
        env.wait_cycles(300);
      end
      if (model_held_cells() != 0) begin
        gk_log::error($sformatf("%0d cells still held after %0d packets were sent into the holes",
                                model_held_cells(), sent));
        report_held();
        return;
      end
      quiet_drain();
      progress($sformatf("%0d cells were held behind earlier buffer drops, released by %0d packets into the holes in %0d cycles",
                         held, sent, env.vif.cycle - start));
    endtask

    // Slice 4 changes alpha from 1/8 to 1 and turns reordering off in one commit, in the middle of
    // a stream. Egress is stalled and 900 shared cells are free, so slice 4 sits where alpha alone
    // decides its 9,216-byte packets, and its swapped sequence pairs show the reorder setting.
    task threshold_and_enable();
      int unsigned slice;
      int unsigned filler;
      int unsigned flow_big;
      int unsigned flow_seq;
      int unsigned ctx;
      gk_packet marker;
      slice = 4;
      filler = 5;
      flow_big = uc_flow(slice, 13);
      flow_seq = uc_flow(slice, 14);
      ctx = 52;
      progress("alpha and reordering of slice 4 change together in mid-stream");

      // Start from an empty buffer with no reservations. The BUFFER drops of the earlier phases
      // leave holes in contexts 32 and 33 of slice 2, and the packets held behind them stay
      // charged to slice 2 (108 cells at the small build, 99 at mid and 80 at default, seed 1).
      // At the small build, without the fill, slice 4 has 88 cells when its last one-cell packet
      // ahead of the commit is requested. Condition 3 of the admission rule at ALPHA_SHIFT -3
      // then needs 89 cells against (1,024 - 124 - 108 - 88) >> 3 = 88, so the packet is refused
      // as BUFFER and its flow delivers 32 of 33. The holes are filled first, which gives a limit
      // of 101 at every build.
      release_held();
      for (int unsigned s = 0; s < NUM_SLICES; s++) regs.slice_write(s, S_RESERVED_CELLS, 0);
      regs.slice_write(slice, S_ALPHA_SHIFT, 3'b101);
      regs.slice_write(slice, S_REORDER_EN, 1);
      regs.slice_write(filler, S_ALPHA_SHIFT, 3);
      quiet_commit();
      env.source.rate = 0.0;
      env.sink.ready_pct = 0;

      // Fill the buffer from another slice until 900 shared cells are left
      for (int unsigned i = 0; i < (NUM_CELLS - 900) / 4; i++)
        env.source.push(plain(uc_flow(filler, i % 4), filler, 1024));

      // Two large packets take slice 4 to 72 cells, the third is refused at alpha 1/8
      for (int unsigned i = 0; i < 3; i++) env.source.push(plain(flow_big, slice, 9216));
      env.source.push(sequenced(flow_seq, slice, ctx, 1000, 200));
      wait_source_idle();
      env.wait_cycles(200);

      // New settings in the shadow set, committed behind the eighth pair
      regs.slice_write(slice, S_ALPHA_SHIFT, 0);
      regs.slice_write(slice, S_REORDER_EN, 0);
      for (int unsigned k = 0; k < 16; k++) begin
        gk_packet low;
        env.source.push(plain(flow_big, slice, 9216));
        env.source.push(sequenced(flow_seq, slice, ctx, 1002 + 2 * k, 200));
        low = sequenced(flow_seq, slice, ctx, 1001 + 2 * k, 200);
        env.source.push(low);
        if (k == 7) marker = low;
      end
      commit_behind(marker);
      sb.require_witnesses(1, 1);
      wait_source_idle();
      env.wait_cycles(500);
      env.sink.ready_pct = 100;
      env.source.rate = 1.2;
      quiet_drain();
      check_sequence_pairs(flow_seq, 1000, 33, 8);
    endtask

    // Sequence pairs leave in order up to the pair committed behind, and swapped after it
    function void check_sequence_pairs(int unsigned flow, int unsigned first, int unsigned count,
                                       int unsigned pairs_in_order);
      gk_packet out[$];
      int unsigned want[$];
      want.push_back(first);
      for (int unsigned k = 0; 2 * k + 2 < count; k++) begin
        if (k < pairs_in_order) begin
          want.push_back(first + 2 * k + 1);
          want.push_back(first + 2 * k + 2);
        end else begin
          want.push_back(first + 2 * k + 2);
          want.push_back(first + 2 * k + 1);
        end
      end
      flow_order(flow, out);
      if (out.size() != want.size()) begin
        gk_log::error($sformatf("flow %0d delivered %0d of %0d packets", flow, out.size(),
                                want.size()));
        return;
      end
      foreach (out[i])
        if (out[i].seq != want[i]) begin
          gk_log::error($sformatf("flow %0d packet %0d left with sequence %0d, expected %0d", flow,
                                  i, out[i].seq, want[i]));
          return;
        end
    endfunction

    // A commit lands while descriptors wait for the reorder engine behind a burst of timer events.
    // Twenty-four contexts hold a packet behind a hole and time out on one tick edge, and a
    // back-to-back stream of one-beat packets on slice 3 crosses that edge and the commit.
    task commit_with_backlog();
      int unsigned slice;
      int unsigned flow;
      int unsigned ctx;
      longint armed;
      longint timer_edge;
      gk_packet marker;
      slice = 3;
      flow = uc_flow(slice, 14);
      ctx = 62;
      progress("commit while descriptors wait behind timer events");
      regs.write(REG_TICK_FACTOR, 1);
      regs.write(REG_TIMEOUT_TICKS, 2);
      regs.slice_write(slice, S_REORDER_EN, 1);
      quiet_commit();
      env.source.rate = 0.0;

      // Arm the contexts, each holding 2 with 1 missing
      for (int unsigned c = 0; c < 24; c++) begin
        env.source.push(sequenced(uc_flow(7, c), 7, 8 + c, 0, 60));
        env.source.push(sequenced(uc_flow(7, c), 7, 8 + c, 2, 60));
      end
      wait_source_idle();
      armed = env.vif.cycle;

      // Their timer events fall on the edge after two more whole ticks of 256 cycles
      timer_edge = sb.model.tick_origin() + ((armed + 27 - sb.model.tick_origin()) / 256 + 3) * 256;
      while (env.vif.cycle < timer_edge - 40) env.wait_cycles(1);
      regs.slice_write(slice, S_REORDER_EN, 0);
      env.source.push(sequenced(flow, slice, ctx, 2000, 60));
      for (int unsigned k = 0; k < 40; k++) begin
        gk_packet low;
        env.source.push(sequenced(flow, slice, ctx, 2002 + 2 * k, 60));
        low = sequenced(flow, slice, ctx, 2001 + 2 * k, 60);
        env.source.push(low);
        if (k == 18) marker = low;
      end
      commit_behind(marker, 4);
      sb.require_witnesses(0, 1);
      env.source.rate = 1.2;
      quiet_drain();
      check_sequence_pairs(flow, 2000, 81, 19);
      figure($sformatf("commit behind timer events: %0d packets requested before it were classified after it",
                       sb.model.last_boundary().in_flight));
    endtask

    // Reordering turns on at the exact boundary between two packets of one context that swap
    // across the change, with other traffic around them
    task enable_across_boundary();
      int unsigned flow;
      gk_packet first;
      gk_packet out[$];
      flow = uc_flow(6, 13);
      progress("a packet overtaken across the enable, commit in traffic");
      regs.slice_write(6, S_REORDER_EN, 0);
      quiet_commit();
      regs.slice_write(6, S_REORDER_EN, 1);
      for (int unsigned i = 0; i < 6; i++) env.source.push(reorder_or_mixed());
      first = sequenced(flow, 6, 43, 600, 200);
      env.source.push(first);
      for (int unsigned i = 0; i < 3; i++) env.source.push(reorder_or_mixed());
      commit_behind(first, 10);
      env.source.push(sequenced(flow, 6, 43, 602, 200));
      env.source.push(reorder_or_mixed());
      env.source.push(sequenced(flow, 6, 43, 601, 200));
      env.source.push(sequenced(flow, 6, 43, 603, 200));
      feed(5000);
      quiet_drain();
      flow_order(flow, out);
      if (out.size() != 4 || out[0].seq != 600 || out[1].seq != 602 || out[2].seq != 601 ||
          out[3].seq != 603)
        gk_log::error($sformatf("enable at the boundary: %0d of 4 packets left, in the wrong order",
                                out.size()));
    endtask

    virtual task body();
      int unsigned swap_flow;
      gk_packet overtaken;
      max_cycles = 900000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();
`ifdef GK_HAS_COMMIT_DECISIONS
      // Every switch is read from COMMIT_DECISIONS, so the GPS check takes weights at the decision
      sb.gps.require_named = 1;
`endif

      mix.clear();
      for (int unsigned s = 0; s < 8; s++) mix.add(s, 1.0, 78, 1518, 4);
      feed(40000);

      // Change weights
      progress("weights change on backlogged slices");
      for (int unsigned s = 0; s < 4; s++) regs.slice_write(s, S_INV_WEIGHT, inv_weight(1024 >> (2 * s)));
      regs.commit();
      feed(20000);

      // Set committed and peak rates
      progress("committed rate on slice 1, peak rate on slice 3");
      set_commit(1, 20.0, 20000);
      regs.slice_write(3, S_PEAK_RATE, rate_field(20.0));
      regs.slice_write(3, S_PEAK_DEPTH, 20000);
      regs.commit();
      feed(20000);

      // Change thresholds and raise a reservation with the shared pool in use
      progress("alpha and reserved cells change with the pool full");
      for (int unsigned s = 4; s < 8; s++) regs.slice_write(s, S_ALPHA_SHIFT, s % 2 ? 3 : 3'b110);
      regs.slice_write(5, S_RESERVED_CELLS, NUM_CELLS / 16);
      regs.commit();
      feed(20000);
      regs.slice_write(5, S_RESERVED_CELLS, NUM_CELLS / 4);
      regs.slice_write(0, S_ALPHA_SHIFT, 2);
      regs.commit();
      feed(20000);

      // Turn reordering off on slice 2 for a few hundred packets, then on again
      progress("reordering off on slice 2");
      regs.slice_write(2, S_REORDER_EN, 0);
      quiet_commit();
      feed(20000);
      progress("reordering on again on slice 2");
      regs.slice_write(2, S_REORDER_EN, 1);
      quiet_commit();
      feed(20000);

      // Enable reordering between two packets of one context that swap across the change
      progress("a packet overtaken across the enable");
      swap_flow = uc_flow(6, 12);
      regs.slice_write(6, S_REORDER_EN, 0);
      quiet_commit();
      env.source.push(sequenced(swap_flow, 6, 42, 500, 200));
      regs.slice_write(6, S_REORDER_EN, 1);
      quiet_commit();
      env.source.push(sequenced(swap_flow, 6, 42, 502, 200));
      overtaken = sequenced(swap_flow, 6, 42, 501, 200);
      env.source.push(overtaken);
      env.source.push(sequenced(swap_flow, 6, 42, 503, 200));
      feed(20000);
      quiet_drain();
      begin
        gk_packet out[$];
        flow_order(swap_flow, out);
        if (out.size() != 4 || out[0].seq != 500 || out[1].seq != 502 || out[2].seq != 501 ||
            out[3].seq != 503)
          gk_log::error($sformatf("enable under traffic: %0d of 4 packets left, overtaken packet %s",
                                  out.size(), delivered_ids(overtaken.id, overtaken.id) ? "sent" : "lost"));
      end

      // Commits at an exact packet boundary in traffic
      threshold_and_enable();
      enable_across_boundary();
      commit_with_backlog();
`ifdef GK_HAS_COMMIT_DECISIONS
      peak_cut();
`endif

      // Report the commits the reconfiguration checker saw
      figure($sformatf("GPS: %s", sb.gps.summary()));
      figure($sformatf("departure side: %s", sb.switch_summary()));
      sb.reconfig.final_check();
      begin
        int unsigned flows;
        flows = 0;
        foreach (sb.reconfig.backlogged_flows[i]) flows += sb.reconfig.backlogged_flows[i];
        figure($sformatf("%0d commits with %0d backlogged flows in all, %0d commits with a lost, duplicated or reordered packet (target 0)",
                         sb.reconfig.commit_cycles.size(), flows, sb.reconfig.errors));
      end
      sb.reconfig.reset();
    endtask
  endclass

  // A committed slice of 64-byte packets against an excess flood, with commits that leave its
  // rate alone, every 640 cycles, then every 100 cycles, then every 40 cycles, which is inside
  // the recompute of the default build
  class gk_test_uc5_commit_spacing extends gk_uc_test;
    localparam int unsigned COMMITTED = 1;
    localparam int unsigned FIRST_FLOOD = 2;
    localparam longint PHASE_CYCLES = 120000;
    // 188 bytes per 8-cycle period is 23.5 bytes per cycle, 98.7% of what the link carries in
    // 64-byte packets with 20 bytes of wire overhead each
    localparam int unsigned RATE_FIELD = 188 * 4096;
    longint commit_access[$];
    int unsigned flood_slices;
    longint overload_start;
    longint overload_end;

    // Cycles after a commit in which the specification lets the link idle, from a + 1 on. Where
    // the block has COMMIT_DECISIONS, decisions never stop for a commit. Before it, no decision
    // started in a + 1 to a + 10 x NUM_SLICES + 4.
    static function longint hold_cycles();
`ifdef GK_HAS_COMMIT_DECISIONS
      return 0;
`else
      return 10 * longint'(NUM_SLICES) + 4;
`endif
    endfunction

    // Change the weight of the first flood slice and commit with the COMMIT access near target
    task commit_at(longint target, int unsigned index);
      longint access;
      while (env.vif.cycle < target - 12) env.wait_cycles(1);
      regs.slice_write(FIRST_FLOOD, S_INV_WEIGHT, inv_weight(index % 2 ? 512 : 256));
      while (env.vif.cycle < target - 2) env.wait_cycles(1);
      regs.commit_write(access);
      if (access >= 0) commit_access.push_back(access);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
    endtask

    task commit_every(longint spacing, longint phase_end);
      longint target;
      int unsigned index;
      target = env.vif.cycle + spacing;
      index = 0;
      while (target < phase_end) begin
        commit_at(target, index);
        index++;
        target += spacing;
      end
      progress($sformatf("%0d commits written %0d cycles apart", index, spacing));
    endtask

    // Pause cycles of the commits inside [from, upto), a commit in a pause extending it
    function longint allowance(longint from, longint upto);
      longint total;
      longint covered;
      total = 0;
      covered = from;
      foreach (commit_access[i]) begin
        longint lo;
        longint hi;
        lo = commit_access[i] + 1;
        hi = commit_access[i] + hold_cycles() + 1;
        if (lo < covered) lo = covered;
        if (hi > upto) hi = upto;
        if (hi > lo) begin
          total += hi - lo;
          covered = hi;
        end
      end
      return total;
    endfunction

    function longint idle_between(longint from, longint upto);
      longint n;
      n = 0;
      foreach (env.meter.idle_cycles[i])
        if (env.meter.idle_cycles[i] >= from && env.meter.idle_cycles[i] < upto) n++;
      foreach (env.meter.mid_idle_cycles[i])
        if (env.meter.mid_idle_cycles[i] >= from && env.meter.mid_idle_cycles[i] < upto) n++;
      return n;
    endfunction

    // Longest wait from a COMMIT access in [from, upto) to the switch to its set, -1 for a
    // commit that never switched. A commit's settings apply at the first switch whose recompute
    // starts after it.
    function longint longest_wait(longint from, longint upto, output int unsigned count);
      longint longest;
      int j;
      longest = 0;
      count = 0;
      j = 0;
      foreach (commit_access[i]) begin
        while (j < sb.switches.size() && sb.switches[j].start < commit_access[i] + 1) j++;
        if (commit_access[i] < from || commit_access[i] >= upto) continue;
        if (j == sb.switches.size()) begin
          gk_log::error($sformatf("the commit in cycle %0d never switched", commit_access[i]));
          return -1;
        end
        count++;
        if (sb.switches[j].cycle - commit_access[i] > longest)
          longest = sb.switches[j].cycle - commit_access[i];
      end
      return longest;
    endfunction

    function void wait_figure(string phase, longint from, longint upto);
      longint longest;
      int unsigned count;
      longest = longest_wait(from, upto, count);
      figure($sformatf("%s: longest wait from a COMMIT access to the switch to its set = %0d cycles over %0d commits, bound a + 2 x NUM_SLICES + 9 = %0d",
                       phase, longest, count, 2 * NUM_SLICES + 9));
      if (count == 0) gk_log::error($sformatf("%s: no commit to measure", phase));
      gk_log::check("commit_wait", longest <= 2 * NUM_SLICES + 9,
                    $sformatf("%s: a commit waited %0d cycles for its switch", phase, longest));
    endfunction

    // Idle egress beats of one phase against the commit pauses the specification allows
    function void idle_figure(string phase, longint from, longint upto);
      longint idle;
      longint allowed;
      idle = idle_between(from, upto);
      allowed = allowance(from, upto);
      figure($sformatf("%s: idle egress beats while credits allow = %0d, commit pause cycles the specification allows = %0d",
                       phase, idle, allowed));
      gk_log::check("commit_idle", idle <= allowed,
                    $sformatf("%s: link idle for %0d beats while credits allowed, beyond the %0d cycles of commit pause",
                              phase, idle, allowed));
    endfunction

    // Name the short windows that reach into the 78-byte overload phases apart from the rest
    virtual function void guarantee_checks();
      int unsigned overload;
      int unsigned other;
      overload = 0;
      other = 0;
      foreach (sb.guarantee.short_windows[s])
        foreach (sb.guarantee.short_windows[s][i]) begin
          longint start;
          start = sb.guarantee.short_windows[s][i];
          if (overload_end > 0 && start + sb.guarantee.window > overload_start &&
              start < overload_end)
            overload++;
          else
            other++;
        end
      gk_log::check("guarantee_overload", overload == 0,
                    $sformatf("%0d committed windows short in the 78-byte overload phases",
                              overload));
      gk_log::check("guarantee", other == 0,
                    $sformatf("%0d of %0d committed windows short outside the overload phases",
                              other, sb.guarantee.windows));
    endfunction

    // Least committed bytes of the windows that lie inside one phase
    function void phase_figures(string phase, longint from, longint upto);
      longint unsigned least;
      real need;
      longint at;
      int unsigned count;
      int unsigned short;
      count = 0;
      short = 0;
      least = 0;
      need = 0.0;
      at = -1;
      foreach (sb.guarantee.kept[i]) begin
        gk_window_record k;
        k = sb.guarantee.kept[i];
        if (k.slice != COMMITTED || k.start < from || k.start + sb.guarantee.window > upto)
          continue;
        count++;
        if (real'(k.bytes) < k.need) short++;
        if (at < 0 || k.bytes < least) begin
          least = k.bytes;
          need = k.need;
          at = k.start;
        end
      end
      if (count == 0)
        gk_log::error($sformatf("%s: no 65,536-cycle window of slice %0d opens inside the phase, so it started no packet in it or was not backlogged",
                                phase, COMMITTED));
      else
        figure($sformatf("%s: least bytes of the 23.5 B/cycle committed slice in a 65,536-cycle window = %0d at cycle %0d, committed less one packet = %0.0f, %0d windows, %0d short (target 0)",
                         phase, least, at, need, count, short));
      idle_figure(phase, from, upto);
    endfunction

    virtual task body();
      longint warm_end;
      longint first_end;
      longint second_end;
      longint third_end;
      longint fourth_end;
      longint fifth_end;
      max_cycles = 1400000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();
`ifdef GK_HAS_COMMIT_DECISIONS
      sb.gps.require_named = 1;
`endif

      // Configure the committed slice at depth 0 with its own reservation, the rest flood
      flood_slices = NUM_SLICES - FIRST_FLOOD < 16 ? NUM_SLICES - FIRST_FLOOD : 16;
      regs.slice_write(COMMITTED, S_COMMIT_RATE, RATE_FIELD);
      regs.slice_write(COMMITTED, S_COMMIT_INV_RATE, commit_inv_for(RATE_FIELD));
      regs.slice_write(COMMITTED, S_COMMIT_DEPTH, 0);
      regs.slice_write(COMMITTED, S_RESERVED_CELLS, NUM_CELLS / 4);
      regs.commit();
      progress($sformatf("slice %0d committed 23.5 bytes per cycle in 64-byte packets, %0d slices flood",
                         COMMITTED, flood_slices));

      // Offer the committed slice about 24.6 bytes per cycle and the flood about 5
      mix.clear();
      mix.add(COMMITTED, 0.86, 64, 64, 4);
      for (int unsigned s = FIRST_FLOOD; s < FIRST_FLOOD + flood_slices; s++)
        mix.add(s, 0.14 / real'(flood_slices), 78, 1518, 2);
      sb.guarantee.keep_windows = 1;
      warm_end = env.vif.cycle + 30000;
      feed_until(warm_end);

      // Write commits 640, then 100, then 40 cycles apart
      env.meter.start_window();
      first_end = env.vif.cycle + PHASE_CYCLES;
      progress("commits every 640 cycles");
      fork
        feed_until(first_end);
        commit_every(640, first_end);
      join
      second_end = env.vif.cycle + PHASE_CYCLES;
      progress("commits every 100 cycles");
      fork
        feed_until(second_end);
        commit_every(100, second_end);
      join
      third_end = env.vif.cycle + 80000;
      progress("commits every 40 cycles");
      fork
        feed_until(third_end);
        commit_every(40, third_end);
      join

      // Flood every other slice with 78-byte packets, so that every slice refills its heads at
      // the decision rate while the recompute runs, and commit again
      mix.clear();
      for (int unsigned s = 0; s < NUM_SLICES; s++)
        if (s != COMMITTED) mix.add(s, 1.0 / real'(NUM_SLICES - 1), 78, 78, 1);
      fourth_end = env.vif.cycle + 40000;
      progress($sformatf("78-byte overload on %0d slices, commits every 300 cycles",
                         NUM_SLICES - 1));
      fork
        feed_until(fourth_end);
        commit_every(300, fourth_end);
      join
      fifth_end = env.vif.cycle + 30000;
      progress("78-byte overload, commits every 40 cycles");
      fork
        feed_until(fifth_end);
        commit_every(40, fifth_end);
      join
      env.meter.stop_window();
      overload_start = third_end;
      overload_end = fifth_end;
      quiet_drain();

      // Take the guarantee, idle and wait figures of each phase
      env.meter.evaluate();
      sb.guarantee.final_check();
      phase_figures("commits every 640 cycles", warm_end, first_end);
      phase_figures("commits every 100 cycles", first_end, second_end);
      phase_figures("commits every 40 cycles", second_end, third_end);
      idle_figure("78-byte overload, commits every 300 cycles", third_end, fourth_end);
      idle_figure("78-byte overload, commits every 40 cycles", fourth_end, fifth_end);
      wait_figure("commits every 640 cycles", warm_end, first_end);
      wait_figure("commits every 100 cycles", first_end, second_end);
      wait_figure("commits every 40 cycles", second_end, third_end);
      wait_figure("78-byte overload, commits every 300 cycles", third_end, fourth_end);
      wait_figure("78-byte overload, commits every 40 cycles", fourth_end, fifth_end);
      figure($sformatf("whole run: %0d guarantee windows, %0d short (target 0), %0d skipped across a change, %0d commits",
                       sb.guarantee.windows, sb.guarantee.errors, sb.guarantee.skipped,
                       commit_access.size()));
      figure($sformatf("departure side: %s", sb.switch_summary()));
      if (sb.switches.size() > 0) begin
        longint longest;
        int j;
        longest = 0;
        j = 0;
        // a commit's departure settings apply at the first switch whose recompute starts after it
        foreach (commit_access[i]) begin
          while (j < sb.switches.size() && sb.switches[j].start < commit_access[i] + 1) j++;
          if (j == sb.switches.size()) begin
            gk_log::error($sformatf("the commit in cycle %0d never switched", commit_access[i]));
            break;
          end
          if (sb.switches[j].cycle - commit_access[i] > longest)
            longest = sb.switches[j].cycle - commit_access[i];
        end
        figure($sformatf("longest wait from a COMMIT access to the switch to its set = %0d cycles, bound a + 2 x NUM_SLICES + 9 = %0d",
                         longest, 2 * NUM_SLICES + 9));
        gk_log::check("commit_wait", longest <= 2 * NUM_SLICES + 9,
                      $sformatf("a commit waited %0d cycles for its switch", longest));
      end

      // The scoreboard counts the short windows again at the end
      sb.guarantee.errors = 0;
    endtask
  endclass

  // Lower the weight of the slice that holds the smallest finish time
  class gk_test_corner_weight_drop extends gk_uc_test;
    virtual task body();
      max_cycles = 600000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();
      regs.slice_write(0, S_INV_WEIGHT, inv_weight(4095));
      for (int unsigned s = 1; s < 4; s++) regs.slice_write(s, S_INV_WEIGHT, inv_weight(100));
      regs.commit();
      mix.clear();
      mix.add(0, 3.0, 512, 512, 2);
      for (int unsigned s = 1; s < 4; s++) mix.add(s, 0.2, 512, 512, 2);
      sb.gps.worst = 0.0;
      feed_until(env.vif.cycle + 40000);

      // Slice 0 has weight 4,095 and the shortest cost, so it holds the smallest F
      progress("weight of slice 0 drops from 4,095 to 1 under backlog");
      regs.slice_write(0, S_INV_WEIGHT, inv_weight(1));
      regs.commit();
      feed_until(env.vif.cycle + 60000);
      quiet_drain();
      figure($sformatf("weight drop on the minimum-finish slice: worst lag from fluid GPS = %0.0f bytes on slice %0d, bound %0d, %0d checks, %0d errors, skipped %0d shaped and %0d open",
                       sb.gps.worst, sb.gps.worst_slice, 2 * MAX_PKT_BYTES, sb.gps.checks,
                       sb.gps.errors, sb.gps.skipped_shaped, sb.gps.skipped_open));
      if (sb.gps.checks == 0) gk_log::error("no GPS check was made");
    endtask
  endclass

  // Reset in mid-traffic with a credit return and an APB access in cycle 0
  class gk_test_corner_reset_traffic extends gk_uc_test;
    virtual task body();
      max_cycles = 600000;
      expect_all_delivered = 0;
      env.source.rate = 1.2;
      start_test();
      mix.clear();
      for (int unsigned s = 0; s < 8; s++) mix.add(s, 1.0, 78, 3000, 4);
      for (int round = 0; round < 3; round++) begin
        gk_apb_txn t;
        feed_until(env.vif.cycle + 15000 + 3000 * round);

        // Cut a packet on m_axis, with the APB access queued so it lands in cycle 0
        while (env.apb.queue.size() != 0) env.wait_cycles(1);
        while (!(env.vif.m_tvalid && env.vif.m_tready && !env.vif.m_tlast)) env.wait_cycles(1);
        env.source.queue.delete();
        env.vif.rst_n <= 0;
        t = env.apb.post(round == 1, round == 1 ? REG_SCRATCH : REG_ID, 32'h5EED_0000 + round);
        progress($sformatf("reset %0d cuts a packet on m_axis, %0d packets out so far", round,
                           env.out_monitor.packets));
        env.reset();
        wait (t.done);
        figure($sformatf("reset %0d: APB access done in cycle %0d, first credit return in cycle %0d, %0d units counted by cycle 1",
                         round, t.cycle, env.credit.first_transfer_cycle, env.meter.credits));
        if (t.cycle > 1 || t.slverr || (t.write == 0 && t.rdata != ID_VALUE))
          gk_log::error($sformatf("APB access after reset %0d: cycle %0d, pslverr %0d, data %08x",
                                  round, t.cycle, t.slverr, t.rdata));
        if (env.credit.first_transfer_cycle != 0)
          gk_log::error($sformatf("credit return after reset %0d first seen in cycle %0d", round,
                                  env.credit.first_transfer_cycle));
        regs.wait_init();
        if (round == 1) regs.check(REG_SCRATCH, 32'h5EED_0001, "SCRATCH written in cycle 0");
      end

      // Check traffic after the last reset against the model
      feed_until(env.vif.cycle + 20000);
      quiet_drain();
    endtask
  endclass

  // Commits a few cycles apart under overload, so that requests meet the LENGTH and DUPLICATE
  // releases of packets whose decision slots were late
  class gk_test_commit_release extends gk_uc_test;
    virtual task body();
      gk_traffic traffic;
      longint end_cycle;
      longint access;
      int unsigned commits;
      int unsigned overlong;
      longint unsigned checks_before;
      longint unsigned exact_before;
      gk_drop_e reasons[$] = '{DROP_LENGTH, DROP_BUFFER, DROP_DUPLICATE, DROP_LATE};

      max_cycles = 400000;
      expect_all_delivered = 0;
      env.source.rate = 0.0;
      env.sink.ready_pct = 25;
      start_test();

      // Hold every slice to a small share, so admission works at the edge of the buffer
      for (int unsigned s = 0; s < NUM_SLICES; s++) regs.slice_write(s, S_ALPHA_SHIFT, 3'b110);

      // Keep holes open to the longest timeout. A timeout that meets a fill leaves that packet's
      // outcome open, and the drop counter reads below must all have an exact expected value.
      regs.write(REG_TIMEOUT_TICKS, 63);
      regs.commit();

      traffic = new();
      traffic.len_min = 60;
      traffic.len_max = 260;
      traffic.num_flows = 32;
      traffic.num_slices = 4;
      traffic.reorder_pct = 70;
      traffic.reorder_flows = 16;
      traffic.dup_pct = 20;
      traffic.late_pct = 5;
      traffic.next_id = 700000;

      // Offer back-to-back traffic and commit every 5 to 60 cycles
      commits = 0;
      overlong = 0;
      end_cycle = env.vif.cycle + 60000;
      while (env.vif.cycle < end_cycle) begin
        while (env.source.queue.size() < 16) begin
          gk_packet p;
          p = traffic.next();
          if (!p.reorder_en && $urandom_range(99) < 15) begin
            // Run the frame past its tuser length, so it fails after admission
            repeat ($urandom_range(192, 70)) p.data.push_back(8'($urandom));
            p.expected_drop = DROP_LENGTH;
            overlong++;
          end
          env.source.push(p);
        end
        regs.commit_write(access);
        commits++;
        env.wait_cycles($urandom_range(60, 5));
        if (commits % 200 == 0)
          progress($sformatf("%0d commits, %0d packets in, %0d out", commits,
                             env.in_monitor.packets, env.out_monitor.packets));
      end
      begin
        gk_packet rest[$];
        traffic.flush(rest);
        send_all(rest);
      end
      env.sink.ready_pct = 100;
      quiet_drain();

      // Read the drop counters of the loaded slices against the model
      checks_before = sb.model.counter_checks;
      exact_before = sb.model.counter_exact;
      for (int unsigned s = 0; s < 4; s++) begin
        foreach (reasons[r]) begin
          longint unsigned count;
          regs.read_counter(DROP_BASE + 16'(s * 'h80 + reasons[r] * 8), count);
        end
      end
      if (sb.model.counter_exact - exact_before != 4 * reasons.size())
        gk_log::error($sformatf("only %0d of %0d drop counter reads had an exact expected value",
                                sb.model.counter_exact - exact_before, 4 * reasons.size()));

      figure($sformatf("%0d commits under overload, %0d overlong frames, %0d requests made in the cycle a late-slot release became visible or the cycle before, %0d drop counter reads",
                       commits, overlong, sb.model.late_release_edges,
                       sb.model.counter_checks - checks_before));
      if (sb.model.late_release_edges == 0)
        gk_log::error("no request met the release of a late decision slot");
    endtask
  endclass

  // Use-case tests by name
  function automatic gk_test usecase_test(string name);
    case (name)
      "uc2_guarantee": begin gk_test_uc2_guarantee t = new(); return t; end
      "uc3_share": begin gk_test_uc3_share t = new(); return t; end
      "uc4_reorder": begin gk_test_uc4_reorder t = new(); return t; end
      "uc5_reconfig": begin gk_test_uc5_reconfig t = new(); return t; end
      "uc5_commit_spacing": begin gk_test_uc5_commit_spacing t = new(); return t; end
      "corner_weight_drop": begin gk_test_corner_weight_drop t = new(); return t; end
      "corner_reset_traffic": begin gk_test_corner_reset_traffic t = new(); return t; end
      "commit_release": begin gk_test_commit_release t = new(); return t; end
      default: return null;
    endcase
  endfunction
