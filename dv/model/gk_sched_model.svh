// Slice scheduler and shaper model

// Packet waiting in the scheduler model
class gk_sched_pkt;
  int unsigned slice;
  int unsigned cls;
  int unsigned flow;
  int unsigned bytes;
  bit committed;
  longint release_cycle;
endclass

// Flow list of one class with surplus DRR
class gk_sched_class;
  gk_sched_pkt flows[int unsigned][$];
  int unsigned active[$];
  longint deficit[int unsigned];

  function int unsigned size();
    int unsigned n;
    n = 0;
    foreach (flows[f]) n += flows[f].size();
    return n;
  endfunction

  function gk_sched_pkt head();
    if (active.size() == 0) return null;
    return flows[active[0]][0];
  endfunction

  function void push(gk_sched_pkt p, int unsigned quantum);
    if (!flows.exists(p.flow) || flows[p.flow].size() == 0) begin
      active.push_back(p.flow);
      deficit[p.flow] = quantum;
    end
    flows[p.flow].push_back(p);
  endfunction

  // Take the head flow's packet, rotate when its deficit runs out
  function gk_sched_pkt pop(int unsigned quantum);
    gk_sched_pkt p;
    int unsigned f;
    f = active[0];
    p = flows[f].pop_front();
    deficit[f] -= p.bytes;
    if (flows[f].size() == 0) begin
      void'(active.pop_front());
      deficit.delete(f);
    end else if (deficit[f] <= 0) begin
      deficit[f] += quantum;
      void'(active.pop_front());
      active.push_back(f);
    end
    return p;
  endfunction
endclass

// Per-slice state of the scheduler model
class gk_sched_slice;
  gk_sched_class classes[NUM_CLASSES];
  longint commit_tokens;
  longint peak_tokens;
  longint cap_tokens[2];
  int unsigned drr_order[$];
  longint class_deficit[NUM_CLASSES];
  longint start;
  longint finish;
  longint deadline;
  bit in_excess;
  bit in_commit;
  // Decision slot from which a head fetched at an empty slice competes
  bit had_head;
  longint compete_from;
  longint committed_bytes;
  longint excess_bytes;

  function new();
    foreach (classes[c]) classes[c] = new();
  endfunction

  function int unsigned size();
    int unsigned n;
    n = 0;
    foreach (classes[c]) n += classes[c].size();
    return n;
  endfunction
endclass

// V update of one decision, made in cycle c + 4 of its first cycle c
class gk_vtime_update;
  longint cycle;
  longint decision;
  bit excess;
  longint link_cost;
  longint min_start;
  // Slices with no head in cycle c, or with a head fetched too late to compete
  bit [NUM_SLICES-1:0] absent;
endclass

