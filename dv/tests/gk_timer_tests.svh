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

  // Hole timer tests by name
  function automatic gk_test timer_test(string name);
    case (name)
      "tick_start": begin gk_test_tick_start t = new(); return t; end
      "timer_drain": begin gk_test_timer_drain t = new(); return t; end
      default: return null;
    endcase
  endfunction
