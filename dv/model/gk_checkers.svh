// Use-case checkers

// Service, arrival or settings change seen by the GPS checker
class gk_gps_event;
  longint cycle;
  bit dequeue;
  bit open;
  bit committed;
  int unsigned slice;
  int unsigned bytes;
  longint decision;
endclass

// Settings that the GPS checker applies from one decision on. A commit names its decision as
// the first one after the first beats up to a cycle, plus a number of decisions still waiting,
// or by the value of COMMIT_DECISIONS read after its switch.
class gk_gps_settings;
  longint decision;
  longint after_cycle;
  longint waiting;
  longint named;
  int id = -1;
  bit needs_name;
  bit keep_weights;
  real weight[];
  bit shaped;
endclass

// Switch cycle of a recompute that starts in cycle s: the first odd cycle at or after
// s + NUM_SLICES + 4. A commit with access cycle a starts one in a + 1 when none is running.
function automatic longint switch_cycle_of(longint start);
  longint w;
  w = start + longint'(NUM_SLICES) + 4;
  return w % 2 == 1 ? w : w + 1;
endfunction

// Departure switch of one recompute and the COMMIT_DECISIONS value read after it
class gk_commit_switch;
  int id;
  longint access;
  longint start;
  longint cycle;
  int unsigned commits;
  bit named;
  longint value;
  longint read_cycle;
  longint lower;
  longint upper;
endclass

