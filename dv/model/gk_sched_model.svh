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

class gk_sched_model;
  localparam int unsigned COMMIT_FLOOR_PACKETS = 4;
  gk_sched_slice slices[NUM_SLICES];
  gk_cfg_snapshot cfg;
  longint vtime;
  longint vtime_prev;
  longint vtime_lag;
  longint now_fine;
  longint last_refill;
  longint decisions;
  longint max_cost;
  int unsigned errors;

  function new(gk_cfg_snapshot cfg);
    foreach (slices[s]) slices[s] = new();
    this.cfg = cfg;
    vtime = 0;
    vtime_prev = 0;
    vtime_lag = 0;
    last_refill = 0;
    max_cost = longint'(MAX_PKT_BYTES) << 16;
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

  // Add one period of tokens for every period boundary up to now
  function void refill(longint now);
    while (last_refill + SHAPER_PERIOD <= now) begin
      last_refill += SHAPER_PERIOD;
      foreach (slices[s]) begin
        refill_bucket(slices[s].commit_tokens, cfg.slice[s].commit, COMMIT_FLOOR_PACKETS);
        refill_bucket(slices[s].peak_tokens, cfg.slice[s].peak);
        refill_bucket(slices[s].cap_tokens[0], cfg.slice[s].cap0);
        refill_bucket(slices[s].cap_tokens[1], cfg.slice[s].cap1);
      end
    end
  endfunction

  function void enqueue(gk_sched_pkt p);
    gk_sched_slice x;
    x = slices[p.slice];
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
    return longint'(bytes) * longint'(cfg.slice[s].inv_weight);
  endfunction

  // Committed cost in 2^-15 cycle
  function longint commit_cost(int unsigned s, int unsigned bytes);
    return longint'(bytes) * cfg.commit_inv[s];
  endfunction

  // Committed key of the head packet
  function longint commit_key(int unsigned s);
    return slices[s].deadline + commit_cost(s, head_bytes(s));
  endfunction

  // Choose and serve one packet, null when nothing may be sent
  function gk_sched_pkt decide(longint now);
    int best;
    bit best_commit;
    longint best_key;
    longint best_finish;
    longint min_start;
    gk_sched_pkt p;
    gk_sched_slice x;
    int c;

    refill(now);
    now_fine = now << COMMIT_FRAC_BITS;

    // tier membership, S and D catch up with V and now while outside
    foreach (slices[s]) begin
      x = slices[s];
      if (pick_class(s) < 0 || !peak_credit(s)) begin
        x.in_commit = 1'b0;
        x.in_excess = 1'b0;
      end else begin
        x.in_commit = commit_credit(s);
        x.in_excess = !x.in_commit;
      end
      if (!x.in_excess && x.start < vtime) x.start = vtime;
      if (!x.in_commit && x.deadline < now_fine) x.deadline = now_fine;
      else if (x.deadline < now_fine - COMMIT_LAG) x.deadline = now_fine - COMMIT_LAG;
      if (x.in_excess || x.in_commit) x.finish = x.start + cost(s, head_bytes(s));
    end

    // smallest live S when the decision starts
    min_start = -1;
    foreach (slices[s]) begin
      if (slices[s].in_excess && (min_start < 0 || slices[s].start < min_start))
        min_start = slices[s].start;
    end

    // committed tier, earliest deadline first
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
        // eligibility uses V from the decision before the previous one
        if (!x.in_excess || x.start > vtime_lag) continue;
        if (best < 0 || x.finish < best_finish) begin
          best = s;
          best_finish = x.finish;
        end
      end
      if (best < 0) begin
        foreach (slices[s]) begin
          x = slices[s];
          if (!x.in_excess) continue;
          if (best < 0 || x.start < slices[best].start ||
              (x.start == slices[best].start && x.finish < slices[best].finish))
            best = s;
        end
      end
    end
    if (best < 0) return null;

    // serve the head of the chosen class
    x = slices[best];
    c = pick_class(best);
    if (c < FIRST_DRR_CLASS) p = x.classes[c].pop(cfg.global_cfg.flow_quantum);
    else begin
      p = x.classes[c].pop(cfg.global_cfg.flow_quantum);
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
    p.committed = best_commit;
    decisions++;

    vtime_lag = vtime_prev;
    vtime_prev = vtime;
    if (best_commit) begin
      x.commit_tokens -= longint'(p.bytes) << RATE_FRAC_W;
      x.deadline = commit_deadline(x.deadline, now_fine, cfg.commit_inv[best],
                                   commit_cost(best, p.bytes));
      x.committed_bytes += p.bytes;
    end else begin
      longint next_v;
      x.start = x.finish;
      x.excess_bytes += p.bytes;
      // V follows the smallest live start, leads it by at most C and never falls
      next_v = vtime + cost_link(p.bytes);
      if (next_v < min_start) next_v = min_start;
      if (next_v > min_start + max_cost) next_v = min_start + max_cost;
      if (next_v > vtime) vtime = next_v;
    end
    x.finish = x.start + (x.size() > 0 ? cost(best, head_bytes(best)) : 0);
    return p;
  endfunction

  virtual function longint cost_link(int unsigned bytes);
    return longint'(bytes) * longint'(cfg.global_cfg.link_inv);
  endfunction
endclass
