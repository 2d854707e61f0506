// Reorder window edge tests

  localparam int unsigned WT_FLOW_BASE = 700;
  localparam int unsigned WT_CONTEXTS = 8;
  localparam int WT_DELIVERED = 0;

  // One context of a window test and the packets queued for it in order
  class gk_window_ctx;
    int unsigned ctx;
    int unsigned flow;
    int unsigned slice;
    gk_packet script[$];
  endclass

  // Shared stimulus and checks. The outcome of every packet comes from the model through the
  // scoreboard. Where the stimulus aims at a corner, it also names the outcome it aims at, and a
  // model that disagrees means the corner was not reached.
  virtual class gk_window_test extends gk_uc_test;
    gk_window_ctx contexts[$];
    int aimed[int unsigned];
    string aim_label[int unsigned];
    int unsigned sent_ids[$];
    int unsigned rounds;

    // Set the timer far out, so that no hole times out unless a test shortens it
    task setup(int unsigned tick_factor = 255, int unsigned timeout_ticks = 63);
      max_cycles = 2500000;
      expect_all_delivered = 1;
      env.source.rate = 0.0;
      start_test();
      sb.keep_outcomes = 1;
      for (int unsigned s = 0; s < NUM_SLICES; s++) regs.slice_write(s, S_ALPHA_SHIFT, 3);
      regs.write(REG_TICK_FACTOR, tick_factor);
      regs.write(REG_TIMEOUT_TICKS, timeout_ticks);
      regs.commit();
      for (int unsigned c = 0; c < WT_CONTEXTS; c++) begin
        gk_window_ctx x;
        x = new();
        x.ctx = 8 + c;
        x.flow = WT_FLOW_BASE + c;
        x.slice = 1 + c % 4;
        contexts.push_back(x);
      end
      progress($sformatf("%0d contexts on slices 1 to 4, timer %0d ticks of %0d periods",
                         WT_CONTEXTS, timeout_ticks, tick_factor));
    endtask

    // Mostly one-cell packets, so that eight full windows fit in the small build's buffer
    static function int unsigned any_length();
      if ($urandom_range(19) == 0) return $urandom_range(2 * CELL_BYTES, CELL_BYTES + 1);
      return $urandom_range(CELL_BYTES, 60);
    endfunction

    // Queue one sequenced packet on a context, with the outcome it aims at where one is given
    function gk_packet put(gk_window_ctx x, int unsigned seq, int aim = -1, string label = "",
                           int unsigned length = 0);
      gk_packet p;
      p = sequenced(x.flow, x.slice, x.ctx, seq % 65536, length == 0 ? any_length() : length);
      p.may_drop = 1;
      x.script.push_back(p);
      sent_ids.push_back(p.id);
      if (aim >= 0) begin
        aimed[p.id] = aim;
        aim_label[p.id] = label;
      end
      return p;
    endfunction

    // A packet without a sequence number flushes its context and leaves it unsynced
    function gk_packet put_flush(gk_window_ctx x);
      gk_packet p;
      gk_gtpu gtpu;
      p = new();
      gtpu = new();
      gtpu.has_seq = 0;
      gtpu.teid = 32'h3000_0000 + x.flow;
      gtpu.build(p, 60, next_id++);
      p.flow = TU_FLOW_W'(x.flow);
      p.slice = TU_SLICE_W'(x.slice);
      p.cls = CLASS_W'(2 + x.flow % 6);
      p.ctx = TU_CTX_W'(x.ctx);
      p.reorder_en = 1;
      p.may_drop = 1;
      x.script.push_back(p);
      sent_ids.push_back(p.id);
      aimed[p.id] = WT_DELIVERED;
      aim_label[p.id] = "flush";
      return p;
    endfunction

    // Push the scripts with the contexts interleaved at random, each in its own order
    task play();
      int unsigned left;
      left = 0;
      foreach (contexts[i]) left += contexts[i].script.size();
      while (left != 0) begin
        int unsigned i;
        i = $urandom_range(contexts.size() - 1);
        if (contexts[i].script.size() == 0) continue;
        env.source.push(contexts[i].script.pop_front());
        left--;
      end
      settle();
      env.drain(300);
    endtask

    // Let every queued packet reach classification, and bring the model up to the cycle
    task settle();
      bit [31:0] status;
      wait_source_idle();
      env.wait_cycles(200);
      regs.read(REG_STATUS, status);
    endtask

    // Expected number of a context in the model, after settle
    function int expected_of(gk_window_ctx x);
      if (!model.contexts.exists(x.ctx) || !model.contexts[x.ctx].synced) return -1;
      return model.contexts[x.ctx].expected;
    endfunction

    static function string outcome_name(int code);
      gk_drop_e reason;
      if (code == WT_DELIVERED) return "delivered";
      reason = gk_drop_e'(code);
      return reason.name();
    endfunction

    // Every aimed packet got the outcome it aimed at in the model
    function void check_aims();
      int unsigned met;
      met = 0;
      foreach (aimed[id]) begin
        gk_model_pkt mp;
        int got;
        if (!sb.outcome.exists(id)) begin
          gk_log::error($sformatf("%s packet %0d has no outcome in the model", aim_label[id], id));
          continue;
        end
        mp = sb.outcome[id];
        got = mp.fate == FATE_DROPPED ? int'(mp.drop) : WT_DELIVERED;
        if (got != aimed[id])
          gk_log::error($sformatf("%s packet %0d (sequence %0d, context %0d): the stimulus aims at %s, the model gives %s, so the corner is not reached",
                                  aim_label[id], id, mp.seq, mp.ctx, outcome_name(aimed[id]),
                                  outcome_name(got)));
        else met++;
      end
      progress($sformatf("%0d of %0d aimed outcomes met in the model", met, aimed.size()));
    endfunction

    // DUPLICATE and LATE counters of every slice in use against the model's drops
    task check_counters();
      int unsigned want[int unsigned][int unsigned];
      string text;
      env.wait_cycles(300);
      foreach (sent_ids[i]) begin
        gk_model_pkt mp;
        if (!sb.outcome.exists(sent_ids[i])) continue;
        mp = sb.outcome[sent_ids[i]];
        if (mp.fate == FATE_DROPPED) want[mp.slice][int'(mp.drop)]++;
      end
      text = "";
      for (int unsigned s = 1; s <= 4; s++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          gk_drop_e r;
          longint unsigned value;
          int unsigned expected;
          r = k == 0 ? DROP_DUPLICATE : DROP_LATE;
          regs.read_counter(DROP_BASE + 16'(s * 'h80 + r * 8), value);
          expected = want.exists(s) && want[s].exists(int'(r)) ? want[s][int'(r)] : 0;
          text = {text, $sformatf(" %0d/%s %0d of %0d", s, r == DROP_DUPLICATE ? "dup" : "late",
                                  value, expected)};
          gk_log::check("reorder_drops", value == expected,
                        $sformatf("slice %0d %s counter %0d, the model drops %0d", s, r.name(),
                                  value, expected));
        end
      end
      figure($sformatf("drop counters against the model (slice/reason read of expected):%s", text));
    endtask

    // Close every context, drain and check
    task finish();
      foreach (contexts[i]) void'(put_flush(contexts[i]));
      play();
      quiet_drain();
      check_aims();
      check_counters();
      figure($sformatf("%0d rounds, %0d packets, %0d with an aimed outcome", rounds,
                       sent_ids.size(), aimed.size()));
    endtask

    // Name the scoreboard's reorder outcome errors, which compare the design with the model
    virtual function int unsigned scoreboard_misses();
      int unsigned misses;
      misses = super.scoreboard_misses();
      if (sb == null) return misses;
      gk_log::check("reorder_outcome", sb.outcome_errors == 0,
                    $sformatf("%0d packets released, dropped or ordered unlike the model",
                              sb.outcome_errors));
      return misses + sb.outcome_errors;
    endfunction

    // Flush a context and sync it on seq, so that E is seq + 1
    function void open_at(gk_window_ctx x, int unsigned seq);
      void'(put_flush(x));
      void'(put(x, seq, WT_DELIVERED, "sync"));
    endfunction

    // Offsets first to last in random order, without the ones listed
    static function void offsets(int unsigned first, int unsigned last, int unsigned skip[$],
                                 ref int unsigned order[$]);
      order.delete();
      for (int unsigned o = first; o <= last; o++) begin
        bit skipped;
        skipped = 0;
        foreach (skip[i]) if (skip[i] == o) skipped = 1;
        if (!skipped) order.push_back(o);
      end
      order.shuffle();
    endfunction
  endclass

  // Sequence numbers across the wrap from 65,535 to 0 at each of the 65 places from the first
  // slot of the window to just past its last, with a full window and one hole
  class gk_test_reorder_wrap_positions extends gk_window_test;
    task round(gk_window_ctx x, int unsigned k);
      int unsigned e0;
      int hole;
      int unsigned order[$];
      int unsigned skip[$];
      e0 = (65536 - k) % 65536;
      hole = $urandom_range(1) ? int'($urandom_range(63, 1)) : -1;
      open_at(x, (e0 + 65535) % 65536);
      if (hole > 0) skip.push_back(hole);
      offsets(1, 63, skip, order);
      foreach (order[i]) void'(put(x, e0 + order[i], WT_DELIVERED, "window hold"));

      // Duplicates of held numbers beside the wrap and at the window's end
      if (k >= 1 && k <= 63 && int'(k) != hole) void'(put(x, e0 + k, DROP_DUPLICATE, "held at the wrap"));
      if (k >= 2 && k <= 64 && int'(k - 1) != hole) void'(put(x, e0 + k - 1, DROP_DUPLICATE, "held before the wrap"));
      if (hole != 63) void'(put(x, e0 + 63, DROP_DUPLICATE, "held at the window end"));

      // Fill the first slot, then the hole
      void'(put(x, e0, WT_DELIVERED, "fill"));
      if (hole > 0) begin
        void'(put(x, e0 + hole - 1, DROP_DUPLICATE, "released before the hole"));
        void'(put(x, e0 + hole, WT_DELIVERED, "hole fill"));
      end

      // E is e0 + 64, so the released map spans the wrap
      void'(put(x, e0 + 63, DROP_DUPLICATE, "released at E - 1"));
      void'(put(x, e0, DROP_DUPLICATE, "released at E - 64"));
      void'(put(x, e0 + 65535, DROP_LATE, "behind the window"));
      if (k >= 1 && k <= 63) begin
        void'(put(x, 65535, DROP_DUPLICATE, "released 65,535"));
        void'(put(x, 0, DROP_DUPLICATE, "released 0"));
      end
      void'(put(x, e0 + 64 + 63, WT_DELIVERED, "hold at the new window end"));
      void'(put(x, e0 + 64 + 1, WT_DELIVERED, "hold at E + 1"));
      rounds++;
    endtask

    virtual task body();
      int unsigned places[$];
      setup();
      for (int unsigned k = 0; k <= 64; k++) places.push_back(k);
      places.shuffle();
      while (places.size() != 0) begin
        foreach (contexts[i]) if (places.size() != 0) round(contexts[i], places.pop_front());
        play();
        progress($sformatf("%0d wrap places played, %0d packets out", rounds,
                           env.out_monitor.packets));
      end
      finish();
    endtask
  endclass

  // Arrivals exactly 63, 64 and 65 numbers ahead of E, far jumps up to 32,767 ahead and the
  // first number behind at 32,768, each on a window of random holds
  class gk_test_reorder_ahead_63_65 extends gk_window_test;
    task round(gk_window_ctx x, int unsigned distance);
      int unsigned e0;
      int unsigned order[$];
      int unsigned skip[$];
      int unsigned density;
      int unsigned ahead_seq;
      bit hold63;
      e0 = $urandom_range(2) == 0 ? $urandom_range(65535, 65400) : $urandom_range(65535);
      e0 = e0 % 65536;
      open_at(x, (e0 + 65535) % 65536);
      density = $urandom_range(95, 20);
      hold63 = distance == 63 && $urandom_range(3) == 0;
      skip.push_back(63);
      offsets(1, 62, skip, order);
      foreach (order[i])
        if ($urandom_range(99) < density) void'(put(x, e0 + order[i], WT_DELIVERED, "hold"));
      if (hold63) void'(put(x, e0 + 63, WT_DELIVERED, "hold at the window end"));

      // The packet ahead, and a second copy of it
      ahead_seq = e0 + distance;
      if (distance == 32768) begin
        void'(put(x, ahead_seq, DROP_LATE, "32,768 ahead"));
        void'(put(x, e0, WT_DELIVERED, "fill after 32,768"));
      end else begin
        void'(put(x, ahead_seq, hold63 ? DROP_DUPLICATE : WT_DELIVERED,
                  $sformatf("%0d ahead", distance)));
        void'(put(x, ahead_seq, DROP_DUPLICATE, $sformatf("copy of %0d ahead", distance)));
      end

      // The old first slot was skipped by every jump, and a packet at the new window end
      if (distance >= 64 && distance < 32768) begin
        void'(put(x, e0, DROP_LATE, $sformatf("first slot skipped by %0d ahead", distance)));
        void'(put(x, ahead_seq - 1, WT_DELIVERED, "hold below the new window end"));
      end else if (distance == 63) begin
        void'(put(x, e0 + 64, WT_DELIVERED, "64 ahead after 63"));
      end
      rounds++;
    endtask

    virtual task body();
      int unsigned distances[$];
      setup();
      for (int unsigned i = 0; i < 12; i++) begin
        distances.push_back(63);
        distances.push_back(64);
        distances.push_back(65);
      end
      for (int unsigned i = 0; i < 6; i++) distances.push_back($urandom_range(126, 66));
      for (int unsigned i = 0; i < 6; i++) distances.push_back($urandom_range(32766, 127));
      for (int unsigned i = 0; i < 4; i++) distances.push_back(32767);
      for (int unsigned i = 0; i < 4; i++) distances.push_back(32768);
      distances.shuffle();
      while (distances.size() != 0) begin
        foreach (contexts[i]) if (distances.size() != 0) round(contexts[i], distances.pop_front());
        play();
        progress($sformatf("%0d arrivals ahead played, %0d packets out", rounds,
                           env.out_monitor.packets));
      end
      finish();
    endtask
  endclass

  // Duplicates of held, released and passed numbers at both ends of the window, the forward
  // map at its ends after a sync, and numbers just behind the window
  class gk_test_reorder_dup_late_ends extends gk_window_test;
    task round(gk_window_ctx x);
      int unsigned s;
      int unsigned e0;
      int unsigned ej;
      int unsigned jump;
      s = $urandom_range(3) == 0 ? $urandom_range(65535, 65470) : $urandom_range(65535);
      e0 = (s + 1) % 65536;
      open_at(x, s);

      // Forward map ends right after the sync
      void'(put(x, s + 65536 - 63, WT_DELIVERED, "forward at E - 64"));
      void'(put(x, s + 65536 - 64, DROP_LATE, "behind the forward map"));
      void'(put(x, s + 65536 - 63, DROP_DUPLICATE, "forwarded again"));
      void'(put(x, s, DROP_DUPLICATE, "sync number again"));

      // Held numbers at both ends of the window and their copies
      void'(put(x, e0 + 1, WT_DELIVERED, "hold at E + 1"));
      void'(put(x, e0 + 63, WT_DELIVERED, "hold at E + 63"));
      void'(put(x, e0 + 1, DROP_DUPLICATE, "held at E + 1"));
      void'(put(x, e0 + 63, DROP_DUPLICATE, "held at E + 63"));
      void'(put(x, e0, WT_DELIVERED, "fill"));

      // E is e0 + 2
      void'(put(x, e0, DROP_DUPLICATE, "released at E - 2"));
      void'(put(x, e0 + 1, DROP_DUPLICATE, "released at E - 1"));
      void'(put(x, s + 65536 - 62, DROP_LATE, "forward number behind the window"));
      void'(put(x, s + 65536 - 61, WT_DELIVERED, "forward at E - 64 after a move"));
      void'(put(x, e0 + 2 + 65536 - 65, DROP_LATE, "just behind the window"));

      // A jump skips holes, then the numbers it passed.
      // A jump of 61 lands on the held e0 + 63, whose release moves E one further
      jump = $urandom_range(70, 1);
      ej = e0 + 2 + jump;
      void'(put(x, ej + 63, WT_DELIVERED, $sformatf("jump of %0d", jump)));
      if (jump >= 61) void'(put(x, e0 + 63, DROP_DUPLICATE, "released by the jump"));
      if (ej - 1 != e0 + 63) void'(put(x, ej - 1, DROP_LATE, "hole passed by the jump"));
      void'(put(x, ej + 65536 - 65, DROP_LATE, "just behind the window after the jump"));
      void'(put(x, ej + 63, DROP_DUPLICATE, "jump packet again"));
      void'(put(x, ej + 62, WT_DELIVERED, "hold at the window end"));
      void'(put(x, ej + 62, DROP_DUPLICATE, "held at the window end"));
      void'(put(x, jump == 61 ? ej + 1 : ej, WT_DELIVERED, "fill after the jump"));
      rounds++;
    endtask

    virtual task body();
      setup();
      for (int unsigned batch = 0; batch < 8; batch++) begin
        foreach (contexts[i]) round(contexts[i]);
        play();
        progress($sformatf("%0d rounds played, %0d packets out", rounds, env.out_monitor.packets));
      end
      finish();
    endtask
  endclass

  // Holes skipped one by one by the hole timeout, while later holes stay open and held runs
  // reach the end of each new window
  class gk_test_reorder_timeout_runs extends gk_window_test;
    int unsigned skips;

    // Wait for the model to move E of every context past its first hole, at most limit cycles
    task wait_moves(int unsigned start[$], int unsigned limit);
      longint deadline;
      deadline = env.vif.cycle + limit;
      forever begin
        bit all;
        all = 1;
        settle();
        foreach (contexts[i]) if (expected_of(contexts[i]) == int'(start[i])) all = 0;
        if (all || env.vif.cycle > deadline) break;
        env.wait_cycles(64);
      end
    endtask

    task set_tick(int unsigned factor);
      regs.write(REG_TICK_FACTOR, factor);
      regs.commit();
    endtask

    // Hold with ticks of 16 periods, so that no timeout fires while a window fills, then cut
    // the tick to one period
    virtual task body();
      setup(16, 3);
      for (int unsigned batch = 0; batch < 3; batch++) begin
        int unsigned e0[$];
        int unsigned holes[WT_CONTEXTS][3];
        int unsigned start_e[$];
        if (batch > 0) set_tick(16);
        foreach (contexts[i]) begin
          int unsigned order[$];
          int unsigned skip[$];
          e0.push_back($urandom_range(3) == 0 ? $urandom_range(65535, 65480) : $urandom_range(65535));
          holes[i][0] = 0;
          holes[i][1] = $urandom_range(30, 2);
          holes[i][2] = $urandom_range(62, holes[i][1] + 2);
          skip.push_back(holes[i][1]);
          skip.push_back(holes[i][2]);
          open_at(contexts[i], (e0[i] + 65535) % 65536);
          offsets(1, 63, skip, order);
          foreach (order[k]) void'(put(contexts[i], e0[i] + order[k], WT_DELIVERED, "hold"));
        end
        play();
        set_tick(1);

        // Each timeout skips one hole, then the hole comes LATE and a packet lands at the
        // window end of the new E
        for (int unsigned step = 0; step < 3; step++) begin
          start_e.delete();
          foreach (contexts[i]) start_e.push_back(expected_of(contexts[i]));
          wait_moves(start_e, 4000);
          foreach (contexts[i]) begin
            int e;
            e = expected_of(contexts[i]);
            if (e == int'(start_e[i])) begin
              gk_log::error($sformatf("context %0d: no timeout in the model within 4,000 cycles at E %0d",
                                      contexts[i].ctx, e));
              continue;
            end
            skips++;
            void'(put(contexts[i], e0[i] + holes[i][step], DROP_LATE, "hole after its timeout"));
            if (step < 2)
              void'(put(contexts[i], e + 63, WT_DELIVERED, "hold at the window end after a timeout"));
            void'(put(contexts[i], (e + 65535) % 65536, DROP_DUPLICATE, "released by the timeout"));
          end
          play();
        end
        rounds += contexts.size();
        progress($sformatf("batch %0d: %0d timeouts seen, %0d packets out", batch, skips,
                           env.out_monitor.packets));
      end
      finish();
      figure($sformatf("%0d hole timeouts followed by a late hole and a hold at the new window end",
                       skips));
    endtask
  endclass

  // The held-cell cap of a slice reached by packets at the window's end. A packet that brings
  // the count exactly to the cap is held, and one a cell over it on another context, 63 ahead,
  // 64 ahead or 65 ahead, advances its context to itself.
  class gk_test_reorder_cap_edge extends gk_window_test;
    virtual task body();
      setup();
      for (int unsigned batch = 0; batch < 6; batch++) begin
        int unsigned cap;
        int unsigned slice;
        gk_window_ctx a;
        gk_window_ctx b;
        gk_window_ctx c;
        int unsigned ea;
        int unsigned eb;
        int unsigned ec;
        int unsigned filled;
        int unsigned last;
        int unsigned over;
        int unsigned order[$];
        int unsigned none[$];
        slice = 1 + batch % 4;
        a = contexts[0];
        b = contexts[1];
        c = contexts[2];
        a.slice = slice;
        b.slice = slice;
        c.slice = slice;
        cap = $urandom_range(90, 30);
        regs.slice_write(slice, S_HELD_CAP, cap);
        regs.commit();
        ea = $urandom_range(65535);
        eb = $urandom_range(65535);
        ec = $urandom_range(65535);
        open_at(a, (ea + 65535) % 65536);
        open_at(b, (eb + 65535) % 65536);
        open_at(c, (ec + 65535) % 65536);

        // Context a holds offsets 2 to 62 up to the last few cells of the cap
        filled = 0;
        offsets(2, 62, none, order);
        foreach (order[i]) begin
          int unsigned cells;
          cells = $urandom_range(3) == 0 ? 2 : 1;
          if (filled + cells + 3 > cap) break;
          void'(put(a, ea + order[i], WT_DELIVERED, "hold", cells * CELL_BYTES));
          filled += cells;
        end
        play();
        if (model.held_cells[slice] != filled)
          gk_log::error($sformatf("slice %0d: the model holds %0d cells, the stimulus %0d",
                                  slice, model.held_cells[slice], filled));

        // Exactly at the cap at the window end, then one cell over on b and c
        last = cap - filled;
        void'(put(a, ea + 63, WT_DELIVERED, "held exactly at the cap", last * CELL_BYTES));
        play();
        over = batch % 3 == 0 ? 63 : batch % 3 == 1 ? 64 : 65;
        void'(put(b, eb + over, WT_DELIVERED, $sformatf("one cell over the cap, %0d ahead", over), 60));
        void'(put(b, eb, DROP_LATE, "hole passed by the refusal"));
        void'(put(b, eb + over + 1, WT_DELIVERED, "behind the refused packet", 60));
        void'(put(c, ec + 1, WT_DELIVERED, "one cell over the cap, 1 ahead", 60));
        void'(put(c, ec, DROP_LATE, "hole passed by the refusal"));
        play();

        // The jump of a at the cap is refused too and releases the whole window
        void'(put(a, ea + over + 1, WT_DELIVERED, $sformatf("%0d ahead at the cap", over + 1), 60));
        void'(put(a, ea + 1, DROP_LATE, "hole passed by the refused jump"));
        void'(put(a, ea + 63, DROP_DUPLICATE, "released window end"));
        play();
        if (model.held_cells[slice] != 0)
          gk_log::error($sformatf("slice %0d: the model still holds %0d cells after the refusals",
                                  slice, model.held_cells[slice]));
        regs.slice_write(slice, S_HELD_CAP, NUM_CELLS);
        regs.commit();
        rounds++;
        progress($sformatf("cap %0d cells on slice %0d reached at the window end, %0d packets out",
                           cap, slice, env.out_monitor.packets));
      end
      foreach (contexts[i]) contexts[i].slice = 1 + i % 4;
      finish();
    endtask
  endclass

  // Window tests by name
  function automatic gk_test window_test(string name);
    case (name)
      "reorder_wrap_positions": begin gk_test_reorder_wrap_positions t = new(); return t; end
      "reorder_ahead_63_65": begin gk_test_reorder_ahead_63_65 t = new(); return t; end
      "reorder_dup_late_ends": begin gk_test_reorder_dup_late_ends t = new(); return t; end
      "reorder_timeout_runs": begin gk_test_reorder_timeout_runs t = new(); return t; end
      "reorder_cap_edge": begin gk_test_reorder_cap_edge t = new(); return t; end
      default: return null;
    endcase
  endfunction
