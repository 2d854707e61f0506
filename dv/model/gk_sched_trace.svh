// Scheduler replay from port events

// Packet on m_axis as the replay sees it, with its decision as the rules place it
class gk_trace_pkt;
  int unsigned id;
  int unsigned slice;
  int unsigned bytes;
  longint release_cycle;
  longint first_cycle;
  longint last_cycle;
  longint decision_cycle;
  // C committed (rule 1), E eligible with the least F (rule 2), S least S (rule 3), X none
  byte kind;
  int rule_slice;
  bit late_head;
  bit [63:0] committed_mask;
  bit [63:0] backlog_mask;
  longint tokens;
  // Committed keys and start times of the chosen slice and the rules' slice, relative to now
  longint key_chosen;
  longint key_rule;
  // Committed slice passed over by an excess decision, with its replayed tokens
  int held_slice;
  longint held_tokens;
  // State of the watched slice when the decision started
  bit watch_head;
  bit watch_eligible;
  longint watch_start;
  longint watch_finish;
  longint vtime;
endclass

// Limit on the cells decided ahead of the link for a replay of the scheduler rules alone
class gk_ahead_rule;
  int unsigned cells;
  // A decided packet counts until the cycle after its first beat instead of its last
  bit to_first;
  // Each cell of a decided packet counts until the cycle after its own last beat
  bit per_cell;
  // Each 64-byte beat counts until the cycle after its own acceptance, and the limit is in beats
  bit per_beat;
  // Cycles from a decision to the earliest first beat of its packet
  int unsigned start_delay;
  // Pending-slice rules of the model, with the hold from a decided count of hold_count
  bit pending;
  bit hold;
  int unsigned hold_count;
  // Cycles from the arrival at the fluid reference to the enqueue note of the model
  int unsigned fetch_delay;
  // Trials: pending rules without the W_x term or without the join term, and V updated at once
  bit skip_weights;
  bit skip_join;
  bit immediate_update;
  bit pending_min_start;
  // Trials: W_x also counts excess slices without a head whose S is above V, and the hold
  // waits only for a packet that is not yet decided
  bit fluid_weights;
  bit fetch_hold;
  // Trial: at a switch, S - V of a slice whose INV_WEIGHT changes is scaled by new / old
  // INV_WEIGHT before the hold, so the slice keeps its lead or lag in bytes
  bit scale_at_switch;
  // Trial: the scaling also applies to min S of the V updates still to be made at the switch,
  // by the ratio of the slice that won the decision
  bit scale_updates;
  // Excess V updates not yet made in the model of the present run, with the slices that won
  // their decisions
  gk_sched_model flight_model;
  gk_vtime_update flight[$];
  int unsigned flight_winner[$];
  // Trial: a pending slice without a head keeps its S however far below V it lies
  bit skip_pending_bound;
  // Link figures of the last run: cycles the link waited while a released packet waited too
  longint idle_cycles;
  longint decisions;
  // Slots held by the pending rules in the last run
  longint holds;
  // Watched slice and cycles of a decision trace, from +AHEAD_TRACE=<slice>:<from>:<to>
  int trace_slice = -1;
  longint trace_from;
  longint trace_to;

  function new(int unsigned cells = 72, bit to_first = 1'b0, int unsigned start_delay = 1);
    this.cells = cells;
    this.to_first = to_first;
    this.start_delay = start_delay;
  endfunction

  function string unit();
    return per_beat ? "beats" : "cells";
  endfunction

  function string name();
    string counted;
    string rules;
    if (per_beat) counted = "each beat to its acceptance";
    else if (per_cell) counted = "each cell to its last beat";
    else if (to_first) counted = "to the first beat";
    else counted = "to the last beat";
    if (!pending) rules = "present rules";
    else if (hold) rules = $sformatf("pending rules, hold from %0d %s", hold_count, unit());
    else rules = "pending rules, no hold";
    if (skip_weights) rules = {rules, " without the W_x term"};
    if (skip_join) rules = {rules, " without the join term"};
    if (immediate_update) rules = {rules, " with V updated at once"};
    if (pending_min_start) rules = {rules, " with min S over the pending slices"};
    if (fluid_weights) rules = {rules, " with fluid-backlogged slices in W_x"};
    if (fetch_hold) rules = {rules, " holding only for undecided packets"};
    if (skip_pending_bound) rules = {rules, " without the bound on a pending slice"};
    if (scale_at_switch) rules = {rules, " with S - V scaled to the new weight at a switch"};
    if (scale_updates) rules = {rules, " and min S of the V updates in flight"};
    return $sformatf("%0d %s %s, start %0d cycles after the decision%s, %s", cells, unit(),
                     counted, start_delay,
                     fetch_delay > 0 ? $sformatf(", enqueue %0d cycles after the arrival",
                                                 fetch_delay) : "",
                     rules);
  endfunction

  function gk_ahead_rule copy();
    gk_ahead_rule rule;
    rule = new(cells, to_first, start_delay);
    rule.per_cell = per_cell;
    rule.per_beat = per_beat;
    rule.pending = pending;
    rule.hold = hold;
    rule.hold_count = hold_count;
    rule.fetch_delay = fetch_delay;
    rule.skip_weights = skip_weights;
    rule.skip_join = skip_join;
    rule.immediate_update = immediate_update;
    rule.pending_min_start = pending_min_start;
    rule.fluid_weights = fluid_weights;
    rule.fetch_hold = fetch_hold;
    rule.scale_at_switch = scale_at_switch;
    rule.scale_updates = scale_updates;
    rule.skip_pending_bound = skip_pending_bound;
    rule.trace_slice = trace_slice;
    rule.trace_from = trace_from;
    rule.trace_to = trace_to;
    return rule;
  endfunction

  // Cycle from which a decided packet no longer counts
  function real counted_until(real first_beat, real link_free);
    return to_first ? first_beat + 1.0 : link_free;
  endfunction

  // Split a comma list into its tokens
  static function void split(string text, ref string tokens[$]);
    string token;
    tokens.delete();
    text = {text, ","};
    token = "";
    for (int i = 0; i < text.len(); i++) begin
      if (text[i] != ",") begin
        token = {token, string'(text[i])};
        continue;
      end
      if (token.len() > 0) tokens.push_back(token);
      token = "";
    end
  endfunction

  // Read +AHEAD_RULES, a comma list such as 72L,36F,9C/9,64B/10P16 (cells, then L for the last
  // beat, F for the first or C for each cell, or beats counted one by one with B, an optional
  // start delay after a slash, P for the pending rules with an optional hold count, and R with
  // the enqueue delay). W and J leave out the W_x and join terms of the pending rules, V
  // updates V in the decision's own cycle, and M takes min S of the V update over the pending
  // slices without a head as well. A adds to W_x every excess slice without a head whose S is
  // above V, and U holds only while a pending slice without a head has a packet that is not
  // decided. K leaves a pending slice without a head unbounded below V, and X scales S - V of
  // a slice whose weight changes at a switch by the ratio of the new INV_WEIGHT to the old
  // before the hold, and Y with X scales min S of the V updates in flight as well.
  // +PENDING_RULES, a list of hold counts such as 8,16,-, adds a copy of every rule without P
  // for each count, where - stands for the pending rules without the hold.
  // Returns 0 without +AHEAD_RULES.
  static function bit from_plusarg(ref gk_ahead_rule rules[$]);
    string text;
    string tokens[$];
    string holds[$];
    gk_ahead_rule base[$];
    rules.delete();
    if (!$value$plusargs("AHEAD_RULES=%s", text)) return 1'b0;
    split(text, tokens);
    foreach (tokens[i]) base.push_back(parse(tokens[i]));
    if ($value$plusargs("PENDING_RULES=%s", text)) split(text, holds);
    if ($value$plusargs("AHEAD_TRACE=%s", text)) begin
      int watch;
      longint from;
      longint upto;
      if ($sscanf(text, "%d:%d:%d", watch, from, upto) != 3)
        $fatal(1, "AHEAD_TRACE: cannot read %s", text);
      foreach (base[i]) begin
        base[i].trace_slice = watch;
        base[i].trace_from = from;
        base[i].trace_to = upto;
      end
    end

    // Follow each rule with its pending copies
    foreach (base[i]) begin
      rules.push_back(base[i]);
      if (base[i].pending) continue;
      foreach (holds[j]) begin
        gk_ahead_rule rule;
        rule = base[i].copy();
        rule.pending = 1'b1;
        rule.hold = holds[j] != "-";
        rule.hold_count = rule.hold ? holds[j].atoi() : 0;
        if (rule.hold && rule.hold_count == 0)
          $fatal(1, "PENDING_RULES: cannot read %s", holds[j]);
        rules.push_back(rule);
      end
    end
    return 1'b1;
  endfunction

  static function gk_ahead_rule parse(string token);
    gk_ahead_rule rule;
    int unsigned number[4];
    bit seen[4];
    int field;
    bit first;
    bit each;
    bit beats;
    bit pending;
    bit skip_weights;
    bit skip_join;
    bit immediate;
    bit least_start;
    bit fluid;
    bit undecided;
    bit scaled;
    bit scaled_updates;
    bit unbounded;
    number = '{default: 0};
    scaled = 1'b0;
    scaled_updates = 1'b0;
    unbounded = 1'b0;
    least_start = 1'b0;
    fluid = 1'b0;
    undecided = 1'b0;
    skip_weights = 1'b0;
    skip_join = 1'b0;
    immediate = 1'b0;
    seen = '{default: 0};
    field = 0;
    first = 1'b0;
    each = 1'b0;
    beats = 1'b0;
    pending = 1'b0;

    // Fields: 0 the count, 1 the start delay, 2 the hold count, 3 the enqueue delay
    for (int i = 0; i < token.len(); i++) begin
      byte c;
      c = token[i];
      if (c >= "0" && c <= "9") begin
        number[field] = number[field] * 10 + (c - "0");
        seen[field] = 1'b1;
      end else if (c == "F" || c == "f") first = 1'b1;
      else if (c == "C" || c == "c") each = 1'b1;
      else if (c == "B" || c == "b") beats = 1'b1;
      else if (c == "W" || c == "w") skip_weights = 1'b1;
      else if (c == "J" || c == "j") skip_join = 1'b1;
      else if (c == "V" || c == "v") immediate = 1'b1;
      else if (c == "M" || c == "m") least_start = 1'b1;
      else if (c == "A" || c == "a") fluid = 1'b1;
      else if (c == "U" || c == "u") undecided = 1'b1;
      else if (c == "X" || c == "x") scaled = 1'b1;
      else if (c == "Y" || c == "y") scaled_updates = 1'b1;
      else if (c == "K" || c == "k") unbounded = 1'b1;
      else if (c == "/") field = 1;
      else if (c == "P" || c == "p") begin
        pending = 1'b1;
        field = 2;
      end else if (c == "R" || c == "r") field = 3;
      else if (c != "L" && c != "l") $fatal(1, "AHEAD_RULES: cannot read %s", token);
    end
    if (number[0] == 0) $fatal(1, "AHEAD_RULES: no count in %s", token);
    rule = new(number[0], first, seen[1] ? number[1] : 1);
    rule.per_cell = each;
    rule.per_beat = beats;
    rule.pending = pending;
    rule.hold = seen[2];
    rule.hold_count = number[2];
    rule.fetch_delay = number[3];
    rule.skip_weights = skip_weights;
    rule.skip_join = skip_join;
    rule.immediate_update = immediate;
    rule.pending_min_start = least_start;
    rule.fluid_weights = fluid;
    rule.fetch_hold = undecided;
    rule.scale_at_switch = scaled;
    rule.scale_updates = scaled_updates;
    if (scaled_updates && !scaled) $fatal(1, "AHEAD_RULES: Y without X in %s", token);
    rule.skip_pending_bound = unbounded;
    return rule;
  endfunction

  // Switch the model to a committed set in cycle w, after the decision that ends in w
  function void switch_model(gk_sched_model sched, gk_cfg_snapshot next, longint w);
    longint offset[NUM_SLICES];
    if (!scale_at_switch) begin
      sched.switch_set(next, w);
      return;
    end

    // Scale S - V exactly, then let the model hold it within Cw of V
    while (sched.updates.size() > 0 && sched.updates[0].cycle <= w)
      sched.apply_update(sched.updates.pop_front());
    foreach (sched.slices[s]) begin
      offset[s] = sched.slices[s].start - sched.vtime;
      if (next.inv_weight[s] == sched.cfg.inv_weight[s]) continue;
      sched.slices[s].start = sched.vtime + offset[s] * next.inv_weight[s] /
                              sched.cfg.inv_weight[s];
    end

    // Scale min S of a later update when it leads V. It then came from a rule 3 decision,
    // whose winner was the slice with the least S.
    if (scale_updates)
      foreach (flight[i]) begin
        int unsigned s;
        s = flight_winner[i];
        if (flight[i].cycle <= w || flight[i].min_start <= sched.vtime) continue;
        flight[i].min_start = sched.vtime + (flight[i].min_start - sched.vtime) *
                              next.inv_weight[s] / sched.cfg.inv_weight[s];
      end
    sched.switch_set(next, w);
    sched.switch_offset = offset;
  endfunction

  // Second cycle of a decision slot, with the packet it won or null
  function void after_decision(gk_sched_model sched, longint cycle, gk_sched_pkt won);
    // Note the winner of an excess update, and forget the updates made
    if (scale_updates) begin
      if (flight_model != sched) begin
        flight_model = sched;
        flight.delete();
        flight_winner.delete();
      end
      while (flight.size() > 0 && flight[0].cycle <= cycle) begin
        void'(flight.pop_front());
        void'(flight_winner.pop_front());
      end
      if (won != null && sched.updates.size() > 0 &&
          sched.updates[$].decision == sched.decisions - 1 && sched.updates[$].excess) begin
        flight.push_back(sched.updates[$]);
        flight_winner.push_back(won.slice);
      end
    end

    // Keep a pending slice without a head at most one maximum cost under its own weight below
    // V, after the updates made by then
    if (!pending || skip_pending_bound) return;
    while (sched.updates.size() > 0 && sched.updates[0].cycle <= cycle)
      sched.apply_update(sched.updates.pop_front());
    foreach (sched.slices[s]) begin
      longint lowest;
      if (sched.slices[s].size() > 0 || !sched.pending(s)) continue;
      lowest = sched.vtime - longint'(MAX_PKT_BYTES) * sched.cfg.inv_weight[s];
      if (sched.slices[s].start < lowest) sched.slices[s].start = lowest;
    end
  endfunction
endclass

// Replay of the Selection, Tiers and Shaper rules over the decisions seen on m_axis.
//
// Decision k is the k-th packet on m_axis. Its start cycle is not seen at the ports, so it is
// placed at the earliest cycle that the 72-cell limit and the two-cycle spacing allow, and never
// before the packet's release. The head of a slice is the next packet that the slice sends, and
// it is fetched fetch_delay cycles after its release. The replay follows the design's choice and
// marks each decision with the rule that gives it, or X when no rule does.
// V is updated at once instead of four cycles after the decision starts, and eligibility reads
// V as it was after decision k - 3.
class gk_sched_replay;
  int unsigned num;
  gk_cfg_snapshot cfg;
  gk_trace_pkt pkts[$];
  longint credit_cycle[$];
  int unsigned credit_units[$];
  // Cycles from the release to the fetch of a head: the flow queue takes it 10 or 11 cycles
  // after the release, and the class picker fetches it about one cycle later
  int fetch_delay = 12;
  int credit_delay = 3;
  int unsigned decided_cells_max = 72;
  // Count a decided packet until its first beat instead of its last
  bit count_to_first;
  int watch = -1;
  real line_bytes_per_cycle = 31.25;
  int unsigned wire_overhead = 20;

  // Counts of the replay
  longint kinds[byte];
  longint late_heads;
  longint excess_over_committed;

  // Replay state
  longint start[];
  longint finish[];
  longint deadline[];
  longint tokens[];
  bit head[];
  longint vtime;
  longint v_lag;
  longint v_after[$];
  longint last_refill;
  longint max_cost;

  function new(int unsigned num, gk_cfg_snapshot cfg);
    this.num = num;
    this.cfg = cfg;
    max_cost = WEIGHT_COST_MAX;
  endfunction

  function void add(int unsigned id, int unsigned slice, int unsigned bytes, longint release_cycle,
                    longint first_cycle, longint last_cycle);
    gk_trace_pkt p;
    p = new();
    p.id = id;
    p.slice = slice;
    p.bytes = bytes;
    p.release_cycle = release_cycle;
    p.first_cycle = first_cycle;
    p.last_cycle = last_cycle;
    pkts.push_back(p);
  endfunction

  function void add_credit(longint cycle, int unsigned units);
    credit_cycle.push_back(cycle);
    credit_units.push_back(units);
  endfunction

  // Committed depth in 1/4096 bytes, with the floor of rate plus four maximum packets
  function longint commit_depth(int unsigned s);
    longint depth;
    longint floor_depth;
    depth = longint'(cfg.slice[s].commit.depth) << RATE_FRAC_W;
    floor_depth = longint'(cfg.slice[s].commit.rate) +
                  (longint'(4 * MAX_PKT_BYTES) << RATE_FRAC_W);
    return depth > floor_depth ? depth : floor_depth;
  endfunction

  function longint counted_to(int k);
    return count_to_first ? pkts[k].first_cycle : pkts[k].last_cycle;
  endfunction

  // Place each decision at the earliest cycle the cell limit and the spacing allow
  function void place_decisions();
    longint t;
    int unsigned held;
    int oldest;
    t = -2;
    held = 0;
    oldest = 0;
    foreach (pkts[k]) begin
      t += 2;
      if (t < pkts[k].release_cycle) t = pkts[k].release_cycle;
      // packets decided earlier count until their last beat, or their first
      held = 0;
      while (oldest < k && counted_to(oldest) < t) oldest++;
      for (int j = oldest; j < k; j++) held += cells_for_len(LEN_W'(pkts[j].bytes));
      for (int j = oldest; j < k && held >= decided_cells_max; j++) begin
        held -= cells_for_len(LEN_W'(pkts[j].bytes));
        if (counted_to(j) + 1 > t) t = counted_to(j) + 1;
      end
      if (t >= pkts[k].first_cycle) t = pkts[k].first_cycle - 1;
      pkts[k].decision_cycle = t;
    end
  endfunction

  function longint cost(int unsigned s, int unsigned bytes);
    return longint'(bytes) * cfg.inv_weight[s];
  endfunction

  function longint commit_cost(int unsigned s, int unsigned bytes);
    return longint'(bytes) * cfg.commit_inv[s];
  endfunction

  // Refill every bucket for each multiple of 8 up to the given cycle
  function void refill(longint upto);
    while (last_refill + longint'(SHAPER_PERIOD) <= upto) begin
      last_refill += SHAPER_PERIOD;
      for (int unsigned s = 0; s < num; s++) begin
        longint depth;
        depth = commit_depth(s);
        if (tokens[s] < depth) begin
          tokens[s] += cfg.slice[s].commit.rate;
          if (tokens[s] > depth) tokens[s] = depth;
        end
      end
    end
  endfunction

  // Replay every decision from the first packet sent at or after from_cycle. Buckets start with
  // the given tokens in bytes, virtual times at zero.
  function void run(longint from_cycle, real start_tokens = 4.0 * MAX_PKT_BYTES);
    int next[];
    int order[int unsigned][$];
    bit was_head[];
    start = new[num];
    finish = new[num];
    deadline = new[num];
    tokens = new[num];
    head = new[num];
    was_head = new[num];
    next = new[num];
    vtime = 0;
    v_lag = 0;
    v_after.delete();
    kinds.delete();
    late_heads = 0;
    excess_over_committed = 0;
    place_decisions();
    foreach (pkts[k]) if (pkts[k].first_cycle >= from_cycle) order[pkts[k].slice].push_back(k);
    for (int unsigned s = 0; s < num; s++) begin
      tokens[s] = longint'(start_tokens * 4096.0);
      next[s] = 0;
    end
    last_refill = -1;
    foreach (pkts[k]) begin
      if (pkts[k].first_cycle < from_cycle) continue;
      if (last_refill < 0) last_refill = (pkts[k].decision_cycle / SHAPER_PERIOD) * SHAPER_PERIOD;
      decide(k, order, next, was_head);
    end
  endfunction

  // A head fetched in cycle f competes from the second decision that starts after f
  function bit head_at(int unsigned s, int k, ref int order[int unsigned][$], ref int next[]);
    int j;
    if (!order.exists(s) || next[s] >= order[s].size()) return 1'b0;
    j = order[s][next[s]];
    if (k == 0) return pkts[j].release_cycle + fetch_delay < pkts[k].decision_cycle;
    return pkts[j].release_cycle + fetch_delay < pkts[k-1].decision_cycle;
  endfunction

  function int unsigned head_bytes(int unsigned s, ref int order[int unsigned][$],
                                   ref int next[]);
    return pkts[order[s][next[s]]].bytes;
  endfunction

  function void decide(int k, ref int order[int unsigned][$], ref int next[], ref bit was_head[]);
    gk_trace_pkt p;
    longint now_fine;
    longint min_start;
    bit in_commit[];
    bit in_excess[];
    int best_commit;
    int best_eligible;
    int best_start;
    int a;
    longint key;
    longint best_key;
    real weight_sum;
    p = pkts[k];
    a = p.slice;
    in_commit = new[num];
    in_excess = new[num];
    now_fine = p.decision_cycle << COMMIT_FRAC_BITS;
    // contents at the start of the decision's first cycle, refills up to the cycle before
    refill(p.decision_cycle - 1);

    // heads, tiers and the catch-up of S and D
    for (int unsigned s = 0; s < num; s++) begin
      head[s] = head_at(s, k, order, next);
      if (s == a && !head[s]) begin
        head[s] = 1'b1;
        p.late_head = 1'b1;
        late_heads++;
      end
      if (!head[s] || !was_head[s]) if (start[s] < vtime) start[s] = vtime;
      in_commit[s] = head[s] && cfg.slice[s].commit.rate != 0 && cfg.commit_inv[s] != 0 &&
                     tokens[s] > 0;
      in_excess[s] = head[s] && !in_commit[s];
      if (!in_commit[s] && deadline[s] < now_fine) deadline[s] = now_fine;
      else if (deadline[s] < now_fine - COMMIT_LAG) deadline[s] = now_fine - COMMIT_LAG;
      if (start[s] < vtime - max_cost) start[s] = vtime - max_cost;
      if (head[s]) finish[s] = start[s] + cost(s, head_bytes(s, order, next));
      was_head[s] = head[s];
      if (in_commit[s]) p.committed_mask[s] = 1'b1;
      if (head[s]) p.backlog_mask[s] = 1'b1;
    end

    // winners of the three rules, ties to the lower slice
    min_start = 0;
    best_commit = -1;
    best_eligible = -1;
    best_start = -1;
    best_key = 0;
    weight_sum = 0.0;
    // eligibility reads V as it was after decision k - 3
    v_lag = v_after.size() >= 3 ? v_after[v_after.size() - 3] : 0;
    for (int unsigned s = 0; s < num; s++) begin
      if (in_excess[s]) weight_sum += effective_weight(cfg.inv_weight[s]);
      if (in_commit[s]) begin
        key = deadline[s];
        if (best_commit < 0 || key < best_key) begin
          best_commit = s;
          best_key = key;
        end
      end
      if (!in_excess[s]) continue;
      if (best_start < 0 || start[s] < min_start ||
          (start[s] == min_start && finish[s] < finish[best_start])) begin
        best_start = s;
        min_start = start[s];
      end
      if (start[s] <= v_lag && (best_eligible < 0 || finish[s] < finish[best_eligible]))
        best_eligible = s;
    end
    if (in_commit[a]) p.key_chosen = deadline[a] - now_fine;
    if (best_commit >= 0) p.key_rule = best_key - now_fine;
    if (best_commit >= 0) p.rule_slice = best_commit;
    else if (best_eligible >= 0) p.rule_slice = best_eligible;
    else p.rule_slice = best_start;
    if (p.rule_slice != a) p.kind = "X";
    else if (best_commit >= 0) p.kind = "C";
    else if (best_eligible >= 0) p.kind = "E";
    else p.kind = "S";
    p.held_slice = -1;
    if (!in_commit[a] && best_commit >= 0) begin
      excess_over_committed++;
      p.held_slice = best_commit;
      p.held_tokens = tokens[best_commit];
    end
    if (kinds.exists(p.kind)) kinds[p.kind]++;
    else kinds[p.kind] = 1;
    p.tokens = tokens[a];
    p.vtime = vtime;
    if (watch >= 0) begin
      p.watch_head = head[watch];
      p.watch_eligible = in_excess[watch] && start[watch] <= v_lag;
      p.watch_start = start[watch];
      p.watch_finish = finish[watch];
    end

    // follow the design's choice, in the tier the replay gives it. V moves by the link cost
    // over the effective weights of the excess set, at most the winner's own weight cost.
    if (in_commit[a]) begin
      tokens[a] -= longint'(p.bytes) << RATE_FRAC_W;
      deadline[a] = commit_deadline(deadline[a], now_fine, commit_cost(a, p.bytes));
    end else begin
      longint t;
      real share;
      start[a] = finish[a];
      share = weight_sum > 0.0 ? real'(p.bytes) * real'(WEIGHT_ONE) / weight_sum :
                                 real'(cost(a, p.bytes));
      t = vtime + (share < real'(cost(a, p.bytes)) ? longint'($floor(share)) : cost(a, p.bytes));
      if (t < min_start) t = min_start;
      if (t > min_start + max_cost) t = min_start + max_cost;
      if (t > vtime) vtime = t;
    end
    v_after.push_back(vtime);
    next[a]++;
    if (head_at(a, k, order, next)) finish[a] = start[a] + cost(a, head_bytes(a, order, next));
  endfunction

  function string kind_summary();
    string text;
    text = "";
    foreach (kinds[c]) text = {text, $sformatf(" %s %0d", string'(c), kinds[c])};
    return $sformatf("decisions by rule:%s, %0d with the head not yet released at the placed cycle, %0d excess while a slice held committed credit",
                     text, late_heads, excess_over_committed);
  endfunction

  // Credits returned that a first beat in the given cycle can use, for rising cycles
  function longint returned_by(longint cycle, ref int index, ref longint sum);
    while (index < credit_cycle.size() && credit_cycle[index] + credit_delay <= cycle) begin
      sum += credit_units[index];
      index++;
    end
    return sum;
  endfunction

  // Account of one window of a committed slice: its bytes, the link, the decisions others won
  // while it held committed credit, and the cycles its starts waited for credit
  function string account(int unsigned s, longint from, longint window);
    longint upto;
    longint bytes;
    longint wire_bytes;
    longint busy_until;
    longint idle;
    longint idle_committed;
    longint won_committed;
    longint won_excess;
    longint won_committed_bytes;
    longint won_excess_bytes;
    longint own;
    longint credit_wait;
    longint other_wait;
    longint debits;
    longint tokens_min;
    longint tokens_first;
    int ci;
    longint ret;
    real busy;
    upto = from + window;
    bytes = 0;
    wire_bytes = 0;
    own = 0;
    won_committed = 0;
    won_excess = 0;
    won_committed_bytes = 0;
    won_excess_bytes = 0;
    credit_wait = 0;
    other_wait = 0;
    tokens_min = -1;
    tokens_first = 0;
    idle = 0;
    idle_committed = 0;
    busy = 0.0;
    debits = 0;
    ci = 0;
    ret = 0;

    // link time from a MAC that drains wire bytes at line rate
    foreach (pkts[k]) begin
      gk_trace_pkt p;
      real begin_at;
      real end_at;
      p = pkts[k];
      if (p.first_cycle >= upto) break;
      begin_at = real'(p.first_cycle) > busy ? real'(p.first_cycle) : busy;
      end_at = begin_at + real'(p.bytes + wire_overhead) / line_bytes_per_cycle;
      // idle link before this packet, with the committed tier of its decision
      if (begin_at > busy && begin_at > real'(from)) begin
        real gap;
        gap = begin_at - (busy > real'(from) ? busy : real'(from));
        if (gap > 0.0) begin
          idle += longint'(gap);
          if (k > 0 && pkts[k-1].committed_mask != 0) idle_committed += longint'(gap);
        end
      end
      busy = end_at;
      if (p.first_cycle < from) continue;
      wire_bytes += p.bytes + wire_overhead;
      if (p.slice == s) begin
        bytes += p.bytes;
        own++;
        if (tokens_min < 0 || p.tokens < tokens_min) tokens_min = p.tokens;
        if (own == 1) tokens_first = p.tokens;
      end else if (p.committed_mask[s]) begin
        if (p.kind == "C" || p.committed_mask[p.slice]) begin
          won_committed++;
          won_committed_bytes += p.bytes;
        end else begin
          won_excess++;
          won_excess_bytes += p.bytes;
        end
      end
    end

    // waits of each start in the window for credit after the link could take it
    foreach (pkts[k]) begin
      gk_trace_pkt p;
      longint ready_at;
      longint need;
      longint paid_at;
      p = pkts[k];
      if (p.first_cycle >= upto) break;
      need = debits + beats_for_len(LEN_W'(p.bytes));
      if (p.first_cycle >= from) begin
        ready_at = k > 0 ? pkts[k-1].last_cycle + 1 : p.first_cycle;
        if (p.decision_cycle + 1 > ready_at) ready_at = p.decision_cycle + 1;
        if (ready_at < p.first_cycle) begin
          paid_at = ready_at;
          while (paid_at < p.first_cycle && returned_by(paid_at, ci, ret) < need) paid_at++;
          credit_wait += paid_at - ready_at;
          other_wait += p.first_cycle - paid_at;
        end
      end
      debits = need;
    end

    return $sformatf("slice %0d window %0d to %0d: %0d bytes in %0d packets; link %0d wire bytes (%0d cycles of line rate), %0d idle cycles, %0d of them after a decision made while some slice held committed credit; while slice %0d held committed credit others won %0d committed decisions (%0d bytes) and %0d excess decisions (%0d bytes); starts waited %0d cycles for credit and %0d cycles for other reasons; slice %0d tokens at its decisions: first %0d, least %0d bytes",
                     s, from, upto, bytes, own, wire_bytes, longint'(real'(wire_bytes) / line_bytes_per_cycle),
                     idle, idle_committed, s, won_committed, won_committed_bytes, won_excess,
                     won_excess_bytes, credit_wait, other_wait, s, tokens_first >>> RATE_FRAC_W,
                     tokens_min >>> RATE_FRAC_W);
  endfunction

  // First decisions that no rule gives, with the committed keys in 2^-15 cycle from now
  function void print_mismatches(int unsigned limit, string prefix);
    int unsigned n;
    n = 0;
    foreach (pkts[k]) begin
      gk_trace_pkt p;
      p = pkts[k];
      if (p.kind != "X") continue;
      if (n++ >= limit) break;
      $display("%s decision %0d first beat %0d decision ~%0d: slice %0d (%0d bytes, committed %0d, key %0d) where the rules give slice %0d (committed %0d, key %0d), committed mask %h, heads %h",
               prefix, k, p.first_cycle, p.decision_cycle, p.slice, p.bytes,
               p.committed_mask[p.slice], p.key_chosen, p.rule_slice,
               p.committed_mask[p.rule_slice], p.key_rule, p.committed_mask, p.backlog_mask);
    end
  endfunction

  // Excess decisions made while the replay finds a slice in the committed tier. The replay
  // places each decision at its earliest cycle, so the tokens are those at that cycle.
  function void print_excess_over_committed(int unsigned limit, string prefix);
    int unsigned n;
    n = 0;
    foreach (pkts[k]) begin
      gk_trace_pkt p;
      p = pkts[k];
      if (p.held_slice < 0) continue;
      if (n++ >= limit) break;
      $display("%s decision %0d first beat %0d decision ~%0d: slice %0d (%0d bytes) by rule %s while slice %0d held %0d bytes of committed tokens, committed mask %h",
               prefix, k, p.first_cycle, p.decision_cycle, p.slice, p.bytes, string'(p.kind),
               p.held_slice, p.held_tokens >>> RATE_FRAC_W, p.committed_mask);
    end
  endfunction

  // Decisions whose first beat lies in the given cycles, with the watched slice's state
  function void print_trace(longint from, longint upto, string prefix);
    foreach (pkts[k]) begin
      gk_trace_pkt p;
      p = pkts[k];
      if (p.first_cycle < from || p.first_cycle > upto) continue;
      $display("%s first beat %0d decision ~%0d slice %0d %0d bytes kind %s%s%s watched slice %0d: head %0d eligible %0d S-V %0.0f F-V %0.0f (bytes at weight 1)",
               prefix, p.first_cycle, p.decision_cycle, p.slice, p.bytes, string'(p.kind),
               p.kind == "X" ? $sformatf(" (rules give slice %0d)", p.rule_slice) : "",
               p.late_head ? " late head" : "", watch, p.watch_head, p.watch_eligible,
               real'(p.watch_start - p.vtime) / 65536.0, real'(p.watch_finish - p.vtime) / 65536.0);
    end
  endfunction
endclass
