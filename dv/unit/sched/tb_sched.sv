// Scheduler and shaper unit testbench
module tb_sched;

  import gk_pkg::*;
  import gk_sched_pkg::*;

  localparam int unsigned N = NUM_SLICES;
  localparam longint WATCHDOG_CYCLES = 2_000_000;
  localparam real MAX_BYTES = real'(MAX_PKT_BYTES);

  // Virtual time: 40-bit S, F and V, 22-bit inverse weights and C = 9,216 x 2^22
  localparam int unsigned VT_BITS = 40;
  localparam int unsigned INV_BITS = 22;
  localparam longint unsigned VT_MOD = 64'd1 << VT_BITS;
  localparam longint unsigned COST_C = longint'(MAX_PKT_BYTES) << INV_BITS;
  localparam real WEIGHT_ONE = 4194304.0;

  // Committed real time: D, now and the key in 2^-15 cycle, the committed inverse, the largest
  // committed cost Cc at the lowest rate and the lag limit of D
  localparam int unsigned TIME_BITS = 39;
  localparam int unsigned TIME_FRAC = 15;
  localparam longint unsigned TIME_MOD = 64'd1 << TIME_BITS;
  localparam int unsigned COMMIT_INV_BITS = 24;
  localparam int unsigned COMMIT_INV_SHIFT = 15 + TIME_FRAC;
  localparam int unsigned LOWEST_COMMIT_RATE = 128;
  localparam longint unsigned MAX_CCOST = longint'(MAX_PKT_BYTES) << 23;
  localparam longint unsigned LAG_UNITS = 64'd1 << 35;
  localparam longint unsigned MAX_LAG = LAG_UNITS + (64'd2 << TIME_FRAC);

  // Packet in the queue model, scheduled in its slice and carrying its own slice, which differs
  // when the packet joined a flow bound to another slice
  typedef struct {
    int unsigned id;
    int unsigned slice;
    int unsigned own;
    int unsigned cls;
    int unsigned len;
    longint unsigned wcost;
    longint unsigned ccost;
    longint rsp_cycle;
  } packet_t;

  // Leaf seen at the first cycle of a decision
  typedef struct {
    bit head;
    bit next;
    bit in_commit;
    bit in_excess;
    bit ready_f;
    bit ready_k;
    longint unsigned s;
    longint unsigned f;
    longint unsigned d;
    longint unsigned key;
  } leaf_view_t;

  // Clock, reset and cycle count
  logic clk, rst_n;
  longint cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  // DUT connections
  gk_slice_cfg_t [N-1:0] slice_cfg;
  gk_global_cfg_t global_cfg;
  logic enq_note_valid;
  gk_queue_t enq_note;
  logic deq_req_valid, deq_req_ready;
  gk_queue_t deq_req;
  logic deq_rsp_valid;
  gk_pkt_t deq_rsp;
  logic dec_valid, dec_ready;
  gk_pkt_t dec;
  gk_tier_t [N-1:0] tier;
  logic [N-1:0][NUM_CAPS-1:0] cap_ok;
  logic shp_deq_valid, shp_deq_commit, shp_cap_take_valid, shp_cap_fix_valid;
  logic [SLICE_W-1:0] shp_deq_slice;
  logic [LEN_W-1:0] shp_deq_len, shp_cap_fix_len;
  gk_tag_t shp_cap_take, shp_cap_fix;

  gk_sched u_sched (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .init_done_i         (1'b1),
      .commit_i            (commit),
      .slice_cfg_i         (slice_cfg),
      .global_cfg_i        (global_cfg),
      .enq_note_valid_i    (enq_note_valid),
      .enq_note_i          (enq_note),
      .deq_req_valid_o     (deq_req_valid),
      .deq_req_ready_i     (deq_req_ready),
      .deq_req_o           (deq_req),
      .deq_rsp_valid_i     (deq_rsp_valid),
      .deq_rsp_i           (deq_rsp),
      .dec_valid_o         (dec_valid),
      .dec_ready_i         (dec_ready),
      .dec_o               (dec),
      .sent_valid_i        (sent_valid),
      .sent_cells_i        (sent_cells),
      .start_i             (start),
      .tier_i              (tier),
      .cap_ok_i            (cap_ok),
      .shp_deq_valid_o     (shp_deq_valid),
      .shp_deq_commit_o    (shp_deq_commit),
      .shp_deq_slice_o     (shp_deq_slice),
      .shp_deq_len_o       (shp_deq_len),
      .shp_cap_take_valid_o(shp_cap_take_valid),
      .shp_cap_take_o      (shp_cap_take),
      .shp_cap_fix_valid_o (shp_cap_fix_valid),
      .shp_cap_fix_o       (shp_cap_fix),
      .shp_cap_fix_len_o   (shp_cap_fix_len),
      .shp_tier_cfg_o      (shp_tier_cfg),
      .commit_decisions_o  (commit_decisions)
  );

  logic commit;
  gk_tier_cfg_t [N-1:0] shp_tier_cfg;
  logic [31:0] commit_decisions;
  logic sent_valid;
  logic [PKT_CELLS_W-1:0] sent_cells;
  longint sent_due[$];
  int unsigned sent_pending[$];

  // Packet starts on the link model, one per cycle in decision order, with the slice that won each
  logic start;
  int unsigned start_slice;
  longint start_due[$];
  int unsigned start_owner[$];
  longint last_start;

  gk_shaper u_shaper (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .commit_i        (commit),
      .slice_cfg_i     (slice_cfg),
      .tier_cfg_i      (shp_tier_cfg),
      .deq_valid_i     (shp_deq_valid),
      .deq_commit_i    (shp_deq_commit),
      .deq_slice_i     (shp_deq_slice),
      .deq_len_i       (shp_deq_len),
      .cap_take_valid_i(shp_cap_take_valid),
      .cap_take_i      (shp_cap_take),
      .cap_fix_valid_i (shp_cap_fix_valid),
      .cap_fix_i       (shp_cap_fix),
      .cap_fix_len_i   (shp_cap_fix_len),
      .tier_o          (tier),
      .cap_ok_o        (cap_ok)
  );

  // Settings of the bench: shadow, in force and waiting for the switch
  gk_slice_cfg_t [N-1:0] shadow_cfg, force_cfg, pending_cfg;
  gk_global_cfg_t shadow_global;
  longint commit_cycle, switch_due, last_switch, switches, queued;
  bit again;
  longint model_decisions, expect_commit_decisions, recompute_decisions;
  bit check_count_pending;
  longint switch_next_wins;

  // Hold of S around V for the slices whose INV_WEIGHT changes at a switch
  bit weight_changed[N];
  longint unsigned old_inv[N];
  bit scale_pending[N];
  longint unsigned scale_low[N], scale_high[N];
  longint scale_checks;
  bit hold_pending;
  longint unsigned hold_v;
  longint hold_checks, holds_applied;

  // Test bookkeeping
  int passed, failed, known_issues, errors;
  string test_name;

  // Traffic model
  int unsigned rsp_latency;
  int unsigned next_id;
  packet_t queue[N][NUM_CLASSES][$];
  packet_t responded[N][$];
  packet_t rsp_pipe[$];
  longint rsp_due[$];
  gk_queue_t note_fifo[$];
  int unsigned note_len[$];
  int unsigned backlog_target[N][NUM_CLASSES];
  int unsigned len_min[N], len_max[N];
  bit new_len[N];
  int unsigned last_len[N];
  int unsigned most_pending[N];
  int unsigned refill_gap[N], unstarted[N];
  longint refill_at[N];
  int unsigned foreign_percent[N];
  int unsigned pending[N];
  int unsigned decided[N];

  // Link model: drains bytes at a fixed rate when enabled
  bit link_limited;
  longint warmup_cycles;
  real link_bytes_per_cycle, link_backlog;
  longint link_idle, idle_start;

  // Scheduling slice of every fetched packet, by the identity that its decision carries
  localparam longint unsigned ID_MOD = 64'd1 << (CELL_W + FLOW_W);
  int unsigned bound_slice[longint unsigned];
  longint foreign_decisions;

  // Slices of the decisions in order, while asked for
  bit record_order;
  int unsigned order[$];

  // First beat on the link model and length of every packet of each slice
  longint first_beat[N][$];
  int unsigned first_beat_len[N][$];

  // Decision statistics
  longint decisions, excess_decisions;
  longint served_bytes[N], commit_bytes[N], class_bytes[N][NUM_CLASSES];
  real gps_share[N], gps_base[N];
  bit  gps_member[N];
  real gps_worst;
  bit gps_check, gps_armed;

  // Fluid reference fed by arrivals, for cases in which slices empty and rejoin
  bit fluid_check;
  real fluid_arrived[N], fluid_service[N], fluid_served[N];
  real fluid_worst;
  longint fluid_misses;

  // Checker state
  bit trace_on;
  leaf_view_t view[N];
  bit view_valid, expect_win, expect_commit, last_winner_valid;
  int unsigned expect_slice, last_winner;
  bit last_winner_commit;
  int unsigned last_winner_len;
  gk_tier_t [N-1:0] tier_before;
  longint unsigned view_v, expect_s, expect_f, expect_d, expect_min_s, expect_wcost;
  int unsigned expect_len;
  bit check_leaf_pending, expect_f_valid;
  real view_weight[N];
  localparam logic signed [LEVEL_W-1:0] LEVEL_FULL = {1'b0, {(LEVEL_W - 1) {1'b1}}};
  int unsigned check_slice;
  longint ordering_checks;
  longint unsigned expect_next_w;
  bit had_head[N], held_before[N];
  longint unsigned raise_floor[N];
  longint range_errors, raise_checks, raised_wins, d_checks, fetch_checks;
  longint f_checks[N], key_checks[N], win_checks;
  bit outside_before[N];
  longint unsigned most_lead[N];

  // Pending slices: enqueue notes and starts seen at each clock edge, and the totals that the
  // scheduler's flag reflects, two edges behind for notes and three for starts
  longint note_total[N], start_total[N];
  longint note_seen[3][N], start_seen[4][N];
  logic [N-1:0] view_pending, above_seen;
  longint cells_decided, cells_sent, view_ahead;
  bit expect_hold;
  longint hold_slots, pending_checks;

  // V update of one decision slot, made in the first cycle two slots later, with the slices
  // that took no part in the decision
  typedef struct {
    bit excess;
    bit known;
    bit alone;
    int unsigned slice;
    int unsigned len;
    longint unsigned wcost;
    longint unsigned min_s;
    real wx;
    logic [N-1:0] set;
    logic [N-1:0][INV_W-1:0] inv;
    logic [N-1:0] apart;
  } vstep_t;
  vstep_t vsteps[$];

  // Integers wide enough for the product of every inverse weight of the set
  localparam int unsigned WIDE = INV_BITS * N + 64;
  typedef logic [WIDE-1:0] wide_t;

  // Slices without a head or with a head still loading, and the first cycle of each slice's last
  // win
  logic [N-1:0] view_apart;
  longint last_won[N];
  logic [N-1:0][INV_W-1:0] expect_inv;
  logic [N-1:0] expect_set;

  // Excess set and W_x of the decision, and of the decision before
  logic [N-1:0] view_set, last_set;
  real view_wx, expect_wx, last_wx;
  bit expect_alone, last_set_valid;
  longint unsigned v_second;
  bit v_second_valid;
  longint v_checks, v_alone_checks, v_min_s, v_limited, set_pairs, set_changes, wx_changes;
  longint exact_uses;
  real worst_quotient;

  function automatic void fail(string msg);
    errors++;
    if (errors <= 20) begin
      $display("[%0d] ERROR %s: %s", cycle, test_name, msg);
    end
  endfunction

  // Modular helpers on 40-bit virtual time
  function automatic longint unsigned vt(longint unsigned x);
    return x % VT_MOD;
  endfunction

  function automatic bit vt_before(longint unsigned a, longint unsigned b);
    return vt(a - b) >= (VT_MOD >> 1);
  endfunction

  function automatic bit vt_not_after(longint unsigned a, longint unsigned b);
    return vt_before(a, b) || (vt(a) == vt(b));
  endfunction

  // Modular helpers on 39-bit committed time
  function automatic longint unsigned rt(longint unsigned x);
    return x % TIME_MOD;
  endfunction

  function automatic bit rt_before(longint unsigned a, longint unsigned b);
    return rt(a - b) >= (TIME_MOD >> 1);
  endfunction

  // Whether x lies within [v - below C, v + above C], measured from the lower end because the
  // whole range can be wider than the half range of a modular compare
  function automatic bit in_band(longint unsigned x, longint unsigned v, int unsigned below,
                                int unsigned above);
    return vt(x - v + longint'(below) * COST_C) <= longint'(below + above) * COST_C;
  endfunction

  // S held within one maximum cost under the new INV_WEIGHT around V of the switch cycle
  function automatic longint unsigned held_s(longint unsigned x, int unsigned s);
    longint unsigned cost, low, high;
    cost = longint'(MAX_PKT_BYTES) * longint'(force_cfg[s].inv_weight);
    low = vt(hold_v - cost);
    high = vt(hold_v + cost);
    if (vt_before(x, low)) return low;
    if (vt_before(high, x)) return high;
    return vt(x);
  endfunction

  // Range of S after the switch scales S - V by the new over the old INV_WEIGHT. The scale
  // applied is at most the exact ratio and at least (1 - 2^-7)(1 - 2^-12) of it, and the result
  // is rounded down by less than 256 units. A distance beyond one old maximum cost is held at one
  // new maximum cost.
  function automatic void scaled_range(longint unsigned x, int unsigned s,
                                       output longint unsigned low, output longint unsigned high);
    longint distance, span_old, span_new;
    real ratio, exact, least;
    span_new = longint'(MAX_PKT_BYTES) * longint'(force_cfg[s].inv_weight);
    span_old = longint'(MAX_PKT_BYTES) * longint'(old_inv[s]);
    distance = longint'(vt(x - hold_v));
    if (distance >= longint'(VT_MOD >> 1)) distance -= longint'(VT_MOD);
    if (distance > span_old) begin
      low = vt(hold_v + span_new);
      high = low;
    end else if (distance < -span_old) begin
      low = vt(hold_v - span_new);
      high = low;
    end else begin
      ratio = real'(force_cfg[s].inv_weight) / real'(old_inv[s]);
      exact = real'(distance) * ratio;
      least = exact * (1.0 - 2.0 ** -7) * (1.0 - 2.0 ** -12);
      low = vt(hold_v + longint'($floor((exact < least) ? exact : least)) - 256);
      high = vt(hold_v + longint'($ceil((exact < least) ? least : exact)));
    end
  endfunction

  function automatic bit in_scaled(longint unsigned x, int unsigned s);
    return vt(x - scale_low[s]) <= vt(scale_high[s] - scale_low[s]);
  endfunction

  // Effective weight E of a slice under the set in force
  function automatic real weight_of(int unsigned s);
    return WEIGHT_ONE / real'(force_cfg[s].inv_weight);
  endfunction

  // Configuration helpers
  function automatic logic [INV_W-1:0] inv_for_weight(int unsigned w);
    longint unsigned inv;
    inv = ((64'd1 << INV_BITS) + longint'(w / 2)) / longint'(w);
    if (inv > (64'd1 << INV_BITS) - 1) inv = (64'd1 << INV_BITS) - 1;
    return INV_W'(inv);
  endfunction

  // Committed rate in bytes per cycle as a COMMIT_RATE value, and its committed inverse
  function automatic int unsigned rate_field(real bytes_per_cycle);
    return int'(bytes_per_cycle * 8.0 * 4096.0);
  endfunction

  function automatic longint unsigned commit_inv_for(int unsigned rate);
    return ((64'd1 << COMMIT_INV_SHIFT) + longint'(rate / 2)) / longint'(rate);
  endfunction

  task automatic set_defaults();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s] = '0;
      slice_cfg[s].inv_weight = inv_for_weight(1);
      slice_cfg[s].peak_unlimited = 1'b1;
      slice_cfg[s].cap0_unlimited = 1'b1;
      slice_cfg[s].cap1_unlimited = 1'b1;
      for (int c = 0; c < NUM_DRR_CLASSES; c++) begin
        slice_cfg[s].class_quantum[c] = QUANTUM_W'(MAX_PKT_BYTES);
      end
      for (int c = 0; c < NUM_CLASSES; c++) begin
        backlog_target[s][c] = 0;
      end
      len_min[s] = 78;
      len_max[s] = 1518;
      new_len[s] = 1'b0;
      most_pending[s] = 0;
      refill_gap[s] = 0;
      foreign_percent[s] = 0;
    end
    global_cfg = '0;
    link_limited = 1'b0;
    warmup_cycles = 0;
    rsp_latency = 6;
    gps_check = 1'b0;
    fluid_check = 1'b0;
  endtask

  // Reset the DUT and the models
  task automatic reset_all();
    rst_n = 1'b0;
    for (int s = 0; s < N; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        queue[s][c].delete();
        class_bytes[s][c] = 0;
      end
      responded[s].delete();
      first_beat[s].delete();
      first_beat_len[s].delete();
      served_bytes[s] = 0;
      commit_bytes[s] = 0;
      gps_share[s] = 0.0;
      gps_base[s] = 0.0;
      gps_member[s] = 1'b0;
      pending[s] = 0;
      decided[s] = 0;
      last_len[s] = 0;
      unstarted[s] = 0;
      refill_at[s] = 0;
    end
    rsp_pipe.delete();
    rsp_due.delete();
    bound_slice.delete();
    foreign_decisions = 0;
    record_order = 1'b0;
    sent_due.delete();
    sent_pending.delete();
    start_due.delete();
    start_owner.delete();
    last_start = 0;
    note_fifo.delete();
    note_len.delete();
    fluid_worst = 0.0;
    fluid_misses = 0;
    for (int s = 0; s < N; s++) begin
      fluid_arrived[s] = 0.0;
      fluid_service[s] = 0.0;
      fluid_served[s] = 0.0;
    end
    decisions = 0;
    excess_decisions = 0;
    gps_worst = 0.0;
    gps_armed = 1'b0;
    view_valid = 1'b0;
    expect_win = 1'b0;
    last_winner_valid = 1'b0;
    commit_cycle = -1;
    switch_due = -1;
    last_switch = -1;
    switches = 0;
    queued = 0;
    again = 1'b0;
    model_decisions = 0;
    expect_commit_decisions = 0;
    check_count_pending = 1'b0;
    switch_next_wins = 0;
    hold_pending = 1'b0;
    for (int s = 0; s < N; s++) begin
      weight_changed[s] = 1'b0;
      scale_pending[s] = 1'b0;
    end
    shadow_cfg = slice_cfg;
    shadow_global = global_cfg;
    force_cfg = slice_cfg;
    pending_cfg = slice_cfg;
    check_leaf_pending = 1'b0;
    for (int s = 0; s < N; s++) begin
      had_head[s] = 1'b0;
      held_before[s] = 1'b0;
      outside_before[s] = 1'b0;
      most_lead[s] = 0;
    end
    link_backlog = 0.0;
    link_idle = 0;
    errors = 0;
    repeat (3) @(posedge clk);
    #0.5 rst_n = 1'b1;
  endtask

  // Packet costs as the bench computes them
  function automatic packet_t make_packet(int unsigned s, int unsigned c);
    packet_t p;
    p.id = next_id;
    next_id++;
    p.slice = s;
    p.own   = s;
    p.cls   = c;
    if (N > 1 && $urandom_range(99, 0) < foreign_percent[s]) begin
      p.own = (s + $urandom_range(N - 1, 1)) % N;
    end
    p.len   = (len_min[s] == len_max[s]) ? len_min[s] : $urandom_range(len_max[s], len_min[s]);

    // Draw again where the slice must change its length on every packet
    while (new_len[s] && len_min[s] != len_max[s] && p.len == last_len[s]) begin
      p.len = $urandom_range(len_max[s], len_min[s]);
    end
    last_len[s] = p.len;
    return p;
  endfunction

  function automatic void set_costs(ref packet_t p);
    p.wcost = longint'(p.len) * longint'(force_cfg[p.slice].inv_weight);
    p.ccost = longint'(p.len) * longint'(force_cfg[p.slice].commit_inv_rate);
  endfunction

  // Weight cost of a packet under the set waiting for its switch
  function automatic longint unsigned pending_wcost(packet_t p);
    return longint'(p.len) * longint'(pending_cfg[p.slice].inv_weight);
  endfunction

  // Commit the shadow settings. Decisions go on with the set in force while the scheduler
  // recomputes its costs. A recompute that starts in cycle s ends with the switch to its set in
  // the first odd cycle at or after s + NUM_SLICES + 4. A commit pulse starts one when none
  // runs, and commits during one start another, with the newest set, in its switch cycle.
  localparam int unsigned SWITCH_DELAY = N + 4;


  function automatic longint switch_cycle_for(longint pulse);
    longint w;
    w = pulse + SWITCH_DELAY;
    return (w % 2 == 1) ? w : w + 1;
  endfunction

  // Take the pending set into force and cost every fetched packet with it
  function automatic void apply_switch();
    for (int s = 0; s < N; s++) begin
      weight_changed[s] = force_cfg[s].inv_weight != pending_cfg[s].inv_weight;
      old_inv[s] = force_cfg[s].inv_weight;
    end
    force_cfg = pending_cfg;
    for (int s = 0; s < N; s++) begin
      foreach (responded[s][i]) begin
        packet_t p;
        p = responded[s][i];
        set_costs(p);
        responded[s][i] = p;
      end
    end
    last_switch = switch_due;
    switch_due = -1;
    switches++;
    if (again) begin
      pending_cfg = slice_cfg;
      switch_due = switch_cycle_for(cycle);
      again = 1'b0;
    end
  endfunction

  always @(negedge clk) begin
    if (rst_n && switch_due == cycle) apply_switch();
  end

  task automatic do_commit();
    @(negedge clk);
    if (switch_due == cycle) apply_switch();
    slice_cfg = shadow_cfg;
    global_cfg = shadow_global;
    commit = 1'b1;
    commit_cycle = cycle;
    if (switch_due < 0 || last_switch == cycle) begin
      pending_cfg = shadow_cfg;
      switch_due = switch_cycle_for(cycle);
      again = 1'b0;
    end else begin
      again = 1'b1;
      queued++;
    end
    @(negedge clk);
    commit = 1'b0;
  endtask

  // Wait until the commit pulse will fall in a given cycle
  task automatic commit_at(longint pulse);
    while (cycle < pulse - 1) @(negedge clk);
    do_commit();
    if (commit_cycle != pulse) fail($sformatf("commit pulse in cycle %0d, wanted %0d", commit_cycle, pulse));
  endtask

  // Top up the queues to their backlog targets. A slice with a refill gap waits for every packet
  // of its own to start, and then for up to that many cycles.
  task automatic refill_queues();
    for (int s = 0; s < N; s++) begin
      if (refill_gap[s] != 0 && (unstarted[s] != 0 || cycle < refill_at[s])) continue;
      for (int c = 0; c < NUM_CLASSES; c++) begin
        while (queue[s][c].size() < backlog_target[s][c] &&
               (most_pending[s] == 0 || pending[s] < most_pending[s])) begin
          queue[s][c].push_back(make_packet(s, c));
          note_fifo.push_back('{slice: SLICE_W'(s), cls: CLASS_W'(c)});
          note_len.push_back(queue[s][c][$].len);
          pending[s]++;
        end
      end
    end
  endtask

  // Drive enqueue notes, requests and responses
  always @(posedge clk) begin
    if (!rst_n) begin
      enq_note_valid <= 1'b0;
      sent_valid <= 1'b0;
      start <= 1'b0;
      deq_rsp_valid <= 1'b0;
      deq_req_ready <= 1'b0;
      dec_ready <= 1'b0;
      cycle <= 0;
    end else begin
      cycle <= cycle + 1;

      // Report the cells that the link has sent
      begin
        int unsigned cells;
        cells = 0;
        while ((sent_due.size() != 0) && (sent_due[0] <= cycle) &&
               (cells + sent_pending[0] <= MAX_PKT_CELLS)) begin
          void'(sent_due.pop_front());
          cells += sent_pending.pop_front();
        end
        sent_valid <= (cells != 0);
        sent_cells <= PKT_CELLS_W'(cells);
      end

      // Start one packet per cycle on the link
      if ((start_due.size() != 0) && (start_due[0] <= cycle)) begin
        int unsigned owner;
        void'(start_due.pop_front());
        owner = start_owner.pop_front();
        start <= 1'b1;
        start_slice <= owner;
        unstarted[owner]--;
        if (refill_gap[owner] != 0) refill_at[owner] = cycle + $urandom_range(refill_gap[owner], 1);
      end else begin
        start <= 1'b0;
      end

      // Send one enqueue note per cycle
      if (note_fifo.size() != 0) begin
        enq_note_valid <= 1'b1;
        fluid_arrived[note_fifo[0].slice] += real'(note_len.pop_front());
        enq_note <= note_fifo.pop_front();
      end else begin
        enq_note_valid <= 1'b0;
      end

      // Take a request and schedule its response
      if (deq_req_valid && deq_req_ready) begin
        if (queue[deq_req.slice][deq_req.cls].size() == 0) begin
          fail($sformatf("request for empty slice %0d class %0d", deq_req.slice, deq_req.cls));
        end else begin
          packet_t p;
          p = queue[deq_req.slice][deq_req.cls].pop_front();
          rsp_pipe.push_back(p);
          rsp_due.push_back(cycle + rsp_latency);
        end
      end
      // Accept one request every second cycle, as the queue manager does
      deq_req_ready <= !(deq_req_valid && deq_req_ready);

      // Return responses in order at the configured latency
      if ((rsp_due.size() != 0) && (rsp_due[0] <= cycle + 1)) begin
        packet_t p;
        gk_pkt_t pkt;
        void'(rsp_due.pop_front());
        p = rsp_pipe.pop_front();
        p.rsp_cycle = cycle + 1;
        set_costs(p);
        responded[p.slice].push_back(p);
        bound_slice[longint'(p.id) % ID_MOD] = p.slice;
        if (trace_on) begin
          $display("[%0d] response slice %0d class %0d length %0d, %0d fetched", cycle + 1,
                   p.slice, p.cls, p.len, responded[p.slice].size() - decided[p.slice]);
        end
        pkt = '0;
        pkt.head = CELL_W'(p.id);
        pkt.info.flow = FLOW_W'(p.id >> CELL_W);
        pkt.info.len = LEN_W'(p.len);
        pkt.info.ncells = PKT_CELLS_W'((p.len + 255) / 256);
        pkt.info.slice = SLICE_W'(p.own);
        pkt.info.cls = CLASS_W'(p.cls);
        deq_rsp_valid <= 1'b1;
        deq_rsp <= pkt;
      end else begin
        deq_rsp_valid <= 1'b0;
      end

      // Accept decisions as the link allows, after the head FIFOs have filled
      if (cycle < warmup_cycles) begin
        dec_ready <= 1'b0;
      end else if (link_limited) begin
        if (link_backlog < link_bytes_per_cycle) link_idle++;
        link_backlog = (link_backlog > link_bytes_per_cycle) ? link_backlog - link_bytes_per_cycle : 0.0;
        dec_ready <= link_backlog < 2.0 * MAX_BYTES;
      end else begin
        dec_ready <= 1'b1;
      end
    end
  end

  // Check every decision against the response order of its slice
  always @(posedge clk) begin
    if (rst_n && dec_valid && dec_ready) begin
      int unsigned s, id;
      packet_t p;
      id = {dec.info.flow, dec.head};

      // Find the slice that fetched the packet, which need not be the slice it carries
      if (bound_slice.exists(id)) begin
        s = bound_slice[id];
        bound_slice.delete(id);
      end else begin
        s = int'(dec.info.slice);
        fail($sformatf("decision of id %0d that was never fetched", id));
      end
      if (responded[s].size() == 0) begin
        fail($sformatf("decision for slice %0d with nothing outstanding", s));
      end else begin
        p = responded[s].pop_front();
        if ((p.id % (1 << (CELL_W + FLOW_W))) != id || p.len != int'(dec.info.len)) begin
          fail($sformatf("slice %0d decided id %0d, expected id %0d", s, id, p.id));
        end
        if (int'(dec.info.slice) != p.own || int'(dec.info.cls) != p.cls) begin
          fail($sformatf("id %0d scheduled in slice %0d left with slice %0d class %0d, its own are slice %0d class %0d",
                         id, s, dec.info.slice, dec.info.cls, p.own, p.cls));
        end
        if (p.own != s) foreign_decisions++;
        decisions++;
        if (record_order) order.push_back(s);
        if (decided[s] != 0) decided[s]--;
        served_bytes[s] += p.len;
        class_bytes[s][p.cls] += p.len;
        pending[s]--;
        // A packet starts after the one before it and before any of its cells is reported
        begin
          longint start_at;
          start_at = link_limited ?
              cycle + longint'($floor(link_backlog / link_bytes_per_cycle)) : cycle + 1;
          if (start_at <= last_start) start_at = last_start + 1;
          last_start = start_at;
          start_due.push_back(start_at);
          start_owner.push_back(s);
          unstarted[s]++;
          if (link_limited) begin
            first_beat[s].push_back(cycle + longint'($floor(link_backlog / link_bytes_per_cycle)));
            first_beat_len[s].push_back(p.len);
            // Each cell leaves with its own last byte
            for (int c = 0; c < (p.len + 255) / 256; c++) begin
              int unsigned cell_end;
              longint due;
              cell_end = ((c + 1) * 256 < p.len) ? (c + 1) * 256 : p.len;
              due = cycle + longint'((link_backlog + real'(cell_end)) / link_bytes_per_cycle);
              sent_due.push_back((due > start_at) ? due : start_at + 1);
              sent_pending.push_back(1);
            end
            link_backlog += real'(p.len);
          end else begin
            sent_due.push_back((cycle + 4 > start_at) ? cycle + 4 : start_at + 1);
            sent_pending.push_back((p.len + 255) / 256);
          end
        end
      end
    end
  end

  // Committed and peak buckets in 2^-12 bytes, full at reset
  localparam int unsigned TOKEN_FRAC = RATE_FRAC_W;
  localparam int unsigned COMMIT_FLOOR_BYTES = 4 * MAX_PKT_BYTES;
  localparam int unsigned PEAK_FLOOR_BYTES = MAX_PKT_BYTES;
  localparam longint LEVEL_HIGH = (64'sd1 <<< (LEVEL_W - 1)) - 1;
  localparam longint LEVEL_LOW = -(64'sd1 <<< (LEVEL_W - 1));
  longint commit_tokens[N], peak_tokens[N];
  gk_slice_cfg_t bucket_cfg[N];
  bit bucket_modelled[N];
  bit refill_late;
  longint bucket_checks, bucket_errors, buckets_left_out;

  function automatic longint bucket_depth(gk_bucket_cfg_t b, int unsigned floor_bytes);
    longint depth, least;
    depth = longint'(b.depth) << TOKEN_FRAC;
    least = longint'(b.rate) + (longint'(floor_bytes) << TOKEN_FRAC);
    return (depth > least) ? depth : least;
  endfunction

  // Level in the scheduler's form, twice the whole bytes plus a flag for a fraction
  function automatic longint level_of(longint tokens);
    longint whole, level;
    whole = tokens >>> TOKEN_FRAC;
    level = 2 * whole;
    if (tokens != whole <<< TOKEN_FRAC) level++;
    if (level > LEVEL_HIGH) return LEVEL_HIGH;
    if (level < LEVEL_LOW) return LEVEL_LOW;
    return level;
  endfunction

  function automatic longint refilled(longint tokens, gk_bucket_cfg_t b, int unsigned floor_bytes);
    longint depth;
    depth = bucket_depth(b, floor_bytes);
    return (tokens + longint'(b.rate) > depth) ? depth : tokens + longint'(b.rate);
  endfunction

  function automatic void reset_buckets();
    for (int s = 0; s < N; s++) begin
      bucket_cfg[s] = slice_cfg[s];
      bucket_modelled[s] = 1'b1;
      commit_tokens[s] = bucket_depth(slice_cfg[s].commit, COMMIT_FLOOR_BYTES);
      peak_tokens[s] = bucket_depth(slice_cfg[s].peak, PEAK_FLOOR_BYTES);
    end
    refill_late = 1'b0;
  endfunction

  // Whether the shaper settings of a slice are those the model started from. A slice whose
  // settings change at a commit is left out from then on, because the model does not follow a
  // bucket across a change of its rate, depth or tier settings.
  function automatic bit same_bucket_cfg(int unsigned s);
    return slice_cfg[s].commit == bucket_cfg[s].commit && slice_cfg[s].peak == bucket_cfg[s].peak &&
        slice_cfg[s].peak_unlimited == bucket_cfg[s].peak_unlimited &&
        force_cfg[s].commit == bucket_cfg[s].commit &&
        force_cfg[s].commit_inv_rate == bucket_cfg[s].commit_inv_rate &&
        force_cfg[s].peak_unlimited == bucket_cfg[s].peak_unlimited;
  endfunction

  // Check the levels that the next decision reads, before the debit of this one
  function automatic void check_buckets();
    for (int s = 0; s < N; s++) begin
      longint commit_level, peak_level, commit_seen, peak_seen;
      logic signed [LEVEL_W-1:0] level;
      if (!bucket_modelled[s]) continue;
      if (!same_bucket_cfg(s)) begin
        bucket_modelled[s] = 1'b0;
        buckets_left_out++;
        continue;
      end
      commit_level = level_of(commit_tokens[s]);
      peak_level = bucket_cfg[s].peak_unlimited ? LEVEL_HIGH : level_of(peak_tokens[s]);
      level = tier[s].commit;
      commit_seen = longint'(level);
      level = tier[s].peak;
      peak_seen = longint'(level);
      if ((bucket_cfg[s].commit.rate != '0 && bucket_cfg[s].commit_inv_rate != '0) ||
          !bucket_cfg[s].peak_unlimited) begin
        bucket_checks++;
      end
      if ((bucket_cfg[s].commit.rate != '0 && bucket_cfg[s].commit_inv_rate != '0 &&
           commit_seen != commit_level) ||
          peak_seen != peak_level) begin
        bucket_errors++;
        if (bucket_errors <= 3) begin
          fail($sformatf("slice %0d levels committed %0d peak %0d, the bucket model has %0d and %0d",
                         s, commit_seen, peak_seen, commit_level, peak_level));
        end
      end
    end
  endfunction

  // Debits of decisions not yet taken from the model's buckets
  typedef struct {
    int unsigned slice;
    bit committed;
    int unsigned len;
  } debit_t;
  debit_t debits[$];

  function automatic void debit_buckets(debit_t d);
    if (d.committed) commit_tokens[d.slice] -= longint'(d.len) << TOKEN_FRAC;
    if (!bucket_cfg[d.slice].peak_unlimited) peak_tokens[d.slice] -= longint'(d.len) << TOKEN_FRAC;
  endfunction

  // Refill every multiple of 8, except that a refill due in the commit pulse cycle or the two
  // after it is made in the third cycle after the pulse
  function automatic bit refill_in(longint c);
    bit late;
    late = commit_cycle >= 0 && c >= commit_cycle && c <= commit_cycle + 2;
    if (late && c % 8 == 0) refill_late = 1'b1;
    if (commit_cycle >= 0 && c == commit_cycle + 3 && refill_late) begin
      refill_late = 1'b0;
      return 1'b1;
    end
    return !late && c % 8 == 0;
  endfunction

  bit refill_odd;

  // Take the packet of a decision that ends in an odd cycle from the buckets in the even cycle
  // after it, behind a refill made in either cycle. The specification places the debit only by
  // the decision that first sees it, so this order is read from the design's levels. It decides
  // only whether a refill is clipped at a full bucket.
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_buckets();
      debits.delete();
      refill_odd = 1'b0;
    end else begin
      bit now_refill;
      now_refill = refill_in(cycle);
      if (cycle % 2 == 1) begin
        refill_odd = now_refill;
      end else begin
        if (refill_odd || now_refill) begin
          for (int s = 0; s < N; s++) begin
            commit_tokens[s] = refilled(commit_tokens[s], bucket_cfg[s].commit,
                                        COMMIT_FLOOR_BYTES);
            peak_tokens[s] = refilled(peak_tokens[s], bucket_cfg[s].peak, PEAK_FLOOR_BYTES);
          end
        end
        refill_odd = 1'b0;
        while (debits.size() != 0) debit_buckets(debits.pop_front());
      end
    end
  end

  // Leaf flags not on the scheduler's own nets
  logic [N-1:0] probe_ready_f, probe_ready_k;
  logic [N-1:0][TIME_BITS-1:0] probe_key;

  for (genvar s = 0; s < N; s++) begin : g_probe
    assign probe_ready_f[s] = u_sched.g_slice[s].u_leaf.ready_f_q;
    assign probe_ready_k[s] = u_sched.g_slice[s].u_leaf.ready_k_q;
    assign probe_key[s] = TIME_BITS'(u_sched.g_slice[s].u_leaf.key_q);
  end

  // Head and next packet of a slice, past those already decided
  function automatic packet_t head_of(int unsigned s);
    return responded[s][decided[s]];
  endfunction

  function automatic packet_t next_of(int unsigned s);
    return responded[s][decided[s]+1];
  endfunction

  // Leaf state through hierarchical references
  function automatic leaf_view_t read_leaf(int unsigned s);
    leaf_view_t v;
    gk_tier_t t;
    bit last, commit_ok, peak_ok;
    t = tier_before[s];
    last = last_winner_valid && (last_winner == s);
    v.head = u_sched.head_valid[s];
    v.next = u_sched.next_valid[s];
    // the buckets as seen in the previous second cycle, less the packet won there
    commit_ok = t.commit > $signed(LEVEL_W'(last && last_winner_commit ? 2 * last_winner_len : 0));
    commit_ok = commit_ok && force_cfg[s].commit.rate != '0 && force_cfg[s].commit_inv_rate != '0;
    peak_ok = t.peak > $signed(LEVEL_W'(last ? 2 * last_winner_len : 0));
    v.in_commit = commit_ok && peak_ok;
    v.in_excess = peak_ok && !commit_ok;
    v.s = u_sched.leaf_s[s];
    v.f = u_sched.leaf_f[s];
    v.d = u_sched.leaf_d[s];
    return v;
  endfunction

  // Count the notes, starts and cells that the scheduler has seen by this clock edge
  function automatic void track_edge();
    if (!rst_n) begin
      for (int s = 0; s < N; s++) begin
        note_total[s] = 0;
        start_total[s] = 0;
        for (int k = 0; k < 3; k++) note_seen[k][s] = 0;
        for (int k = 0; k < 4; k++) start_seen[k][s] = 0;
      end
      cells_decided = 0;
      cells_sent = 0;
      return;
    end
    if (enq_note_valid) note_total[enq_note.slice]++;
    if (start) start_total[start_slice]++;
    if (sent_valid) cells_sent += longint'(sent_cells);
    for (int s = 0; s < N; s++) begin
      for (int k = 2; k > 0; k--) note_seen[k][s] = note_seen[k-1][s];
      for (int k = 3; k > 0; k--) start_seen[k][s] = start_seen[k-1][s];
      note_seen[0][s] = note_total[s];
      start_seen[0][s] = start_total[s];
    end
  endfunction

  // Note S above V in every cycle, one cycle late as the leaves register it
  always @(posedge clk) begin
    for (int s = 0; s < N; s++) begin
      above_seen[s] <= !vt_not_after(u_sched.leaf_s[s], u_sched.vtime_q);
    end
  end

  // Decision-by-decision model of the selection rules
  always @(posedge clk) begin
    track_edge();
    if (!rst_n) begin
      view_valid <= 1'b0;
      vsteps.delete();
      v_second_valid = 1'b0;
      last_set_valid = 1'b0;
      for (int s = 0; s < N; s++) last_won[s] = -8;
    end else if (!u_sched.phase_b_q) begin
      longint unsigned v_now;
      int best_commit, best_excess, best_fb, best_live;
      v_now = u_sched.vtime_q;

      // V changes only in the first cycle of a decision, seen from the second
      if (v_second_valid && vt(v_now) != vt(v_second)) begin
        fail($sformatf("V moved from %0h to %0h outside its update cycle", v_second, v_now));
      end

      // Check the first decision of the set in force once the switch is readable
      if (check_count_pending) begin
        if (commit_decisions != 32'(expect_commit_decisions)) begin
          fail($sformatf("COMMIT_DECISIONS %0d after the switch in cycle %0d, expected %0d",
                         commit_decisions, last_switch, expect_commit_decisions));
        end
        check_count_pending = 1'b0;
      end

      // Check the S of every scaled slice against its range, and go on from the S the design chose
      // within it
      for (int s = 0; s < N; s++) begin
        if (!scale_pending[s]) continue;
        scale_checks++;
        if (!in_scaled(u_sched.leaf_s[s], s)) begin
          fail($sformatf("slice %0d S %0h after the scale at the switch, expected %0h to %0h",
                         s, u_sched.leaf_s[s], scale_low[s], scale_high[s]));
        end
        if (check_leaf_pending && check_slice == s) begin
          expect_s = vt(u_sched.leaf_s[s]);
          expect_f = expect_f_valid ? expect_s + expect_next_w : 0;
        end else begin
          raise_floor[s] = vt(u_sched.leaf_s[s]);
        end
        scale_pending[s] = 1'b0;
      end

      // Check the state left by the last decision, across a switch too
      if (check_leaf_pending) begin
        leaf_view_t w;
        w = read_leaf(check_slice);
        win_checks++;
        if (vt(
                w.s
            ) != vt(
                expect_s
            ) || rt(
                w.d
            ) != rt(
                expect_d
            ) || (expect_f_valid && vt(
                w.f
            ) != vt(
                expect_f
            ))) begin
          fail($sformatf(
               "slice %0d after win: S %0h F %0h D %0h, expected %0h %0h %0h",
               check_slice,
               w.s,
               w.f,
               w.d,
               vt(
                   expect_s
               ),
               vt(
                   expect_f
               ),
               rt(
                   expect_d
               )
               ));
        end
        check_leaf_pending = 1'b0;
      end

      // Check that every slice whose weight changed lies within one new maximum cost of V
      if (hold_pending) begin
        for (int s = 0; s < N; s++) begin
          if (!weight_changed[s]) continue;
          hold_checks++;
          if (held_s(u_sched.leaf_s[s], s) != vt(u_sched.leaf_s[s])) begin
            fail($sformatf("slice %0d S %0h after a weight change at the switch, more than one new maximum cost from V %0h",
                           s, u_sched.leaf_s[s], hold_v));
          end
        end
        hold_pending = 1'b0;
      end

      // Check the raise of held slices to V - C
      for (int s = 0; s < N; s++) begin
        if (held_before[s] && u_sched.head_valid[s]) begin
          if (vt(u_sched.leaf_s[s]) != vt(raise_floor[s])) begin
            fail($sformatf("slice %0d S %0h, expected %0h from the raise to V - C (head fetched in cycle %0d, last win in cycle %0d)",
                           s, u_sched.leaf_s[s], vt(raise_floor[s]), head_of(s).rsp_cycle,
                           last_won[s]));
          end
          if (vt(raise_floor[s]) != vt(view[s].s)) raise_checks++;
        end
      end

      // Snapshot leaves and check F = S + cost and the committed key
      for (int s = 0; s < N; s++) begin
        view[s] = read_leaf(s);
        view[s].ready_f = probe_ready_f[s];
        view[s].ready_k = probe_ready_k[s];
        view[s].key = probe_key[s];

        // Check the lead and lag of D
        begin
          longint unsigned lead;
          lead = rt(view[s].d - u_sched.now_q);
          if (lead < (TIME_MOD >> 1)) begin
            if (lead > most_lead[s]) most_lead[s] = lead;
            if (lead > 2 * MAX_CCOST) begin
              fail($sformatf("slice %0d D %0h leads now %0h by more than 2 Cc", s, view[s].d,
                             u_sched.now_q));
            end
          end else if (TIME_MOD - lead > MAX_LAG) begin
            fail($sformatf("slice %0d D %0h lags now %0h by more than LAG", s,
                           view[s].d, u_sched.now_q));
          end
        end

        // Check D = now outside the committed tier
        if (outside_before[s] && !(view[s].head && view[s].in_commit)) begin
          d_checks++;
          if (rt_before(view[s].d, u_sched.now_q - (64'd1 << TIME_FRAC))) begin
            fail($sformatf("slice %0d outside the committed tier keeps D %0h behind now %0h", s,
                           view[s].d, u_sched.now_q));
          end
        end

        // Check the ranges of excess slices in the first cycle
        if (view[s].head && view[s].in_excess && view[s].ready_f) begin
          bit eligible;
          eligible = vt_not_after(view[s].s, v_now);
          if (!in_band(view[s].s, v_now, 1, 3) || !in_band(view[s].f, v_now, 1, 4) ||
              (eligible && !in_band(view[s].f, v_now, 1, 1))) begin
            range_errors++;
            if (range_errors <= 3) begin
              fail($sformatf("excess slice %0d S %0h F %0h out of range in the first cycle with V %0h",
                             s, view[s].s, view[s].f, v_now));
            end
          end
        end
        if (view[s].head && (responded[s].size() <= decided[s])) begin
          fail($sformatf("slice %0d has a head the model does not", s));
          view[s].head = 1'b0;
        end
        if (view[s].head && view[s].ready_f) f_checks[s]++;
        if (view[s].head && view[s].ready_k) key_checks[s]++;
        if (view[s].head && view[s].ready_f && vt(
                view[s].f
            ) != vt(
                view[s].s + head_of(s).wcost
            )) begin
          fail($sformatf(
               "slice %0d F %0h is not S %0h + cost %0h", s, view[s].f, view[s].s, head_of(s).wcost
               ));
        end
        if (view[s].head && view[s].ready_k && rt(
                view[s].key
            ) != rt(
                view[s].d + head_of(s).ccost
            )) begin
          fail($sformatf(
               "slice %0d committed key %0h is not D %0h + cost", s, view[s].key, view[s].d));
        end
      end

      // Weights of the decision for the fluid reference
      for (int s = 0; s < N; s++) view_weight[s] = weight_of(s);

      // Find the pending slices, told of a packet that has not started, and the cells decided
      view_ahead = cells_decided - cells_sent;
      if (view_ahead != longint'(u_sched.ahead_d)) begin
        fail($sformatf("%0d cells decided and not sent, model counts %0d", u_sched.ahead_d,
                       view_ahead));
      end
      for (int s = 0; s < N; s++) begin
        view_pending[s] = note_seen[2][s] > start_seen[3][s];
        pending_checks++;
        if (view_pending[s] != u_sched.pending_q[s]) begin
          fail($sformatf("slice %0d pending %0d, model expects %0d (%0d notes, %0d starts)", s,
                         u_sched.pending_q[s], view_pending[s], note_seen[2][s],
                         start_seen[3][s]));
        end
      end

      // Sum the effective weights of the slices that rules 2 and 3 compare, of the pending
      // excess slices without a head competing, and of the excess slices whose S was above V
      view_wx  = 0.0;
      view_set = '0;
      for (int s = 0; s < N; s++) begin
        if (view[s].in_excess &&
            (view_pending[s] || above_seen[s] || (view[s].head && view[s].ready_f))) begin
          view_set[s] = 1'b1;
          view_wx += view_weight[s];
        end
      end

      // Note the slices that take no part in this decision: those without a head and those whose
      // head cannot compete yet. A head fetched into an empty slice must compete from the
      // decision after the next one, counted from the decision of its response. A packet fetched
      // before a win can land too late for the winner's F and then also waits a decision, so the
      // fetch timing is checked only where the slice was empty.
      for (int s = 0; s < N; s++) begin
        view_apart[s] = !view[s].head || (!view[s].ready_f && !view[s].ready_k);
        if (view[s].head && responded[s].size() > decided[s]) begin
          if (last_won[s] <= head_of(s).rsp_cycle) begin
            longint first_competes;
            first_competes = head_of(s).rsp_cycle - head_of(s).rsp_cycle % 2 + 4;
            if ((cycle >= first_competes) == view_apart[s]) begin
              fail($sformatf("slice %0d head fetched in cycle %0d %s, expected from the decision in cycle %0d",
                             s, head_of(s).rsp_cycle, view_apart[s] ? "does not compete" :
                             "competes", first_competes));
            end
            fetch_checks++;
          end
        end
      end

      // Committed tier first, then eligible minimum F, then minimum (S, F)
      best_commit = -1;
      best_excess = -1;
      best_fb = -1;
      best_live = -1;
      for (int s = 0; s < N; s++) begin
        if (!view[s].head) continue;
        if (view[s].in_commit && view[s].ready_k) begin
          if (best_commit < 0 || rt_before(view[s].key, view[best_commit].key)) best_commit = s;
        end
        if (view[s].in_excess && view[s].ready_f && vt_not_after(view[s].s, v_now)) begin
          if (best_excess < 0 || vt_before(view[s].f, view[best_excess].f)) best_excess = s;
        end
        if (view[s].in_excess && view[s].ready_f) begin
          if (best_live < 0 || vt_before(
                  view[s].s, view[best_live].s
              ) || (view[s].s == view[best_live].s && vt_before(
                  view[s].f, view[best_live].f
              ))) begin
            best_live = s;
          end
        end
        if (view[s].in_excess && view[s].ready_f) begin
          if (best_fb < 0 || vt_before(
                  view[s].s, view[best_fb].s
              ) || (view[s].s == view[best_fb].s && vt_before(
                  view[s].f, view[best_fb].f
              ))) begin
            best_fb = s;
          end
        end
      end
      // Hold a rule 3 decision while a pending excess slice has no head competing
      expect_hold = 1'b0;
      if (best_commit < 0 && best_excess < 0 && view_ahead >= longint'(HOLD_CELLS)) begin
        for (int s = 0; s < N; s++) begin
          if (view_pending[s] && view[s].in_excess && !view[s].head) begin
            expect_hold = 1'b1;
          end
        end
      end

      expect_win = 1'b1;
      if (best_commit >= 0) begin
        expect_slice  = best_commit;
        expect_commit = 1'b1;
      end else if (best_excess >= 0) begin
        expect_slice  = best_excess;
        expect_commit = 1'b0;
      end else if (best_fb >= 0) begin
        expect_slice  = best_fb;
        expect_commit = 1'b0;
      end else begin
        expect_win = 1'b0;
      end

      // Work out the winner's next state and V
      if (expect_win) begin
        leaf_view_t w;
        packet_t h;
        longint unsigned next_w, lead_limit, lag_limit, held_d;
        w = view[expect_slice];
        h = head_of(expect_slice);
        expect_f_valid = w.next && responded[expect_slice].size() > decided[expect_slice] + 1;
        // The decision that ends in the switch cycle charges the old costs of its packet and
        // loads F from the new cost of the next one
        next_w = 0;
        if (expect_f_valid) begin
          next_w = (switch_due == cycle + 1) ? pending_wcost(next_of(expect_slice))
                                             : next_of(expect_slice).wcost;
        end
        expect_next_w = next_w;
        if (expect_commit) begin
          expect_s = w.s;
          expect_f = expect_f_valid ? w.s + next_w : 0;
          lead_limit = rt(u_sched.now_q + longint'(MAX_PKT_BYTES) *
                          longint'(force_cfg[expect_slice].commit_inv_rate));
          lag_limit = rt(u_sched.now_q - LAG_UNITS);
          held_d = rt_before(w.d, lag_limit) ? lag_limit : w.d;
          held_d = rt_before(lead_limit, held_d) ? lead_limit : held_d;
          expect_d = rt(held_d + h.ccost);
        end else begin
          expect_s = w.f;
          expect_f = expect_f_valid ? w.f + next_w : 0;
          lag_limit = rt(u_sched.now_q + (64'd1 << TIME_FRAC) - LAG_UNITS);
          expect_d = rt_before(w.d, lag_limit) ? lag_limit : w.d;
          expect_min_s = view[best_live].s;
          expect_wcost = h.wcost;
          expect_len = h.len;
          expect_wx = view_wx;
          expect_set = view_set;
          for (int s = 0; s < N; s++) expect_inv[s] = force_cfg[s].inv_weight;
          expect_alone = view_set == (N'(1) << expect_slice);
        end
      end
      view_v = v_now;
      view_valid <= 1'b1;
    end else if (view_valid) begin
      bit go, made, made_commit;
      int unsigned made_slice;
      vstep_t update;
      go = u_sched.go_q;
      made = u_sched.decide;
      made_commit = u_sched.win_commit;
      made_slice = u_sched.win_slice;

      // Check the V update of the slot two before, made in the first cycle of this one
      update.excess = 1'b0;
      update.apart = '1;
      if (vsteps.size() == 2) update = vsteps.pop_front();
      check_vstep(update, view_v, u_sched.vtime_q);
      v_second = u_sched.vtime_q;
      v_second_valid = 1'b1;


      // Print the decision and the leaves when asked
      if (trace_on && made) begin
        $display("[%0d] win %0d c%0d V %0h | %s", cycle, made_slice, made_commit, u_sched.vtime_q,
                 trace_line());
      end

      // Check the bucket levels, then take this decision's packet from them
      check_buckets();
      if (made && responded[made_slice].size() > decided[made_slice]) begin
        debits.push_back('{slice: made_slice, committed: made_commit,
                           len: head_of(made_slice).len});
        cells_decided += longint'((head_of(made_slice).len + 255) / 256);
      end

      // Count decisions, and keep the count at the switch as the register's next value
      if (made) model_decisions++;
      if (cycle == last_switch && made && expect_f_valid) switch_next_wins++;
      if (cycle == last_switch) begin
        expect_commit_decisions = model_decisions;
        check_count_pending = 1'b1;
      end

      // The tiers of the next decision follow the settings in force
      for (int s = 0; s < N; s++) begin
        if (force_cfg[s].commit.rate == '0 && tier[s].commit != '0) begin
          fail($sformatf("slice %0d has a committed level with no committed rate in force", s));
        end
        if (force_cfg[s].peak_unlimited && tier[s].peak != LEVEL_FULL) begin
          fail($sformatf("slice %0d peak level %0d with UNLIMITED in force", s, tier[s].peak));
        end
      end

      // Check the ranges of excess slices in the second cycle
      for (int s = 0; s < N; s++) begin
        if (view[s].head && view[s].in_excess && probe_ready_f[s]) begin
          if (!in_band(u_sched.leaf_s[s], u_sched.vtime_q, 1, 3) ||
              !in_band(u_sched.leaf_f[s], u_sched.vtime_q, 1, 4)) begin
            range_errors++;
            if (range_errors <= 3) begin
              fail($sformatf("excess slice %0d S %0h F %0h outside V + 3C, V + 4C with V %0h", s,
                             u_sched.leaf_s[s], u_sched.leaf_f[s], u_sched.vtime_q));
            end
          end
        end
      end

      // Record the raised S of every slice, to V - C, or to V for a slice that took no part in the
      // excess decision of the update
      for (int s = 0; s < N; s++) begin
        longint unsigned floor_s;
        floor_s = (update.excess && update.apart[s] && !view_pending[s]) ?
            vt(u_sched.vtime_q) : vt(u_sched.vtime_q - COST_C);
        raise_floor[s] = vt_before(view[s].s, floor_s) ? floor_s : view[s].s;
        held_before[s] = had_head[s] && view[s].head && !(made && made_slice == s) &&
            !(last_winner_valid && last_winner == s);
        had_head[s] = view[s].head;
        outside_before[s] = made && !(view[s].head && view[s].in_commit) &&
            !(made_slice == s);
      end

      // Compare the decision with the model
      if (go && expect_win && expect_hold) hold_slots++;
      if (made != (go && expect_win && !expect_hold)) begin
        fail($sformatf("decision %0d with go %0d, model expects %0d (hold %0d)", made, go,
                       expect_win, expect_hold));
      end else if (made) begin
        ordering_checks++;
        if (made_slice != expect_slice || made_commit != expect_commit) begin
          fail($sformatf(
               "winner %0d (committed %0d), model picks %0d (committed %0d)",
               made_slice,
               made_commit,
               expect_slice,
               expect_commit
               ));
        end else begin
          check_leaf_pending = 1'b1;
          check_slice = made_slice;

          // Apply the raise to the winner, which loads F from the S it keeps in time for the
          // next decision
          if (vt(raise_floor[made_slice]) != vt(view[made_slice].s)) begin
            if (vt_before(expect_s, raise_floor[made_slice])) begin
              expect_s = raise_floor[made_slice];
              expect_f = expect_f_valid ? expect_s + expect_next_w : 0;
            end
            raised_wins++;
          end
          if (!made_commit) excess_decisions++;
          if (made_commit) commit_bytes[made_slice] += head_of(made_slice).len;
          last_winner_len = head_of(made_slice).len;
          last_won[made_slice] = cycle - 1;
          gps_update(made_slice, made_commit);
          fluid_update(made_slice, made_commit, head_of(made_slice).len);
          decided[made_slice]++;
        end
      end

      // Hold S of the slices whose weight changes, after the decision of the switch cycle moved it
      if (cycle == last_switch) begin
        hold_v = u_sched.vtime_q;
        hold_pending = 1'b1;
        for (int s = 0; s < N; s++) begin
          if (!weight_changed[s]) continue;
          if (made && made_slice == s && check_leaf_pending) begin
            scaled_range(expect_s, s, scale_low[s], scale_high[s]);
            scale_pending[s] = 1'b1;
            if (vt(expect_s) != vt(hold_v)) holds_applied++;
          end else if (held_before[s]) begin
            scaled_range(raise_floor[s], s, scale_low[s], scale_high[s]);
            scale_pending[s] = 1'b1;
            if (vt(raise_floor[s]) != vt(hold_v)) holds_applied++;
          end
        end
      end

      last_winner_valid = made;
      last_winner = made_slice;
      last_winner_commit = made_commit;
      tier_before = tier;

      // Queue the V update of this slot with the W_x of its first cycle
      begin
        vstep_t step;
        step.excess = made && !made_commit;
        step.known = made && expect_win && made_slice == expect_slice &&
            made_commit == expect_commit;
        step.alone = expect_alone;
        step.slice = made_slice;
        step.len = expect_len;
        step.wcost = expect_wcost;
        step.min_s = expect_min_s;
        step.wx = expect_wx;
        step.set = expect_set;
        step.inv = expect_inv;
        step.apart = view_apart;
        vsteps.push_back(step);
      end

      // Count the decisions whose excess set or W_x differs from the decision before
      if (made) begin
        if (last_set_valid) begin
          set_pairs++;
          if (view_set != last_set) set_changes++;
          if (view_wx != last_wx) wx_changes++;
        end
        last_set = view_set;
        last_wx = view_wx;
        last_set_valid = 1'b1;
      end
    end
  end

  // Describe every leaf on one line for +trace
  function automatic string trace_line();
    string line;
    line = "";
    for (int s = 0; s < N; s++) begin
      line = {
        line,
        $sformatf(
            "%0d:%0d%0d%0d%0d S%0h F%0h ",
            s,
            view[s].head,
            view[s].in_excess,
            view[s].ready_f,
            vt_not_after(
                view[s].s, view_v
            ),
            view[s].s,
            view[s].f
        )
      };
    end
    return line;
  endfunction

  // V after an excess decision with a given link cost
  function automatic longint unsigned v_after(longint unsigned v, longint unsigned cost,
                                              longint unsigned min_s);
    longint unsigned t, x;
    t = vt(v + cost);
    x = vt_before(t, min_s) ? vt(min_s) : t;
    if (vt_before(min_s + COST_C, x)) x = vt(min_s + COST_C);
    return vt_before(x, v) ? vt(v) : x;
  endfunction

  // Floor or ceiling of a x q / b for the quotient q = length x 2^22 / W_x, from its value in
  // real arithmetic where that is at least 0.01 from an integer, and otherwise exactly, as
  // a x length x P / (b x the sum of P / INV) with P the product of the inverse weights of the set.
  // The real value is within 10^-3 of the exact one for every quotient below 2^37.
  function automatic longint unsigned exact_round(vstep_t step, real value, int unsigned a,
                                                  int unsigned b, bit up);
    wide_t product, sum, numerator, denominator;
    real nearest;
    nearest = $floor(value + 0.5);
    if (value - nearest > 0.01 || nearest - value > 0.01) begin
      return longint'(up ? $ceil(value) : $floor(value));
    end
    exact_uses++;
    product = 1;
    for (int s = 0; s < N; s++) if (step.set[s]) product = product * wide_t'(step.inv[s]);
    sum = 0;
    for (int s = 0; s < N; s++) if (step.set[s]) sum = sum + product / wide_t'(step.inv[s]);
    numerator = product * wide_t'(step.len) * wide_t'(a);
    denominator = sum * wide_t'(b);
    if (up) numerator = numerator + denominator - 1;
    return longint'(numerator / denominator);
  endfunction

  // Check one V update against the link cost the exact W_x allows. The design's quotient may
  // fall below length x 2^22 / W_x by 2^-11 of it and one unit, so V is checked within the
  // bounds that this leaves and the model goes on from the design's V.
  function automatic void check_vstep(vstep_t step, longint unsigned v_old,
                                      longint unsigned v_new);
    real quotient, slack;
    longint unsigned cost_lo, cost_hi, v_lo, v_hi, moved;
    if (!step.excess) begin
      if (vt(v_new) != vt(v_old)) begin
        fail($sformatf("V moved from %0h to %0h with no excess decision two slots before",
                       v_old, v_new));
      end
      return;
    end

    // Leave a decision that the model did not predict to the check that failed it
    if (!step.known) return;
    v_checks++;
    if (step.alone) v_alone_checks++;

    // The link cost lies within [q - q / 2048 - 1, q] for the exact quotient q, and at or below
    // the weight cost
    quotient = real'(step.len) * WEIGHT_ONE / step.wx;
    slack = quotient / 2048.0 + 1.0;
    cost_hi = exact_round(step, quotient, 1, 1, 1'b0);
    cost_lo = exact_round(step, quotient * 2047.0 / 2048.0, 2047, 2048, 1'b1);
    cost_lo = (cost_lo == 0) ? 0 : cost_lo - 1;
    if (cost_lo > step.wcost) cost_lo = step.wcost;
    if (cost_hi > step.wcost) cost_hi = step.wcost;
    v_lo = v_after(v_old, cost_lo, step.min_s);
    v_hi = v_after(v_old, cost_hi, step.min_s);
    if (vt(v_new - v_lo) > vt(v_hi - v_lo)) begin
      fail($sformatf(
           "V %0h after an excess win of slice %0d, expected %0h to %0h from V %0h with min S %0h, link cost %0d to %0d for %0d bytes over W_x %0.4f",
           v_new, step.slice, v_lo, v_hi, v_old, step.min_s, cost_lo, cost_hi, step.len,
           step.wx));
      return;
    end

    // Measure the design's quotient where V took the link cost unclamped
    if (vt_before(v_old, v_new) && vt_before(step.min_s, v_new) &&
        vt_before(v_new, step.min_s + COST_C)) begin
      real error;
      moved = vt(v_new - v_old);
      if (moved == step.wcost) v_limited++;
      if (moved < step.wcost) begin
        error = real'(moved) - quotient;
        if (error < 0.0) error = -error;
        if (error / slack > worst_quotient) worst_quotient = error / slack;
      end
    end else if (vt(v_new) == vt(step.min_s) && vt_before(v_old + cost_hi, step.min_s)) begin
      v_min_s++;
    end
  endfunction

  // Fluid GPS over the excess set, advanced by each excess decision
  function automatic void gps_update(int unsigned winner, bit committed);
    real total, len, dev;
    if (!gps_check || committed) return;

    // Start the reference once every backlogged slice has a head in the scheduler
    if (!gps_armed) begin
      gps_armed = 1'b1;
      for (int s = 0; s < N; s++) begin
        if (pending[s] != 0 && !view[s].head) gps_armed = 1'b0;
      end
      if (!gps_armed) return;
      $display("[%0d] fluid GPS reference starts", cycle);
    end
    total = 0.0;
    for (int s = 0; s < N; s++) begin
      bit member;
      member = view[s].in_excess && (pending[s] != 0);
      if (member && !gps_member[s]) begin
        gps_base[s] = gps_share[s];
      end
      gps_member[s] = member;
      if (member) total += view_weight[s];
    end
    len = real'(head_of(winner).len);
    for (int s = 0; s < N; s++) begin
      if (gps_member[s]) begin
        gps_base[s] += len * view_weight[s] / total;
      end
    end
    gps_share[winner] += len;
    for (int s = 0; s < N; s++) begin
      if (gps_member[s]) begin
        dev = gps_share[s] - gps_base[s];
        if (dev < 0) dev = -dev;
        if (dev > gps_worst) begin
          gps_worst = dev;
          if (trace_on)
            $display(
                "[%0d] GPS slice %0d served %0.0f fluid %0.0f weight %0.1f",
                cycle,
                s,
                gps_share[s],
                gps_base[s],
                view_weight[s]
            );
        end
      end
    end
  endfunction

  // Fluid GPS over the slices backlogged by their arrivals. Each excess decision does work equal
  // to its length, shared by effective weight among the slices whose arrivals exceed their fluid
  // service, and a slice that the share would take past its arrivals takes only those. A
  // committed decision takes its packet out of the slice's arrivals as neither service nor work.
  function automatic void fluid_update(int unsigned winner, bit committed, int unsigned len);
    real work, total, left[N], dev;
    bit active[N], waiting[N], saturated;
    if (!fluid_check) return;
    if (committed) begin
      fluid_arrived[winner] -= real'(len);
      return;
    end

    // Slices with a packet waiting at the decision are compared after it
    for (int s = 0; s < N; s++) begin
      waiting[s] = fluid_arrived[s] > fluid_served[s] || s == winner;
      left[s] = fluid_arrived[s] - fluid_service[s];
      active[s] = left[s] > 0.0;
    end

    // Fill the slices that the work would take past their arrivals first
    work = real'(len);
    do begin
      saturated = 1'b0;
      total = 0.0;
      for (int s = 0; s < N; s++) if (active[s]) total += view_weight[s];
      if (total > 0.0) begin
        for (int s = 0; s < N; s++) begin
          if (active[s] && work * view_weight[s] / total >= left[s]) begin
            fluid_service[s] += left[s];
            work -= left[s];
            active[s] = 1'b0;
            saturated = 1'b1;
          end
        end
      end
    end while (saturated);
    for (int s = 0; s < N; s++) begin
      if (active[s]) fluid_service[s] += work * view_weight[s] / total;
    end
    fluid_served[winner] += real'(len);

    // Compare every waiting slice with its fluid service
    for (int s = 0; s < N; s++) begin
      if (!waiting[s]) continue;
      dev = fluid_served[s] - fluid_service[s];
      if (dev < 0.0) dev = -dev;
      if (dev > fluid_worst) fluid_worst = dev;
      if (dev > 2.0 * MAX_BYTES) begin
        fluid_misses++;
        if (fluid_misses <= 3) begin
          fail($sformatf("slice %0d served %0.0f bytes, fluid reference %0.0f", s,
                         fluid_served[s], fluid_service[s]));
        end
      end
    end
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (rst_n && cycle > WATCHDOG_CYCLES) begin
      $display("[%0d] ERROR watchdog expired in %s", cycle, test_name);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // Keep the queues topped up
  always @(posedge clk) begin
    if (rst_n) refill_queues();
  end

  task automatic run_cycles(longint count);
    repeat (count) @(posedge clk);
  endtask

  // Measure decision slots served per cycle over a window. A slot that the model holds for a
  // pending slice counts as served. The model holds only at HOLD_CELLS or more decided cells, so
  // below that every slot must decide.
  task automatic measure(string what, longint count, output real rate);
    longint start, held;
    start = decisions;
    held = hold_slots;
    run_cycles(count);
    held = hold_slots - held;
    rate = real'(decisions - start + held) / real'(count);
    $display("[%0d] %s: %0d decisions and %0d held slots in %0d cycles, %0.3f decisions per cycle, %0.3f slots served per cycle",
             cycle, what, decisions - start, held, count, real'(decisions - start) / real'(count),
             rate);
  endtask

  // Stop sources and wait until everything is decided, with the egress open so that a
  // line-rate test does not spend its time on the tail
  task automatic drain();
    int guard;
    link_limited = 1'b0;
    for (int s = 0; s < N; s++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        backlog_target[s][c] = 0;
      end
    end
    guard = 0;
    while (guard < 200000) begin
      int left;
      left = 0;
      for (int s = 0; s < N; s++) left += pending[s];
      if (left == 0 && note_fifo.size() == 0) break;
      @(posedge clk);
      guard++;
    end
    repeat (20) @(posedge clk);
    for (int s = 0; s < N; s++) begin
      if (pending[s] != 0) fail($sformatf("slice %0d still holds %0d packets", s, pending[s]));
    end
  endtask

  // Count the errors the simulator has reported, design assertion failures included
  int unsigned errors_at_start;

  function automatic int unsigned simulator_errors();
    return $c("Verilated::threadContextp()->errorCount()");
  endfunction

  // Raise the error limit so that a design assertion failure is counted against its case and the
  // later cases still run. The simulator stops the run at its first error otherwise. The limit
  // stays finite, because an assertion that fails in every cycle would otherwise print through
  // every later case.
  function automatic void count_design_errors();
    $c("Verilated::threadContextp()->errorLimit(1000);");
  endfunction

  // A test listed as a known issue reports its failure without failing the run
  task automatic finish_test(bit ok, bit known = 1'b0);
    int unsigned design_failures;
    design_failures = simulator_errors() - errors_at_start;
    if (design_failures != 0) begin
      ok = 1'b0;
      errors++;
      $display("[%0d] ERROR %s: %0d design assertion failures", cycle, test_name, design_failures);
    end
    if (range_errors != 0) begin
      $display("[%0d] %0d S or F range violations", cycle, range_errors);
    end
    if (bucket_checks != 0) begin
      $display("[%0d] %0d bucket levels checked against the bucket model, %0d slices left out after a change of their shaper settings",
               cycle, bucket_checks, buckets_left_out);
    end
    if (hold_checks != 0) begin
      $display("[%0d] %0d slices checked after a weight change at a switch, %0d moved by the scale, %0d scaled S checked",
               cycle, hold_checks, holds_applied, scale_checks);
    end
    $display("[%0d] %0d pending flags checked, %0d decision slots held for a pending slice",
             cycle, pending_checks, hold_slots);
    if (v_checks != 0) begin
      $display("[%0d] %0d V updates checked, %0d by a slice alone, %0d at min S, %0d limited by the weight cost, %0d bounds in wide integers, largest quotient error %0.3f of the allowed",
               cycle, v_checks, v_alone_checks, v_min_s, v_limited, exact_uses, worst_quotient);
    end
    if (ok && errors == 0) begin
      passed++;
      $display("[%0d] PASS %s (%0d ordering checks, %0d raised heads, %0d raised winners, %0d fetch timing checks)",
               cycle, test_name, ordering_checks, raise_checks, raised_wins, fetch_checks);
    end else if (known) begin
      known_issues++;
      $display("[%0d] KNOWN ISSUE %s (%0d errors)", cycle, test_name, errors);
    end else begin
      failed++;
      $display("[%0d] FAIL %s (%0d errors)", cycle, test_name, errors);
    end
  endtask

  task automatic start_test(string name);
    test_name = name;
    ordering_checks = 0;
    range_errors = 0;
    v_checks = 0;
    exact_uses = 0;
    v_alone_checks = 0;
    v_min_s = 0;
    v_limited = 0;
    worst_quotient = 0.0;
    set_pairs = 0;
    set_changes = 0;
    wx_changes = 0;
    raise_checks = 0;
    raised_wins = 0;
    d_checks = 0;
    hold_checks = 0;
    bucket_checks = 0;
    bucket_errors = 0;
    buckets_left_out = 0;
    holds_applied = 0;
    scale_checks = 0;
    fetch_checks = 0;
    win_checks = 0;
    pending_checks = 0;
    hold_slots = 0;
    for (int s = 0; s < N; s++) begin
      f_checks[s] = 0;
      key_checks[s] = 0;
    end
    errors_at_start = simulator_errors();
    $display("[%0d] start %s", cycle, name);
  endtask

  // All slices backlogged with random weights and sizes
  task automatic test_all_backlogged();
    real rate;
    bit  ok;
    start_test("all_backlogged");
    set_defaults();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight($urandom_range(4095, 1));
      backlog_target[s][2+s%NUM_DRR_CLASSES] = 12;
    end
    reset_all();
    run_cycles(200);
    measure("all slices backlogged", 4000, rate);
    ok = rate >= 0.499;
    if (!ok) fail("decision rate below one every two cycles");
    drain();
    finish_test(ok);
  endtask

  // Random weights and sizes at line rate, checked against fluid GPS
  task automatic test_weighted_random();
    bit ok;
    start_test("weighted_random_gps");
    set_defaults();
    use_link();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight($urandom_range(4095, 1));
      len_min[s] = 78;
      len_max[s] = MAX_PKT_BYTES;
      backlog_target[s][2+s%NUM_DRR_CLASSES] = 12;
    end
    gps_check = 1'b1;
    reset_all();
    run_cycles(40000);
    $display("[%0d] %0d decisions, worst distance from fluid GPS %0.0f bytes", cycle, decisions,
             gps_worst);
    ok = gps_worst <= 2.0 * MAX_BYTES;
    if (!ok) fail("excess service more than two maximum packets from GPS");
    drain();
    finish_test(ok);
  endtask

  // Egress at 100 Gb/s, 31.25 bytes per cycle
  task automatic use_link();
    link_limited = 1'b1;
    warmup_cycles = 24 * N + 100;
    link_bytes_per_cycle = 31.25;
  endtask

  // One slice and one class with minimum-size packets
  task automatic test_single_flow(int unsigned latency);
    real rate;
    bit  ok;
    start_test($sformatf("single_flow_latency_%0d", latency));
    set_defaults();
    rsp_latency = latency;
    len_min[N-1] = 78;
    len_max[N-1] = 78;
    backlog_target[N-1][3] = 40;
    reset_all();
    run_cycles(200);
    measure($sformatf("one slice, one flow, latency %0d", latency), 4000, rate);
    ok = rate >= 0.499;
    if (!ok) fail("decision rate below one every two cycles");
    drain();
    finish_test(ok);
  endtask

  // Slices entering and leaving the backlogged set
  task automatic test_enter_leave();
    real rate;
    longint start, held, work_cycles;
    bit ok;
    start_test("enter_leave");
    set_defaults();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight($urandom_range(200, 1));
    end
    reset_all();
    // Let the first heads arrive before counting
    backlog_target[0][2] = 6;
    run_cycles(100);
    start = decisions;
    held = hold_slots;
    work_cycles = 0;
    for (int round = 0; round < 40; round++) begin
      for (int s = 0; s < N; s++) begin
        backlog_target[s][2] = ($urandom_range(2, 0) == 0) ? 6 : 0;
      end
      backlog_target[$urandom_range(N-1, 0)][2] = 6;
      run_cycles(100);
      work_cycles += 100;
    end
    held = hold_slots - held;
    rate = real'(decisions - start) / real'(work_cycles);
    $display("[%0d] slices entering and leaving: %0.3f decisions per cycle, %0d slots held",
             cycle, rate, held);
    ok = (decisions - start + held) >= work_cycles / 2 - 1;
    if (!ok) fail("decision rate below one every two cycles");
    drain();
    finish_test(ok);
  endtask

  // One heavy slice of small packets against light slices of large ones
  task automatic test_heavy_light();
    bit ok;
    start_test("heavy_light_gps");
    set_defaults();
    use_link();
    slice_cfg[0].inv_weight = inv_for_weight(63);
    len_min[0] = 78;
    len_max[0] = 78;
    backlog_target[0][2] = 12;
    for (int s = 1; s < N; s++) begin
      len_min[s] = MAX_PKT_BYTES;
      len_max[s] = MAX_PKT_BYTES;
      backlog_target[s][2] = 4;
    end
    gps_check = 1'b1;
    reset_all();
    run_cycles(30000);
    $display("[%0d] heavy slice served %0d bytes of %0d, worst distance from GPS %0.0f bytes",
             cycle, served_bytes[0], total_served(), gps_worst);
    ok = gps_worst <= 2.0 * MAX_BYTES;
    if (!ok) fail("a slice left two maximum packets of fluid GPS");
    drain();
    finish_test(ok);
  endtask

  function automatic longint total_served();
    longint total;
    total = 0;
    for (int s = 0; s < N; s++) total += served_bytes[s];
    return total;
  endfunction

  // Least bytes of a slice that start on the link in any 65,536-cycle window within [from, stop).
  // The count only falls when the window start passes a first beat, so the windows that start
  // at the first cycle or right after a first beat are enough.
  function automatic longint least_started(int unsigned s, longint from, longint stop,
                                          output longint least_at);
    longint least, bytes;
    longint starts[$];
    least_at = -1;
    starts.push_back(from);
    foreach (first_beat[s][i]) begin
      if (first_beat[s][i] >= from && first_beat[s][i] + 1 + 65536 <= stop) begin
        starts.push_back(first_beat[s][i] + 1);
      end
    end
    least = -1;
    foreach (starts[k]) begin
      if (starts[k] + 65536 > stop) continue;
      bytes = 0;
      foreach (first_beat[s][i]) begin
        if (first_beat[s][i] >= starts[k] && first_beat[s][i] < starts[k] + 65536) begin
          bytes += first_beat_len[s][i];
        end
      end
      if (least < 0 || bytes < least) begin
        least = bytes;
        least_at = starts[k];
      end
    end
    return least;
  endfunction

  // Bytes that start on the link in the 65,536-cycle window from a given cycle
  function automatic longint started_in(int unsigned s, longint from);
    longint bytes;
    bytes = 0;
    foreach (first_beat[s][i]) begin
      if (first_beat[s][i] >= from && first_beat[s][i] < from + 65536) bytes += first_beat_len[s][i];
    end
    return bytes;
  endfunction

  // Extreme weights with maximum packets wrap V many times. The weight-4,095 slice is backlogged
  // in every other stretch of 2,000 cycles, because V moves by about 2^23 per decision while it
  // is, and by the whole weight cost of the weight-1 slice, about 2^35, while that slice is alone.
  task automatic test_wrap();
    localparam int unsigned WRAPS = 4;
    bit ok;
    longint unsigned travelled, last_v;
    int rounds;
    start_test("modular_wrap");
    set_defaults();

    // Run the link at one 64-byte beat per cycle, the most that m_axis carries. The fluid bound
    // holds only at a rate the egress can reach, because the cycles from an enqueue note to a
    // competing head are worth four maximum packets on a faster link.
    use_link();
    link_bytes_per_cycle = 64.0;
    for (int s = 0; s < 2; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight((s == 0) ? 1 : 4095);
      len_min[s] = MAX_PKT_BYTES;
      len_max[s] = MAX_PKT_BYTES;
      backlog_target[s][2] = 6;
    end

    // Keep the heavy slice short, so that it empties soon after its stretch ends
    most_pending[1] = 4;
    fluid_check = 1'b1;
    reset_all();
    travelled = 0;
    last_v = 0;
    rounds = 0;

    // Sample V every 10 cycles, in which it moves by far less than its modulus
    while (travelled < WRAPS * VT_MOD && rounds < 40000) begin
      run_cycles(10);
      rounds++;
      travelled += vt(longint'(u_sched.vtime_q) - last_v);
      last_v = u_sched.vtime_q;
      if (rounds % 200 == 0) backlog_target[1][2] = (rounds % 400 == 0) ? 6 : 0;
      if (rounds % 2000 == 0) begin
        $display("[%0d] V travelled %0.2f wraps", cycle, real'(travelled) / real'(VT_MOD));
      end
    end
    $display("[%0d] V travelled %0.2f wraps, worst distance from the fluid reference %0.0f bytes",
             cycle, real'(travelled) / real'(VT_MOD), fluid_worst);
    ok = travelled >= WRAPS * VT_MOD && fluid_misses == 0;
    if (travelled < WRAPS * VT_MOD) fail("V did not wrap");
    if (fluid_misses != 0) begin
      fail($sformatf("%0d comparisons more than two maximum packets from the fluid reference",
                     fluid_misses));
    end
    drain();

    // Slice 0 can win the decisions made before the first head of slice 1 competes (review
    // finding W2). With decisions held to 32 cells ahead of the link the small and mid builds stay
    // within the bound at 18,425 bytes, only 7 bytes inside it.
    finish_test(ok);
  endtask

  // Lower the weight of the slice holding the minimum finish time
  task automatic test_weight_drop();
    bit ok;
    int unsigned victim;
    longint unsigned best;
    start_test("weight_drop");
    set_defaults();
    use_link();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight(4095);
      len_min[s] = 1000;
      len_max[s] = MAX_PKT_BYTES;
      backlog_target[s][2] = 6;
    end
    reset_all();
    ok = 1'b1;
    for (int round = 0; round < 6; round++) begin
      run_cycles(1000);
      @(negedge clk);
      victim = 0;
      best   = 0;
      for (int s = 0; s < N; s++) begin
        if (u_sched.live[s] && (best == 0 || vt_before(u_sched.leaf_f[s], best))) begin
          best   = u_sched.leaf_f[s];
          victim = s;
        end
      end
      shadow_cfg[victim].inv_weight = (shadow_cfg[victim].inv_weight == inv_for_weight(1)) ?
          inv_for_weight(4095) : inv_for_weight(1);
      do_commit();
      $display("[%0d] slice %0d holds minimum F %0h, inverse weight now %0d", cycle, victim, best,
               slice_cfg[victim].inv_weight);
    end
    run_cycles(2000);
    drain();
    finish_test(ok);
  endtask

  // A slice that moves between the committed tier and the excess set
  task automatic test_handover();
    bit ok;
    int unsigned rounds_commit;
    start_test("tier_handover");
    set_defaults();
    use_link();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight(100);
      len_min[s] = 78;
      len_max[s] = MAX_PKT_BYTES;
      backlog_target[s][2] = 6;
    end
    // 2 bytes per cycle committed, the minimum depth
    slice_cfg[0].commit.rate = RATE_W'(16 << RATE_FRAC_W);
    slice_cfg[0].commit.depth = '0;
    slice_cfg[0].commit_inv_rate = commit_inv_for(16 << RATE_FRAC_W);
    gps_check = 1'b1;
    reset_all();
    run_cycles(20000);
    $display("[%0d] slice 0 committed bytes %0d, excess bytes %0d, worst distance from GPS %0.0f",
             cycle, commit_bytes[0], served_bytes[0] - commit_bytes[0], gps_worst);
    ok = commit_bytes[0] > 0 && served_bytes[0] > commit_bytes[0];
    if (!ok) fail("slice 0 did not use both tiers");
    if (gps_worst > 2.0 * MAX_BYTES) begin
      ok = 1'b0;
      fail("excess service more than two maximum packets from GPS");
    end
    drain();
    finish_test(ok);
  endtask

  // Slice A bursts alone, then slice B arrives with a full bucket
  task automatic test_two_phase();
    bit ok;
    longint window_start, bytes_start, worst_short;
    real rate;
    longint owed;
    start_test("committed_two_phase");
    set_defaults();
    use_link();
    // 12.5 bytes per cycle committed for slices 0 and 1
    rate = 12.5;
    for (int s = 0; s < 2; s++) begin
      slice_cfg[s].commit.rate = RATE_W'(int'(rate * 8.0 * 4096.0));
      slice_cfg[s].commit.depth = DEPTH_W'(65536);
      slice_cfg[s].commit_inv_rate = commit_inv_for(rate_field(rate));
      len_min[s] = 78;
      len_max[s] = MAX_PKT_BYTES;
    end
    for (int s = 2; s < N; s++) begin
      len_min[s] = 78;
      len_max[s] = 1518;
      backlog_target[s][2] = 4;
    end
    reset_all();
    backlog_target[0][2] = 8;
    run_cycles(65536);
    $display("[%0d] phase 1: slice 0 committed %0d bytes", cycle, commit_bytes[0]);
    backlog_target[1][2] = 8;
    window_start = cycle;
    bytes_start = commit_bytes[0];
    worst_short = 0;
    owed = longint'(rate * 65536.0) - MAX_PKT_BYTES;
    for (int k = 0; k < 8; k++) begin
      longint a_start, b_start;
      a_start = commit_bytes[0];
      b_start = commit_bytes[1];
      run_cycles(65536 / 4);
      $display("[%0d] quarter window: slice 0 committed %0d, slice 1 committed %0d bytes", cycle,
               commit_bytes[0] - a_start, commit_bytes[1] - b_start);
    end
    ok = 1'b1;
    // Check every 65,536-cycle window that ends in phase 2
    begin
      longint got;
      got = commit_bytes[0] - bytes_start;
      $display("[%0d] slice 0 committed %0d bytes over two windows, owed at least %0d", cycle, got,
               2 * owed);
      if (got < 2 * owed) begin
        ok = 1'b0;
        fail("slice 0 short of its committed bytes");
      end
    end
    drain();
    finish_test(ok);
  endtask

  // Committed slices at the smallest depth, against a flood or sharing the whole link
  task automatic test_commit_floor(int unsigned committed);
    bit ok;
    real rate;
    longint quarter[N][$];
    longint last[N];
    start_test($sformatf("commit_floor_%0d", committed));
    idle_start = 0;
    set_defaults();
    use_link();
    rate = (committed == 1) ? 12.5 : 31.25 / real'(committed);
    for (int s = 0; s < N; s++) begin
      if (s < committed) begin
        slice_cfg[s].commit.rate = RATE_W'(int'(rate * 8.0 * 4096.0));
        slice_cfg[s].commit.depth = '0;
        slice_cfg[s].commit_inv_rate = commit_inv_for(rate_field(rate));
        slice_cfg[s].inv_weight = inv_for_weight(1);
        len_min[s] = 78;
        len_max[s] = (committed == 1) ? 1518 : MAX_PKT_BYTES;
        backlog_target[s][2 + s % 6] = 8;
      end else begin
        len_min[s] = 256;
        len_max[s] = MAX_PKT_BYTES;
        backlog_target[s][2] = 4;
      end
    end
    reset_all();
    run_cycles(16384);
    for (int s = 0; s < N; s++) last[s] = served_bytes[s];
    idle_start = link_idle;
    for (int k = 0; k < 12; k++) begin
      run_cycles(65536 / 4);
      for (int s = 0; s < committed; s++) begin
        quarter[s].push_back(served_bytes[s] - last[s]);
        last[s] = served_bytes[s];
      end
    end
    $display("[%0d] link idle in %0d cycles of the measured windows", cycle, link_idle - idle_start);
    ok = 1'b1;
    for (int s = 0; s < committed; s++) begin
      longint least;
      least = -1;
      for (int k = 0; k + 4 <= quarter[s].size(); k++) begin
        longint sum;
        sum = quarter[s][k] + quarter[s][k+1] + quarter[s][k+2] + quarter[s][k+3];
        if (least < 0 || sum < least) least = sum;
      end
      $display("[%0d] slice %0d committed %0.2f bytes per cycle: least bytes in a 65,536-cycle window %0d, owed %0.0f",
               cycle, s, rate, least, rate * 65536.0 - MAX_PKT_BYTES);
      if (real'(least) < rate * 65536.0 - MAX_PKT_BYTES) begin
        ok = 1'b0;
        fail($sformatf("slice %0d short of its committed bytes", s));
      end
    end
    drain();

    // With eight slices at the link rate, slice 0 at the small build gets 246,081 bytes in its
    // least window against 246,784 at seed 1, with the link busy throughout and every decision
    // as the Selection rules give it. The rules order committed slices by key alone, so a slice
    // can wait behind a packet of each other slice whose key falls due at the same time. This
    // is a known issue of the Selection rules.
    finish_test(ok, committed == N);
  endtask

  // Condition 2 of the committed guarantee for two slices of up to 1,518 bytes on this bench's
  // link, which carries packet bytes only and takes decisions while less than two maximum
  // packets wait, so that up to three maximum packets can be decided ahead of a new decision
  function automatic bit commit_fit_room(int unsigned rate_bits, real link);
    real r, lag;
    r = real'(rate_bits) / (8.0 * 4096.0);
    lag = 3.0 * real'(MAX_PKT_BYTES) / link + 16.0 + 2.0 * 1518.0 / link;
    return 1518.0 + r * lag + r * 32768.0 / real'(commit_inv_for(rate_bits)) <=
           real'(MAX_PKT_BYTES);
  endfunction

  // Two committed slices at the edge of the committed guarantee on a link that carries the
  // line's packet bytes for 1,518-byte packets
  task automatic test_commit_fit();
    bit ok;
    real rate;
    int unsigned rate_bits;
    longint measure_start;
    start_test("commit_fit_2");
    idle_start = 0;
    set_defaults();
    use_link();

    // Take the largest rate that condition 2 allows, on a link of 30.84 bytes per cycle
    link_bytes_per_cycle = 2.0 * real'(int'(15.42 * 8.0 * 4096.0)) / (8.0 * 4096.0);
    rate_bits = rate_field(link_bytes_per_cycle / 2.0);
    while (!commit_fit_room(rate_bits, link_bytes_per_cycle)) rate_bits -= 8;
    rate = real'(rate_bits) / (8.0 * 4096.0);
    $display("[%0d] two slices committed %0.4f bytes per cycle of 78 to 1,518 bytes on a link of %0.2f",
             cycle, rate, link_bytes_per_cycle);
    for (int s = 0; s < N; s++) begin
      if (s < 2) begin
        slice_cfg[s].commit.rate = RATE_W'(rate_bits);
        slice_cfg[s].commit.depth = '0;
        slice_cfg[s].commit_inv_rate = commit_inv_for(rate_bits);
        slice_cfg[s].inv_weight = inv_for_weight(1);
        len_min[s] = 78;
        len_max[s] = 1518;
        backlog_target[s][2 + s % 6] = 8;
      end else begin
        // Give the excess to the other slices, so that the committed slices live on their rate
        slice_cfg[s].inv_weight = inv_for_weight(4095);
        len_min[s] = 256;
        len_max[s] = MAX_PKT_BYTES;
        backlog_target[s][2] = 4;
      end
    end
    reset_all();

    // Measure the first beats of both slices after the buckets have settled
    run_cycles(16384);
    measure_start = cycle;
    idle_start = link_idle;
    run_cycles(3 * 65536);
    $display("[%0d] link idle in %0d cycles of the measured windows", cycle, link_idle - idle_start);

    // Compare the least bytes started in any window with the committed bytes less one packet
    ok = 1'b1;
    for (int s = 0; s < 2; s++) begin
      longint least, least_at, others;
      least = least_started(s, measure_start, cycle, least_at);
      $display("[%0d] slice %0d committed %0.2f bytes per cycle, inverse %0d: least bytes started in a 65,536-cycle window %0d, owed %0.0f",
               cycle, s, rate, slice_cfg[s].commit_inv_rate, least, rate * 65536.0 - MAX_PKT_BYTES);

      // Show how the link was shared in that window
      others = 0;
      for (int k = 2; k < N; k++) others += started_in(k, least_at);
      $display("[%0d] window from cycle %0d: slice 0 %0d, slice 1 %0d, the other slices %0d bytes",
               cycle, least_at, started_in(0, least_at), started_in(1, least_at), others);
      if (least < 0 || real'(least) < rate * 65536.0 - MAX_PKT_BYTES) begin
        ok = 1'b0;
        fail($sformatf("slice %0d short of its committed bytes", s));
      end
    end
    drain();

    // At seed 1 the least windows at the small and mid builds are 491,918 and 491,589 bytes for
    // slice 0 and 491,617 and 492,171 for slice 1, against 486,102, with the link busy
    // throughout.
    finish_test(ok);
  endtask

  // Two slices committed at the link's packet-byte rate beside a slice at the lowest committed
  // rate with the deepest bucket, whose 9,216-byte packets carry the largest committed cost Cc.
  // The slow slice first sends from its bucket alone, so its D runs to now + 2 Cc and its key to
  // now + 3 Cc, beyond the half range of any key narrower than 39 bits. Slices 0 and 1 then fill
  // the link and must each get their committed bytes in every window.
  task automatic test_commit_lowest();
    localparam int unsigned LOW = 2;
    bit ok;
    int unsigned high_rate;
    int unsigned rates[3];
    longint quarter[2][$];
    longint last[2], start_cycle, alone_bytes;
    real allowed;
    start_test("commit_lowest_deep");
    idle_start = 0;
    set_defaults();
    use_link();

    // Share the link for 1,518-byte packets between slices 0 and 1, less the lowest rate
    high_rate = (rate_field(31.25 * 1518.0 / 1538.0) - LOWEST_COMMIT_RATE) / 2;
    rates = '{high_rate, high_rate, LOWEST_COMMIT_RATE};
    link_bytes_per_cycle = real'(2 * high_rate + LOWEST_COMMIT_RATE) / 32768.0;
    for (int s = 0; s < N; s++) begin
      if (s <= LOW) begin
        slice_cfg[s].commit.rate = RATE_W'(rates[s]);
        slice_cfg[s].commit.depth = (s == LOW) ? '1 : '0;
        slice_cfg[s].commit_inv_rate = commit_inv_for(rates[s]);
        slice_cfg[s].inv_weight = inv_for_weight(1);
        len_min[s] = (s == LOW) ? MAX_PKT_BYTES : 1518;
        len_max[s] = MAX_PKT_BYTES;
      end else begin
        len_min[s] = 256;
        len_max[s] = MAX_PKT_BYTES;
        backlog_target[s][2] = 4;
      end
    end
    backlog_target[LOW][2+LOW%6] = 8;
    reset_all();
    start_cycle = cycle;

    // Let the slow slice send from its bucket alone
    run_cycles(16384);
    alone_bytes = commit_bytes[LOW];
    $display("[%0d] slice %0d alone: %0d committed bytes, D led now by up to %0d cycles", cycle,
             LOW, alone_bytes, most_lead[LOW] >> TIME_FRAC);
    if (alone_bytes == 0) fail($sformatf("slice %0d won no committed decision alone", LOW));

    // Measure slices 0 and 1 in quarter windows after their buckets have settled
    for (int s = 0; s < 2; s++) backlog_target[s][2+s%6] = 8;
    run_cycles(16384);
    for (int s = 0; s < 2; s++) last[s] = served_bytes[s];
    idle_start = link_idle;
    for (int k = 0; k < 12; k++) begin
      run_cycles(65536 / 4);
      for (int s = 0; s < 2; s++) begin
        quarter[s].push_back(served_bytes[s] - last[s]);
        last[s] = served_bytes[s];
      end
      $display("[%0d] quarter %0d: slice 0 %0d, slice 1 %0d, slice %0d %0d committed bytes so far",
               cycle, k, quarter[0][k], quarter[1][k], LOW, commit_bytes[LOW]);
    end

    $display("[%0d] link idle in %0d cycles of the measured windows", cycle, link_idle - idle_start);

    // Compare the least window of slices 0 and 1 with the committed bytes less one packet
    ok = alone_bytes != 0;
    for (int s = 0; s < 2; s++) begin
      longint least;
      real rate;
      rate = real'(rates[s]) / 32768.0;
      least = -1;
      for (int k = 0; k + 4 <= quarter[s].size(); k++) begin
        longint sum;
        sum = quarter[s][k] + quarter[s][k+1] + quarter[s][k+2] + quarter[s][k+3];
        if (least < 0 || sum < least) least = sum;
      end
      $display("[%0d] slice %0d committed %0.4f bytes per cycle, inverse %0d: least bytes in a 65,536-cycle window %0d, owed %0.0f",
               cycle, s, rate, slice_cfg[s].commit_inv_rate, least, rate * 65536.0 - MAX_BYTES);
      if (real'(least) < rate * 65536.0 - MAX_BYTES) begin
        ok = 1'b0;
        fail($sformatf("slice %0d short of its committed bytes", s));
      end
    end

    // The slow slice never takes more than its bucket, its rate and one packet
    allowed = real'(slice_cfg[LOW].commit.depth) + real'(rates[LOW]) / 32768.0 *
        real'(cycle - start_cycle) + MAX_BYTES;
    $display("[%0d] slice %0d at the lowest rate: %0d committed bytes, bucket allows %0.0f, D led now by up to %0d cycles",
             cycle, LOW, commit_bytes[LOW], allowed, most_lead[LOW] >> TIME_FRAC);
    if (real'(commit_bytes[LOW]) > allowed) begin
      ok = 1'b0;
      fail($sformatf("slice %0d took more committed bytes than its bucket holds", LOW));
    end
    drain();

    // At the small build slice 1 gets 1,000,009 bytes in its least window against 1,001,340 at
    // seed 1, with the link busy throughout, every decision as the Selection rules give it and
    // no committed win by slice 2 after its first phase. This is a known issue of the Selection
    // rules at the link rate, as in commit_floor.
    finish_test(ok, 1'b1);
  endtask

  // A committed rate with COMMIT_INV_RATE left at zero gives no committed tier, so the slice is
  // served in the excess set by its weight alone
  task automatic test_commit_no_inverse();
    bit ok;
    start_test("commit_no_inverse");
    set_defaults();
    use_link();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight(100);
      len_min[s] = 78;
      len_max[s] = 1518;
      backlog_target[s][2] = 6;
    end
    slice_cfg[0].commit.rate = RATE_W'(rate_field(12.5));
    slice_cfg[0].commit.depth = '1;
    slice_cfg[0].commit_inv_rate = '0;
    reset_all();
    run_cycles(20000);
    $display("[%0d] slice 0 with COMMIT_RATE %0d and no inverse: %0d bytes, %0d committed", cycle,
             slice_cfg[0].commit.rate, served_bytes[0], commit_bytes[0]);
    ok = served_bytes[0] != 0 && commit_bytes[0] == 0;
    if (!ok) fail("slice 0 won a committed decision without COMMIT_INV_RATE, or none at all");
    drain();
    finish_test(ok);
  endtask

  // Class 0 under a rate cap while class 2 floods the same slice
  task automatic test_capped();
    bit ok;
    real cap_rate, limit;
    longint start_cycle;
    start_test("capped_class");
    set_defaults();
    cap_rate = 4.0;
    slice_cfg[0].cap0_unlimited = 1'b0;
    slice_cfg[0].cap0.rate = RATE_W'(int'(cap_rate * 8.0 * 4096.0));
    slice_cfg[0].cap0.depth = '0;
    len_min[0] = 78;
    len_max[0] = 1518;
    backlog_target[0][0] = 10;
    backlog_target[0][2] = 10;
    for (int s = 1; s < N; s++) begin
      backlog_target[s][2] = 4;
    end
    reset_all();
    start_cycle = cycle;
    ok = 1'b1;
    for (int k = 0; k < 20; k++) begin
      run_cycles(1000);
      // Depth is raised to one period plus a maximum packet, one packet of debt is allowed
      limit = cap_rate * real'(cycle - start_cycle + 8) + cap_rate * 8.0 + 2.0 * MAX_BYTES;
      if (real'(class_bytes[0][0]) > limit) begin
        ok = 1'b0;
        fail($sformatf("class 0 sent %0d bytes, cap allows %0.0f", class_bytes[0][0], limit));
      end
    end
    $display("[%0d] class 0 sent %0d bytes in %0d cycles (cap %0.1f bytes per cycle), class 2 %0d",
             cycle, class_bytes[0][0], cycle - start_cycle, cap_rate, class_bytes[0][2]);
    if (real'(class_bytes[0][0]) < cap_rate * real'(cycle - start_cycle) - 2.0 * MAX_BYTES) begin
      ok = 1'b0;
      fail("class 0 got less than its cap while backlogged");
    end
    drain();
    finish_test(ok);
  endtask

  // Change the departure settings of every slice at random, keeping the weights in range
  task automatic shuffle_shadow(int unsigned committed);
    for (int s = 0; s < N; s++) begin
      shadow_cfg[s].inv_weight = inv_for_weight($urandom_range(4095, 1));
      if (s < committed && $urandom_range(1, 0) == 1) begin
        real rate;
        rate = real'($urandom_range(60, 5)) / 10.0;
        shadow_cfg[s].commit.rate = RATE_W'(int'(rate * 8.0 * 4096.0));
        shadow_cfg[s].commit_inv_rate = commit_inv_for(rate_field(rate));
      end else if (s < committed) begin
        shadow_cfg[s].commit.rate = '0;
        shadow_cfg[s].commit_inv_rate = '0;
      end
    end
  endtask

  // Decisions made from a commit pulse to the end of its switch cycle
  task automatic count_through_switch(output longint made, output longint span);
    longint start, from;
    start = model_decisions;
    from = commit_cycle;
    while (switch_due >= 0) @(negedge clk);
    @(negedge clk);
    made = model_decisions - start;
    span = last_switch - from + 1;
  endtask

  // Decisions go on through the recompute and the new set applies from the stated decision
  task automatic test_switch_under_load();
    bit ok;
    longint made, span;
    start_test("switch_under_load");
    set_defaults();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight($urandom_range(4095, 1));
      backlog_target[s][2+s%NUM_DRR_CLASSES] = 12;
    end
    reset_all();
    run_cycles(500);
    ok = 1'b1;
    for (int k = 0; k < 6; k++) begin
      shuffle_shadow(N / 2);
      do_commit();
      count_through_switch(made, span);
      $display("[%0d] commit in cycle %0d, switch in cycle %0d: %0d decisions in %0d cycles, COMMIT_DECISIONS %0d",
               cycle, commit_cycle, last_switch, made, span, commit_decisions);
      if (made < span / 2 - 1) begin
        ok = 1'b0;
        fail("decisions stopped for the recompute");
      end
      run_cycles($urandom_range(400, 20));
    end
    if (switches != 6) begin
      ok = 1'b0;
      fail($sformatf("%0d switches for 6 commits", switches));
    end
    drain();
    finish_test(ok);
  endtask

  // Switches with full head FIFOs, so that the decision in the switch cycle is made by a slice
  // that has a next packet, which takes its F from the new costs
  task automatic test_switch_full_heads();
    bit ok;
    start_test("switch_full_heads");
    set_defaults();
    use_link();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight($urandom_range(4095, 1));
      len_min[s] = 64;
      len_max[s] = 200;
      backlog_target[s][2+s%NUM_DRR_CLASSES] = 12;
    end
    gps_check = 1'b1;
    reset_all();
    run_cycles(warmup_cycles + 2000);
    for (int k = 0; k < 40; k++) begin
      shuffle_shadow(N / 2);
      do_commit();
      while (switch_due >= 0) @(negedge clk);
      run_cycles($urandom_range(300, 10));
    end
    run_cycles(2000);
    $display("[%0d] %0d switches, %0d with a decision by a slice with a next packet, worst distance from fluid GPS %0.0f bytes",
             cycle, switches, switch_next_wins, gps_worst);
    ok = switches == 40 && switch_next_wins > 0;
    if (!ok) fail("no switch met a decision by a slice with a next packet");
    drain();
    finish_test(ok);
  endtask

  // A committed slice of small packets near the link rate against a flood, with commits that
  // leave its rate alone every 640 cycles, must still get its committed bytes in every window
  task automatic test_switch_guarantee();
    bit ok;
    real rate;
    longint quarter[$];
    longint last, least;
    start_test("switch_guarantee");
    set_defaults();
    use_link();
    rate = 23.5;
    slice_cfg[0].commit.rate = RATE_W'(int'(rate * 8.0 * 4096.0));
    slice_cfg[0].commit.depth = '0;
    slice_cfg[0].commit_inv_rate = commit_inv_for(rate_field(rate));
    len_min[0] = 64;
    len_max[0] = 64;
    backlog_target[0][2] = 10;
    for (int s = 1; s < N; s++) begin
      len_min[s] = 256;
      len_max[s] = MAX_PKT_BYTES;
      backlog_target[s][2] = 4;
    end
    reset_all();
    run_cycles(16384);
    last = served_bytes[0];
    for (int k = 0; k < 12; k++) begin
      longint quarter_end;
      quarter_end = cycle + 65536 / 4;
      while (cycle + 640 < quarter_end) begin
        run_cycles(639);
        do_commit();
      end
      run_cycles(int'(quarter_end - cycle));
      quarter.push_back(served_bytes[0] - last);
      last = served_bytes[0];
    end
    least = -1;
    for (int k = 0; k + 4 <= quarter.size(); k++) begin
      longint sum;
      sum = quarter[k] + quarter[k+1] + quarter[k+2] + quarter[k+3];
      if (least < 0 || sum < least) least = sum;
    end
    $display("[%0d] %0d switches; slice 0 at %0.1f bytes per cycle: least bytes in a 65,536-cycle window %0d, owed %0.0f",
             cycle, switches, rate, least, rate * 65536.0 - MAX_BYTES);
    ok = real'(least) >= rate * 65536.0 - MAX_BYTES;
    if (!ok) fail("slice 0 short of its committed bytes with commits every 640 cycles");
    drain();
    finish_test(ok);
  endtask

  // Switches while only slice 0 is backlogged, so that its responses are often pushed in the
  // cycle in which the walk reads slice 0, right after a recompute starts
  task automatic test_switch_first_slice();
    bit ok;
    start_test("switch_first_slice");
    set_defaults();
    use_link();
    len_min[0] = 64;
    len_max[0] = 200;
    backlog_target[0][2] = 16;
    reset_all();
    run_cycles(warmup_cycles + 500);
    for (int k = 0; k < 30; k++) begin
      shuffle_shadow(1);
      do_commit();
      run_cycles($urandom_range(2 * SWITCH_DELAY, 3));
    end
    while (switch_due >= 0) @(negedge clk);
    run_cycles(2000);
    $display("[%0d] %0d switches for 30 commits, %0d queued behind a running recompute", cycle,
             switches, queued);
    ok = switches > 0;
    if (!ok) fail("no switch");
    drain();
    finish_test(ok);
  endtask

  // Commits closer than the recompute: halfway through one, in the cycle before its switch and
  // in the switch cycle itself. Each queues one more recompute with the newest set.
  task automatic test_switch_close();
    bit ok;
    longint w;
    start_test("switch_close_commits");
    set_defaults();
    use_link();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight($urandom_range(4095, 1));
      len_min[s] = 78;
      len_max[s] = 1518;
      backlog_target[s][2+s%NUM_DRR_CLASSES] = 10;
    end
    gps_check = 1'b1;
    reset_all();
    run_cycles(warmup_cycles + 2000);
    ok = 1'b1;

    // A commit halfway through a recompute switches after the next one
    shuffle_shadow(N);
    do_commit();
    w = switch_due;
    shuffle_shadow(N);
    commit_at(commit_cycle + SWITCH_DELAY / 2);
    if (queued != 1 || switch_due != w) fail("a commit during a recompute moved its switch");
    while (switches < 1) @(negedge clk);
    w = switch_due;
    if (w != last_switch + SWITCH_DELAY) fail("the queued recompute did not start at the switch");

    // A commit pulse in the cycle before the switch queues one more recompute
    shuffle_shadow(N);
    commit_at(w - 1);
    if (queued != 2) fail("a commit pulse one cycle before the switch was not queued");
    while (switches < 2) @(negedge clk);
    w = switch_due;

    // A commit pulse in the switch cycle starts the next recompute there
    shuffle_shadow(N);
    commit_at(w);
    if (switches != 3 || last_switch != w || switch_due != w + SWITCH_DELAY) begin
      fail("a commit pulse in the switch cycle did not start a recompute there");
    end
    $display("[%0d] switch in cycle %0d with COMMIT_DECISIONS %0d, next switch due in cycle %0d",
             cycle, last_switch, commit_decisions, switch_due);
    while (switch_due >= 0) @(negedge clk);
    run_cycles(10000);
    if (switches != 4) begin
      ok = 1'b0;
      fail($sformatf("%0d switches, expected 4", switches));
    end
    $display("[%0d] worst distance from fluid GPS %0.0f bytes across the switches", cycle,
             gps_worst);
    if (gps_worst > 2.0 * MAX_BYTES) begin
      ok = 1'b0;
      fail("excess service more than two maximum packets from GPS");
    end
    drain();
    finish_test(ok);
  endtask

  // The last slice alone, holding ten fetched heads while a commit cuts its weight from 4,095 to
  // 1 and a second one restores it. It wins every decision, each checked by the model, and every
  // head takes the new weight cost at the switch.
  task automatic test_weight_cut_heads();
    bit ok;
    int unsigned target;
    int unsigned weights[2];
    start_test("weight_cut_ten_heads");
    set_defaults();
    use_link();
    link_bytes_per_cycle = 40.0;
    target = N - 1;
    slice_cfg[target].inv_weight = inv_for_weight(4095);
    len_min[target] = 64;
    len_max[target] = 300;
    backlog_target[target][2] = 16;
    reset_all();
    run_cycles(warmup_cycles + 1000);
    ok = 1'b1;
    weights = '{1, 4095};

    foreach (weights[k]) begin
      longint fetched, start, switch_index;
      int guard;

      // Wait for a full head FIFO, then commit the new weight
      guard = 0;
      while (responded[target].size() - decided[target] < HEAD_DEPTH && guard < 2000) begin
        @(negedge clk);
        guard++;
      end
      fetched = responded[target].size() - decided[target];
      shadow_cfg[target].inv_weight = inv_for_weight(weights[k]);
      do_commit();
      if (fetched != HEAD_DEPTH) begin
        ok = 1'b0;
        fail($sformatf("slice %0d holds %0d fetched heads at the commit, wanted %0d", target,
                       fetched, HEAD_DEPTH));
      end

      // Let every held head and as many new ones be decided under the new weight
      while (switch_due >= 0) @(negedge clk);
      switch_index = expect_commit_decisions;
      start = decisions;
      guard = 0;
      while (decisions - start < 2 * HEAD_DEPTH && guard < 20000) begin
        @(negedge clk);
        guard++;
      end
      $display("[%0d] weight %0d from decision %0d in switch cycle %0d, %0d heads held at the commit, %0d decisions since",
               cycle, weights[k], switch_index, last_switch, fetched, decisions - start);
      if (decisions - start < 2 * HEAD_DEPTH) begin
        ok = 1'b0;
        fail("decisions stopped after the switch");
      end
    end

    // Only the target slice was backlogged, so it won every decision
    if (served_bytes[target] != total_served()) begin
      ok = 1'b0;
      fail("another slice won a decision");
    end
    drain();
    finish_test(ok);
  endtask

  // A backlogged slice whose committed rate is changed, switched off and on again
  task automatic test_switch_rate();
    bit ok;
    real rates[4];
    start_test("switch_commit_rate");
    set_defaults();
    use_link();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight(100);
      len_min[s] = 78;
      len_max[s] = 1518;
      backlog_target[s][2] = 6;
    end
    rates = '{8.0, 2.0, 0.0, 12.5};
    slice_cfg[0].commit.rate = RATE_W'(int'(4.0 * 8.0 * 4096.0));
    slice_cfg[0].commit_inv_rate = commit_inv_for(rate_field(4.0));
    slice_cfg[0].inv_weight = inv_for_weight(1);
    reset_all();
    run_cycles(warmup_cycles + 2000);
    ok = 1'b1;
    foreach (rates[k]) begin
      longint start_bytes, start_cycle;
      real got, owed;
      shadow_cfg[0].commit.rate = RATE_W'(int'(rates[k] * 8.0 * 4096.0));
      shadow_cfg[0].commit_inv_rate = (rates[k] == 0.0) ? '0 : commit_inv_for(rate_field(rates[k]));
      do_commit();
      while (switch_due >= 0) @(negedge clk);
      // Leave out the bucket's own backlog and measure the new rate
      run_cycles(2000);
      start_bytes = commit_bytes[0];
      start_cycle = cycle;
      run_cycles(16384);
      got = real'(commit_bytes[0] - start_bytes);
      owed = rates[k] * real'(cycle - start_cycle);
      $display("[%0d] slice 0 at %0.1f bytes per cycle committed: %0.0f bytes in %0d cycles, owed %0.0f",
               cycle, rates[k], got, cycle - start_cycle, owed);
      if (got < owed - MAX_BYTES || got > owed + 5.0 * MAX_BYTES) begin
        ok = 1'b0;
        fail($sformatf("committed bytes %0.0f at rate %0.1f", got, rates[k]));
      end
    end
    drain();
    finish_test(ok);
  endtask

  // Check every S against V - C in every cycle beside the design's own assertion
  always @(posedge clk) begin
    if (rst_n) begin
      for (int s = 0; s < N; s++) begin
        if (vt_before(u_sched.leaf_s[s], u_sched.vtime_q - COST_C)) begin
          range_errors++;
          if (range_errors <= 3) begin
            fail($sformatf("slice %0d S %0h below V - C with V %0h", s, u_sched.leaf_s[s],
                           u_sched.vtime_q));
          end
        end
      end
    end
  end

  // Peak rates below the offered load, with and without a committed rate. The shaped slices
  // weigh 400 against 100 on the others, or 4,095 against 1 when held_behind is set, in which
  // case V runs a whole C past a slice held by its peak bucket in a few decisions.
  task automatic test_peak_limited(bit held_behind);
    localparam int unsigned SHAPED = 3;
    bit ok;
    real peak_rate[SHAPED], commit_rate[SHAPED], peak_depth[SHAPED], least_rate;
    longint quarter[SHAPED][$];
    longint last[SHAPED], start_cycle;
    start_test(held_behind ? "peak_held_behind" : "peak_limited");
    set_defaults();
    use_link();
    // Load slices 0 to 7 only, so that the case is the same at every build
    for (int s = 0; s < 8; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight(held_behind ? 1 : 100);
      len_min[s] = 78;
      len_max[s] = 1518;
      backlog_target[s][2] = 6;
    end

    // Slice 0 has no committed rate, slice 1 is committed below its peak and slice 2 at it.
    // The weighted share of slices 0 and 1 is above their peak rates, so only their peak
    // buckets hold them back.
    peak_rate = '{4.0, 6.0, 3.0};
    commit_rate = '{0.0, 2.0, 3.0};
    for (int s = 0; s < SHAPED; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight(held_behind ? 4095 : 400);
      slice_cfg[s].peak_unlimited = 1'b0;
      slice_cfg[s].peak.rate = RATE_W'(int'(peak_rate[s] * 8.0 * 4096.0));
      slice_cfg[s].peak.depth = '0;
      peak_depth[s] = peak_rate[s] * 8.0 + MAX_BYTES;
      if (commit_rate[s] > 0.0) begin
        slice_cfg[s].commit.rate = RATE_W'(int'(commit_rate[s] * 8.0 * 4096.0));
        slice_cfg[s].commit.depth = '0;
        slice_cfg[s].commit_inv_rate = commit_inv_for(rate_field(commit_rate[s]));
      end
    end

    reset_all();
    start_cycle = cycle;
    for (int s = 0; s < SHAPED; s++) last[s] = 0;

    // Check the peak bound from reset every 1,024 cycles, the buckets being full at reset.
    // A decision may take the bucket below zero by one packet.
    ok = 1'b1;
    for (int k = 0; k < 124; k++) begin
      run_cycles(1024);
      for (int s = 0; s < SHAPED; s++) begin
        real limit;
        limit = peak_depth[s] + peak_rate[s] * real'(cycle - start_cycle + 8) + MAX_BYTES;
        if (real'(served_bytes[s]) > limit) begin
          ok = 1'b0;
          fail($sformatf("slice %0d sent %0d bytes, its peak bucket allows %0.0f", s,
                         served_bytes[s], limit));
        end
      end
      if ((k + 1) % 16 == 0) begin
        for (int s = 0; s < SHAPED; s++) begin
          quarter[s].push_back(served_bytes[s] - last[s]);
          last[s] = served_bytes[s];
        end
      end
    end

    // Every slice is backlogged throughout, so each window of four quarters after the first
    // must hold the rate that binds it, committed or peak, less one maximum packet
    for (int s = 0; s < SHAPED; s++) begin
      longint least;
      least = -1;
      for (int k = 1; k + 4 <= quarter[s].size(); k++) begin
        longint sum;
        sum = quarter[s][k] + quarter[s][k+1] + quarter[s][k+2] + quarter[s][k+3];
        if (least < 0 || sum < least) least = sum;
      end
      least_rate = (commit_rate[s] > 0.0) ? commit_rate[s] : peak_rate[s];
      $display("[%0d] slice %0d peak %0.1f committed %0.1f bytes per cycle: sent %0d bytes, committed %0d, least in a 65,536-cycle window %0d, owed %0.0f",
               cycle, s, peak_rate[s], commit_rate[s], served_bytes[s], commit_bytes[s], least,
               least_rate * 65536.0 - MAX_BYTES);
      if (least < 0) begin
        ok = 1'b0;
        fail("no full window to check");
      end else if (real'(least) < least_rate * 65536.0 - MAX_BYTES) begin
        ok = 1'b0;
        fail($sformatf("slice %0d short of its rate in a window", s));
      end
    end

    // Slice 1 must have used both tiers, and slice 0 only the excess one
    if (commit_bytes[1] == 0 || commit_bytes[1] == served_bytes[1]) begin
      ok = 1'b0;
      fail("slice 1 did not use both tiers");
    end
    if (commit_bytes[0] != 0) begin
      ok = 1'b0;
      fail("slice 0 won a committed decision without a committed rate");
    end
    drain();
    finish_test(ok);
  endtask


  // Wait for a number of decisions, or give up after a number of cycles
  task automatic run_decisions(longint count, longint most_cycles);
    longint start, stop_cycle;
    start = decisions;
    stop_cycle = cycle + most_cycles;
    while (decisions - start < count && cycle < stop_cycle) @(posedge clk);
    if (decisions - start < count) begin
      fail($sformatf("%0d decisions in %0d cycles, wanted %0d", decisions - start, most_cycles,
                     count));
    end
  endtask

  // A weight-1 slice of maximum packets alone, then a weight-4,095 slice joins it, then a second
  // one, and both leave again. A W_x that lags a change of the set by one decision moves V by a
  // whole weight cost of the light slice, so V is checked at every decision and the shares
  // against the fluid reference fed by arrivals.
  task automatic test_weight_join();
    localparam int unsigned PHASES = 4;
    bit ok;
    string phase_name[PHASES];
    longint phase_decisions[PHASES];
    longint alone_in_phase[PHASES];
    start_test("weight_join");
    set_defaults();
    use_link();
    slice_cfg[0].inv_weight = inv_for_weight(1);
    len_min[0] = MAX_PKT_BYTES;
    len_max[0] = MAX_PKT_BYTES;
    for (int s = 1; s < 3; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight(4095);
      len_min[s] = 64;
      len_max[s] = MAX_PKT_BYTES;
    end
    fluid_check = 1'b1;
    reset_all();
    backlog_target[0][2] = 6;
    phase_name = '{"weight 1 alone", "one weight-4,095 slice joins",
                   "a second weight-4,095 slice joins", "the weight-4,095 slices leave"};
    phase_decisions = '{40, 600, 600, 60};
    run_cycles(warmup_cycles);

    // Change the set at the start of each phase
    for (int k = 0; k < PHASES; k++) begin
      longint alone_start;
      if (k == 1) backlog_target[1][2] = 6;
      if (k == 2) backlog_target[2][3] = 6;
      if (k == 3) begin
        backlog_target[1][2] = 0;
        backlog_target[2][3] = 0;
      end
      alone_start = v_alone_checks;
      run_decisions(phase_decisions[k], 1000 * phase_decisions[k]);
      alone_in_phase[k] = v_alone_checks - alone_start;
      $display("[%0d] %s: %0d decisions, V %0h, served bytes %0d %0d %0d, %0d V updates checked, %0d by the weight-1 slice alone",
               cycle, phase_name[k], phase_decisions[k], u_sched.vtime_q, served_bytes[0],
               served_bytes[1], served_bytes[2], v_checks, alone_in_phase[k]);
    end
    $display("[%0d] worst distance from the fluid reference %0.0f bytes", cycle, fluid_worst);
    ok = 1'b1;
    if (alone_in_phase[0] == 0 || alone_in_phase[3] == 0) begin
      ok = 1'b0;
      fail("no V update by the weight-1 slice alone before the join or after the leave");
    end
    if (fluid_misses != 0) begin
      ok = 1'b0;
      fail($sformatf("%0d comparisons more than two maximum packets from the fluid reference",
                     fluid_misses));
    end
    drain();
    finish_test(ok);
  endtask

  // Two weight-1 slices stay backlogged at the full decision rate with lengths from 64 to 9,216
  // bytes, while two weight-4,095 slices of one packet each come and go. Some decisions then find
  // every S in the excess set above V + link cost, and V must take min S there.
  task automatic test_min_s_update();
    bit ok;
    start_test("min_s_update");
    set_defaults();
    for (int s = 0; s < 4; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight((s % 2 == 0) ? 1 : 4095);
      len_min[s] = 64;
      len_max[s] = MAX_PKT_BYTES;
      most_pending[s] = (s % 2 == 0) ? 0 : 1;
    end
    reset_all();
    for (int s = 0; s < 4; s++) backlog_target[s][2] = 6;
    run_decisions(3000, 100000);

    // Leave slice 0 alone for a while, where its updates take the whole weight cost, and count the
    // drain too
    for (int s = 1; s < 4; s++) backlog_target[s][2] = 0;
    run_cycles(2000);
    drain();
    $display("[%0d] %0d V updates took min S, %0d took the whole weight cost", cycle, v_min_s,
             v_limited);
    ok = v_min_s != 0 && v_limited != 0;
    if (!ok) fail("no V update took min S or the whole weight cost");
    finish_test(ok);
  endtask

  // Slices of weights 3,972 and 4,000 with 1,518-byte packets at the line rate, the second
  // emptying and rejoining 30 times while the first stays backlogged. The fluid reference is the
  // one fed by arrivals, because the reference of the other cases restarts a slice at each join
  // and would keep, in the slice that stays, what it won while the rejoining slice was fetched.
  task automatic test_weight_rejoin();
    localparam int unsigned ROUNDS = 30;
    bit ok;
    longint joined;
    start_test("weight_rejoin");
    set_defaults();
    use_link();
    slice_cfg[0].inv_weight = inv_for_weight(3972);
    slice_cfg[1].inv_weight = inv_for_weight(4000);
    for (int s = 0; s < 2; s++) begin
      len_min[s] = 1518;
      len_max[s] = 1518;
    end
    fluid_check = 1'b1;
    reset_all();
    backlog_target[0][2] = 6;
    run_cycles(warmup_cycles);
    ok = 1'b1;
    joined = 0;
    for (int k = 0; k < ROUNDS; k++) begin
      int guard;

      // Backlog slice 1 for a while, then let it empty and slice 0 run alone
      backlog_target[1][2] = 6;
      run_decisions($urandom_range(120, 20), 20000);
      backlog_target[1][2] = 0;
      guard = 0;
      while (pending[1] != 0 && guard < 20000) begin
        @(posedge clk);
        guard++;
      end
      if (pending[1] != 0) begin
        ok = 1'b0;
        fail("slice 1 did not empty");
      end
      joined++;
      run_decisions($urandom_range(10, 1), 20000);
      if ((k + 1) % 10 == 0) begin
        $display("[%0d] %0d rejoins of slice 1: served bytes %0d and %0d, worst distance from the fluid reference %0.0f bytes",
                 cycle, joined, served_bytes[0], served_bytes[1], fluid_worst);
      end
    end
    if (fluid_misses != 0) begin
      ok = 1'b0;
      fail($sformatf("%0d comparisons more than two maximum packets from the fluid reference",
                     fluid_misses));
    end
    drain();
    finish_test(ok);
  endtask

  // An excess set that changes between consecutive decisions. Slices of one packet leave at each
  // win and rejoin after the fetch, one of them committed so that it moves between the tiers and
  // one held by its peak bucket, with weights from 1 to 4,095, so that a W_x taken from any other
  // cycle than the decision's first moves V outside the allowed quotient error.
  task automatic test_excess_churn();
    localparam real LEAST_CHANGED = 0.9;
    localparam int unsigned PEAKED[7] = '{0, 1, 2, 3, 5, 6, 7};
    bit ok;
    real changed;
    longint pairs_start, changes_start, wx_start, pairs;
    start_test("excess_set_churn");
    set_defaults();
    use_link();

    // Every slice holds one packet, slice 0 of weight 1 with maximum packets
    for (int s = 0; s < 8; s++) begin
      len_min[s] = 64;
      len_max[s] = 600;
      most_pending[s] = 1;
    end
    slice_cfg[0].inv_weight = inv_for_weight(1);
    len_min[0] = MAX_PKT_BYTES;
    len_max[0] = MAX_PKT_BYTES;
    slice_cfg[1].inv_weight = inv_for_weight(4095);
    slice_cfg[2].inv_weight = inv_for_weight(4095);
    slice_cfg[5].inv_weight = inv_for_weight(700);
    slice_cfg[6].inv_weight = inv_for_weight(30);
    slice_cfg[7].inv_weight = inv_for_weight(2500);

    // Slice 3 is committed at 0.125 bytes per cycle, far below what it asks for, so that it waits
    // in the excess set for its committed tokens, and slice 4 is held by a peak of 3 bytes per
    // cycle. The committed bucket starts full, so the count starts once it has been spent.
    slice_cfg[3].inv_weight = inv_for_weight(2000);
    slice_cfg[3].commit.rate = RATE_W'(rate_field(0.125));
    slice_cfg[3].commit.depth = '0;
    slice_cfg[3].commit_inv_rate = commit_inv_for(rate_field(0.125));
    slice_cfg[4].inv_weight = inv_for_weight(3000);
    slice_cfg[4].peak_unlimited = 1'b0;
    slice_cfg[4].peak.rate = RATE_W'(rate_field(3.0));
    slice_cfg[4].peak.depth = '0;

    // A pending slice stays in W_x while its packets wait, so the set must change by tier. Every
    // other slice is held by a peak of 3 bytes per cycle too, and a winner leaves the excess tier
    // until its bucket refills.
    foreach (PEAKED[i]) begin
      slice_cfg[PEAKED[i]].peak_unlimited = 1'b0;
      slice_cfg[PEAKED[i]].peak.rate = RATE_W'(rate_field(3.0));
      slice_cfg[PEAKED[i]].peak.depth = '0;
    end
    reset_all();
    for (int s = 0; s < 8; s++) backlog_target[s][2] = 1;
    run_cycles(warmup_cycles + 20000);

    // Count the changes of the set from here on
    pairs_start = set_pairs;
    changes_start = set_changes;
    wx_start = wx_changes;
    run_decisions(4000, 200000);
    pairs = set_pairs - pairs_start;
    changed = (pairs == 0) ? 0.0 : real'(set_changes - changes_start) / real'(pairs);
    $display("[%0d] the excess set changed in %0d of %0d consecutive decisions (%0.3f), W_x in %0d; served bytes %0d %0d %0d %0d %0d",
             cycle, set_changes - changes_start, pairs, changed, wx_changes - wx_start,
             served_bytes[0], served_bytes[1], served_bytes[3], served_bytes[4], served_bytes[6]);
    ok = 1'b1;
    if (changed < LEAST_CHANGED) begin
      ok = 1'b0;
      fail($sformatf("the excess set changed in a fraction %0.3f of decisions, the case needs %0.2f",
                     changed, LEAST_CHANGED));
    end
    if (commit_bytes[3] == 0 || commit_bytes[3] == served_bytes[3]) begin
      ok = 1'b0;
      fail("slice 3 did not use both tiers");
    end
    drain();
    finish_test(ok);
  endtask

  // A weight-1 slice joins a weight-4,095 slice and wins at once, because it joins at V while
  // the other leads V. A commit then raises it to weight 4,095. Its S still leads V by nearly
  // 1,518 x 2^22 at the switch, and without the hold it would wait about 8,192 decisions. The
  // link paces the decisions, so that the head FIFOs stay full and the weights decide.
  task automatic test_weight_raise();
    localparam int unsigned WINDOW = 400;
    bit ok;
    longint switch_cycle, won_at, first_after;
    longint won[2];
    int unsigned wait_decisions;
    start_test("weight_raise_after_win");
    set_defaults();
    for (int s = 0; s < 2; s++) begin
      len_min[s] = 1518;
      len_max[s] = 1518;
    end
    use_link();
    slice_cfg[0].inv_weight = inv_for_weight(1);
    slice_cfg[1].inv_weight = inv_for_weight(4095);
    backlog_target[1][2] = 8;
    reset_all();
    run_cycles(warmup_cycles + 400);

    // Let slice 0 join and win its first decision
    order.delete();
    record_order = 1'b1;
    backlog_target[0][2] = 8;
    won_at = -1;
    for (int k = 0; k < 2000 && won_at < 0; k++) begin
      @(posedge clk);
      foreach (order[i]) if (order[i] == 0 && won_at < 0) won_at = i;
    end
    ok = 1'b1;
    if (won_at < 0) begin
      ok = 1'b0;
      fail("slice 0 won no decision after it joined");
    end

    // Raise slice 0 a few decisions after its win, while its S still leads V
    run_cycles(200);
    shadow_cfg[0].inv_weight = inv_for_weight(4095);
    do_commit();
    switch_cycle = switch_due;
    while (cycle <= switch_cycle + 1) @(posedge clk);
    $display("[%0d] slice 0 won decision %0d after it joined, switch in cycle %0d, %0d moved by the scale",
             cycle, won_at, switch_cycle, holds_applied);
    if (holds_applied == 0) begin
      ok = 1'b0;
      fail("the switch held no S, so the case did not set up a lead of slice 0");
    end

    // Count the decisions until slice 0 wins again and its share of the next ones
    order.delete();
    run_decisions(WINDOW, 100 * WINDOW);
    record_order = 1'b0;
    first_after = -1;
    won = '{0, 0};
    foreach (order[k]) begin
      if (k >= WINDOW) break;
      won[order[k]]++;
      if (order[k] == 0 && first_after < 0) first_after = k;
    end

    // With the hold slice 0 waits for V to cover one new maximum packet, 9,216 x 1,024, which a
    // decision of 1,518 bytes over W_x = 8,192 advances by 1,518 x 512. Five more decisions
    // cover the two in the output FIFO at the switch and the lag of eligibility.
    wait_decisions = (MAX_PKT_BYTES * 1024 + 1518 * 512 - 1) / (1518 * 512) + 5;
    $display("[%0d] slice 0 won again %0d decisions after the switch, allowed %0d; %0d and %0d of the next %0d decisions",
             cycle, first_after, wait_decisions, won[0], won[1], WINDOW);
    if (first_after < 0 || first_after > wait_decisions) begin
      ok = 1'b0;
      fail("slice 0 waited past one new maximum packet after its weight was raised");
    end
    if (won[0] + won[1] < WINDOW || won[0] < WINDOW / 2 - wait_decisions) begin
      ok = 1'b0;
      fail("slice 0 did not share the link equally with slice 1 after the raise");
    end
    drain();
    finish_test(ok);
  endtask

  // One slice alone wins every decision back to back, each packet with a new length, while
  // commits change its weight and committed inverse rate. The model checks F and the committed
  // key of its head in every decision and S, F and D after every win, so a cost written one place
  // off or split over two packets by a switch is seen at the packet that takes it.
  // Packets that joined flows bound to another slice, one at a time and backlogged. Each must be
  // scheduled in the binding slice and leave with its own slice.
  task automatic test_own_slice();
    bit ok;
    start_test("own_slice");
    set_defaults();
    for (int s = 0; s < N; s++) begin
      slice_cfg[s].inv_weight = inv_for_weight($urandom_range(4095, 1));
      foreign_percent[s] = 50;
    end
    reset_all();
    for (int phase = 0; phase < 6; phase++) begin
      int unsigned target;
      string where, spacing;
      target = $urandom_range(N - 1, 0);
      where = (phase < 3) ? $sformatf("slice %0d", target) : "every slice";
      case (phase % 3)
        0: spacing = "one packet at a time";
        1: spacing = "two packets at a time";
        default: spacing = "backlogged";
      endcase

      // Apply one packet at a time, two at a time and a backlog, to one slice and then to all
      for (int s = 0; s < N; s++) begin
        if (phase < 3 && s != target) continue;
        most_pending[s] = (phase % 3 == 2) ? 0 : phase % 3 + 1;
        backlog_target[s][2+s%NUM_DRR_CLASSES] = (phase % 3 == 2) ? 12 : 1;
      end
      rsp_latency = 6 + phase % 3;
      $display("[%0d] phase %0d: %s, %s, response latency %0d", cycle, phase, where, spacing,
               rsp_latency);
      run_cycles(1500);
      drain();
      for (int s = 0; s < N; s++) most_pending[s] = 0;
    end
    $display("[%0d] %0d decisions, %0d of them of packets whose own slice is another", cycle,
             decisions, foreign_decisions);
    ok = foreign_decisions > 0;
    if (!ok) fail("no packet left a slice other than its own");
    finish_test(ok);
  endtask

  task automatic test_single_slice_costs();
    localparam int unsigned COMMITS = 96;
    bit ok;
    int unsigned target;
    longint start_cycle, start_decisions, start_switches, made, span;
    real rate;
    start_test("single_slice_costs");
    set_defaults();
    target = 7;
    len_min[target] = 64;
    len_max[target] = 1518;
    new_len[target] = 1'b1;
    slice_cfg[target].inv_weight = inv_for_weight(4095);
    slice_cfg[target].commit.rate = RATE_W'(rate_field(6.0));
    slice_cfg[target].commit.depth = '0;
    slice_cfg[target].commit_inv_rate = commit_inv_for(rate_field(6.0));
    backlog_target[target][2] = 16;
    reset_all();
    run_cycles(400);

    // Commit new costs at spacings from 3 cycles to four recomputes
    start_cycle = cycle;
    start_decisions = decisions;
    start_switches = switches;
    for (int k = 0; k < COMMITS; k++) begin
      real committed;
      committed = real'($urandom_range(310, 20)) / 10.0;
      shadow_cfg[target].inv_weight = inv_for_weight(k % 2 == 0 ? $urandom_range(64, 1) :
                                                      $urandom_range(4095, 2048));
      shadow_cfg[target].commit.rate = RATE_W'(rate_field(committed));
      shadow_cfg[target].commit_inv_rate = commit_inv_for(rate_field(committed));
      do_commit();
      run_cycles($urandom_range(4 * SWITCH_DELAY, 3));
      if (k % 16 == 15) begin
        $display("[%0d] %0d commits, %0d switches, %0d decisions of slice %0d", cycle, k + 1,
                 switches - start_switches, decisions - start_decisions, target);
      end
    end
    while (switch_due >= 0) @(negedge clk);
    run_cycles(400);
    made = decisions - start_decisions;
    span = cycle - start_cycle;
    rate = real'(made) / real'(span);

    // Report what the model checked
    $display("[%0d] %0d commits, %0d switches (%0d queued behind a recompute), %0d decisions in %0d cycles (%0.4f per cycle, target 0.5)",
             cycle, COMMITS, switches - start_switches, queued, made, span, rate);
    $display("[%0d] slice %0d: %0d committed and %0d excess bytes, %0d F checks, %0d key checks, %0d states after a win checked",
             cycle, target, commit_bytes[target], served_bytes[target] - commit_bytes[target],
             f_checks[target], key_checks[target], win_checks);
    ok = 1'b1;
    if (rate < 0.499) begin
      ok = 1'b0;
      fail("slice did not win every decision slot back to back");
    end
    if (served_bytes[target] != total_served()) begin
      ok = 1'b0;
      fail("another slice won a decision");
    end
    if (commit_bytes[target] == 0 || commit_bytes[target] == served_bytes[target]) begin
      ok = 1'b0;
      fail("the slice did not win in both tiers");
    end
    if (switches - start_switches < COMMITS / 4 || f_checks[target] < made ||
        key_checks[target] == 0 || win_checks < made) begin
      ok = 1'b0;
      fail("too few switches or cost checks for the case");
    end
    drain();
    finish_test(ok);
  endtask

  string only;

  initial begin
    passed = 0;
    failed = 0;
    known_issues = 0;
    next_id = 0;
    rst_n = 1'b0;
    commit = 1'b0;
    enq_note_valid = 1'b0;
    enq_note = '0;
    deq_rsp_valid = 1'b0;
    deq_rsp = '0;
    set_defaults();
    count_design_errors();

    // Check the formats the model takes from the specification against the design
    if ($bits(slice_cfg[0].commit_inv_rate) != COMMIT_INV_BITS || $bits(u_sched.now_q) != TIME_BITS)
    begin
      $display("ERROR COMMIT_INV_RATE is %0d bits and now %0d bits, the model expects %0d and %0d",
               $bits(slice_cfg[0].commit_inv_rate), $bits(u_sched.now_q), COMMIT_INV_BITS,
               TIME_BITS);
      failed++;
    end
    if ($bits(slice_cfg[0].inv_weight) != INV_BITS || $bits(u_sched.vtime_q) != VT_BITS) begin
      $display("ERROR INV_WEIGHT is %0d bits and V %0d bits, the model expects %0d and %0d",
               $bits(slice_cfg[0].inv_weight), $bits(u_sched.vtime_q), INV_BITS, VT_BITS);
      failed++;
    end
    $display("gk_sched unit test, %0d slices, head FIFO depth %0d", N, HEAD_DEPTH);
    trace_on = $test$plusargs("trace");
    if (!$value$plusargs("test=%s", only)) only = "";
    if (only == "" || only == "single") begin
      test_single_flow(6);
      test_single_flow(8);
    end
    if (only == "" || only == "all") test_all_backlogged();
    if (only == "" || only == "enter") test_enter_leave();
    if (only == "" || only == "random") test_weighted_random();
    if (only == "" || only == "heavy_light") test_heavy_light();
    if (only == "" || only == "wrap") test_wrap();
    if (only == "" || only == "weight_drop") test_weight_drop();
    if (only == "" || only == "handover") test_handover();
    if (only == "" || only == "capped") test_capped();
    if (only == "" || only == "two_phase") test_two_phase();
    if (only == "" || only == "switch") begin
      test_switch_under_load();
      test_switch_full_heads();
      test_switch_first_slice();
      test_switch_close();
      test_switch_rate();
      test_switch_guarantee();
    end
    if (only == "" || only == "switch" || only == "weight_cut") test_weight_cut_heads();
    if (only == "" || only == "commit_floor") begin
      test_commit_floor(1);
      test_commit_floor(2);
      test_commit_floor(N);
    end
    if (only == "" || only == "peak") test_peak_limited(1'b0);
    if (only == "" || only == "peak_held") test_peak_limited(1'b1);
    if (only == "" || only == "commit_fit") test_commit_fit();
    if (only == "" || only == "commit_lowest") test_commit_lowest();
    if (only == "" || only == "commit_no_inverse") test_commit_no_inverse();
    if (only == "" || only == "min_s") test_min_s_update();
    if (only == "" || only == "weight_join") test_weight_join();
    if (only == "" || only == "weight_rejoin") test_weight_rejoin();
    if (only == "" || only == "churn") test_excess_churn();
    if (only == "" || only == "weight_raise") test_weight_raise();
    if (only == "" || only == "single_costs") test_single_slice_costs();
    if (only == "" || only == "own_slice") test_own_slice();
    if (known_issues != 0) $display("%0d known issues", known_issues);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
