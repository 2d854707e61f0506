// Use-case checkers

// Service or arrival seen by the GPS checker
class gk_gps_event;
  longint cycle;
  bit dequeue;
  int unsigned slice;
  int unsigned bytes;
endclass

// Fluid GPS reference for the weighted share of excess
class gk_gps_checker;
  int unsigned num;
  real weight[];
  real arrived[];
  real served[];
  real fluid[];
  real deferred[];
  longint join_cycle[];
  longint join_delay = 1024;
  gk_gps_event pending[$];
  real bound;
  real worst;
  int unsigned worst_slice;
  longint checks;
  longint dequeues;
  int unsigned errors;
  bit verbose;

  function new(int unsigned num);
    this.num = num;
    weight = new[num];
    arrived = new[num];
    served = new[num];
    fluid = new[num];
    deferred = new[num];
    join_cycle = new[num];
    bound = 2.0 * MAX_PKT_BYTES;
    reset();
  endfunction

  function void reset();
    foreach (weight[s]) begin
      if (weight[s] == 0.0) weight[s] = 1.0;
      arrived[s] = 0.0;
      served[s] = 0.0;
      fluid[s] = 0.0;
      deferred[s] = 0.0;
    end
    pending.delete();
    worst = 0.0;
  endfunction

  // Weight from the inverse weight register
  function void set_inv_weight(int unsigned s, int unsigned inv_weight);
    weight[s] = 1.0 / real'(inv_weight);
  endfunction

  function void add(longint cycle, bit dequeue, int unsigned s, int unsigned bytes);
    gk_gps_event ev;
    int i;
    ev = new();
    ev.cycle = cycle;
    ev.dequeue = dequeue;
    ev.slice = s;
    ev.bytes = bytes;
    i = pending.size();
    while (i > 0 && pending[i-1].cycle > cycle) i--;
    pending.insert(i, ev);
  endfunction

  function void arrive(longint cycle, int unsigned s, int unsigned bytes);
    add(cycle, 1'b0, s, bytes);
  endfunction

  function void dequeue(longint cycle, int unsigned s, int unsigned bytes);
    add(cycle, 1'b1, s, bytes);
  endfunction

  // Run every event before cycle
  function void advance(longint cycle);
    while (pending.size() > 0 && pending[0].cycle < cycle) begin
      gk_gps_event ev;
      ev = pending.pop_front();
      // an idle slice joins at its first dequeue, or at the latest after join_delay
      for (int s = 0; s < num; s++) begin
        if (deferred[s] > 0.0 && join_cycle[s] <= ev.cycle) begin
          arrived[s] += deferred[s];
          deferred[s] = 0.0;
        end
      end
      if (ev.dequeue) serve(ev);
      else if (arrived[ev.slice] - served[ev.slice] > 0.5) arrived[ev.slice] += ev.bytes;
      else begin
        if (deferred[ev.slice] == 0.0) join_cycle[ev.slice] = ev.cycle + join_delay;
        deferred[ev.slice] += ev.bytes;
      end
    end
  endfunction

  // Share the work of one dequeue by weight among slices backlogged in the fluid system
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
    arrived[ev.slice] += deferred[ev.slice];
    deferred[ev.slice] = 0.0;
    for (int s = 0; s < num; s++) backlogged[s] = arrived[s] - served[s] > 0.5;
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
      end
      if (lag > bound) begin
        errors++;
        if (errors <= 10)
          $display("GPS ERROR at %0d: slice %0d served %0.0f bytes, fluid GPS %0.0f", ev.cycle, s,
                   served[s], fluid[s]);
      end
    end
  endfunction
endclass

// Transmitted packet as the guarantee checker sees it
class gk_tx_record;
  longint release_cycle;
  longint start_cycle;
  int unsigned bytes;
endclass

// Committed bytes per window while backlogged
class gk_guarantee_checker;
  int unsigned num;
  longint window = 65536;
  longint step = 256;
  gk_tx_record records[int unsigned][$];
  real rate[];
  longint rate_cycles[int unsigned][$];
  real rate_values[int unsigned][$];
  longint windows;
  longint skipped;
  int unsigned errors;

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

  // Check every window that lies inside one backlogged period
  function void check_slice(int unsigned s);
    gk_tx_record list[$];
    longint busy_start;
    longint busy_end;
    longint unsigned bytes;
    int first;
    int lo;
    int hi;

    if (rate[s] == 0.0 || !records.exists(s)) return;
    list = records[s];
    list.sort(r) with (r.start_cycle);
    first = 0;
    while (first < list.size()) begin
      int last;
      // a period ends at the start of the last packet queued in it
      busy_start = list[first].release_cycle;
      busy_end = list[first].start_cycle;
      last = first;
      while (last + 1 < list.size() && list[last+1].release_cycle <= busy_end) begin
        last++;
        if (list[last].start_cycle > busy_end) busy_end = list[last].start_cycle;
      end
      // slide the window with a running sum over the packets of this period
      lo = first;
      hi = first;
      bytes = 0;
      for (longint w = busy_start; w + window <= busy_end; w += step) begin
        real need;
        real window_rate;
        while (hi <= last && list[hi].start_cycle < w + window) begin
          bytes += list[hi].bytes;
          hi++;
        end
        while (lo < hi && list[lo].start_cycle < w) begin
          bytes -= list[lo].bytes;
          lo++;
        end
        window_rate = rate_in(s, w, w + window);
        if (window_rate < 0.0) begin
          skipped++;
          continue;
        end
        if (window_rate == 0.0) continue;
        need = window_rate * real'(window) - real'(MAX_PKT_BYTES);
        windows++;
        if (real'(bytes) < need) begin
          errors++;
          if (errors <= 10)
            $display("GUARANTEE ERROR slice %0d window at %0d: %0d bytes, committed %0.0f", s, w,
                     bytes, need);
        end
      end
      first = last + 1;
    end
  endfunction

  function void final_check();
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
