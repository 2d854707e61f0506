// Scoreboard
class gk_scoreboard;

  gk_ref_model model;
  gk_gps_checker gps;
  gk_guarantee_checker guarantee;
  gk_latency_checker latency;
  gk_reconfig_checker reconfig;
  int unsigned errors;

  // Expected packets per flow, in release order
  gk_model_pkt flow_queue[int unsigned][$];
  gk_model_pkt dropped[$];
  gk_model_pkt sent[$];
  longint last_seen;
  longint last_egress_end;
  longint last_ingress_end;
  bit order_failed[int unsigned];

  // Departure switches of the commits, and the first beat, last beat and cells of every packet
  // sent, in egress order, to bound the COMMIT_DECISIONS values
  gk_commit_switch switches[$];
  longint egress_first[$];
  longint egress_last[$];
  int unsigned egress_cells[$];
  int unsigned switch_errors;

  // Statistics
  int unsigned ingress_count;
  int unsigned egress_count;
  int unsigned drop_count[NUM_DROP_REASONS];
  int unsigned released_count;
  int unsigned open_skipped;
  int unsigned open_taken;
  int unsigned timer_overtaken;

  // Reorder outcomes that the design did not match, and the model's fate of every packet by id
  // where a test asks for it
  int unsigned outcome_errors;
  bit keep_outcomes;
  gk_model_pkt outcome[int unsigned];

  function new(gk_ref_model model);
    this.model = model;
    gps = new(NUM_SLICES);
    guarantee = new(NUM_SLICES);
    latency = new();
    reconfig = new();
    errors = 0;
    clear();
  endfunction

  function void clear();
    flow_queue.delete();
    dropped.delete();
    sent.delete();
    last_seen = 0;
    last_egress_end = -1;
    last_ingress_end = -1;
    order_failed.delete();
    switches.delete();
    egress_first.delete();
    egress_last.delete();
    egress_cells.delete();
    gps.reset();
    guarantee.reset();
    reconfig.reset();
    configure_checkers();
  endfunction

  function void error(string msg);
    errors++;
    if (errors <= 50) $display("SCOREBOARD ERROR at %0d: %s", last_seen, msg);
  endfunction

  // Checker settings follow the latest commit, on the departure side from its switch where the
  // block shows the switch in COMMIT_DECISIONS
  function void configure_checkers();
    gk_cfg_snapshot cfg;
    int unsigned inv[];
    bit shaped;
    cfg = model.history[$];
    inv = new[NUM_SLICES];
    shaped = 1'b0;
    for (int unsigned s = 0; s < NUM_SLICES; s++) begin
      inv[s] = cfg.inv_weight[s];
      // a limited peak rate caps what the committed tier can deliver
      if (!cfg.slice[s].peak_unlimited && cfg.slice[s].peak.rate < cfg.slice[s].commit.rate)
        guarantee.set_rate(s, cfg.slice[s].peak.rate, cfg.effective);
      else guarantee.set_rate(s, cfg.slice[s].commit.rate, cfg.effective);
      if (cfg.slice[s].commit.rate != 0 || !cfg.slice[s].peak_unlimited ||
          !cfg.slice[s].cap0_unlimited || !cfg.slice[s].cap1_unlimited)
        shaped = 1'b1;
    end
