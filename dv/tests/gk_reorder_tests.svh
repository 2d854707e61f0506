// Reordering stress tests

  localparam int unsigned RO_FLOW_BASE = 600;
  localparam int unsigned RO_SHORT = 60;
  localparam int unsigned RO_JUMBO_CELLS = (MAX_PKT_BYTES + CELL_BYTES - 1) / CELL_BYTES;

  // Two contexts of one slice that test the held-cell count in the decisions after a release.
  // The yes packet must be held exactly at the cap and the no packet refused one cell over it.
  class gk_cap_probe;
    int unsigned slice;
    int unsigned yes_ctx;
    int unsigned no_ctx;
    int unsigned yes_base;
    int unsigned no_base;
  endclass

  // Large releases against the held-cell cap, and a gap fill against the hole timer
  class gk_test_reorder_burst_release extends gk_uc_test;
    int unsigned next_ctx = 1;
    int unsigned late_expected[int unsigned];
    int unsigned duplicate_expected[int unsigned];
    int unsigned budget;

    function int unsigned new_ctx();
      return next_ctx++;
    endfunction

    static function int unsigned flow_of(int unsigned ctx);
      return RO_FLOW_BASE + ctx;
    endfunction

    // Queue one sequenced packet, counting the drop it is expected to get
    function gk_packet send(int unsigned flow, int unsigned slice, int unsigned ctx,
                            int unsigned seq, int unsigned length = RO_SHORT,
                            gk_drop_e drop = DROP_NONE);
      gk_packet p;
      p = sequenced(flow, slice, ctx, seq % 65536, length);
      p.expected_drop = drop;
      if (drop == DROP_LATE) late_expected[slice]++;
      if (drop == DROP_DUPLICATE) duplicate_expected[slice]++;
      env.source.push(p);
      return p;
    endfunction

    // Lengths of count held packets within a cell budget, jumbo packets where it allows
    static function void held_lengths(int unsigned count, int unsigned cells_budget,
                                      ref int unsigned lengths[$], output int unsigned cells);
      int unsigned left;
      lengths.delete();
      cells = 0;
      left = cells_budget;
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned room;
        int unsigned n;
        room = left - (count - 1 - i);
        if (room >= RO_JUMBO_CELLS && $urandom_range(99) < 60) begin
          lengths.push_back(MAX_PKT_BYTES);
          n = RO_JUMBO_CELLS;
        end else begin
          n = $urandom_range(room < 8 ? room : 8, 1);
          lengths.push_back($urandom_range(n * CELL_BYTES, n == 1 ? RO_SHORT : (n - 1) * CELL_BYTES + 1));
        end
        cells += n;
        left -= n;
      end
    endfunction

    task set_cap(int unsigned slice, int unsigned cells);
      regs.slice_write(slice, S_HELD_CAP, cells);
      regs.commit();
    endtask

    // Let every queued packet reach classification
    task settle();
      wait_source_idle();
      env.wait_cycles(150);
    endtask

    // The model must hold what the stimulus was built to hold, or the corner is not reached.
    // A register read first brings the model up to the current cycle.
    task expect_model_held(int unsigned slice, int unsigned cells, string what);
      bit [31:0] status;
      regs.read(REG_STATUS, status);
      if (model.held_cells[slice] != cells)
        gk_log::error($sformatf("%s: the model holds %0d cells of slice %0d, the stimulus expects %0d, so the corner is not reached",
                                what, model.held_cells[slice], slice, cells));
    endtask

    // Sequence numbers of one flow in egress order
    function void expect_flow(int unsigned flow, int unsigned seqs[$], string what);
      gk_packet out[$];
      flow_order(flow, out);
      foreach (out[i]) begin
        if (i >= seqs.size() || out[i].seq != SEQ_W'(seqs[i])) begin
          gk_log::error($sformatf("%s: flow %0d packet %0d left with sequence %0d, expected %s",
                                  what, flow, i, out[i].seq,
                                  i >= seqs.size() ? "none" : $sformatf("%0d", seqs[i] % 65536)));
          return;
        end
      end
      if (out.size() != seqs.size())
        gk_log::error($sformatf("%s: flow %0d delivered %0d of %0d packets", what, flow,
                                out.size(), seqs.size()));
    endfunction

    static function void run_of(int unsigned first, int unsigned last, ref int unsigned seqs[$]);
      for (int unsigned s = first; s <= last; s++) seqs.push_back(s % 65536);
    endfunction

    // Sync the two probe contexts of a slice
    function gk_cap_probe probe_open(int unsigned slice);
      gk_cap_probe c;
      c = new();
      c.slice = slice;
      c.yes_ctx = new_ctx();
      c.no_ctx = new_ctx();
      c.yes_base = 3000 + 100 * c.yes_ctx;
      c.no_base = 3000 + 100 * c.no_ctx;
      void'(send(flow_of(c.yes_ctx), slice, c.yes_ctx, c.yes_base));
      void'(send(flow_of(c.no_ctx), slice, c.no_ctx, c.no_base));
      return c;
    endfunction

    // One cell each, two decisions in a row. With the cap one cell above the held count the
    // first is held and the second, one cell over the cap, advances its context past a hole.
    function void probe_fire(gk_cap_probe c);
      void'(send(flow_of(c.yes_ctx), c.slice, c.yes_ctx, c.yes_base + 2));
      void'(send(flow_of(c.no_ctx), c.slice, c.no_ctx, c.no_base + 2));
    endfunction

    // Fill both holes: the held packet comes out behind its hole, the refused one left it LATE
    function void probe_close(gk_cap_probe c);
      void'(send(flow_of(c.yes_ctx), c.slice, c.yes_ctx, c.yes_base + 1));
      void'(send(flow_of(c.no_ctx), c.slice, c.no_ctx, c.no_base + 1, RO_SHORT, DROP_LATE));
    endfunction

    function void probe_check(gk_cap_probe c, string what);
      int unsigned seqs[$];
      run_of(c.yes_base, c.yes_base + 2, seqs);
      expect_flow(flow_of(c.yes_ctx), seqs, {what, ", packet at the cap"});
      seqs = '{c.no_base, c.no_base + 2};
      expect_flow(flow_of(c.no_ctx), seqs, {what, ", packet over the cap"});
    endfunction

    virtual task body();
      max_cycles = 2000000;
      expect_all_delivered = 1;
      env.source.rate = 0.0;
      start_test();
      budget = NUM_CELLS / 2 - 64;
      if (budget > 63 * RO_JUMBO_CELLS) budget = 63 * RO_JUMBO_CELLS;
      for (int unsigned s = 1; s <= 5; s++) regs.slice_write(s, S_ALPHA_SHIFT, 3);
      regs.write(REG_TIMEOUT_TICKS, 63);
      regs.commit();
      progress($sformatf("held-cell budget %0d cells, timeout 63 ticks of 1,024 cycles", budget));

      whole_window();
      two_contexts();
      jump_refused();
      regs.write(REG_TICK_FACTOR, 1);
      regs.write(REG_TIMEOUT_TICKS, 8);
      regs.commit();
      fill_against_timeout();
      quiet_drain();
      check_counters();
    endtask

    // A full window of jumbo packets held up to the cap, then released by one fill across the
    // sequence wrap, with the cap probes in the next two decisions
    task whole_window();
      int unsigned slice;
      int unsigned a;
      int unsigned r;
      int unsigned q;
      int unsigned first;
      int unsigned lengths[$];
      int unsigned order[$];
      int unsigned held;
      int unsigned residual;
      int unsigned seqs[$];
      gk_cap_probe cap;
      slice = 1;
      first = 65500;
      a = new_ctx();
      r = new_ctx();
      q = new_ctx();
      held_lengths(63, budget - 3, lengths, held);
      residual = 3;
      progress($sformatf("whole window: 63 packets of %0d cells held on context %0d, cap %0d", held,
                         a, held + residual));
      set_cap(slice, held + residual);

      // Sync every context, then hold the residual and the window
      void'(send(flow_of(a), slice, a, first));
      void'(send(flow_of(r), slice, r, 500));
      void'(send(flow_of(q), slice, q, 700));
      cap = probe_open(slice);
      void'(send(flow_of(r), slice, r, 502, 3 * CELL_BYTES - 10));
      for (int unsigned k = 2; k <= 64; k++) order.push_back(k);
      order.shuffle();
      foreach (order[i]) void'(send(flow_of(a), slice, a, first + order[i], lengths[order[i]-2]));

      // A duplicate of a held number, and one cell over the cap at the end of the holds
      void'(send(flow_of(a), slice, a, first + 30, RO_SHORT, DROP_DUPLICATE));
      void'(send(flow_of(q), slice, q, 702));
      settle();
      expect_model_held(slice, held + residual, "whole window");

      // Lower the cap to one cell above the residual, then fill and probe back to back
      set_cap(slice, residual + 1);
      void'(send(flow_of(a), slice, a, first + 1));
      probe_fire(cap);
      settle();
      expect_model_held(slice, residual + 1, "whole window after the fill");

      // Close every hole and check the duplicate of a released number
      void'(send(flow_of(a), slice, a, first + 5, RO_SHORT, DROP_DUPLICATE));
      void'(send(flow_of(q), slice, q, 701, RO_SHORT, DROP_LATE));
      void'(send(flow_of(r), slice, r, 501));
      probe_close(cap);
      quiet_drain();

      run_of(first, first + 64, seqs);
      expect_flow(flow_of(a), seqs, "whole window");
      seqs = '{500, 501, 502};
      expect_flow(flow_of(r), seqs, "whole window residual");
      seqs = '{700, 702};
      expect_flow(flow_of(q), seqs, "whole window, packet over the cap after 63 holds");
      probe_check(cap, "whole window");
      figure($sformatf("whole window: 64 packets of %0d cells released by one fill across the wrap, cap probes in the next decisions", held + 1));
    endtask

    // Two contexts of one slice and one flow released in consecutive decisions, then a decision
    // of another slice, then the cap probes
    task two_contexts();
      int unsigned slice;
      int unsigned a;
      int unsigned d;
      int unsigned r;
      int unsigned spacer;
      int unsigned flow;
      int unsigned first_a;
      int unsigned first_d;
      int unsigned lengths_a[$];
      int unsigned lengths_d[$];
      int unsigned held_a;
      int unsigned held_d;
      int unsigned residual;
      int unsigned order[$];
      int unsigned seqs[$];
      gk_cap_probe cap;
      slice = 2;
      first_a = 1000;
      first_d = 40000;
      a = new_ctx();
      d = new_ctx();
      r = new_ctx();
      spacer = new_ctx();
      flow = flow_of(a);
      residual = 2;
      held_lengths(63, budget / 2 - 2, lengths_a, held_a);
      held_lengths(63, budget / 2 - 2, lengths_d, held_d);
      progress($sformatf("two contexts: %0d and %0d cells held on contexts %0d and %0d of flow %0d",
                         held_a, held_d, a, d, flow));
      set_cap(slice, held_a + held_d + residual);

      void'(send(flow, slice, a, first_a));
      void'(send(flow, slice, d, first_d));
      void'(send(flow_of(r), slice, r, 800));
      cap = probe_open(slice);
      void'(send(flow_of(r), slice, r, 802, 2 * CELL_BYTES));

      // Interleave the holds of the two contexts
      for (int unsigned k = 2; k <= 64; k++) begin
        order.push_back(k);
        order.push_back(100 + k);
      end
      order.shuffle();
      foreach (order[i]) begin
        if (order[i] < 100)
          void'(send(flow, slice, a, first_a + order[i], lengths_a[order[i]-2]));
        else
          void'(send(flow, slice, d, first_d + order[i] - 100, lengths_d[order[i]-102]));
      end
      settle();
      expect_model_held(slice, held_a + held_d + residual, "two contexts");

      set_cap(slice, residual + 1);
      void'(send(flow, slice, a, first_a + 1));
      void'(send(flow, slice, d, first_d + 1));
      void'(send(flow_of(spacer), 5, spacer, 900));
      probe_fire(cap);
      settle();
      expect_model_held(slice, residual + 1, "two contexts after the fills");

      void'(send(flow_of(r), slice, r, 801));
      probe_close(cap);
      quiet_drain();

      seqs = '{first_a, first_d};
      run_of(first_a + 1, first_a + 64, seqs);
      run_of(first_d + 1, first_d + 64, seqs);
      expect_flow(flow, seqs, "two contexts");
      seqs = '{800, 801, 802};
      expect_flow(flow_of(r), seqs, "two contexts residual");
      probe_check(cap, "two contexts");
      figure($sformatf("two contexts: %0d and %0d cells released in consecutive decisions on one flow, cap probes after one decision of another slice",
                       held_a + 1, held_d + 1));
    endtask

    // A jump whose packet the cap refuses although the jump itself frees every held cell,
    // because the count from before the classification applies
    task jump_refused();
      int unsigned slice;
      int unsigned a;
      int unsigned r;
      int unsigned first;
      int unsigned lengths[$];
      int unsigned held;
      int unsigned residual;
      int unsigned order[$];
      int unsigned seqs[$];
      gk_cap_probe cap;
      slice = 3;
      first = 20000;
      a = new_ctx();
      r = new_ctx();
      residual = 4;
      held_lengths(39, budget - residual, lengths, held);
      progress($sformatf("jump refused: 39 packets of %0d cells held on context %0d", held, a));
      set_cap(slice, NUM_CELLS);

      void'(send(flow_of(a), slice, a, first));
      void'(send(flow_of(r), slice, r, 600));
      cap = probe_open(slice);
      void'(send(flow_of(r), slice, r, 602, 4 * CELL_BYTES));
      for (int unsigned k = 2; k <= 40; k++) order.push_back(k);
      order.shuffle();
      foreach (order[i]) void'(send(flow_of(a), slice, a, first + order[i], lengths[order[i]-2]));
      settle();
      expect_model_held(slice, held + residual, "jump refused");

      // The jump moves E to first + 41, past every held number, but is refused and moves E past
      // itself, so first + 60 and the old hole are both LATE afterwards
      set_cap(slice, residual + 1);
      void'(send(flow_of(a), slice, a, first + 104));
      probe_fire(cap);
      settle();
      expect_model_held(slice, residual + 1, "jump refused after the jump");

      void'(send(flow_of(a), slice, a, first + 60, RO_SHORT, DROP_LATE));
      void'(send(flow_of(a), slice, a, first + 1, RO_SHORT, DROP_LATE));
      void'(send(flow_of(r), slice, r, 601));
      probe_close(cap);
      quiet_drain();

      seqs = '{first};
      run_of(first + 2, first + 40, seqs);
      seqs.push_back(first + 104);
      expect_flow(flow_of(a), seqs, "jump refused");
      seqs = '{600, 601, 602};
      expect_flow(flow_of(r), seqs, "jump refused residual");
      probe_check(cap, "jump refused");
      figure($sformatf("jump refused by the cap with %0d cells held below the new E, cap probes in the next decisions",
                       held));
    endtask

    // A gap fill swept around the hole timer of its context. Either order releases the whole
    // window, so the cap probes behind the fill must see no held cell either way.
    task fill_against_timeout();
      int unsigned slice;
      string outcomes;
      int unsigned filled;
      int unsigned skipped;
      slice = 4;
      outcomes = "";
      filled = 0;
      skipped = 0;
      progress("gap fill against the hole timer, timeout 8 ticks of 256 cycles");
      for (int offset = -6; offset <= 6; offset += 2) begin
        int unsigned g;
        int unsigned first;
        int unsigned order[$];
        int unsigned seqs[$];
        longint deadline;
        longint armed;
        longint target_last;
        gk_packet fill;
        gk_packet out[$];
        gk_cap_probe cap;
        set_cap(slice, NUM_CELLS);
        g = new_ctx();
        first = 10000 + 100 * g;
        void'(send(flow_of(g), slice, g, first));
        cap = probe_open(slice);
        for (int unsigned k = 2; k <= 64; k++) order.push_back(k);
        order.shuffle();
        foreach (order[i])
          void'(send(flow_of(g), slice, g, first + order[i], i < 4 ? MAX_PKT_BYTES : RO_SHORT));
        settle();
        set_cap(slice, 1);
        if (!model.contexts.exists(g) || !model.contexts[g].armed) begin
          gk_log::error($sformatf("context %0d is not armed in the model after its holds", g));
          continue;
        end

        // Aim the fill's classification at the timer event, issued about 4 cycles after the edge
        deadline = model.contexts[g].deadline;
        armed = model.contexts[g].arm_cycle;
        target_last = deadline + 4 - 27 + offset;
        if (env.vif.cycle > target_last - 2) begin
          gk_log::error($sformatf("offset %0d: cycle %0d is already past the aim %0d", offset,
                                  env.vif.cycle, target_last - 2));
          continue;
        end
        while (env.vif.cycle < target_last - 2) env.wait_cycles(1);
        fill = send(flow_of(g), slice, g, first + 1);
        fill.may_drop = 1;
        probe_fire(cap);
        settle();
        env.wait_cycles(250);
        probe_close(cap);
        quiet_drain();

        // The fill leaves ahead of the window, or was LATE behind the timeout
        flow_order(flow_of(g), out);
        begin
          longint window_out;
          window_out = -1;
          foreach (probe.sent[i])
            if (window_out < 0 && probe.sent[i].flow == flow_of(g) && probe.sent[i].id != fill.id &&
                probe.received.exists(probe.sent[i].id) &&
                probe.received[probe.sent[i].id].seq != SEQ_W'(first))
              window_out = probe.sent[i].first_cycle;
          progress($sformatf("offset %0d: armed in cycle %0d, tick edge %0d, fill tlast %0d, first window packet out in cycle %0d",
                             offset, armed, deadline,
                             probe.received.exists(fill.id) ? probe.received[fill.id].last_cycle : -1,
                             window_out));
        end
        seqs = '{first};
        if (out.size() > 1 && out[1].seq == SEQ_W'(first + 1)) begin
          seqs.push_back(first + 1);
          filled++;
          outcomes = {outcomes, $sformatf(" %0d:fill", offset)};
        end else begin
          late_expected[slice]++;
          skipped++;
          outcomes = {outcomes, $sformatf(" %0d:timeout", offset)};
        end
        run_of(first + 2, first + 64, seqs);
        expect_flow(flow_of(g), seqs, $sformatf("fill against timeout, offset %0d", offset));
        probe_check(cap, $sformatf("fill against timeout, offset %0d", offset));
      end
      figure($sformatf("fill swept around the timer event (offset:first), %0d filled, %0d skipped:%s",
                       filled, skipped, outcomes));
    endtask

    // DUPLICATE and LATE counters against the stimulus, each read also checked by the model
    task check_counters();
      env.wait_cycles(200);
      for (int unsigned s = 1; s <= 4; s++) begin
        longint unsigned duplicates;
        longint unsigned lates;
        int unsigned want_duplicates;
        int unsigned want_lates;
        regs.read_counter(DROP_BASE + 16'(s * 'h80 + DROP_DUPLICATE * 8), duplicates);
        regs.read_counter(DROP_BASE + 16'(s * 'h80 + DROP_LATE * 8), lates);
        want_duplicates = duplicate_expected.exists(s) ? duplicate_expected[s] : 0;
        want_lates = late_expected.exists(s) ? late_expected[s] : 0;
        figure($sformatf("slice %0d: DUPLICATE %0d (expected %0d), LATE %0d (expected %0d)", s,
                         duplicates, want_duplicates, lates, want_lates));
        if (duplicates != want_duplicates || lates != want_lates)
          gk_log::error($sformatf("slice %0d drop counters DUPLICATE %0d LATE %0d, expected %0d and %0d",
                                  s, duplicates, lates, want_duplicates, want_lates));
      end
    endtask
  endclass

  // Reordering tests by name
  function automatic gk_test reorder_test(string name);
    case (name)
      "reorder_burst_release": begin gk_test_reorder_burst_release t = new(); return t; end
      default: return null;
    endcase
  endfunction