// Selection, Tiers and Shaper rules at the transaction level. Decision k starts in cycle c, its
// compares use S, F and V from before any update made in c, and its own V update is made in
// c + 4, which is after decision k - 3 when decisions are back to back.
class gk_sched_model;
  localparam int unsigned COMMIT_FLOOR_PACKETS = 4;
  gk_sched_slice slices[NUM_SLICES];
  gk_cfg_snapshot cfg;
  longint vtime;
  gk_vtime_update updates[$];
  longint now_fine;
  longint last_refill;
  longint last_decision_cycle;
  longint slots;
  longint decisions;
  longint max_cost;
  int unsigned errors;
  // Slots that a head fetched at an empty slice waits before it competes
  int unsigned join_slots = 1;
  // Sum of effective weights and smallest S of the last decision, for traces
  real last_weight_sum;
  longint raises;
  // Hold S around V at a switch that changes INV_WEIGHT, and the count of held slices
  bit hold_at_switch = 1'b1;
  longint holds;
  // S - V of each slice at the last switch, before the hold
  longint switch_offset[NUM_SLICES];

  // Pending-slice rules. A slice is pending from the enqueue note of a packet until the start of
  // its last decided packet on m_axis. Pending excess slices without a competing head count in
  // W_x, and a pending slice joins only at its enqueue note.
  bit pending_rules;
  // Terms of the pending rules that a trial can leave out, and V updated in the decision's own
  // cycle instead of four cycles later
  bit skip_pending_weights;
  bit skip_pending_join;
  bit immediate_update;
  // Trial: the V update takes min S over the pending excess slices without a head as well
  bit pending_min_start;
  // Trial: an excess slice without a competing head whose S is above V also counts in W_x,
  // because the fluid reference keeps it backlogged until V reaches the finish of its last win
  bit fluid_weights;
  // Trial: hold only while a pending excess slice without a competing head still has a packet
  // that is not decided
  bit fetch_hold;
  // Hold a rule 3 decision while the decided count is at least hold_count and a pending excess
  // slice has no head competing
  bit hold_rule;
  longint hold_count;
  // Decided work ahead of the link in the first cycle of the next decision, set by the caller
  longint decided_count;
  // Decided packets of each slice that have not started, and the starts still to come in
  // decision order
  int unsigned waiting[NUM_SLICES];
  longint start_cycle[$];
  int unsigned start_slice[$];
  longint pending_holds;
  longint pending_joins;
  // Decisions to print, with the state of one watched slice
  int trace_slice = -1;
  longint trace_from;
  longint trace_to;

  function new(gk_cfg_snapshot cfg);
    foreach (slices[s]) slices[s] = new();
    this.cfg = cfg;
    vtime = 0;
    last_refill = 0;
    last_decision_cycle = -4;
    max_cost = WEIGHT_COST_MAX;
    foreach (slices[s]) begin
      slices[s].commit_tokens = bucket_depth(cfg.slice[s].commit, COMMIT_FLOOR_PACKETS);
      slices[s].peak_tokens = bucket_depth(cfg.slice[s].peak);
      slices[s].cap_tokens[0] = bucket_depth(cfg.slice[s].cap0);
      slices[s].cap_tokens[1] = bucket_depth(cfg.slice[s].cap1);
    end
  endfunction

  // Depth in 1/4096 bytes, never below one period of rate plus the given number of maximum
  // packets: four for the committed bucket, one for the others
  function longint bucket_depth(gk_bucket_cfg_t b, int unsigned floor_packets = 1);
    longint depth;
    longint floor_depth;
    depth = longint'(b.depth) << RATE_FRAC_W;
    floor_depth = longint'(b.rate) + (longint'(floor_packets * MAX_PKT_BYTES) << RATE_FRAC_W);
    return depth > floor_depth ? depth : floor_depth;
  endfunction

  function void refill_bucket(ref longint tokens, input gk_bucket_cfg_t b,
                              input int unsigned floor_packets = 1);
    longint depth;
    depth = bucket_depth(b, floor_packets);
    if (tokens < depth) begin
      tokens += b.rate;
      if (tokens > depth) tokens = depth;
    end
  endfunction

  // Add one period of tokens for every period boundary up to the given cycle
  function void refill(longint upto);
    while (last_refill + longint'(SHAPER_PERIOD) <= upto) begin
      last_refill += SHAPER_PERIOD;
      foreach (slices[s]) begin
        refill_bucket(slices[s].commit_tokens, cfg.slice[s].commit, COMMIT_FLOOR_PACKETS);
        refill_bucket(slices[s].peak_tokens, cfg.slice[s].peak);
        refill_bucket(slices[s].cap_tokens[0], cfg.slice[s].cap0);
        refill_bucket(slices[s].cap_tokens[1], cfg.slice[s].cap1);
      end
    end
  endfunction

  function bit pending(int unsigned s);
    return slices[s].size() > 0 || waiting[s] > 0;
  endfunction

  // First beat of the packet of the last decision, which stays pending until then
  function void note_start(int unsigned s, longint cycle);
    start_cycle.push_back(cycle);
    start_slice.push_back(s);
  endfunction

  // Starts before the given cycle end the wait of their packets
  function void take_starts(longint cycle);
    while (start_cycle.size() > 0 && start_cycle[0] < cycle) begin
      void'(start_cycle.pop_front());
      waiting[start_slice.pop_front()]--;
    end
  endfunction

  // Tier of a slice without a competing head, as the shaper gives it
  function bit excess_tier(int unsigned s);
    return peak_credit(s) && !commit_credit(s);
  endfunction

  function void enqueue(gk_sched_pkt p);
    gk_sched_slice x;
    x = slices[p.slice];

    // join at S = max(S, V) when the enqueue note makes the slice pending
    if (pending_rules) begin
      while (updates.size() > 0 && updates[0].cycle < p.release_cycle)
        apply_update(updates.pop_front());
      take_starts(p.release_cycle);
      if (!pending(p.slice) && !skip_pending_join) begin
        if (x.start < vtime) x.start = vtime;
        pending_joins++;
      end
    end
    if (p.cls < FIRST_DRR_CLASS) x.classes[p.cls].push(p, cfg.global_cfg.flow_quantum);
    else begin
      if (x.classes[p.cls].size() == 0) begin
        x.drr_order.push_back(p.cls);
        x.class_deficit[p.cls] = cfg.slice[p.slice].class_quantum[p.cls-FIRST_DRR_CLASS];
      end
      x.classes[p.cls].push(p, cfg.global_cfg.flow_quantum);
    end
  endfunction

  function bit cap_open(int unsigned s, int unsigned c);
    if (c == 0 && cfg.slice[s].cap0_unlimited) return 1'b1;
    if (c == 1 && cfg.slice[s].cap1_unlimited) return 1'b1;
    return slices[s].cap_tokens[c] > 0;
  endfunction

  // Class the slice would serve next, -1 when none may send
  function int pick_class(int unsigned s);
    gk_sched_slice x;
    x = slices[s];
    for (int c = 0; c < FIRST_DRR_CLASS; c++) begin
      if (x.classes[c].size() > 0 && cap_open(s, c)) return c;
    end
    if (x.drr_order.size() > 0) return x.drr_order[0];
    return -1;
  endfunction

  function int unsigned head_bytes(int unsigned s);
    int c;
    c = pick_class(s);
    return c < 0 ? 0 : slices[s].classes[c].head().bytes;
  endfunction

  function bit peak_credit(int unsigned s);
    return cfg.slice[s].peak_unlimited || slices[s].peak_tokens > 0;
  endfunction

  function bit commit_credit(int unsigned s);
    return cfg.slice[s].commit.rate != 0 && cfg.commit_inv[s] != 0 && slices[s].commit_tokens > 0;
  endfunction

  function longint cost(int unsigned s, int unsigned bytes);
    return longint'(bytes) * cfg.inv_weight[s];
  endfunction

  // Committed cost in 2^-15 cycle
  function longint commit_cost(int unsigned s, int unsigned bytes);
    return longint'(bytes) * cfg.commit_inv[s];
  endfunction

  // Committed key: the deadline of the slice's last committed packet, which is where its head
  // packet starts at the committed rate
  function longint commit_key(int unsigned s);
    return slices[s].deadline;
  endfunction

  // Link cost of an excess packet: length x 2^22 / W_x, at most the winner's own weight cost
  function longint link_cost(int unsigned s, int unsigned bytes, real weight_sum);
    real exact;
    exact = real'(bytes) * real'(WEIGHT_ONE) / weight_sum;
    if (exact >= real'(cost(s, bytes))) return cost(s, bytes);
    return longint'($floor(exact));
  endfunction

  // Apply one V update with its raises: every S below V - C, and the S of every slice that took
  // no part in the decision up to V. The winner of a decision in the update cycle is left to
  // decide(), which keeps the larger of the raised S and the S of its win.
  function void apply_update(gk_vtime_update u, int winner = -1);
    if (u.excess) begin
      longint t;
      t = vtime + u.link_cost;
      if (t < u.min_start) t = u.min_start;
      if (t > u.min_start + max_cost) t = u.min_start + max_cost;
      if (t > vtime) vtime = t;
    end
    foreach (slices[s]) begin
      gk_sched_slice x;
      bit joins;
      x = slices[s];
      joins = !pending_rules || skip_pending_join || !pending(s);
      if (x.start < vtime - max_cost || (u.absent[s] && joins && x.start < vtime)) begin
        x.start = u.absent[s] && joins ? vtime : vtime - max_cost;
        raises++;
        if (s != winner && x.size() > 0) x.finish = x.start + cost(s, head_bytes(s));
      end
      if (x.size() == 0 && joins && x.start < vtime) x.start = vtime;
    end
  endfunction

  // Switch to a committed set in cycle w, after the decision that ends in w. A slice whose
  // INV_WEIGHT changes has S held within one new maximum cost of V, and every head is costed
  // again under the new set. D and V stay.
  function void switch_set(gk_cfg_snapshot next, longint w);
    while (updates.size() > 0 && updates[0].cycle <= w) apply_update(updates.pop_front());
    foreach (slices[s]) begin
      gk_sched_slice x;
      longint hold;
      x = slices[s];
      switch_offset[s] = x.start - vtime;
      if (!hold_at_switch || next.inv_weight[s] == cfg.inv_weight[s]) continue;
      hold = longint'(MAX_PKT_BYTES) * next.inv_weight[s];
      if (x.start < vtime - hold) x.start = vtime - hold;
      else if (x.start > vtime + hold) x.start = vtime + hold;
      else continue;
      holds++;
    end
    cfg = next;
    foreach (slices[s])
      if (slices[s].size() > 0) slices[s].finish = slices[s].start + cost(s, head_bytes(s));
  endfunction

  // Odd-cycle update of D for a slice that does not win
  function void deadline_idle(gk_sched_slice x, longint now_odd);
    if (!x.in_commit && x.deadline <= now_odd) x.deadline = now_odd;
    else if (x.deadline < now_odd - COMMIT_LAG) x.deadline = now_odd - COMMIT_LAG;
  endfunction

  // Print one decision, with S - V of every backlogged or pending slice in its own bytes and
  // the watched slice in full
  function void trace(longint now, int best, bit committed, bit eligible, real weight_sum,
                      longint min_start);
    gk_sched_slice x;
    string pick;
    string others;
    x = slices[trace_slice];
    if (best < 0) pick = "none";
    else pick = $sformatf("slice %0d %0d bytes by rule %s", best, head_bytes(best),
                          committed ? "1" : eligible ? "2" : "3");
    others = "";
    foreach (slices[s])
      if (slices[s].size() > 0 || waiting[s] > 0)
        others = {others, $sformatf(" %0d:%0d/%0d%s%0.0f", s, slices[s].size(), waiting[s],
                                    slices[s].in_excess ? "+" : "-",
                                    real'(slices[s].start - vtime) / real'(cfg.inv_weight[s]))};
    $display("RULES %0d: %s, decided %0d, W_x %0.1f, min S-V %0.0f, watched slice %0d: %0d queued, %0d decided waiting, %s, S-V %0.0f F-V %0.0f bytes; slices (queued/waiting, + competing, S-V bytes):%s",
             now, pick, decided_count, weight_sum,
             real'(min_start - vtime) / real'(WEIGHT_ONE), trace_slice, x.size(),
             waiting[trace_slice], x.in_excess ? "competing" : "no head competing",
             real'(x.start - vtime) / real'(cfg.inv_weight[trace_slice]),
             real'(x.finish - vtime) / real'(cfg.inv_weight[trace_slice]), others);
  endfunction

  // Choose and serve one packet in the decision that starts in cycle now, null when nothing
  // may be sent
  function gk_sched_pkt decide(longint now);
    int best;
    bit best_commit;
    longint best_key;
    longint best_finish;
    longint min_start;
    longint v_eligible;
    real weight_sum;
    int min_slice;
    gk_sched_pkt p;
    gk_sched_slice x;
    gk_vtime_update u;
    int c;
    longint won_start;
    bit [NUM_SLICES-1:0] absent;
    bit absent_pending;
    bit hold_pending;
    longint update_min;

    // updates made and packets started before this decision's first cycle
    take_starts(now);
    while (updates.size() > 0 && updates[0].cycle < now) apply_update(updates.pop_front());
    refill(now - 2);
    now_fine = now << COMMIT_FRAC_BITS;
    // odd cycles with no decision end since the last decision
    if (now > last_decision_cycle + 2)
      foreach (slices[s]) deadline_idle(slices[s], (now - 1) << COMMIT_FRAC_BITS);
    slots++;

    // tier membership, and S of a slice without a head follows V
    absent = '0;
    foreach (slices[s]) begin
      x = slices[s];
      if (x.size() == 0) begin
        x.had_head = 1'b0;
        if (x.start < vtime && !(pending_rules && !skip_pending_join && pending(s)))
          x.start = vtime;
      end else if (!x.had_head) begin
        // a head at an empty slice joins at S = max(S, V) and competes from the next slot
        x.had_head = 1'b1;
        x.compete_from = slots + join_slots;
        if (x.start < vtime && (!pending_rules || skip_pending_join)) x.start = vtime;
      end
      if (x.size() == 0 || slots < x.compete_from) absent[s] = 1'b1;
      if (x.size() == 0 || slots < x.compete_from || pick_class(s) < 0 || !peak_credit(s)) begin
        x.in_commit = 1'b0;
        x.in_excess = 1'b0;
      end else begin
        x.in_commit = commit_credit(s);
        x.in_excess = !x.in_commit;
      end
      if (x.size() > 0) x.finish = x.start + cost(s, head_bytes(s));
    end

    // rule 3 slice and the effective weights that rules 2 and 3 compare
    v_eligible = vtime;
    min_slice = -1;
    min_start = 0;
    weight_sum = 0.0;
    absent_pending = 1'b0;
    hold_pending = 1'b0;
    update_min = 0;
    foreach (slices[s]) begin
      x = slices[s];
      if (pending_rules && !x.in_excess && !x.in_commit && pending(s) && excess_tier(s)) begin
        if (!skip_pending_weights) weight_sum += effective_weight(cfg.inv_weight[s]);
        if (pending_min_start && (!absent_pending || x.start < update_min)) update_min = x.start;
        absent_pending = 1'b1;
        if (!fetch_hold || x.size() > 0) hold_pending = 1'b1;
      end else if (pending_rules && fluid_weights && !x.in_excess && !x.in_commit &&
                   x.start > vtime && excess_tier(s)) begin
        weight_sum += effective_weight(cfg.inv_weight[s]);
      end
      if (!x.in_excess) continue;
      weight_sum += effective_weight(cfg.inv_weight[s]);
      if (min_slice < 0 || x.start < min_start ||
          (x.start == min_start && x.finish < slices[min_slice].finish)) begin
        min_slice = s;
        min_start = x.start;
      end
    end

    // committed tier, earliest key first
    best = -1;
    best_key = 0;
    foreach (slices[s]) begin
      if (slices[s].in_commit && (best < 0 || commit_key(s) < best_key)) begin
        best = s;
        best_key = commit_key(s);
      end
    end
    best_commit = best >= 0;

    // excess set, smallest eligible finish or else smallest start
    if (!best_commit) begin
      foreach (slices[s]) begin
        x = slices[s];
        if (!x.in_excess || x.start > v_eligible) continue;
        if (best < 0 || x.finish < best_finish) begin
          best = s;
          best_finish = x.finish;
        end
      end
      if (best < 0) begin
        best = min_slice;
        // hold a rule 3 pick while a pending excess slice waits for its head
        if (hold_rule && hold_pending && decided_count >= hold_count && best >= 0) begin
          best = -1;
          pending_holds++;
        end
      end
    end
    if (trace_slice >= 0 && now >= trace_from && now <= trace_to)
      trace(now, best, best_commit, best >= 0 && !best_commit && slices[best].start <= v_eligible,
            weight_sum, min_start);
    if (best < 0) begin
      // an update due in this cycle is still made
      while (updates.size() > 0 && updates[0].cycle <= now) apply_update(updates.pop_front());
      return null;
    end

    // serve the head of the chosen class
    x = slices[best];
    c = pick_class(best);
    p = x.classes[c].pop(cfg.global_cfg.flow_quantum);
    if (c >= FIRST_DRR_CLASS) begin
      x.class_deficit[c] -= p.bytes;
      if (x.classes[c].size() == 0) void'(x.drr_order.pop_front());
      else if (x.class_deficit[c] <= 0) begin
        x.class_deficit[c] += cfg.slice[best].class_quantum[c-FIRST_DRR_CLASS];
        void'(x.drr_order.pop_front());
        x.drr_order.push_back(c);
      end
    end
    if (c < FIRST_DRR_CLASS) x.cap_tokens[c] -= longint'(p.bytes) << RATE_FRAC_W;
    x.peak_tokens -= longint'(p.bytes) << RATE_FRAC_W;
    if (x.size() == 0) x.had_head = 1'b0;
    p.committed = best_commit;
    last_weight_sum = weight_sum;
    waiting[best]++;

    // the V update of this decision, in cycle now + 4
    u = new();
    u.cycle = immediate_update ? now : now + 4;
    u.decision = decisions;
    u.excess = !best_commit;
    u.min_start = min_start;
    if (pending_min_start && absent_pending && update_min < min_start) u.min_start = update_min;
    u.absent = absent;
    if (!best_commit) u.link_cost = link_cost(best, p.bytes, weight_sum);
    updates.push_back(u);
    decisions++;

    if (best_commit) begin
      x.commit_tokens -= longint'(p.bytes) << RATE_FRAC_W;
      x.deadline = commit_deadline(x.deadline, now_fine, commit_cost(best, p.bytes));
      x.committed_bytes += p.bytes;
      won_start = x.start;
    end else begin
      if (x.deadline < now_fine - COMMIT_LAG) x.deadline = now_fine - COMMIT_LAG;
      won_start = x.finish;
      x.excess_bytes += p.bytes;
    end

    // an update of an earlier decision made in this first cycle raises S after the compares,
    // and a raised winner keeps the larger S
    while (updates.size() > 0 && updates[0].cycle <= now) apply_update(updates.pop_front(), best);
    if (won_start > x.start) x.start = won_start;
    if (x.size() > 0) x.finish = x.start + cost(best, head_bytes(best));

    // odd-cycle D update of the slices that did not win
    foreach (slices[s]) if (s != best) deadline_idle(slices[s], (now + 1) << COMMIT_FRAC_BITS);
    last_decision_cycle = now;
    return p;
  endfunction
endclass