`ifdef GK_HAS_COMMIT_DECISIONS
    if (cfg.effective >= 0) begin
      if (shaped) gps.shaped_from(cfg.effective - 1);
      if (note_switch(cfg.effective - 1)) gps.update_switch(switches[$].id, inv, shaped);
      else gps.settle_switch(switches[$].id, switches[$].cycle, inv, shaped);
      return;
    end
`endif
    gps.settle_after(cfg.effective - 1, 0, inv, shaped);
  endfunction

  // A commit starts a recompute in a + 1 when none is running. A commit whose a + 1 falls in a
  // running recompute queues one that starts at its switch with the set active then, and later
  // commits before that start join it. Returns 1 when the commit joined a queued recompute.
  function bit note_switch(longint access);
    gk_commit_switch sw;
    longint start;
    start = access + 1;
    if (switches.size() > 0) begin
      if (start <= switches[$].start) begin
        switches[$].commits++;
        switches[$].access = access;
        return 1'b1;
      end
      if (start <= switches[$].cycle) start = switches[$].cycle;
    end
    sw = new();
    sw.id = switches.size();
    sw.access = access;
    sw.start = start;
    sw.cycle = switch_cycle_of(start);
    sw.commits = 1;
    sw.value = -1;
    switches.push_back(sw);
    return 1'b0;
  endfunction

  // A read whose setup cycle is w + 1 or later returns the value of that switch, and a read
  // before the first switch returns 0
  function void commit_decisions_read(gk_apb_txn t);
    longint setup;
    gk_commit_switch sw;
    setup = t.cycle - 1 - t.wait_states;
    sw = null;
    for (int i = switches.size() - 1; i >= 0; i--) begin
      if (switches[i].cycle + 1 <= setup) begin
        sw = switches[i];
        break;
      end
    end
    if (sw == null) begin
      if (t.rdata != 0) begin
        switch_errors++;
        error($sformatf("COMMIT_DECISIONS reads %0d before the first switch, expected 0", t.rdata));
      end
      return;
    end
    if (sw.named) begin
      if (t.rdata != sw.value) begin
        switch_errors++;
        error($sformatf("COMMIT_DECISIONS reads %0d in cycle %0d, and %0d in cycle %0d after the same switch in cycle %0d",
                        t.rdata, t.cycle, sw.value, sw.read_cycle, sw.cycle));
      end
      return;
    end
    sw.named = 1'b1;
    sw.value = t.rdata;
    sw.read_cycle = t.cycle;
    gps.name_switch(sw.id, t.rdata);
  endfunction

  // Packets whose first beat was in cycle t or earlier, by binary search in egress order
  function longint started_by(longint t);
    int lo;
    int hi;
    lo = 0;
    hi = egress_first.size();
    while (lo < hi) begin
      int mid;
      mid = (lo + hi) / 2;
      if (egress_first[mid] <= t) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  function longint finished_by(longint t);
    int lo;
    int hi;
    lo = 0;
    hi = egress_last.size();
    while (lo < hi) begin
      int mid;
      mid = (lo + hi) / 2;
      if (egress_last[mid] <= t) lo = mid + 1;
      else hi = mid;
    end
    return lo;
  endfunction

  // Bound each named switch from the ports. Every packet that started on m_axis by cycle w was
  // decided by then. The decision that ends in w started in w - 1, when packets whose last beat
  // came in w - 3 or earlier no longer counted, and it started only because the packets decided
  // before it and not yet finished held fewer than 72 cells.
  function void check_switches();
    foreach (switches[i]) begin
      gk_commit_switch sw;
      longint upper;
      longint held;
      sw = switches[i];
      if (!sw.named) continue;
      sw.lower = started_by(sw.cycle);
      upper = finished_by(sw.cycle - 3) + 1;
      held = 0;
      while (upper - 1 < egress_cells.size() && held + egress_cells[upper-1] <= 71) begin
        held += egress_cells[upper-1];
        upper++;
      end
      // packets never sent count one cell each
      if (upper - 1 >= egress_cells.size()) upper += 71 - held;
      sw.upper = upper;
      if (sw.value < sw.lower || sw.value > sw.upper) begin
        switch_errors++;
        error($sformatf("COMMIT_DECISIONS %0d after the switch in cycle %0d (commit in cycle %0d) is outside [%0d, %0d] from m_axis",
                        sw.value, sw.cycle, sw.access, sw.lower, sw.upper));
      end
    end
  endfunction

  // Run the model up to a cycle and collect its results. Classification trails the bench by the
  // issue window, because a commit seen later can still reach a descriptor that waits to issue.
  function void advance(longint cycle, bit all = 1'b0);
    if (cycle > last_seen) last_seen = cycle;
    model.advance(all ? cycle : cycle - model.issue_slack - 1);
    drain();
  endfunction

  function void drain();
    while (model.out.size() > 0) begin
      gk_model_pkt mp;
      mp = model.out.pop_front();
      if (keep_outcomes) outcome[mp.id] = mp;
      if (mp.fate == FATE_DROPPED) begin
        drop_count[mp.drop]++;
        dropped.push_back(mp);
        if (dropped.size() > 4096) void'(dropped.pop_front());
      end else begin
        released_count++;
        flow_queue[mp.flow].push_back(mp);
        gps.arrive(mp.release_cycle, mp.slice, mp.pkt.length);
      end
    end
  endfunction

  function void on_reset(longint cycle);
    int unsigned lost;
    lost = 0;
    foreach (flow_queue[f]) lost += flow_queue[f].size();
    if (lost > 0) $display("SCOREBOARD: reset discards %0d packets in flight", lost);
    model.reset(cycle);
    clear();
  endfunction

  function void on_ingress(gk_packet p);
    advance(p.last_cycle);
    ingress_count++;
    model.ingress(p);
    last_ingress_end = p.last_cycle;
    drain();
  endfunction

  // Same bytes and fields as the packet sent in
  function bit same_packet(gk_model_pkt mp, gk_packet p);
    byte unsigned sent[$];
    byte unsigned got[$];
    if (mp.pkt.length != p.length || mp.slice != p.slice || mp.pkt.cls != p.cls) return 1'b0;
    model.payload(mp.pkt, sent);
    model.payload(p, got);
    if (sent.size() != got.size()) return 1'b0;
    foreach (got[i]) if (got[i] != sent[i]) return 1'b0;
    return 1'b1;
  endfunction

  function void on_egress(gk_packet p);
    gk_model_pkt mp;
    int found;
    bit taken_open;
    longint ready_credits;

    // the packet itself was released before its first beat
    advance(p.first_cycle, 1'b1);
    advance(p.last_cycle);
    egress_count++;

    // match the head of the flow, skipping packets whose outcome was left open
    mp = null;
    taken_open = 1'b0;
    if (flow_queue.exists(p.flow)) begin
      while (flow_queue[p.flow].size() > 0 && flow_queue[p.flow][0].open &&
             !same_packet(flow_queue[p.flow][0], p)) begin
        void'(flow_queue[p.flow].pop_front());
        open_skipped++;
      end
      if (flow_queue[p.flow].size() > 0 && same_packet(flow_queue[p.flow][0], p))
        mp = flow_queue[p.flow].pop_front();
    end
    if (mp == null) begin
      found = -1;
      if (flow_queue.exists(p.flow)) begin
        foreach (flow_queue[p.flow][i]) begin
          if (found < 0 && same_packet(flow_queue[p.flow][i], p)) found = i;
        end
      end
      if (found >= 0) begin
        bit timer_window;
        mp = flow_queue[p.flow][found];
        flow_queue[p.flow].delete(found);
        // packets released by a hole timeout may still be waiting for their timer event
        timer_window = 1'b1;
        for (int i = 0; i < found; i++)
          if (flow_queue[p.flow][i].release_latest < mp.release_cycle) timer_window = 1'b0;
        if (timer_window) timer_overtaken++;
        else begin
          outcome_errors++;
          error($sformatf("flow %0d out of order: %s left ahead of %0d earlier packets", p.flow,
                          mp.sprint(), found));
          reconfig.flow_failed(p.flow);
          order_failed[p.flow] = 1'b1;
        end
      end else begin
        foreach (dropped[i]) begin
          if (found < 0 && dropped[i].flow == p.flow && same_packet(dropped[i], p)) found = i;
        end
        if (found >= 0 && dropped[found].open) begin
          // either outcome is allowed, its occupancy was already returned at classification
          mp = dropped[found];
          dropped.delete(found);
          taken_open = 1'b1;
          open_taken++;
        end else begin
          outcome_errors++;
          if (found >= 0) begin
            error($sformatf("packet the model dropped as %s was sent: %s",
                            dropped[found].drop.name(), dropped[found].sprint()));
            dropped[found].seen_out = 1'b1;
          end
          else error($sformatf("unexpected packet at egress: %s", p.sprint()));
          reconfig.flow_failed(p.flow);
          return;
        end
      end
    end

    // credits, occupancy, counters and checkers
    mp.seen_out = 1'b1;
    ready_credits = model.credit_balance(mp.pkt.last_cycle);
    if (model.credit_balance(p.first_cycle) < beats_for_len(p.length))
      error($sformatf("packet started at %0d with %0d credits for %0d beats: %s", p.first_cycle,
                      model.credit_balance(p.first_cycle), beats_for_len(p.length), p.sprint()));
    check_keep(p);
    model.credit_debit(beats_for_len(p.length));
    if (taken_open) model.count_tx(mp, p);
    else model.egress(mp, p);
    sent.push_back(mp);
    egress_first.push_back(p.first_cycle);
    egress_last.push_back(p.last_cycle);
    egress_cells.push_back(cells_for_len(p.length));
    // every arrival before the first beat is known, later ones queue behind it. Both
    // references start a packet when its first beat is first valid, not when it is accepted.
    gps.dequeue(p.valid_cycle, mp.slice, p.length, taken_open);
    gps.advance(p.valid_cycle);
    guarantee.add(mp.slice, mp.release_cycle, p.valid_cycle, p.length);
    // latency samples only where the interface specification gives the figure: a packet alone
    // in the block, credits in hand and m_axis ready from its tlast to its first beat
    if (mp.in_order && last_egress_end < mp.pkt.first_cycle &&
        last_ingress_end <= mp.pkt.last_cycle && queued_total() == 0 &&
        ready_credits >= beats_for_len(p.length) && p.ready_since <= mp.pkt.last_cycle)
      latency.add(mp.reorder_on, p.length, p.first_cycle - mp.pkt.last_cycle);
    last_egress_end = p.last_cycle;
  endfunction

  // Ask for witnesses on both sides of the latest commit, so that its boundary is checked
  function void require_witnesses(bit admission, bit reorder);
    gk_boundary b;
    b = model.last_boundary();
    if (b == null) begin
      error("witnesses asked for with no commit");
      return;
    end
    b.need_admission = admission;
    b.need_reorder = reorder;
  endfunction

  // The design followed the other side's settings for a witness
  function bit contradicted(gk_witness w);
    if (w.expect_code == 0 || w.expect_code == 1) begin
      if (w.other_code > 1) return !w.mp.seen_out;
      return order_failed.exists(w.mp.flow);
    end
    return w.mp.seen_out;
  endfunction

  // Every commit took effect at the packet the model names
  function void check_boundaries();
    foreach (model.boundaries[i]) begin
      gk_boundary b;
      int unsigned count[2][2];
      int unsigned bad;
      b = model.boundaries[i];
      count = '{default: 0};
      bad = 0;
      foreach (b.witnesses[j]) begin
        gk_witness w;
        w = b.witnesses[j];
        count[w.reorder][w.after]++;
        if (contradicted(w)) begin
          w.contradicted = 1'b1;
          bad++;
          error($sformatf("commit %0d in force from cycle %0d: packet id %0d requested %0d cycles %s the boundary packet id %0d took the %s settings (%s %0d, expected %0d)",
                          b.generation, b.effective, w.mp.id,
                          w.after ? w.mp.adm_cycle - b.first_request : b.first_request - w.mp.adm_cycle,
                          w.after ? "after" : "before", b.first_id, w.after ? "old" : "new",
                          w.reorder ? "reorder code" : "admission code", w.other_code,
                          w.expect_code));
        end
      end
      if (b.named)
        $display("SCOREBOARD: commit %0d at %0d in force from %0d, first packet id %0d requested in cycle %0d, %0d in flight, witnesses admission %0d before %0d after, reorder %0d before %0d after, %0d contradicted",
                 b.generation, b.access, b.effective, b.first_id, b.first_request, b.in_flight,
                 count[0][0],
                 count[0][1], count[1][0], count[1][1], bad);
      else
        $display("SCOREBOARD: commit %0d at %0d in force from %0d, no packet admitted after it",
                 b.generation, b.access, b.effective);
      if (b.need_admission && (count[0][0] == 0 || count[0][1] == 0))
        error($sformatf("commit %0d has %0d admission witnesses before and %0d after its boundary, so the boundary is not checked",
                        b.generation, count[0][0], count[0][1]));
      if (b.need_reorder && (count[1][0] == 0 || count[1][1] == 0))
        error($sformatf("commit %0d has %0d reorder witnesses before and %0d after its boundary, so the boundary is not checked",
                        b.generation, count[1][0], count[1][1]));
    end
  endfunction

  function string switch_summary();
    int unsigned queued;
    int unsigned named;
    int unsigned commits;
    queued = 0;
    named = 0;
    commits = 0;
    foreach (switches[i]) begin
      if (switches[i].start > switches[i].access + 1 || switches[i].commits > 1) queued++;
      if (switches[i].named) named++;
      commits += switches[i].commits;
    end
    return $sformatf("%0d commits, %0d switches, %0d of them queued behind a running recompute, %0d named by COMMIT_DECISIONS and checked against m_axis, %0d errors",
                     commits, switches.size(), queued, named, switch_errors);
  endfunction

  function int unsigned queued_total();
    int unsigned n;
    n = 0;
    foreach (flow_queue[f]) n += flow_queue[f].size();
    return n;
  endfunction

  // tkeep all ones but on the last beat, which holds the low length - 64 (n - 1) lanes
  function void check_keep(gk_packet p);
    int unsigned beats;
    int unsigned tail;
    if (p.keep.size() == 0) return;
    beats = beats_for_len(p.length);
    tail = p.length - BEAT_BYTES * (beats - 1);
    if (p.keep.size() != beats) begin
      error($sformatf("egress packet of %0d bytes has %0d beats: %s", p.length, p.keep.size(),
                      p.sprint()));
      return;
    end
    foreach (p.keep[b]) begin
      if (p.keep[b] != (b == beats - 1 ? KEEP_W'((65'd1 << tail) - 1) : '1))
        error($sformatf("egress tkeep 0x%h on beat %0d: %s", p.keep[b], b, p.sprint()));
    end
  endfunction

  function void on_apb(gk_apb_txn t);
    int unsigned prior_errors;
    // a read sees every event before it, a commit must still reach the packets near it
    advance(t.cycle, !t.write);
    prior_errors = model.reg_errors;
    model.apb(t);
    errors += model.reg_errors - prior_errors;
    if (t.write && !t.slverr && t.addr[15:2] == 14'(16'h0014 >> 2) && t.strb[0] && t.wdata[0])
    begin
      int unsigned flows[$];
      foreach (flow_queue[f]) if (flow_queue[f].size() > 0) flows.push_back(f);
      reconfig.commit(t.cycle, flows);
      configure_checkers();
    end
`ifdef GK_HAS_COMMIT_DECISIONS
    if (!t.write && !t.slverr && t.addr[15:2] == 14'(16'h001C >> 2)) commit_decisions_read(t);
`endif
  endfunction

  function void on_credit(gk_credit_txn t);
    model.credit(t.cycle, t.units);
  endfunction

  function void final_check();
    int unsigned missing;
    longint unsigned total_drops;
    advance(last_seen + 1, 1'b1);
    gps.finishing = 1'b1;
    gps.advance(last_seen + 2);

    // packets released to the queues that never left
    missing = 0;
    foreach (flow_queue[f]) begin
      foreach (flow_queue[f][i]) begin
        if (flow_queue[f][i].open) continue;
        missing++;
        outcome_errors++;
        reconfig.flow_failed(f);
        if (missing <= 20) error($sformatf("packet never left: %s", flow_queue[f][i].sprint()));
      end
    end
    if (missing > 20) error($sformatf("%0d more packets never left", missing - 20));
    if (model.errors > model.reg_errors) errors += model.errors - model.reg_errors;

    check_boundaries();
    check_switches();

    // use-case checkers
    guarantee.final_check();
    latency.final_check();
    reconfig.final_check();
    errors += gps.errors + guarantee.errors + latency.errors + reconfig.errors;

    // Count drops from the per-reason totals, because the list keeps only the latest 4,096
    total_drops = 0;
    foreach (drop_count[r]) total_drops += drop_count[r];
    $display("SCOREBOARD: %0d in, %0d out, %0d released, %0d dropped, %0d errors", ingress_count,
             egress_count, released_count, total_drops, errors);
    for (int r = 1; r < NUM_DROP_REASONS; r++) begin
      if (drop_count[r] > 0) $display("SCOREBOARD:   %s %0d", gk_drop_e'(r), drop_count[r]);
    end
    $display("SCOREBOARD: GPS %s", gps.summary());
    $display("SCOREBOARD: guarantee %0d windows, latency %0d of %0d samples compared",
             guarantee.windows, latency.compared, latency.samples);
    $display("SCOREBOARD: %0d commits checked for loss, duplication and flow order",
             reconfig.commit_cycles.size());
    $display("SCOREBOARD: %s", switch_summary());
    $display("SCOREBOARD: counters %0d reads, %0d exact", model.counter_checks,
             model.counter_exact);
    $display("SCOREBOARD: %0d timeouts, %0d open outcomes, %0d sent, %0d not sent, %0d packets ahead of a timer release in its window",
             model.timeouts_fired, model.open_outcomes, open_taken, open_skipped,
             timer_overtaken);
  endfunction

endclass
