// Hole timer tests

  // Start of the first 256-cycle period of the hole timer, seen from the ports. With two
  // periods per tick, a commit to one period per tick ends the tick in progress after its first
  // period only when the new factor is in force in that period's last cycle. A commit one cycle
  // later moves the next edge by a whole period, and so does every timeout armed across it. The
  // test commits once in the cycle before that last cycle and once in it, and takes the period
  // grid from the cycle before s_axis_tready_o first rises.
  class gk_test_tick_start extends gk_uc_test;
    localparam int unsigned FACTOR_BEFORE = 2;
    localparam int unsigned FACTOR_AFTER = 1;
    localparam int unsigned TIMEOUT = 1;
    // The timer event waits for no other context and no descriptor here, where the
    // specification gives about 4 cycles. The limit only has to stay far below the 256 cycles
    // that a period moves the edge.
    localparam longint ISSUE_LIMIT = 32;
    longint first_ready = -1;
    longint irq_rise;
    longint origin;
    longint factor_from[$];
    int unsigned factor_value[$];
    int unsigned next_ctx = 20;

    // Record the first cycle with s_axis_tready_o high after the next reset
    task watch_ready();
      fork
        begin
          wait (env.vif.rst_n === 1'b0);
          wait (env.vif.rst_n === 1'b1);
          while (first_ready < 0) begin
            @(posedge env.vif.clk);
            if (env.vif.s_tready === 1'b1) first_ready = env.vif.cycle;
          end
        end
      join_none
    endtask

    function int unsigned factor_at(longint cycle);
      int unsigned factor;
      factor = 4;
      foreach (factor_from[i]) if (factor_from[i] <= cycle) factor = factor_value[i];
      return factor;
    endfunction

    // The count-th tick edge after a cycle, by the Hole timeout rule
    function longint edge_after(longint cycle, int unsigned count);
      longint period_start;
      int unsigned length;
      period_start = origin;
      length = 0;
      forever begin
        int unsigned factor;
        factor = factor_at(period_start + 255);
        length++;
        period_start += 256;
        if (length >= factor) begin
          length = 0;
          if (period_start > cycle) begin
            count--;
            if (count == 0) return period_start;
          end
        end
      end
    endfunction

    // Commit the shadow TICK_FACTOR with a COMMIT access in the given cycle
    task commit_factor(int unsigned factor, longint access);
      gk_apb_direct direct;
      gk_apb_txn t;
      direct = new(env);
      regs.write(REG_TICK_FACTOR, factor);
      if (env.vif.cycle > access - 4)
        gk_log::error($sformatf("commit aimed at cycle %0d, already in cycle %0d", access,
                                env.vif.cycle));
      direct.edge_ending(access - 2);
      direct.write(REG_COMMIT, 1, t);
      if (t.cycle != access || t.slverr)
        gk_log::error($sformatf("COMMIT access in cycle %0d, aimed at %0d, pslverr %0d", t.cycle,
                                access, t.slverr));
      factor_from.push_back(t.cycle + 1);
      factor_value.push_back(factor);
    endtask

    // First cycle from now on in which irq_o is high, or -1 by the limit
    task watch_irq(longint limit);
      irq_rise = -1;
      fork
        while (irq_rise < 0 && env.vif.cycle < limit) begin
          @(posedge env.vif.clk);
          if (env.vif.irq === 1'b1) irq_rise = env.vif.cycle;
        end
      join_none
    endtask

    // Arm a context inside one tick, then commit the shorter tick at the end of the first period
    // of the next tick, in its last cycle less early_by
    task round(int unsigned early_by);
      longint earlier;
      int unsigned ctx;
      int unsigned flow;
      int unsigned slice;
      longint start_edge;
      longint next_edge;
      longint arm_first;
      longint arm_last;
      longint access;
      longint expected;
      longint other;
      longint rise;
      longint period_end;
      string place;
      string shift;
      gk_packet held;
      progress($sformatf("TICK_FACTOR %0d to %0d committed %0d cycles before the last cycle of a period",
                         FACTOR_BEFORE, FACTOR_AFTER, early_by));
      slice = 1;
      ctx = next_ctx++;
      flow = uc_flow(slice, ctx % 16);
      regs.write(REG_INT_STATUS, 1 << INT_TIMEOUT_SKIP);
      regs.write(REG_TICK_FACTOR, FACTOR_BEFORE);
      regs.commit_write(earlier);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
      factor_from.push_back(earlier + 1);
      factor_value.push_back(FACTOR_BEFORE);
      env.wait_cycles(8);
      if (env.vif.irq !== 1'b0) gk_log::error("irq_o high before the round");

      // Arm the context early in a tick: a sync packet, then one past a hole
      start_edge = edge_after(env.vif.cycle + 600, 1);
      next_edge = edge_after(start_edge, 1);
      while (env.vif.cycle < start_edge) env.wait_cycles(1);
      env.source.push(sequenced(flow, slice, ctx, 100, 80));
      held = sequenced(flow, slice, ctx, 102, 80);
      env.source.push(held);
      wait_source_idle();
      env.wait_cycles(4);

      // The descriptor arrives at tlast + 26 and is classified 1 to 70 cycles later
      arm_first = probe.received[held.id].last_cycle + 27;
      arm_last = probe.received[held.id].last_cycle + 96;
      if (arm_first <= start_edge || arm_last >= next_edge - 100)
        gk_log::error($sformatf("arming in cycles %0d to %0d is not inside the tick %0d to %0d",
                                arm_first, arm_last, start_edge, next_edge));

      // The new factor is in force from access + 1, so it is compared at the period's end only
      // when early_by is 1
      period_end = next_edge + 255;
      access = period_end - early_by;
      watch_irq(next_edge + 2048);
      commit_factor(FACTOR_AFTER, access);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
      expected = edge_after(arm_last, TIMEOUT + 1);
      if (edge_after(arm_first, TIMEOUT + 1) != expected)
        gk_log::error("the arming window spans a tick edge");
      other = early_by != 0 ? expected + 256 : expected - 256;
      place = early_by != 0 ? "cycle before the last cycle" : "last cycle";
      shift = early_by != 0 ? "early" : "late";
      while (irq_rise < 0 && env.vif.cycle < next_edge + 2048) env.wait_cycles(1);
      rise = irq_rise;

      // TIMEOUT_SKIP is set in the event cycle x and irq_o is high from x + 2
      figure($sformatf("commit of TICK_FACTOR %0d in cycle %0d, the %s of the first period of the tick from cycle %0d: timeout expected at the edge in cycle %0d, TIMEOUT_SKIP event in cycle %0d (%0d after the edge)",
                       FACTOR_AFTER, access, place,
                       next_edge, expected, rise - 2, rise - 2 - expected));
      if (rise < 0)
        gk_log::error($sformatf("no TIMEOUT_SKIP interrupt by cycle %0d, timeout expected at %0d",
                                next_edge + 2048, expected));
      else if (rise - 2 < expected || rise - 2 > expected + ISSUE_LIMIT)
        gk_log::error($sformatf("TIMEOUT_SKIP event in cycle %0d, expected %0d to %0d after the edge in cycle %0d%s",
                                rise - 2, 0, ISSUE_LIMIT, expected,
                                rise - 2 >= other && rise - 2 <= other + ISSUE_LIMIT ?
                                $sformatf(", as from the edge in cycle %0d that a period grid one cycle %s gives",
                                          other, shift) : ""));
      quiet_drain();
      regs.write(REG_INT_STATUS, 1 << INT_TIMEOUT_SKIP);
    endtask

    virtual task body();
      max_cycles = 200000;
      expect_all_delivered = 1;
      env.source.rate = 0.0;
      watch_ready();
      start_test();
      while (first_ready < 0 && env.vif.cycle < NUM_FLOWS + 1000) env.wait_cycles(1);
      if (first_ready < 0) begin
        gk_log::error("s_axis_tready_o never rose after reset");
        return;
      end
      origin = first_ready - 1;
      progress($sformatf("s_axis_tready_o first high in cycle %0d, first timer period from cycle %0d",
                         first_ready, origin));
      regs.write(REG_INT_ENABLE, 1 << INT_TIMEOUT_SKIP);
      regs.write(REG_TIMEOUT_TICKS, TIMEOUT);
      round(1);
      round(0);
      drain();
    endtask
  endclass

  // A long due list of the hole timer drains while later buckets fall due. Contexts are armed
  // in one long tick, the tick is then cut to one period, and a few more contexts are armed in
  // each of the next ticks. Every held packet must leave inside the window of its own arming
  // tick, after the timer events of the contexts due ahead of it.
  class gk_test_timer_drain extends gk_test_tick_start;
    localparam int unsigned LONG_FACTOR = 8;
    localparam int unsigned SHORT_FACTOR = 1;
    localparam int unsigned DRAIN_TIMEOUT = 3;
    localparam int unsigned FULL_BATCH = 320;
    localparam int unsigned LATE_TICKS = 3;
    localparam int unsigned LATE_CONTEXTS = 6;
    localparam int unsigned SHORT_BYTES = 60;
    localparam int unsigned FIRST_FLOW = 100;
    // The path from a timer event to the first beat of its packet on m_axis is not specified.
    // The release takes about 11 cycles and a decision 9 more, so 64 cycles leave room for the
    // fetch of the head packet and stay far below the 256 cycles of a tick.
    localparam longint RELEASE_PATH = 64;
    gk_packet held[$];
    int unsigned batch_of[$];
    int unsigned next_context;

    // Send a sync packet and a packet past a one-number hole on each of count new contexts
    task arm_batch(int unsigned count, int unsigned batch);
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned ctx;
        int unsigned flow;
        gk_packet p;
        ctx = next_context++;
        flow = FIRST_FLOW + ctx;
        env.source.push(sequenced(flow, flow % NUM_SLICES, ctx, 1000 + ctx, SHORT_BYTES));
        p = sequenced(flow, flow % NUM_SLICES, ctx, 1002 + ctx, SHORT_BYTES);
        env.source.push(p);
        held.push_back(p);
        batch_of.push_back(batch);
      end
      wait_source_idle();
    endtask

    task commit_timer(int unsigned factor);
      longint access;
      regs.write(REG_TICK_FACTOR, factor);
      regs.commit_write(access);
      regs.poll(REG_STATUS, STATUS_COMMIT_BUSY, 0);
      factor_from.push_back(access + 1);
      factor_value.push_back(factor);
      progress($sformatf("TICK_FACTOR %0d committed in cycle %0d", factor, access));
    endtask

    // Check every held packet against the edges of its arming window
    function void check_departures();
      longint started[int unsigned];
      longint due_first[$];
      longint due_last[$];
      longint worst_late[int unsigned];
      int unsigned failures;
      foreach (probe.sent[i]) started[probe.sent[i].id] = probe.sent[i].first_cycle;

      // The descriptor arrives at tlast + 26 and is classified 1 to 70 cycles later
      foreach (held[i]) begin
        longint last_in;
        last_in = probe.received[held[i].id].last_cycle;
        due_first.push_back(edge_after(last_in + 27, DRAIN_TIMEOUT + 1));
        due_last.push_back(edge_after(last_in + 96, DRAIN_TIMEOUT + 1));
      end
      failures = 0;
      foreach (held[i]) begin
        int unsigned ahead;
        longint limit;
        longint first;
        ahead = 0;
        foreach (held[j]) if (j != i && due_first[j] <= due_last[i]) ahead++;
        limit = due_last[i] + 4 + 8 * longint'(ahead) + RELEASE_PATH;
        if (!started.exists(held[i].id)) begin
          failures++;
          if (failures <= 10)
            gk_log::error($sformatf("context %0d (batch %0d) held packet never left, due at the edge in cycle %0d",
                                    held[i].ctx, batch_of[i], due_last[i]));
          continue;
        end
        first = started[held[i].id];
        if (!worst_late.exists(batch_of[i]) || first - due_last[i] > worst_late[batch_of[i]])
          worst_late[batch_of[i]] = first - due_last[i];
        if (first < due_first[i] || first > limit) begin
          failures++;
          if (failures <= 10)
            gk_log::error($sformatf("context %0d (batch %0d) timed out with its first beat in cycle %0d, expected %0d to %0d (edge, %0d contexts due ahead)",
                                    held[i].ctx, batch_of[i], first, due_first[i], limit, ahead));
        end
      end
      foreach (worst_late[b])
        figure($sformatf("batch %0d: latest held packet started %0d cycles after its due edge",
                         b, worst_late[b]));
      figure($sformatf("%0d of %0d held packets outside the timeout window", failures,
                       held.size()));
    endfunction

    virtual task body();
      int unsigned full_batch;
      longint start_edge;
      longint next_edge;
      max_cycles = 400000;
      expect_all_delivered = 1;
      env.source.rate = 0.0;
      env.credit.drain = gk_credit_model::DRAIN_FAST;
      full_batch = NUM_CONTEXTS >= FULL_BATCH + LATE_TICKS * LATE_CONTEXTS ? FULL_BATCH :
          NUM_CONTEXTS - LATE_TICKS * LATE_CONTEXTS;
      watch_ready();
      start_test();
      while (first_ready < 0 && env.vif.cycle < NUM_FLOWS + 1000) env.wait_cycles(1);
      if (first_ready < 0) begin
        gk_log::error("s_axis_tready_o never rose after reset");
        return;
      end
      origin = first_ready - 1;
      regs.write(REG_TIMEOUT_TICKS, DRAIN_TIMEOUT);
      commit_timer(LONG_FACTOR);

      // Arm the long batch right after a tick edge, inside that tick
      start_edge = edge_after(env.vif.cycle + 16, 1);
      next_edge = edge_after(start_edge, 1);
      while (env.vif.cycle < start_edge) env.wait_cycles(1);
      progress($sformatf("%0d contexts armed from the tick edge in cycle %0d", full_batch,
                         start_edge));
      arm_batch(full_batch, 0);
      env.wait_cycles(100);
      if (env.vif.cycle >= next_edge)
        gk_log::error($sformatf("the long batch was armed past the tick edge in cycle %0d",
                                next_edge));
      commit_timer(SHORT_FACTOR);

      // Arm a few contexts in each of the next short ticks
      for (int unsigned k = 1; k <= LATE_TICKS; k++) begin
        start_edge = edge_after(env.vif.cycle, 1);
        while (env.vif.cycle < start_edge) env.wait_cycles(1);
        progress($sformatf("%0d contexts armed from the tick edge in cycle %0d", LATE_CONTEXTS,
                           start_edge));
        arm_batch(LATE_CONTEXTS, k);
      end
      wait_source_idle();
      env.drain(60000);
      check_departures();
      figure($sformatf("%0d timeouts in the model, %0d contexts armed", sb.model.timeouts_fired,
                       held.size()));
      drain();
    endtask
  endclass

  // Re-arms during a long drain of the hole timer. A batch of contexts with two holes each falls
  // due in one tick, and while its timer events wait behind a busy input, the batch's re-arms and
  // new armings are placed 63 ticks ahead, in the bucket of a tick whose own entries still wait.
  // Contexts X and C fall due one and two ticks after the batch. Every TIMEOUT_SKIP event must
  // come within 11 + 8n cycles of the start of its tick.
  class gk_test_timer_rearm extends gk_test_timer_drain;
    localparam int unsigned REARM_TIMEOUT = 62;
    localparam int unsigned BATCH = 150;
    localparam int unsigned NEW_ARMINGS = 32;
    localparam int unsigned FLOW_BASE = 300;
    localparam int unsigned SEQ_BASE = 3000;
    // Late packets keep the input busy this long after C's tick starts, so that C's timer event
    // meets a busy input even when it comes far past its bound
    localparam longint BUSY_AFTER = 2500;
    localparam longint SKIP_LIMIT = 11;
    localparam longint LATEST_ISSUE = 8;
    localparam longint PER_ENTRY = 8;
    int unsigned x_ctx;
    int unsigned c_ctx;
    int unsigned late_ctx;
    int unsigned first_new;
    int unsigned late_sent;

    // Timeouts that fire, in the order the specification issues them
    int unsigned timeout_ctx[$];
    string timeout_label[$];
    longint timeout_due[$];
    int unsigned timeout_release[$];

    // Cycles in which irq_o rose and fell again
    longint skip_rise[$];
    longint skip_fall[$];
    bit fast_clear;

    function int unsigned seq_base(int unsigned ctx);
      return SEQ_BASE + 16 * ctx;
    endfunction

    function gk_packet on_context(int unsigned ctx, int unsigned offset);
      int unsigned flow;
      flow = FLOW_BASE + ctx;
      return sequenced(flow, flow % NUM_SLICES, ctx, (seq_base(ctx) + offset) % 65536, SHORT_BYTES);
    endfunction

    // A number far behind E is in neither the released nor the forward map, so it is LATE
    function gk_packet late_packet();
      gk_packet p;
      p = on_context(late_ctx, 65536 - 1000 - late_sent % 20000);
      p.expected_drop = DROP_LATE;
      late_sent++;
      return p;
    endfunction

    // Record every rise and fall of irq_o. A TIMEOUT_SKIP event in cycle x raises irq_o in x + 2.
    task watch_skips();
      gk_apb_direct direct;
      direct = new(env);
      fork
        begin
          bit high;
          high = 0;
          forever begin
            @(posedge env.vif.clk);
            if (env.vif.irq === 1'b1 && !high) skip_rise.push_back(env.vif.cycle);
            if (env.vif.irq !== 1'b1 && high) skip_fall.push_back(env.vif.cycle);
            high = env.vif.irq === 1'b1;
          end
        end

        // Clear TIMEOUT_SKIP while irq_o is high. While fast_clear is set, clear it in every
        // other cycle, in the cycles between those of the last event seen, so that events two
        // cycles apart still raise irq_o apart.
        forever begin
          gk_apb_txn t;
          if (fast_clear) begin
            if (env.apb.queue.size() != 0 ||
                (skip_rise.size() != 0 && (env.vif.cycle - skip_rise[$]) % 2 == 0))
              @(posedge env.vif.clk);
            else direct.write(REG_INT_STATUS, 1 << INT_TIMEOUT_SKIP, t);
          end else if (env.vif.irq === 1'b1) begin
            t = env.apb.post(1, REG_INT_STATUS, 1 << INT_TIMEOUT_SKIP);
            wait (t.done);
          end else begin
            @(posedge env.vif.clk);
          end
        end
      join_none
    endtask

    // Note a timeout armed by the classification of a packet, due at the T + 1-th edge after it
    function void expect_timeout(string label, gk_packet armer);
      longint last_in;
      longint due;
      last_in = probe.received[armer.id].last_cycle;

      // The descriptor arrives at tlast + 26 and is classified 1 to 70 cycles later
      due = edge_after(last_in + 96, REARM_TIMEOUT + 1);
      if (edge_after(last_in + 27, REARM_TIMEOUT + 1) != due)
        gk_log::error($sformatf("%s: arming window %0d to %0d spans a tick edge", label,
                                last_in + 27, last_in + 96));
      timeout_ctx.push_back(armer.ctx);
      timeout_label.push_back(label);
      timeout_due.push_back(due);
      timeout_release.push_back(armer.id);
    endfunction

    // Push late packets while the source runs low, until the given cycle
    task keep_busy(longint end_cycle);
      while (env.vif.cycle < end_cycle) begin
        while (env.source.queue.size() < 2) env.source.push(late_packet());
        env.wait_cycles(1);
      end
    endtask

    task wait_until(longint cycle);
      if (env.vif.cycle < cycle) env.wait_cycles(cycle - env.vif.cycle);
    endtask

    // Place each TIMEOUT_SKIP event and hold it to the bound of the Timing table
    function void check_bounds();
      int unsigned total;
      int unsigned seen;
      int unsigned merged;
      int unsigned misses;
      int unsigned undecided;
      longint event_cycle[$];
      longint last_event[$];
      longint ahead[$];
      longint worst_excess;
      int worst;
      longint started[int unsigned];
      longint shortest_path;
      int unsigned out_of_order;
      total = timeout_ctx.size();
      foreach (skip_rise[i]) event_cycle.push_back(skip_rise[i] - 2);

      // Events while TIMEOUT_SKIP is still set leave no rise, but come before irq_o falls
      foreach (skip_rise[i]) last_event.push_back(i < skip_fall.size() ? skip_fall[i] - 3 : -1);
      seen = event_cycle.size();
      figure($sformatf("%0d TIMEOUT_SKIP events seen apart for %0d timeouts", seen, total));
      if (seen > total) begin
        gk_log::error($sformatf("%0d TIMEOUT_SKIP events for %0d timeouts", seen, total));
        gk_log::check("timer_bound", 0, "the events cannot be matched to the timeouts");
        return;
      end
      merged = total - seen;
      if ($test$plusargs("SKIP_TRACE"))
        foreach (event_cycle[i]) progress($sformatf("TIMEOUT_SKIP event %0d in cycle %0d", i, event_cycle[i]));

      // Count as ahead the entries placed before it for its tick, and those of earlier ticks
      // whose latest issue, 8 + 8n cycles into their own tick, is not before its tick starts
      for (int unsigned k = 0; k < total; k++) begin
        longint n;
        n = 0;
        if (k > 0 && timeout_due[k - 1] > timeout_due[k])
          gk_log::error($sformatf("%s is due before %s, which is issued ahead of it",
                                  timeout_label[k], timeout_label[k - 1]));
        for (int unsigned j = 0; j < k; j++) begin
          if (timeout_due[j] == timeout_due[k] ||
              timeout_due[j] + LATEST_ISSUE + PER_ENTRY * ahead[j] >= timeout_due[k])
            n++;
        end
        ahead.push_back(n);
      end

      foreach (probe.sent[i]) started[probe.sent[i].id] = probe.sent[i].first_cycle;

      // Events are issued in that order, so the k-th timeout owns the k-th event. When events
      // merged into one interrupt, only a range is known.
      misses = 0;
      out_of_order = 0;
      shortest_path = -1;
      undecided = 0;
      worst = -1;
      worst_excess = 0;
      for (int unsigned k = 0; k < total; k++) begin
        longint bound;
        longint low;
        longint high;
        string place;
        bound = timeout_due[k] + SKIP_LIMIT + PER_ENTRY * ahead[k];
        if (seen == 0) begin
          low = -1;
          high = -1;
        end else begin
          low = event_cycle[k >= merged ? k - merged : 0];
          high = k < seen ? event_cycle[k] : last_event[seen - 1];
        end
        if (low < 0) place = "not seen";
        else if (low == high) place = $sformatf("%0d", low - timeout_due[k]);
        else if (high < 0) place = $sformatf("%0d or more", low - timeout_due[k]);
        else place = $sformatf("%0d to %0d", low - timeout_due[k], high - timeout_due[k]);
        if (k == total - 1 || timeout_ctx[k] == x_ctx || timeout_ctx[k] == c_ctx)
          figure($sformatf("%s: tick from cycle %0d, n = %0d, bound %0d cycles, TIMEOUT_SKIP event %s cycles after the tick started",
                           timeout_label[k], timeout_due[k], ahead[k], bound - timeout_due[k],
                           place));
        // The packet that the timeout releases cannot leave before the event of that timeout
        if (low >= 0 && started.exists(timeout_release[k])) begin
          longint path;
          path = started[timeout_release[k]] - low;
          if (shortest_path < 0 || path < shortest_path) shortest_path = path;
          if (path <= 0) out_of_order++;
        end
        if (low >= 0 && (worst < 0 || low - bound > worst_excess)) begin
          worst = k;
          worst_excess = low - bound;
        end
        if (low > bound || (high >= 0 && high < timeout_due[k])) begin
          misses++;
          if (misses <= 10)
            progress($sformatf("%s: TIMEOUT_SKIP event %s cycles after its tick from cycle %0d, bound %0d (n = %0d)",
                               timeout_label[k], place, timeout_due[k], bound - timeout_due[k],
                               ahead[k]));
        end else if (low < 0 || high < 0 || high > bound || low < timeout_due[k]) begin
          undecided++;
          if (undecided <= 10)
            progress($sformatf("%s: TIMEOUT_SKIP event %s cycles after its tick, bound %0d, cannot be placed inside it",
                               timeout_label[k], place, bound - timeout_due[k]));
        end
      end
      if (worst >= 0 && worst_excess > 0)
        figure($sformatf("latest against its bound: %s, TIMEOUT_SKIP event at the bound + %0d",
                         timeout_label[worst], worst_excess));
      else if (worst >= 0)
        figure($sformatf("latest against its bound: %s, TIMEOUT_SKIP event at the bound - %0d",
                         timeout_label[worst], -worst_excess));
      figure($sformatf("shortest time from a TIMEOUT_SKIP event to the first beat of the packet it released: %0d cycles",
                       shortest_path));
      if (out_of_order != 0)
        gk_log::error($sformatf("%0d released packets left before the TIMEOUT_SKIP event matched to their timeout, so events were not issued in the specified order",
                                out_of_order));
      gk_log::check("timer_bound", misses == 0 && undecided == 0,
                    $sformatf("%0d of %0d timeouts outside 11 + 8n cycles from the start of their tick, %0d more not placed",
                              misses, total, undecided));
    endfunction

    virtual task body();
      longint start_edge;
      longint next_edge;
      longint edge_x;
      longint edge_c;
      longint busy_end;
      int unsigned used;
      int unsigned in_tick;
      gk_packet p;
      gk_packet batch_armers[$];
      gk_packet new_armers[$];
      max_cycles = 200000;
      expect_all_delivered = 1;
      env.source.rate = 0.0;
      env.apb.idle_max = 0;
      env.credit.drain = gk_credit_model::DRAIN_FAST;
      x_ctx = BATCH;
      c_ctx = BATCH + 1;
      late_ctx = BATCH + 2;
      first_new = BATCH + 3;
      used = first_new + NEW_ARMINGS;
      if (used > NUM_CONTEXTS) begin
        gk_log::error($sformatf("the input needs %0d reorder contexts, the build has %0d", used,
                                NUM_CONTEXTS));
        return;
      end
      watch_ready();
      start_test();
      while (first_ready < 0 && env.vif.cycle < NUM_FLOWS + 1000) env.wait_cycles(1);
      if (first_ready < 0) begin
        gk_log::error("s_axis_tready_o never rose after reset");
        return;
      end
      origin = first_ready - 1;
      regs.write(REG_INT_ENABLE, 1 << INT_TIMEOUT_SKIP);
      regs.write(REG_TIMEOUT_TICKS, REARM_TIMEOUT);
      commit_timer(LONG_FACTOR);
      watch_skips();

      // Sync every context
      progress($sformatf("syncing %0d contexts", used));
      for (int unsigned c = 0; c < used; c++) env.source.push(on_context(c, 0));
      wait_source_idle();
      env.wait_cycles(200);

      // Arm the batch in one long tick, two holes per context
      start_edge = edge_after(env.vif.cycle + 16, 1);
      next_edge = edge_after(start_edge, 1);
      wait_until(start_edge);
      progress($sformatf("%0d contexts armed from the tick edge in cycle %0d", BATCH, start_edge));
      for (int unsigned c = 0; c < BATCH; c++) begin
        p = on_context(c, 2);
        env.source.push(p);
        batch_armers.push_back(p);
      end
      for (int unsigned c = 0; c < BATCH; c++) env.source.push(on_context(c, 4));
      wait_source_idle();
      env.wait_cycles(100);
      if (env.vif.cycle >= next_edge)
        gk_log::error($sformatf("the batch was armed past the tick edge in cycle %0d", next_edge));

      // The shorter tick applies from the end of the current period, which places the due edges
      commit_timer(SHORT_FACTOR);
      foreach (batch_armers[c]) expect_timeout($sformatf("batch context %0d", c), batch_armers[c]);

      // Arm X and then C at the start of the next two ticks, one hole each
      foreach (timeout_due[i])
        if (timeout_due[i] != timeout_due[0])
          gk_log::error("the batch falls due at more than one tick edge");
      for (int unsigned step = 0; step < 2; step++) begin
        start_edge = edge_after(env.vif.cycle, 1);
        wait_until(start_edge);
        p = on_context(step == 0 ? x_ctx : c_ctx, 2);
        env.source.push(p);
        wait_source_idle();
        env.wait_cycles(4);
        expect_timeout(step == 0 ? "context X" : "context C", p);
        progress($sformatf("context %s armed from the tick edge in cycle %0d",
                           step == 0 ? "X" : "C", start_edge));
      end
      edge_x = edge_after(timeout_due[0], 1);
      edge_c = edge_after(edge_x, 1);
      if (timeout_due[BATCH] != edge_x || timeout_due[BATCH + 1] != edge_c)
        gk_log::error("X and C do not fall due one and two ticks after the batch");

      // Keep the input busy with late packets from just before the batch falls due
      wait_until(timeout_due[0] - 60);
      fast_clear = 1;
      progress($sformatf("batch due in cycle %0d, X in %0d, C in %0d", timeout_due[0], edge_x,
                         edge_c));
      keep_busy(edge_c - 24);

      // New armings inside C's tick, placed 63 ticks ahead
      for (int unsigned i = 0; i < NEW_ARMINGS; i++) begin
        p = on_context(first_new + i, 2);
        env.source.push(p);
        new_armers.push_back(p);
      end
      busy_end = edge_c + BUSY_AFTER;
      keep_busy(busy_end);
      wait_source_idle();
      in_tick = 0;
      foreach (new_armers[i]) begin
        longint last_in;
        last_in = probe.received[new_armers[i].id].last_cycle;
        if (last_in + 27 >= edge_c && last_in + 96 < edge_after(edge_c, 1)) in_tick++;
      end
      progress($sformatf("%0d late packets sent, %0d of %0d new armings classified inside C's tick",
                         late_sent, in_tick, NEW_ARMINGS));
      while (skip_rise.size() < timeout_ctx.size() && env.vif.cycle < busy_end + 4000)
        env.wait_cycles(16);
      env.wait_cycles(64);
      fast_clear = 0;
      in_tick = 0;
      foreach (skip_rise[i])
        if (i < BATCH && skip_rise[i] - 2 >= edge_c && skip_rise[i] - 2 < edge_after(edge_c, 1))
          in_tick++;
      progress($sformatf("%0d TIMEOUT_SKIP events seen, %0d batch timeouts re-armed their contexts inside C's tick",
                         skip_rise.size(), in_tick));

      // Fill the holes behind the re-arms and new armings, so no later timeout fires
      for (int unsigned c = 0; c < BATCH; c++) env.source.push(on_context(c, 3));
      for (int unsigned i = 0; i < NEW_ARMINGS; i++) env.source.push(on_context(first_new + i, 1));
      wait_source_idle();

      // Wait out the ticks that their wheel entries were placed for
      wait_until(edge_after(edge_c, REARM_TIMEOUT + 8) + 1000);
      env.drain(3000);
      check_bounds();
      figure($sformatf("%0d timeouts in the model", sb.model.timeouts_fired));
      if (sb.model.timeouts_fired != timeout_ctx.size())
        gk_log::error($sformatf("the model fired %0d timeouts, the input arms %0d",
                                sb.model.timeouts_fired, timeout_ctx.size()));
      drain();
    endtask
  endclass

  // Hole timer tests by name
  function automatic gk_test timer_test(string name);
    case (name)
      "tick_start": begin gk_test_tick_start t = new(); return t; end
      "timer_drain": begin gk_test_timer_drain t = new(); return t; end
      "timer_rearm": begin gk_test_timer_rearm t = new(); return t; end
      default: return null;
    endcase
  endfunction
