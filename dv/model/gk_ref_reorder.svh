  // Reorder contexts, held cells and the hole timer
  gk_ctx contexts[int unsigned];
  int unsigned held_cells[NUM_SLICES];
  longint timeouts_fired;
  longint issue_slack = 34;
  longint class_latest = 70;
  longint issue_base = 8;
  longint issue_per_entry = 8;
  int unsigned open_outcomes;
  longint unsigned open_count[NUM_SLICES];
  longint unsigned open_bytes[NUM_SLICES];

  // Branch where a timeout has not fired yet, replayed without side effects
  gk_cfg_snapshot cfg_override;
  bit dry;
  bit logging;
  gk_model_pkt log_pkts[$];
  int log_codes[$];

  function void reorder_reset();
    contexts.delete();
    foreach (held_cells[s]) held_cells[s] = 0;
    timeouts_fired = 0;
    ticks_restart();
    wheel_reset();
    open_outcomes = 0;
    foreach (open_count[s]) begin
      open_count[s] = 0;
      open_bytes[s] = 0;
    end
    dry = 1'b0;
    logging = 1'b0;
  endfunction

  function gk_ctx get_ctx(int unsigned c);
    if (!contexts.exists(c)) contexts[c] = new();
    return contexts[c];
  endfunction

  function int unsigned slot_of(bit [SEQ_W-1:0] seq);
    return seq % WINDOW;
  endfunction

  // Record what happens to a packet, code 0 release, 1 hold, else the drop reason
  function void note(gk_model_pkt mp, int code);
    if (dry || logging) begin
      log_pkts.push_back(mp);
      log_codes.push_back(code);
    end
  endfunction

  function void ro_release(gk_model_pkt mp, longint cycle);
    note(mp, 0);
    if (!dry) release_pkt(mp, cycle);
  endfunction

  function void ro_drop(gk_model_pkt mp, gk_drop_e reason, longint cycle);
    note(mp, int'(reason));
    if (dry) return;
    count_drop(mp, reason, cycle, cycle + ro_drop_delay, cycle + ro_drop_delay);
    add_release(mp, cycle + ro_rel_visible, slot_hold(mp) > 0);
  endfunction

  // Move E by one, releasing slot E or skipping it
  function void step(gk_ctx x, longint cycle);
    int unsigned slot;
    gk_model_pkt mp;
    slot = slot_of(x.expected);
    mp = x.held[slot];
    x.released = {x.released[WINDOW-2:0], 1'b0};
    x.forward = {x.forward[WINDOW-2:0], 1'b0};
    if (mp != null && mp.seq == x.expected) begin
      x.held[slot] = null;
      x.held_count--;
      held_cells[mp.slice] -= mp.ncells;
      x.released[0] = 1'b1;
      ro_release(mp, cycle);
    end
    x.expected++;
  endfunction

  // Release the held run that starts at E
  function void release_run(gk_ctx x, longint cycle);
    gk_model_pkt mp;
    forever begin
      mp = x.held[slot_of(x.expected)];
      if (mp == null || mp.seq != x.expected) break;
      step(x, cycle);
    end
  endfunction

  // Advance E to target, releasing held packets below it in order
  function void advance_to(gk_ctx x, bit [SEQ_W-1:0] target, longint cycle);
    int unsigned distance;
    distance = SEQ_W'(target - x.expected);
    for (int unsigned i = 0; i < distance; i++) begin
      if (x.held_count == 0) begin
        // nothing left to release, shift the rest of the way at once
        int unsigned rest;
        rest = distance - i;
        x.released = rest >= WINDOW ? '0 : x.released << rest;
        x.forward = rest >= WINDOW ? '0 : x.forward << rest;
        x.expected = target;
        break;
      end
      step(x, cycle);
    end
    release_run(x, cycle);
  endfunction

  // Release every held packet in order and leave the window empty
  function void flush_ctx(gk_ctx x, longint cycle);
    while (x.held_count > 0) step(x, cycle);
  endfunction

  // Tick edges, the cycles in which a tick ends and the next begins. Periods of 256 cycles run
  // from the cycle before s_axis_tready_o first rises, and a tick ends with the period that
  // brings it to TICK_FACTOR periods, with the factor in force in that period's last cycle.
  longint tick_edges[$];
  longint tick_period;
  int unsigned tick_periods;

  function longint tick_origin();
    return NUM_FLOWS + (NUM_CELLS == NUM_FLOWS ? 5 : 1);
  endfunction

  function void ticks_restart();
    tick_edges.delete();
    tick_period = tick_origin();
    tick_periods = 0;
  endfunction

  // Number of the count-th tick edge after cycle, which is also the number of the tick it starts
  function int tick_index_after(longint cycle, int unsigned count);
    int lo;
    forever begin
      if (tick_edges.size() > 0 && tick_edges[$] > cycle) begin
        // first edge after cycle, by bisection
        int hi;
        lo = 0;
        hi = tick_edges.size() - 1;
        while (lo < hi) begin
          int mid;
          mid = (lo + hi) / 2;
          if (tick_edges[mid] > cycle) hi = mid;
          else lo = mid + 1;
        end
        return lo + count - 1;
      end
      extend_ticks();
    end
  endfunction

  function longint tick_start(int index);
    while (index >= tick_edges.size()) extend_ticks();
    return tick_edges[index];
  endfunction

  // The count-th tick edge after cycle
  function longint tick_edge_after(longint cycle, int unsigned count);
    return tick_start(tick_index_after(cycle, count));
  endfunction

  function void extend_ticks();
    repeat (64) begin
      int unsigned factor;
      factor = cfg_at(tick_period + 255).global_cfg.tick_factor;
      tick_periods++;
      tick_period += 256;
      if (tick_periods >= (factor == 0 ? 1 : factor)) begin
        tick_edges.push_back(tick_period);
        tick_periods = 0;
      end
    end
  endfunction

  // A commit that changes the tick factor moves the edges after it. Tick numbers stay, so the
  // wheel keeps its entries and only their issue cycles move.
  function void ticks_commit(gk_cfg_snapshot earlier, gk_cfg_snapshot later);
    if (earlier.global_cfg.tick_factor == later.global_cfg.tick_factor) return;
    ticks_restart();
    foreach (contexts[c]) if (contexts[c].armed && contexts[c].held_count > 0)
      set_deadline(contexts[c]);
    wheel_generation++;
    wheel_queued.delete();
    foreach (wheel[i]) if (!wheel_done.exists(i)) queue_tick(i);
    foreach (maybe_wheel[i]) if (!wheel_done.exists(i)) queue_tick(i);
  endfunction

  // Due at the T + 1-th tick edge after arming. The arming can come as late as arm_latest and
  // then cross one more edge, into late_tick.
  function void set_deadline(gk_ctx x);
    x.due_tick = tick_index_after(x.arm_cycle, x.timeout_ticks + 1);
    x.late_tick = tick_index_after(x.arm_latest, x.timeout_ticks + 1);
    x.deadline = tick_start(x.due_tick);
  endfunction

  // Hole timer wheel. Each tick keeps its entries in the order the model placed them, and an
  // entry whose arming may fall past a tick edge is also listed for the later tick.
  gk_wheel_entry wheel[int][$];
  gk_wheel_entry maybe_wheel[int][$];
  bit wheel_done[int];
  bit wheel_queued[int];
  longint tick_tail[int];
  longint issued_latest[$];
  longint wheel_order;
  int unsigned wheel_generation;

  function void wheel_reset();
    wheel.delete();
    maybe_wheel.delete();
    wheel_done.delete();
    wheel_queued.delete();
    tick_tail.delete();
    issued_latest.delete();
    wheel_order = 0;
    wheel_generation++;
  endfunction

  function void queue_tick(int index);
    gk_event ev;
    if (wheel_queued.exists(index)) return;
    wheel_queued[index] = 1'b1;
    ev = new_event(tick_start(index), EV_TIMEOUT);
    ev.index = index;
    ev.value = wheel_generation;
    add_event(ev);
  endfunction

  // Place an armed context that has no wheel entry, somewhere in cycles first to last
  function void place_on_wheel(int unsigned c, gk_ctx x, bit by_timer, longint first,
                               longint last);
    gk_wheel_entry e;
    if (dry || x.entry != null) return;
    e = new();
    e.ctx = c;
    e.tick = x.due_tick;
    e.late_tick = x.late_tick;
    e.by_timer = by_timer;
    e.first = first;
    e.last = last;
    e.order = wheel_order++;
    wrap_entry(e, e.tick);
    if (e.late_tick != e.tick) wrap_entry(e, e.late_tick);
    wheel[e.tick].push_back(e);
    queue_tick(e.tick);
    if (e.late_tick != e.tick) begin
      maybe_wheel[e.late_tick].push_back(e);
      queue_tick(e.late_tick);
    end
    x.entry = e;
  endfunction

  // A placement for the tick 64 ahead of the current one, while entries of the current tick
  // still wait, takes a timer event behind them and is placed again by that event. The event
  // then holds back every later tick as one more entry ahead.
  function void wrap_entry(gk_wheel_entry e, int tick);
    int current;
    longint from;
    current = tick - 64;
    if (current < 0 || !tick_tail.exists(current)) return;
    from = e.first > tick_start(current) ? e.first : tick_start(current);
    if (from > e.last || from >= tick_start(current + 1) || tick_tail[current] < from) return;
    tick_tail[current] += issue_per_entry;
    issued_latest.push_back(tick_tail[current]);
    e.by_timer = 1'b1;
    if (e.last < tick_tail[current]) e.last = tick_tail[current];
  endfunction

  // Entry j may have been placed ahead of entry k. Classifications place in descriptor order and
  // timer events in wheel order, so only placements of different kinds can swap.
  function bit may_be_ahead(gk_wheel_entry j, gk_wheel_entry k);
    if (j == k) return 1'b0;
    if (j.by_timer == k.by_timer) return j.order < k.order;
    return j.first <= k.last;
  endfunction

  function int unsigned entries_ahead(gk_wheel_entry k, int index, int unsigned carry);
    int unsigned n;
    n = carry;
    if (wheel.exists(index)) foreach (wheel[index][j]) if (may_be_ahead(wheel[index][j], k)) n++;
    if (maybe_wheel.exists(index))
      foreach (maybe_wheel[index][j]) if (may_be_ahead(maybe_wheel[index][j], k)) n++;
    return n;
  endfunction

  // Issue the timer events of one tick, each at most issue_base + issue_per_entry * n cycles
  // after the tick starts
  function void wheel_tick(gk_event ev);
    int index;
    longint start;
    longint kept[$];
    longint latest[$];
    longint tail;
    int unsigned carry;
    index = ev.index;
    if (ev.value != wheel_generation || wheel_done.exists(index)) return;
    wheel_done[index] = 1'b1;
    start = tick_start(index);

    // count entries of earlier ticks that the bound still lets wait past this start
    foreach (issued_latest[i]) if (issued_latest[i] >= start) kept.push_back(issued_latest[i]);
    issued_latest = kept;
    carry = kept.size();

    // bound every event first, so that a wrapped placement sees the tail of this tick
    tail = start;
    if (wheel.exists(index)) foreach (wheel[index][i]) begin
      latest.push_back(start + issue_base + issue_per_entry * entries_ahead(wheel[index][i], index,
                                                                            carry));
      if (latest[$] > tail) tail = latest[$];
    end
    tick_tail[index] = tail;
    foreach (latest[i]) issued_latest.push_back(latest[i]);

    // widen the firing window of entries that may belong to this tick
    if (maybe_wheel.exists(index)) foreach (maybe_wheel[index][i]) begin
      gk_wheel_entry e;
      e = maybe_wheel[index][i];
      widen(e, start + issue_base + issue_per_entry * entries_ahead(e, index, carry) - 1);
    end

    if (wheel.exists(index)) foreach (wheel[index][i]) issue_entry(wheel[index][i], index, start,
                                                                   latest[i]);
    wheel.delete(index);
    maybe_wheel.delete(index);
  endfunction

  // The timer event of one entry removes it, and fires the timeout or places the context again
  function void issue_entry(gk_wheel_entry e, int index, longint start, longint latest);
    gk_ctx x;
    if (!contexts.exists(e.ctx)) return;
    x = contexts[e.ctx];
    if (x.entry == e) x.entry = null;
    if (!x.armed || x.held_count == 0) return;
    if (x.due_tick > index) place_on_wheel(e.ctx, x, 1'b1, start, latest);
    else timeout(e, x, start, latest);
  endfunction

  function void widen(gk_wheel_entry e, longint window_end);
    gk_ctx x;
    if (window_end <= e.window_end) return;
    e.window_end = window_end;
    if (!e.fired) return;
    foreach (e.released[i]) e.released[i].release_latest = window_end;
    x = contexts[e.ctx];
    if (x.fired_entry != e) return;
    x.window_end = window_end;
    if (x.pending != null) x.pending.window_end = window_end;
  endfunction

  // Arm the hole timer when packets wait for E, with the timeout carried by the arming packet
  // or, on a timeout, the one the context keeps. A classification arms 1 to class_latest cycles
  // after its descriptor arrives, and a timer event by latest.
  function void update_timer(int unsigned c, gk_ctx x, longint cycle, bit restart,
                             int ticks = -1, longint latest = -1);
    if (x.held_count == 0) begin
      x.armed = 1'b0;
      return;
    end
    if (x.armed && !restart) return;
    if (ticks >= 0) x.timeout_ticks = ticks;
    x.armed = 1'b1;
    x.arm_cycle = cycle;
    x.arm_latest = latest >= 0 ? latest : cycle + class_latest;
    set_deadline(x);
    if (latest >= 0) place_on_wheel(c, x, 1'b1, cycle, latest);
    else place_on_wheel(c, x, 1'b0, cycle + 1, x.arm_latest);
  endfunction

  // Skip the hole at E after its timeout. A descriptor that arrives by window_end may still be
  // classified ahead of the timer event, because the arrival wins a tie.
  function void timeout(gk_wheel_entry e, gk_ctx x, longint cycle, longint latest);
    longint window_end;
    window_end = latest - 1;
    if (x.late_tick != e.tick && window_end < tick_start(x.late_tick) + issue_base - 1)
      window_end = tick_start(x.late_tick) + issue_base - 1;
    e.fired = 1'b1;
    e.window_end = window_end;
    x.fired_entry = e;
    if (x.late_tick != e.tick && x.late_tick != e.late_tick && !wheel_done.exists(x.late_tick)) begin
      maybe_wheel[x.late_tick].push_back(e);
      queue_tick(x.late_tick);
    end
    x.window_end = window_end;

    // keep the branch in which the timer has not fired yet while the firing window is open
    x.pending = x.clone();
    x.pending.window_end = window_end;
    x.pending_held = held_cells;
    x.pend_pkts.delete();
    x.pend_codes.delete();
    x.act_pkts.delete();
    x.act_codes.delete();
    log_pkts.delete();
    log_codes.delete();
    logging = 1'b1;
    fire(e.ctx, x, cycle, latest);
    logging = 1'b0;
    x.act_pkts = log_pkts;
    x.act_codes = log_codes;

    // the timer event can issue anywhere in the window, so these may leave after packets of
    // their flows that are released in the meantime
    foreach (log_pkts[i]) if (log_codes[i] == 0) begin
      log_pkts[i].release_latest = window_end;
      e.released.push_back(log_pkts[i]);
    end
  endfunction

  function void fire(int unsigned c, gk_ctx x, longint cycle, longint latest);
    bit [SEQ_W-1:0] first;
    if (!x.armed || x.held_count == 0) return;
    first = x.expected;
    while (x.held[slot_of(first)] == null || x.held[slot_of(first)].seq != first) first++;
    if (!dry) timeouts_fired++;
    advance_to(x, first, cycle);
    update_timer(c, x, cycle, 1'b1, -1, latest);
  endfunction

  // Classify one descriptor
  function void classify(gk_model_pkt mp, longint cycle);
    gk_ctx x;
    gk_ctx alt;
    int unsigned saved[NUM_SLICES];
    gk_model_pkt alt_pkts[$];
    int alt_codes[$];
    longint deadline;

    // count the packets requested before a commit and classified after it
    foreach (boundaries[i])
      if (mp.cfg != null && mp.cfg.generation + 1 == boundaries[i].generation &&
          cycle >= boundaries[i].effective)
        boundaries[i].in_flight++;
    x = mp.pkt.reorder_en ? get_ctx(mp.ctx) : null;
    if (x != null) note_classification(x, mp, cycle);
    if (x == null || x.pending == null || cycle > x.pending.window_end) begin
      if (x != null) x.pending = null;
      classify_on(x, mp, cycle);
      return;
    end

    // the timer may still be pending, so play this packet before it on the saved branch
    saved = held_cells;
    held_cells = x.pending_held;
    dry = 1'b1;
    log_pkts.delete();
    log_codes.delete();
    deadline = x.pending.deadline;
    classify_on(x.pending, mp, cycle);
    x.pending_held = held_cells;
    foreach (log_pkts[i]) begin
      x.pend_pkts.push_back(log_pkts[i]);
      x.pend_codes.push_back(log_codes[i]);
    end
    alt = x.pending.clone();
    if (alt.armed && alt.deadline == deadline) fire(mp.ctx, alt, cycle, cycle);
    dry = 1'b0;
    held_cells = saved;
    alt_pkts = x.pend_pkts;
    alt_codes = x.pend_codes;
    foreach (log_pkts[i]) begin
      alt_pkts.push_back(log_pkts[i]);
      alt_codes.push_back(log_codes[i]);
    end

    // play the timeout-first branch for real and compare outcomes so far
    log_pkts.delete();
    log_codes.delete();
    logging = 1'b1;
    classify_on(x, mp, cycle);
    logging = 1'b0;
    foreach (log_pkts[i]) begin
      x.act_pkts.push_back(log_pkts[i]);
      x.act_codes.push_back(log_codes[i]);
    end
    log_pkts = x.act_pkts;
    log_codes = x.act_codes;
    mark_open(alt_pkts, alt_codes);
  endfunction

  // Replay a classification near a commit with the settings of the other side. A packet whose
  // own release, hold or drop would change is a witness of where the commit took effect.
  function void note_classification(gk_ctx x, gk_model_pkt mp, longint cycle);
    foreach (boundaries[i]) begin
      gk_boundary b;
      gk_cfg_snapshot other;
      int expect_code;
      int other_code;
      string expect_log;
      string other_log;
      b = boundaries[i];
      if (mp.cfg == null) continue;
      if (mp.adm_cycle < b.effective - witness_window || mp.adm_cycle > b.effective + witness_window)
        continue;
      if (mp.cfg.generation == b.generation) other = history[b.generation-1];
      else if (mp.cfg.generation + 1 == b.generation) other = history[b.generation];
      else continue;
      if (other.slice[mp.slice].reorder_enable == mp.cfg.slice[mp.slice].reorder_enable &&
          other.slice[mp.slice].held_cap == mp.cfg.slice[mp.slice].held_cap)
        continue;
      expect_code = dry_outcome(x, mp, cycle, mp.cfg, expect_log);
      other_code = dry_outcome(x, mp, cycle, other, other_log);
      if (expect_log != other_log) add_witness(b, mp, 1'b1, expect_code, other_code);
    end
  endfunction

  // Outcome of a packet on a copy of its context, code 0 released at once, 1 held, else a drop,
  // with every packet that the classification releases, holds or drops, in order
  function int dry_outcome(gk_ctx x, gk_model_pkt mp, longint cycle, gk_cfg_snapshot cfg,
                           output string outcome);
    gk_ctx copy;
    int unsigned saved[NUM_SLICES];
    int code;
    saved = held_cells;
    copy = x.clone();
    dry = 1'b1;
    log_pkts.delete();
    log_codes.delete();
    cfg_override = cfg;
    classify_on(copy, mp, cycle);
    cfg_override = null;
    dry = 1'b0;
    held_cells = saved;
    // a hold followed by a release in the same classification counts as a release
    code = -1;
    outcome = "";
    foreach (log_pkts[i]) begin
      bit later;
      if (log_pkts[i] == mp) code = log_codes[i];
      later = 1'b0;
      for (int j = i + 1; j < log_pkts.size(); j++) if (log_pkts[j] == log_pkts[i]) later = 1'b1;
      if (!later) outcome = {outcome, $sformatf(" %0d:%0d", log_pkts[i].id, log_codes[i])};
    end
    log_pkts.delete();
    log_codes.delete();
    return code;
  endfunction

  // A packet whose outcome differs between the two branches may go either way
  function void mark_open(gk_model_pkt alt_pkts[$], int alt_codes[$]);
    int alt_final[int unsigned];
    int real_final[int unsigned];
    gk_model_pkt by_id[int unsigned];
    foreach (alt_pkts[i]) begin
      alt_final[alt_pkts[i].id] = alt_codes[i];
      by_id[alt_pkts[i].id] = alt_pkts[i];
    end
    foreach (log_pkts[i]) begin
      real_final[log_pkts[i].id] = log_codes[i];
      by_id[log_pkts[i].id] = log_pkts[i];
    end
    foreach (by_id[id]) begin
      int a;
      int r;
      a = alt_final.exists(id) ? alt_final[id] : -1;
      r = real_final.exists(id) ? real_final[id] : -1;
      if (a != r && !by_id[id].open) begin
        by_id[id].open = 1'b1;
        open_outcomes++;
        open_count[by_id[id].slice]++;
        open_bytes[by_id[id].slice] += by_id[id].pkt.length;
      end
    end
  endfunction

  // Settings a classification uses, those sampled at the packet's admission request
  function gk_cfg_snapshot packet_cfg(gk_model_pkt mp, longint cycle);
    if (cfg_override != null) return cfg_override;
    if (mp.cfg != null) return mp.cfg;
    return cfg_at(cycle);
  endfunction

  function void classify_on(gk_ctx x, gk_model_pkt mp, longint cycle);
    gk_cfg_snapshot cfg;
    int unsigned d;
    bit [SEQ_W-1:0] before_e;
    int unsigned held_before;

    cfg = packet_cfg(mp, cycle);
    if (!dry) mp.reorder_on = mp.pkt.reorder_en && mp.has_seq &&
        cfg.slice[mp.slice].reorder_enable;

    // context untouched without the tuser bit
    if (!mp.pkt.reorder_en) begin
      mp.in_order = 1'b1;
      ro_release(mp, cycle);
      return;
    end

    // reordering off for this packet, flush and unsync
    if (!(mp.has_seq && cfg.slice[mp.slice].reorder_enable)) begin
      flush_ctx(x, cycle);
      x.synced = 1'b0;
      x.armed = 1'b0;
      if (!dry) mp.in_order = 1'b1;
      ro_release(mp, cycle);
      return;
    end

    // first packet syncs the context, the 63 numbers behind it may still come once
    if (!x.synced) begin
      x.synced = 1'b1;
      x.expected = mp.seq;
      x.released = '0;
      x.forward = '1;
    end
    held_before = held_cells[mp.slice];

    before_e = x.expected;
    d = SEQ_W'(mp.seq - x.expected);
    if (d == 0) begin
      if (x.held[slot_of(mp.seq)] != null) begin
        ro_drop(mp, DROP_DUPLICATE, cycle);
        return;
      end
      if (!dry) mp.in_order = 1'b1;
      hold(x, mp);
      release_run(x, cycle);
    end else if (d < WINDOW) begin
      if (x.held[slot_of(mp.seq)] != null) begin
        ro_drop(mp, DROP_DUPLICATE, cycle);
        return;
      end
      place(x, mp, cycle, held_before);
    end else if (d < 32768) begin
      advance_to(x, mp.seq - (WINDOW - 1), cycle);
      if (mp.seq == x.expected) begin
        hold(x, mp);
        release_run(x, cycle);
      end else begin
        place(x, mp, cycle, held_before);
      end
    end else begin
      int unsigned back;
      back = SEQ_W'(x.expected - mp.seq);
      if (back <= WINDOW && x.released[back-1]) ro_drop(mp, DROP_DUPLICATE, cycle);
      else if (back <= WINDOW && x.forward[back-1]) begin
        // behind the number that synced the context, released once
        x.forward[back-1] = 1'b0;
        x.released[back-1] = 1'b1;
        if (!dry) mp.in_order = 1'b1;
        ro_release(mp, cycle);
      end else ro_drop(mp, DROP_LATE, cycle);
      return;
    end
    update_timer(mp.ctx, x, cycle, x.expected != before_e,
                 packet_cfg(mp, cycle).global_cfg.timeout_ticks);
  endfunction

  // Put a packet in its slot, counted against the held cap
  function void hold(gk_ctx x, gk_model_pkt mp);
    x.held[slot_of(mp.seq)] = mp;
    x.held_count++;
    x.hold_slice = mp.slice;
    held_cells[mp.slice] += mp.ncells;
    note(mp, 1);
    if (!dry) mp.fate = FATE_HELD;
  endfunction

  // Hold a packet ahead of E, or advance to it when its slice is at the held cap or the
  // context holds another slice, with the cell count from before this classification
  function void place(gk_ctx x, gk_model_pkt mp, longint cycle, int unsigned held_before);
    gk_cfg_snapshot cfg;
    cfg = packet_cfg(mp, cycle);
    if (held_before + mp.ncells > cfg.slice[mp.slice].held_cap ||
        (x.held_count > 0 && x.hold_slice != mp.slice)) begin
      advance_to(x, mp.seq, cycle);
      hold(x, mp);
      release_run(x, cycle);
    end else begin
      hold(x, mp);
    end
  endfunction