// Fluid GPS reference for the weighted share of excess
class gk_gps_checker;
  int unsigned num;
  real weight[];
  real arrived[];
  real served[];
  real fluid[];
  gk_gps_event pending[$];
  gk_gps_settings changes[$];
  bit shaped;
  real bound;
  real worst;
  int unsigned worst_slice;
  longint worst_cycle;
  real worst_ahead;
  longint checks;
  longint dequeues;
  longint decisions;
  longint skipped_shaped;
  longint skipped_open;
  longint skipped_reset;
  longint committed;
  longint settings_applied;
  longint commits_named;
  // Every switch must be named by COMMIT_DECISIONS. No decision starts while the decided packets
  // hold 72 cells and each holds one or more, so at most 72 decisions wait behind m_axis.
  bit require_named;
  int unsigned waiting_max = 72;
  // Set for the last pass, which runs past switches that were never named
  bit finishing;
  int unsigned errors;
  // Checks over the bound, which errors counts along with the switch errors
  int unsigned bound_misses;
  bit verbose;

  function new(int unsigned num);
    this.num = num;
    weight = new[num];
    arrived = new[num];
    served = new[num];
    fluid = new[num];
    bound = 2.0 * MAX_PKT_BYTES;
    foreach (weight[s]) weight[s] = effective_weight(INV_WEIGHT_RESET);
    reset();
  endfunction

  // Restart the reference with nothing arrived, as after a reset of the block. First beats not
  // yet applied are left out and counted.
  function void reset();
    foreach (pending[i]) if (pending[i].dequeue) skipped_reset++;
    foreach (weight[s]) begin
      arrived[s] = 0.0;
      served[s] = 0.0;
      fluid[s] = 0.0;
    end
    pending.delete();
    changes.delete();
    finishing = 1'b0;
    shaped = 1'b0;
    decisions = 0;
    worst = 0.0;
  endfunction

  // Effective weight from the inverse weight register, in force at once
  function void set_inv_weight(int unsigned s, int unsigned inv_weight);
    weight[s] = effective_weight(inv_weight);
  endfunction

  // Settings of a commit, applied from the given decision on (decisions count from 0 at reset)
  function void settle(longint decision, int unsigned inv_weight[], bit shaped);
    gk_gps_settings c;
    c = new();
    c.decision = decision;
    c.after_cycle = -1;
    c.weight = new[num];
    foreach (c.weight[s]) c.weight[s] = effective_weight(inv_weight[s]);
    c.shaped = shaped;
    // a later commit that takes effect no later replaces the ones queued behind it
    while (changes.size() > 0 && changes[$].decision >= decision) void'(changes.pop_back());
    changes.push_back(c);
  endfunction

  // Settings of a commit, applied from the decision that follows every first beat up to
  // after_cycle and then the given number of decisions that were waiting
  function void settle_after(longint after_cycle, longint waiting, int unsigned inv_weight[],
                             bit shaped);
    gk_gps_settings c;
    c = new();
    c.decision = -1;
    c.after_cycle = after_cycle;
    c.waiting = waiting;
    c.named = -1;
    c.weight = new[num];
    foreach (c.weight[s]) c.weight[s] = effective_weight(inv_weight[s]);
    c.shaped = shaped;
    changes.push_back(c);
  endfunction

  // Settings of a commit's switch, applied from the decision that COMMIT_DECISIONS names
  function void settle_switch(int id, longint switch_cycle, int unsigned inv_weight[], bit shaped);
    settle_after(switch_cycle, 0, inv_weight, shaped);
    changes[$].id = id;
    changes[$].needs_name = 1'b1;
  endfunction

  // Leave the check out from the first beat after a cycle on, weights unchanged. Buckets and
  // class caps take a commit's rates from a + 1, ahead of its switch.
  function void shaped_from(longint after_cycle);
    gk_gps_settings c;
    c = new();
    c.decision = -1;
    c.after_cycle = after_cycle;
    c.named = -1;
    c.keep_weights = 1'b1;
    c.shaped = 1'b1;
    changes.push_back(c);
  endfunction

  // A commit during a recompute joins the one queued behind it, which takes the newest set
  function void update_switch(int id, int unsigned inv_weight[], bit shaped);
    foreach (changes[i]) begin
      if (changes[i].id == id && changes[i].decision < 0) begin
        foreach (changes[i].weight[s]) changes[i].weight[s] = effective_weight(inv_weight[s]);
        changes[i].shaped = shaped;
        return;
      end
    end
  endfunction

  function void name_switch(int id, longint value);
    foreach (changes[i]) begin
      if (changes[i].id == id) begin
        changes[i].named = value;
        commits_named++;
        return;
      end
    end
  endfunction

  // Name the first decision of the latest commit's settings from the boundary register, which
  // counts the decisions that started in the commit's access cycle or earlier
  function void name_commit(longint decisions_before);
    if (changes.size() == 0 || changes[$].after_cycle < 0) begin
      errors++;
      $display("GPS ERROR: a commit boundary of %0d decisions names no pending commit",
               decisions_before);
      return;
    end
    changes[$].named = decisions_before;
    commits_named++;
  endfunction

  // A first beat after a switch waits until the switch is named
  function bit awaits_name(longint cycle);
    if (!require_named || finishing) return 1'b0;
    foreach (changes[i])
      if (changes[i].needs_name && changes[i].named < 0 && changes[i].decision < 0 &&
          cycle > changes[i].after_cycle)
        return 1'b1;
    return 1'b0;
  endfunction

  function void apply_settings(longint decision, longint cycle);
    int k;
    // name the decision of each commit once a first beat comes after its cycle
    foreach (changes[i]) begin
      if (changes[i].decision >= 0 || cycle <= changes[i].after_cycle) continue;
      if (changes[i].named >= 0) begin
        // the decisions made by the switch cover the first beats up to it and a few waiting
        if (changes[i].named < decision || changes[i].named > decision + waiting_max) begin
          errors++;
          $display("GPS ERROR: switch after cycle %0d names decision %0d, %0d first beats were made by then and at most %0d decisions wait",
                   changes[i].after_cycle, changes[i].named, decision, waiting_max);
        end
        changes[i].decision = changes[i].named;
      end else begin
        if (require_named && changes[i].needs_name) begin
          errors++;
          $display("GPS ERROR: switch after cycle %0d has no named boundary decision",
                   changes[i].after_cycle);
        end
        changes[i].decision = decision + changes[i].waiting;
      end
    end

    // apply every change that is due, in commit order
    k = 0;
    while (k < changes.size()) begin
      gk_gps_settings c;
      c = changes[k];
      if (c.decision < 0 || c.decision > decision) begin
        k++;
        continue;
      end
      changes.delete(k);
      if (!c.keep_weights) foreach (weight[s]) weight[s] = c.weight[s];
      // the reference restarts when shaping ends, every slice joining afresh
      if (shaped && !c.shaped) foreach (fluid[s]) fluid[s] = served[s];
      shaped = c.shaped;
      settings_applied++;
    end
  endfunction

  // Keep events in cycle order, a first beat ahead of an arrival in its cycle
  function void add(gk_gps_event ev);
    int i;
    i = pending.size();
    while (i > 0 && (pending[i-1].cycle > ev.cycle ||
                     (ev.dequeue && !pending[i-1].dequeue && pending[i-1].cycle == ev.cycle)))
      i--;
    pending.insert(i, ev);
  endfunction

  function void arrive(longint cycle, int unsigned s, int unsigned bytes);
    gk_gps_event ev;
    ev = new();
    ev.cycle = cycle;
    ev.slice = s;
    ev.bytes = bytes;
    add(ev);
  endfunction

  // First beat of a packet, open when its outcome was left open by the reorder rules, and
  // committed when it was sent on a committed decision
  function void dequeue(longint cycle, int unsigned s, int unsigned bytes, bit open = 1'b0,
                        bit committed = 1'b0);
    gk_gps_event ev;
    ev = new();
    ev.cycle = cycle;
    ev.dequeue = 1'b1;
    ev.open = open;
    ev.committed = committed;
    ev.slice = s;
    ev.bytes = bytes;
    ev.decision = decisions++;
    add(ev);
  endfunction

  // Run every event before cycle
  function void advance(longint cycle);
    while (pending.size() > 0 && pending[0].cycle < cycle) begin
      gk_gps_event ev;
      if (pending[0].dequeue && awaits_name(pending[0].cycle)) break;
      ev = pending.pop_front();
      if (!ev.dequeue) arrived[ev.slice] += ev.bytes;
      else begin
        apply_settings(ev.decision, ev.cycle);
        if (ev.open) skipped_open++;
        else if (ev.committed) begin
          // a committed packet leaves the backlog without being service or work
          arrived[ev.slice] -= ev.bytes;
          committed++;
        end else if (shaped) begin
          served[ev.slice] += ev.bytes;
          skipped_shaped++;
        end else serve(ev);
      end
    end
  endfunction

  // Share the work of one dequeue by effective weight among slices backlogged in the fluid system
  function void share(real work);
    real left;
    left = work;
    while (left > 1.0e-6) begin
      real total_weight;
      real step;
      total_weight = 0.0;
      for (int s = 0; s < num; s++) if (arrived[s] - fluid[s] > 1.0e-6) total_weight += weight[s];
      if (total_weight == 0.0) break;
      // serve at equal normalized rate until the work runs out or a slice empties
      step = left / total_weight;
      for (int s = 0; s < num; s++) begin
        if (arrived[s] - fluid[s] > 1.0e-6 && (arrived[s] - fluid[s]) / weight[s] < step)
          step = (arrived[s] - fluid[s]) / weight[s];
      end
      for (int s = 0; s < num; s++) begin
        if (arrived[s] - fluid[s] > 1.0e-6) begin
          fluid[s] += step * weight[s];
          left -= step * weight[s];
        end
      end
    end
  endfunction

  function void serve(gk_gps_event ev);
    bit backlogged[];
    backlogged = new[num];
    for (int s = 0; s < num; s++) backlogged[s] = arrived[s] - served[s] > 0.5;
    backlogged[ev.slice] = 1'b1;
    served[ev.slice] += ev.bytes;
    share(ev.bytes);
    dequeues++;

    // compare every slice that was backlogged at this dequeue
    for (int s = 0; s < num; s++) begin
      real lag;
      if (!backlogged[s]) continue;
      checks++;
      lag = served[s] - fluid[s];
      if (lag < 0) lag = -lag;
      if (lag > worst) begin
        worst = lag;
        worst_slice = s;
        worst_cycle = ev.cycle;
        worst_ahead = served[s] - fluid[s];
      end
      if (lag > bound) begin
        errors++;
        bound_misses++;
        if (errors <= 10)
          $display("GPS ERROR at %0d: slice %0d served %0.0f bytes, fluid GPS %0.0f", ev.cycle, s,
                   served[s], fluid[s]);
      end
      if (verbose)
        $display("GPS %0d slice %0d served %0.0f fluid %0.0f arrived %0.0f", ev.cycle, s,
                 served[s], fluid[s], arrived[s]);
      if (keep_checks) keep(ev.cycle, s);
    end
  endfunction

  // Checks kept for a trace while keep_checks is set
  bit keep_checks;
  longint kept_cycle[$];
  int unsigned kept_slice[$];
  real kept_served[$];
  real kept_fluid[$];
  real kept_arrived[$];

  function void keep(longint cycle, int unsigned s);
    kept_cycle.push_back(cycle);
    kept_slice.push_back(s);
    kept_served.push_back(served[s]);
    kept_fluid.push_back(fluid[s]);
    kept_arrived.push_back(arrived[s]);
  endfunction

  // Kept checks of one slice in the given cycles
  function void print_kept(int unsigned s, longint from, longint upto, string prefix);
    foreach (kept_cycle[i]) begin
      if (kept_slice[i] != s || kept_cycle[i] < from || kept_cycle[i] > upto) continue;
      $display("%s check at %0d slice %0d: served %0.0f fluid %0.0f (%0.0f ahead) arrived %0.0f",
               prefix, kept_cycle[i], s, kept_served[i], kept_fluid[i],
               kept_served[i] - kept_fluid[i], kept_arrived[i]);
    end
  endfunction

  // Largest lead and largest lag over fluid among the kept checks, with their slices and cycles
  function string kept_extremes();
    real lead;
    real lag;
    int unsigned lead_slice;
    int unsigned lag_slice;
    longint lead_cycle;
    longint lag_cycle;
    lead = 0.0;
    lag = 0.0;
    lead_slice = 0;
    lag_slice = 0;
    lead_cycle = -1;
    lag_cycle = -1;
    foreach (kept_cycle[i]) begin
      real diff;
      diff = kept_served[i] - kept_fluid[i];
      if (diff > lead) begin
        lead = diff;
        lead_slice = kept_slice[i];
        lead_cycle = kept_cycle[i];
      end
      if (-diff > lag) begin
        lag = -diff;
        lag_slice = kept_slice[i];
        lag_cycle = kept_cycle[i];
      end
    end
    return $sformatf("largest lead %0.0f bytes (slice %0d at %0d), largest lag %0.0f bytes (slice %0d at %0d)",
                     lead, lead_slice, lead_cycle, lag, lag_slice, lag_cycle);
  endfunction

  // Figures of the check, with the skipped first beats by kind
  function string summary();
    return $sformatf("%0d checks at %0d excess first beats, worst lag %0.0f bytes (slice %0d at %0d, %s fluid), %0d errors, %0d committed first beats, skipped: %0d shaped, %0d open, %0d reset",
                     checks, dequeues, worst, worst_slice, worst_cycle,
                     worst_ahead > 0.0 ? "ahead of" : "behind", errors, committed, skipped_shaped,
                     skipped_open, skipped_reset);
  endfunction
endclass

// Transmitted packet as the guarantee checker sees it
class gk_tx_record;
  longint release_cycle;
  longint start_cycle;
  int unsigned bytes;
endclass

// One checked guarantee window
class gk_window_record;
  int unsigned slice;
  longint start;
  longint unsigned bytes;
  real need;
endclass

// Committed bytes per window while backlogged
class gk_guarantee_checker;
  int unsigned num;
  longint window = 65536;
  gk_tx_record records[int unsigned][$];
  real rate[];
  longint rate_cycles[int unsigned][$];
  real rate_values[int unsigned][$];
  // Start of every short window of each slice, and no error lines for a diagnostic run
  longint short_windows[int unsigned][$];
  bit quiet;
  longint windows;
  longint skipped;
  int unsigned errors;
  real least_margin[int unsigned];
  longint unsigned least_bytes[int unsigned];
  real least_need[int unsigned];
  longint least_cycle[int unsigned];
  // Every checked window, for tests that split the figures by phase
  bit keep_windows;
  gk_window_record kept[$];

  function new(int unsigned num);
    this.num = num;
    rate = new[num];
  endfunction

  function void reset();
    records.delete();
    rate_cycles.delete();
    rate_values.delete();
    foreach (rate[s]) rate[s] = 0.0;
  endfunction

  // Committed rate register, bytes per 8-cycle period with 12 fraction bits
  function void set_rate(int unsigned s, int unsigned commit_rate, longint cycle = 0);
    real value;
    value = real'(commit_rate) / 4096.0 / real'(SHAPER_PERIOD);
    if (rate_values.exists(s) && rate_values[s][$] == value) return;
    if (!rate_values.exists(s) && value == 0.0) return;
    rate_cycles[s].push_back(cycle);
    rate_values[s].push_back(value);
    if (value > rate[s]) rate[s] = value;
  endfunction

  // Rate over a window, negative when it changed inside
  function real rate_in(int unsigned s, longint from, longint upto);
    real value;
    value = 0.0;
    foreach (rate_cycles[s][i]) begin
      if (rate_cycles[s][i] <= from) value = rate_values[s][i];
      else if (rate_cycles[s][i] < upto) return -1.0;
    end
    return value;
  endfunction

  function void add(int unsigned s, longint release_cycle, longint start_cycle, int unsigned bytes);
    gk_tx_record r;
    r = new();
    r.release_cycle = release_cycle;
    r.start_cycle = start_cycle;
    r.bytes = bytes;
    records[s].push_back(r);
  endfunction

  // Check every window that lies inside one backlogged period. The fewest bytes fall in a
  // window that opens with the period or one cycle after a first beat, so only those are taken.
  function void check_slice(int unsigned s);
    gk_tx_record list[$];
    longint busy_start;
    longint busy_end;
    int first;

    if (rate[s] == 0.0 || !records.exists(s)) return;
    list = records[s];
    list.sort(r) with (r.start_cycle);
    first = 0;
    while (first < list.size()) begin
      int last;
      int lo;
      int hi;
      longint unsigned bytes;
      // a period ends at the start of the last packet queued in it
      busy_start = list[first].release_cycle;
      busy_end = list[first].start_cycle;
      last = first;
      while (last + 1 < list.size() && list[last+1].release_cycle <= busy_end) begin
        last++;
        if (list[last].start_cycle > busy_end) busy_end = list[last].start_cycle;
      end

      // slide the window over the opening points with a running sum
      lo = first;
      hi = first;
      bytes = 0;
      for (int i = first - 1; i <= last; i++) begin
        longint w;
        real need;
        real window_rate;
        w = i < first ? busy_start : list[i].start_cycle + 1;
        if (w + window > busy_end) break;
        while (lo <= last && list[lo].start_cycle < w) begin
          if (lo < hi) bytes -= list[lo].bytes;
          lo++;
        end
        if (hi < lo) hi = lo;
        while (hi <= last && list[hi].start_cycle < w + window) begin
          bytes += list[hi].bytes;
          hi++;
        end
        window_rate = rate_in(s, w, w + window);
        if (window_rate < 0.0) begin
          skipped++;
          continue;
        end
        if (window_rate == 0.0) continue;
        need = window_rate * real'(window) - real'(MAX_PKT_BYTES);
        windows++;
        if (keep_windows) begin
          gk_window_record k;
          k = new();
          k.slice = s;
          k.start = w;
          k.bytes = bytes;
          k.need = need;
          kept.push_back(k);
        end
        if (!least_margin.exists(s) || real'(bytes) - need < least_margin[s]) begin
          least_margin[s] = real'(bytes) - need;
          least_bytes[s] = bytes;
          least_need[s] = need;
          least_cycle[s] = w;
        end
        if (real'(bytes) < need) begin
          short_windows[s].push_back(w);
          errors++;
          if (errors <= 10 && !quiet)
            $display("GUARANTEE ERROR slice %0d window at %0d: %0d bytes, committed %0.0f", s, w,
                     bytes, need);
        end
      end
      first = last + 1;
    end
  endfunction

  function void final_check();
    short_windows.delete();
    windows = 0;
    skipped = 0;
    least_margin.delete();
    kept.delete();
    for (int unsigned s = 0; s < num; s++) check_slice(s);
  endfunction
endclass

// In-order latency with and without reordering, in a quiet system
class gk_latency_checker;
  longint off_latency[int unsigned][$];
  longint on_latency[int unsigned][$];
  int slack = 4;
  int unsigned samples;
  int unsigned compared;
  int unsigned errors;

  function new();
  endfunction

  function void reset();
    off_latency.delete();
    on_latency.delete();
  endfunction

  // Latency from tlast in to the first beat out, grouped by beat count
  function void add(bit reorder_on, int unsigned length, longint latency);
    int unsigned beats;
    beats = beats_for_len(LEN_W'(length));
    if (reorder_on) on_latency[beats].push_back(latency);
    else off_latency[beats].push_back(latency);
    samples++;
  endfunction

  function void final_check();
    foreach (on_latency[b]) begin
      longint best_off;
      if (!off_latency.exists(b)) continue;
      best_off = off_latency[b].max()[0];
      foreach (on_latency[b][i]) begin
        compared++;
        if (on_latency[b][i] > best_off + slack) begin
          errors++;
          if (errors <= 10)
            $display("LATENCY ERROR %0d beats: %0d cycles with reordering, %0d without", b,
                     on_latency[b][i], best_off);
        end
      end
    end
  endfunction
endclass

// Commits under traffic and the flows that were backlogged across them
class gk_reconfig_checker;
  longint commit_cycles[$];
  int unsigned backlogged_flows[$];
  int unsigned flows_with_errors[$];
  bit flow_error[int unsigned];
  int unsigned pending[int unsigned][$];
  int unsigned errors;

  function void reset();
    commit_cycles.delete();
    backlogged_flows.delete();
    flows_with_errors.delete();
    flow_error.delete();
    pending.delete();
  endfunction

  // Remember which flows had packets queued at the commit
  function void commit(longint cycle, int unsigned flows[$]);
    commit_cycles.push_back(cycle);
    backlogged_flows.push_back(flows.size());
    pending[commit_cycles.size() - 1] = flows;
  endfunction

  function void flow_failed(int unsigned flow);
    flow_error[flow] = 1'b1;
  endfunction

  function void final_check();
    foreach (commit_cycles[i]) begin
      int unsigned bad;
      bad = 0;
      foreach (pending[i][j]) if (flow_error.exists(pending[i][j])) bad++;
      flows_with_errors.push_back(bad);
      if (bad > 0) begin
        errors++;
        $display("RECONFIG ERROR commit at %0d: %0d of %0d backlogged flows failed",
                 commit_cycles[i], bad, backlogged_flows[i]);
      end
    end
  endfunction
endclass

// Committed settings checked against the two conditions of the committed guarantee
class gk_commit_condition;
  localparam real LINE_BYTES = 31.25;
  localparam real WIRE_BYTES = 20.0;
  localparam real SAMPLING_CYCLES = 16.0;
  localparam real OPENING_CYCLES = 50.0;
  localparam real WINDOW_CYCLES = 65536.0;
  int unsigned decided_cells = 32;
  int unsigned rate[$];
  int unsigned shortest[$];
  int unsigned longest[$];

  function void add(int unsigned rate_field, int unsigned shortest_len, int unsigned longest_len);
    rate.push_back(rate_field);
    shortest.push_back(shortest_len);
    longest.push_back(longest_len);
  endfunction

  function real bytes_per_cycle(int k);
    return real'(rate[k]) / 32768.0;
  endfunction

  // Link time of what can be decided ahead of a packet: one maximum packet and N - 1 cells
  function real queued_cycles();
    return (real'(MAX_PKT_BYTES) + WIRE_BYTES + real'(decided_cells - 1) * (CELL_BYTES + WIRE_BYTES))
           / LINE_BYTES;
  endfunction

  // Left side of condition 1, in bytes of link per cycle
  function real link_load();
    real sum;
    sum = 0.0;
    foreach (rate[k])
      sum += bytes_per_cycle(k) * (real'(shortest[k]) + WIRE_BYTES) / real'(shortest[k]);
    return sum;
  endfunction

  // Largest start lag J, the same for every committed slice
  function real start_lag();
    real sum;
    sum = queued_cycles() + SAMPLING_CYCLES;
    foreach (rate[k]) sum += (real'(longest[k]) + WIRE_BYTES) / LINE_BYTES;
    return sum;
  endfunction

  // Left side of condition 2 for one slice, 0 for a slice owed nothing in a window
  function real room_used(int k);
    real r;
    real opening;
    r = bytes_per_cycle(k);
    if (r * WINDOW_CYCLES <= real'(MAX_PKT_BYTES)) return 0.0;
    opening = r * OPENING_CYCLES;
    if (opening < real'(longest[k])) opening = real'(longest[k]);
    return opening + r * start_lag() + 32768.0 * r / real'(commit_inv_for(rate[k]));
  endfunction

  function real worst_room();
    real worst;
    worst = 0.0;
    foreach (rate[k]) if (room_used(k) > worst) worst = room_used(k);
    return worst;
  endfunction

  function bit holds();
    return link_load() <= LINE_BYTES && worst_room() <= real'(MAX_PKT_BYTES);
  endfunction

  // Bytes per window by which the settings exceed each condition, 0 inside it
  function real load_excess();
    return link_load() > LINE_BYTES ? (link_load() - LINE_BYTES) * WINDOW_CYCLES : 0.0;
  endfunction

  function real room_excess();
    return worst_room() > real'(MAX_PKT_BYTES) ? worst_room() - real'(MAX_PKT_BYTES) : 0.0;
  endfunction

  function string summary();
    return $sformatf("%0d cells decided ahead: condition 1 uses %0.3f of 31.25 bytes per cycle (%0.0f bytes per window over), condition 2 uses at most %0.0f of 9,216 bytes (%0.0f over), start lag J %0.1f cycles",
                     decided_cells, link_load(), load_excess(), worst_room(), room_excess(),
                     start_lag());
  endfunction

  // Largest COMMIT_RATE for the slices from first on, all at one rate, with the others as added
  function int unsigned edge_rate(int first);
    int unsigned low;
    int unsigned high;
    low = COMMIT_RATE_MIN;
    high = COMMIT_RATE_MAX;
    while (low < high) begin
      int unsigned mid;
      mid = (low + high + 1) / 2;
      for (int k = first; k < rate.size(); k++) rate[k] = mid;
      if (holds()) low = mid;
      else high = mid - 1;
    end
    for (int k = first; k < rate.size(); k++) rate[k] = low;
    return low;
  endfunction
endclass
