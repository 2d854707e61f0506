// Transaction-level reference model
class gk_ref_model;

  // Port timing, in cycles
  int adm_req_delay = 6;
  int eg_rel_visible = 2;
  int len_rel_visible = 27;
  int class_delay = 26;
  int slot_class_delay = 19;
  int ro_rel_visible = 81;
  int commit_delay = 1;
  int commit_pause = 4;
  int cap_delay = 2;
  int credit_delay = 3;
  int counter_settle = 128;
  int ingress_drop_delay = 11;
  int adm_drop_delay = 5;
  int ingress_drop_spread = 3;
  int ro_drop_delay = 80;
  int counter_read_slot = 4;

  // Shadow configuration, the active set is kept as a history of commits
  gk_slice_cfg_t shadow_slice[NUM_SLICES];
  longint shadow_commit_inv[NUM_SLICES];
  longint shadow_inv_weight[NUM_SLICES];
  gk_global_cfg_t shadow_global;
  gk_cap_change cap_history[int unsigned][$];
  int unsigned cap_default;
  gk_cfg_snapshot history[$];
  longint commits;

  // Packets that show where each commit took effect
  gk_boundary boundaries[$];
  longint witness_window = 2000;

  // Admission state
  longint last_slot;
  int unsigned slice_occ[NUM_SLICES];
  int unsigned flow_occ[int unsigned];
  gk_release releases[$];

  // Event list in cycle order
  gk_event events[$];
  longint event_order;
  longint now;

  // Results for the scoreboard, in release order
  gk_model_pkt out[$];
  longint release_count;
  longint late_release_edges;

  // Counters
  gk_counter_track counters[longint];
  longint drop_times[NUM_DROP_REASONS][$];

  // Credits
  longint credit_cycles[$];
  int unsigned credit_units[$];
  longint credit_counter;

  // Reordering
  `include "gk_ref_reorder.svh"

  // Registers
  `include "gk_ref_regs.svh"

  function new();
    reset(0);
  endfunction

  // Clear all state after rst_ni rose
  function void reset(longint cycle);
    gk_cfg_snapshot snap;
    regs_reset();
    regs_to_shadow();
    snap = new();
    snap.slice = shadow_slice;
    snap.commit_inv = shadow_commit_inv;
    snap.inv_weight = shadow_inv_weight;
    snap.global_cfg = shadow_global;
    snap.effective = -1;
    snap.generation = 0;
    history.delete();
    history.push_back(snap);
    boundaries.delete();
    foreach (slice_occ[s]) slice_occ[s] = 0;
    cap_history.delete();
    cap_default = NUM_CELLS;
    commits = 0;
    flow_occ.delete();
    releases.delete();
    events.delete();
    event_order = 0;
    now = cycle;
    out.delete();
    release_count = 0;
    late_release_edges = 0;
    counters.delete();
    foreach (drop_times[r]) drop_times[r].delete();
    drop_fifo_reset();
    last_slot = -64'sd1_000_000;
    credit_cycles.delete();
    credit_units.delete();
    credit_counter = 0;
    reorder_reset();
  endfunction

  // Configuration mirror of the registers

  // Write a shadow register as software would, ignoring refusals
  function void write_reg(int unsigned a, bit [31:0] value);
    regs[a] = value & reg_mask(a);
    regs_to_shadow();
  endfunction

  function int unsigned slice_reg(int unsigned s, int unsigned offset);
    return SLICE_BASE + s * 16'h80 + offset;
  endfunction

  function void set_inv_weight(int unsigned s, int unsigned v);
    write_reg(slice_reg(s, OFS_INV_WEIGHT), v);
  endfunction

  function void set_commit(int unsigned s, int unsigned inv_rate, int unsigned rate,
                           int unsigned depth);
    write_reg(slice_reg(s, OFS_COMMIT_INV_RATE), inv_rate);
    write_reg(slice_reg(s, OFS_COMMIT_RATE), rate);
    write_reg(slice_reg(s, OFS_COMMIT_DEPTH), depth);
  endfunction

  function void set_peak(int unsigned s, int unsigned rate, int unsigned depth, bit unlimited);
    write_reg(slice_reg(s, OFS_PEAK_RATE), {unlimited, 7'd0, 24'(rate)});
    write_reg(slice_reg(s, OFS_PEAK_DEPTH), depth);
  endfunction

  function void set_class_cap(int unsigned s, int unsigned c, int unsigned rate, int unsigned depth,
                              bit unlimited);
    write_reg(slice_reg(s, c == 0 ? OFS_CAP0_RATE : OFS_CAP1_RATE), {unlimited, 7'd0, 24'(rate)});
    write_reg(slice_reg(s, c == 0 ? OFS_CAP0_DEPTH : OFS_CAP1_DEPTH), depth);
  endfunction

  function void set_reserved(int unsigned s, int unsigned cells);
    write_reg(slice_reg(s, OFS_RESERVED), cells);
  endfunction

  function void set_alpha(int unsigned s, int k);
    write_reg(slice_reg(s, OFS_ALPHA), 3'(k));
  endfunction

  function void set_held_cap(int unsigned s, int unsigned cells);
    write_reg(slice_reg(s, OFS_HELD_CAP), cells);
  endfunction

  function void set_reorder_enable(int unsigned s, bit en);
    write_reg(slice_reg(s, OFS_REORDER_EN), en);
  endfunction

  function void set_class_quantum(int unsigned s, int unsigned c, int unsigned bytes);
    write_reg(slice_reg(s, OFS_QUANTUM + 4 * (c - FIRST_DRR_CLASS)), bytes);
  endfunction

  function void set_flow_quantum(int unsigned v);
    write_reg(REG_FLOW_QUANTUM, v);
  endfunction

  function void set_timer(int unsigned tick_factor, int unsigned timeout_ticks);
    write_reg(REG_TICK_FACTOR, tick_factor);
    write_reg(REG_TIMEOUT_TICKS, timeout_ticks);
  endfunction

  // Schedule a flow cap write, seen by admissions from cycle + cap_delay
  function void set_flow_cap(int unsigned f, int unsigned cells, longint cycle);
    gk_cap_change change;
    change = new();
    change.effective = cycle + cap_delay;
    change.value = cells;
    cap_history[f].push_back(change);
  endfunction

  // Cap of a flow as an admission at cycle sees it
  function int unsigned cap_at(int unsigned f, longint cycle);
    if (cap_history.exists(f)) begin
      for (int i = cap_history[f].size() - 1; i >= 0; i--) begin
        if (cap_history[f][i].effective <= cycle) return cap_history[f][i].value;
      end
    end
    return cap_default;
  endfunction

  function int unsigned flow_cap(int unsigned f);
    return cap_at(f, now);
  endfunction

  // Copy every shadow to the active set from cycle + commit_delay
  function void commit(longint cycle);
    gk_cfg_snapshot snap;
    gk_boundary b;
    snap = new();
    snap.slice = shadow_slice;
    snap.commit_inv = shadow_commit_inv;
    snap.inv_weight = shadow_inv_weight;
    snap.global_cfg = shadow_global;
    snap.effective = cycle + commit_delay;
    snap.generation = history.size();
    history.push_back(snap);
    commits++;
    ticks_commit(history[history.size()-2], snap);
    b = new();
    b.generation = snap.generation;
    b.access = cycle;
    b.effective = snap.effective;
    boundaries.push_back(b);
  endfunction

  // Boundary of the latest commit, for tests that ask for witnesses on both sides
  function gk_boundary last_boundary();
    if (boundaries.size() == 0) return null;
    return boundaries[$];
  endfunction

  // Name the first packet admitted under each commit, and keep the packets near it whose
  // admission outcome the settings on the other side would have changed
  function void note_admission(gk_model_pkt mp, longint t, bit admitted, gk_drop_e reason);
    foreach (boundaries[i]) begin
      gk_boundary b;
      gk_cfg_snapshot other;
      gk_drop_e other_reason;
      bit other_admitted;
      b = boundaries[i];
      if (mp.cfg.generation >= b.generation && !b.named) begin
        b.named = 1'b1;
        b.first_id = mp.id;
        b.first_request = t;
      end
      if (t < b.effective - witness_window || t > b.effective + witness_window) continue;
      if (mp.cfg.generation == b.generation) other = history[b.generation-1];
      else if (mp.cfg.generation + 1 == b.generation) other = history[b.generation];
      else continue;
      other_admitted = admit_check(mp.slice, mp.flow, mp.ncells, t, other_reason, other);
      if (other_admitted != admitted || other_reason != reason)
        add_witness(b, mp, 1'b0, admitted ? 0 : int'(reason),
                    other_admitted ? 0 : int'(other_reason));
    end
  endfunction

  function void add_witness(gk_boundary b, gk_model_pkt mp, bit reorder, int expect_code,
                            int other_code);
    gk_witness w;
    w = new();
    w.mp = mp;
    w.after = mp.cfg.generation >= b.generation;
    w.reorder = reorder;
    w.expect_code = expect_code;
    w.other_code = other_code;
    b.witnesses.push_back(w);
  endfunction

  // Active configuration at a cycle
  function gk_cfg_snapshot cfg_at(longint cycle);
    for (int i = history.size() - 1; i > 0; i--) begin
      if (history[i].effective <= cycle) return history[i];
    end
    return history[0];
  endfunction

  // First cycle at or after t in which admission is not paused, a commit in the pause restarts it
  function longint admission_open(longint t);
    foreach (history[i]) begin
      if (i > 0 && t >= history[i].effective && t < history[i].effective + commit_pause)
        t = history[i].effective + commit_pause;
    end
    return t;
  endfunction

  // Decision slots. Every decided packet takes one, at most one every two cycles, and a request
  // that falls due in a pause waits for its end, so the slots behind it catch up later.

  function longint queue_slot(longint due, bit request);
    longint t;
    t = due > last_slot + 2 ? due : last_slot + 2;
    if (request) t = admission_open(t);
    last_slot = t;
    return t;
  endfunction

  // Cycles by which a late slot holds an ingress outcome past tlast + class_delay
  function longint slot_hold(gk_model_pkt mp);
    longint hold;
    hold = mp.adm_cycle + slot_class_delay - (mp.pkt.last_cycle + class_delay);
    return hold > 0 ? hold : 0;
  endfunction

  function longint ingress_time(gk_model_pkt mp, longint nominal);
    return nominal + slot_hold(mp);
  endfunction

  // Event list

  function gk_event new_event(longint cycle, gk_event_e kind);
    gk_event ev;
    ev = new();
    ev.cycle = cycle;
    ev.kind = kind;
    ev.order = event_order++;
    return ev;
  endfunction

  // Insert in cycle order, same-cycle events by kind then arrival
  function void add_event(gk_event ev);
    int i;
    i = events.size();
    while (i > 0 && event_after(events[i-1], ev)) i--;
    events.insert(i, ev);
  endfunction

  function bit event_after(gk_event a, gk_event b);
    if (a.cycle != b.cycle) return a.cycle > b.cycle;
    if (a.kind != b.kind) return a.kind > b.kind;
    return a.order > b.order;
  endfunction

  // Run every event before cycle
  function void advance(longint cycle);
    if (cycle > now) now = cycle;
    while (events.size() > 0 && events[0].cycle < cycle) begin
      gk_event ev;
      ev = events.pop_front();
      case (ev.kind)
        EV_ADMIT: admit(ev);
        EV_TIMEOUT: wheel_tick(ev);
        EV_CLASSIFY: classify(ev.mp, ev.cycle);
        default: ;
      endcase
    end
  endfunction

  function void flush();
    advance(64'h3fff_ffff_ffff_ffff);
  endfunction

  // Counters

  function longint counter_key(int kind, int unsigned s, int unsigned r);
    return longint'(kind) * 64'd1_000_000 + longint'(s) * 64'd16 + longint'(r);
  endfunction

  function void count(int kind, int unsigned s, int unsigned r, longint cycle,
                      longint unsigned amount);
    longint key;
    key = counter_key(kind, s, r);
    if (!counters.exists(key)) counters[key] = new();
    counters[key].add(cycle, amount);
  endfunction

  function gk_counter_track counter(int kind, int unsigned s, int unsigned r);
    longint key;
    key = counter_key(kind, s, r);
    if (!counters.exists(key)) counters[key] = new();
    return counters[key];
  endfunction

  // A drop, counted from its trigger cycle, and its event sent to the counters between the two
  // given cycles
  function void count_drop(gk_model_pkt mp, gk_drop_e reason, longint cycle, longint sent_first,
                           longint sent_last);
    drop_event(reason == DROP_TUSER ? counter_key(CNT_TUSER, 0, 0) :
               counter_key(CNT_DROP, mp.slice, reason), sent_first, sent_last,
               reason != DROP_DUPLICATE && reason != DROP_LATE);
    drop_times[reason].push_back(cycle);
    mp.drop = reason;
    mp.fate = FATE_DROPPED;
    if (reason == DROP_TUSER) count(CNT_TUSER, 0, 0, cycle, 1);
    else count(CNT_DROP, mp.slice, reason, cycle, 1);
    out.push_back(mp);
  endfunction

  // Parsing

  // Frame lanes of the first two beats, low tkeep lanes read as zero. data holds either 64
  // bytes for every beat or only the bytes whose tkeep bit is set.
  function void header_lanes(gk_packet p, output byte unsigned lanes[2*BEAT_BYTES]);
    int unsigned next;
    bit aligned;
    foreach (lanes[i]) lanes[i] = 0;
    if (p.keep.size() == 0) begin
      foreach (lanes[i]) if (i < p.data.size()) lanes[i] = p.data[i];
      return;
    end
    aligned = p.data.size() == BEAT_BYTES * p.keep.size();
    next = 0;
    foreach (p.keep[b]) begin
      if (b >= 2) break;
      for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
        if (aligned) begin
          if (p.keep[b][i]) lanes[b*BEAT_BYTES+i] = p.data[b*BEAT_BYTES+i];
        end else if (p.keep[b][i]) begin
          if (next < p.data.size()) lanes[b*BEAT_BYTES+i] = p.data[next];
          next++;
        end
      end
    end
  endfunction

  // Bytes whose tkeep bit is set, in order
  function void payload(gk_packet p, ref byte unsigned bytes[$]);
    bytes.delete();
    if (p.keep.size() == 0 || p.data.size() != BEAT_BYTES * p.keep.size()) begin
      bytes = p.data;
      return;
    end
    foreach (p.keep[b]) begin
      for (int unsigned i = 0; i < BEAT_BYTES; i++)
        if (p.keep[b][i]) bytes.push_back(p.data[b*BEAT_BYTES+i]);
    end
  endfunction

  // Beat rules from beat first to beat last, with the running count
  function bit beats_bad(gk_packet p, int unsigned first, int unsigned last,
                         ref int unsigned count);
    int unsigned beats;
    beats = p.keep.size() > 0 ? p.keep.size() : beats_for_len(LEN_W'(p.data.size()));
    for (int unsigned b = first; b <= last && b < beats; b++) begin
      int unsigned ones;
      bit [KEEP_W-1:0] keep;
      if (p.keep.size() > 0) keep = p.keep[b];
      else begin
        ones = p.data.size() - b * BEAT_BYTES;
        keep = ones >= BEAT_BYTES ? '1 : KEEP_W'((65'd1 << ones) - 1);
      end
      ones = $countones(keep);
      count += ones;
      if (b != beats - 1 && keep != '1) return 1'b1;
      if (b == beats - 1 && (ones == 0 || keep != KEEP_W'((65'd1 << ones) - 1))) return 1'b1;
      if (count > p.length) return 1'b1;
      if (b == beats - 1 && count != p.length) return 1'b1;
    end
    return 1'b0;
  endfunction

  function int unsigned lane16(byte unsigned lanes[2*BEAT_BYTES], int unsigned at);
    if (at + 1 >= 2 * BEAT_BYTES) return 0;
    return {lanes[at], lanes[at+1]};
  endfunction

  // Checks at the decision beat, the first that fails gives the reason
  function gk_drop_e parse(gk_packet p, output bit has_seq, output bit [SEQ_W-1:0] seq);
    byte unsigned h[2*BEAT_BYTES];
    int unsigned len;
    int unsigned l2;
    int unsigned l4;
    int unsigned ethertype;
    int unsigned l_ip;
    int unsigned udp_expect;
    int unsigned gtp;
    int unsigned flags;
    int unsigned count;
    bit v4;
    int unsigned ihl;

    has_seq = 1'b0;
    seq = '0;
    len = p.length;
    header_lanes(p, h);

    // classifier fields and length range
    if (p.flow >= NUM_FLOWS || p.slice >= NUM_SLICES) return DROP_TUSER;
    if (p.reorder_en && p.ctx >= NUM_CONTEXTS) return DROP_TUSER;
    if (len < MIN_PKT_BYTES || len > MAX_PKT_BYTES) return DROP_LENGTH;

    // Ethernet with one optional VLAN tag
    l2 = lane16(h, 12) == 16'h8100 ? 18 : 14;
    if (l2 > len) return DROP_LENGTH;
    ethertype = lane16(h, l2 - 2);
    if (ethertype != 16'h0800 && ethertype != 16'h86dd) return DROP_ETH;
    v4 = ethertype == 16'h0800;

    // IPv4 or IPv6
    if (v4) begin
      ihl = h[l2] & 8'h0f;
      l4 = l2 + (ihl < 5 ? 20 : 4 * ihl);
      if (l4 > len) return DROP_LENGTH;
      if ((h[l2] >> 4) != 4 || ihl < 5) return DROP_IP;
      if ((lane16(h, l2 + 6) & 16'h3fff) != 0) return DROP_IP;
      if (h[l2+9] != 17) return DROP_IP;
      l_ip = l2 + lane16(h, l2 + 2);
      udp_expect = lane16(h, l2 + 2) - 4 * ihl;
    end else begin
      l4 = l2 + 40;
      if (l4 > len) return DROP_LENGTH;
      if ((h[l2] >> 4) != 6 || h[l2+6] != 17) return DROP_IP;
      l_ip = l2 + 40 + lane16(h, l2 + 4);
      udp_expect = lane16(h, l2 + 4);
    end

    // UDP
    if (l4 + 8 > len) return DROP_LENGTH;
    if (lane16(h, l4 + 2) != GTPU_PORT) return DROP_UDP;

    // GTPv1-U
    gtp = l4 + 8;
    flags = h[gtp];
    if (gtp + ((flags & 8'h07) != 0 ? 12 : 8) > len) return DROP_LENGTH;
    if ((flags >> 5) != 1 || (flags & 8'h10) == 0 || h[gtp+1] != GTP_GPDU) return DROP_GTP;

    // length fields, padding only up to the minimum frame
    if (len != l_ip && !(l_ip < MIN_FRAME_BYTES && len == MIN_FRAME_BYTES)) return DROP_LENGTH;
    if (lane16(h, l4 + 4) != udp_expect) return DROP_LENGTH;
    if (lane16(h, gtp + 2) + 16 != lane16(h, l4 + 4)) return DROP_LENGTH;

    // beats up to the decision beat
    count = 0;
    if (beats_bad(p, 0, 1, count)) return DROP_LENGTH;

    has_seq = (flags & 8'h02) != 0;
    seq = SEQ_W'(lane16(h, gtp + 8));
    return DROP_NONE;
  endfunction

  // Packet path

  // Take a packet accepted at s_axis
  function void ingress(gk_packet p);
    gk_model_pkt mp;
    gk_drop_e reason;
    int unsigned count;
    gk_event ev;

    mp = new(p);
    reason = parse(p, mp.has_seq, mp.seq);
    count = 0;
    void'(beats_bad(p, 0, 1, count));
    mp.tail_length = beats_bad(p, 2, MAX_PKT_BEATS + 1024, count);

    // parser drops take their queue slot too, so their events keep packet order
    mp.parse_drop = reason;
    ev = new_event(p.decision_cycle + adm_req_delay + (p.first_cycle == p.last_cycle ? 1 : 0),
                   EV_ADMIT);
    ev.mp = mp;
    add_event(ev);
  endfunction

  // Admission shared-pool threshold
  function int unsigned alpha_limit(int unsigned free_shared, logic signed [ALPHA_W-1:0] k);
    if (k >= 0) return free_shared << k;
    return free_shared >> (-k);
  endfunction

  function bit admit_check(int unsigned s, int unsigned f, int unsigned n, longint cycle,
                           output gk_drop_e reason, input gk_cfg_snapshot use_cfg = null);
    gk_cfg_snapshot cfg;
    int unsigned total_occ;
    int unsigned used;
    int unsigned free_shared;
    int unsigned reserved;
    int unsigned need;
    int unsigned over;
    int unsigned occ;
    int unsigned focc;

    cfg = use_cfg != null ? use_cfg : cfg_at(cycle);
    total_occ = 0;
    used = 0;
    foreach (slice_occ[i]) begin
      total_occ += slice_occ[i];
      used += (slice_occ[i] > cfg.slice[i].reserved) ? slice_occ[i] : cfg.slice[i].reserved;
    end
    free_shared = used < NUM_CELLS ? NUM_CELLS - used : 0;
    occ = slice_occ[s];
    reserved = cfg.slice[s].reserved;
    focc = flow_occ.exists(f) ? flow_occ[f] : 0;

    reason = DROP_NONE;
    if (focc + n > cap_at(f, cycle)) begin
      reason = DROP_FLOW_CAP;
      return 1'b0;
    end
    if (n > NUM_CELLS - total_occ) begin
      reason = DROP_BUFFER;
      return 1'b0;
    end
    if (occ + n <= reserved) return 1'b1;
    need = occ + n - ((occ > reserved) ? occ : reserved);
    over = (occ > reserved) ? occ - reserved : 0;
    if (need <= free_shared && over + need <= alpha_limit(free_shared, cfg.slice[s].alpha_shift))
      return 1'b1;
    reason = DROP_BUFFER;
    return 1'b0;
  endfunction

  // Apply every release seen by a request at cycle
  function void apply_releases(longint cycle);
    int i;
    i = 0;
    while (i < releases.size()) begin
      if (releases[i].visible <= cycle) begin
        gk_release r;
        r = releases[i];
        releases.delete(i);
        if (slice_occ[r.slice] < r.ncells || !flow_occ.exists(r.flow) ||
            flow_occ[r.flow] < r.ncells)
          model_error($sformatf("occupancy release underflow slice %0d flow %0d", r.slice,
                                r.flow));
        else begin
          slice_occ[r.slice] -= r.ncells;
          flow_occ[r.flow] -= r.ncells;
          if (flow_occ[r.flow] == 0) flow_occ.delete(r.flow);
        end
      end else i++;
    end
  endfunction

  function void add_release(gk_model_pkt mp, longint visible, bit held = 1'b0);
    gk_release r;
    r = new();
    r.visible = visible;
    r.held = held;
    r.slice = mp.slice;
    r.flow = mp.flow;
    r.ncells = mp.ncells;
    releases.push_back(r);
  endfunction

  function void admit(gk_event ev);
    gk_model_pkt mp;
    gk_drop_e reason;
    longint t;
    bit admitted;

    mp = ev.mp;
    t = ev.cycle;
    // a slot that waits for the pause or for the slot ahead comes back later
    if (!mp.slotted) begin
      mp.slotted = 1'b1;
      t = queue_slot(ev.cycle, mp.parse_drop == DROP_NONE);
      mp.slip = t - ev.cycle;
      if (t != ev.cycle) begin
        ev.cycle = t;
        add_event(ev);
        return;
      end
    end
    if (mp.parse_drop != DROP_NONE) begin
      longint sent;
      sent = mp.pkt.decision_cycle + ingress_drop_delay +
          (mp.pkt.first_cycle == mp.pkt.last_cycle ? 1 : 0) + mp.slip;
      count_drop(mp, mp.parse_drop, mp.pkt.decision_cycle, sent, sent + ingress_drop_spread);
      return;
    end
    mp.adm_cycle = t;
    mp.cfg = cfg_at(t);

    // Count requests at the edge of a release held by a late slot
    foreach (releases[i]) begin
      if (releases[i].held && (releases[i].visible == t || releases[i].visible == t + 1)) begin
        late_release_edges++;
        break;
      end
    end
    apply_releases(t);

    admitted = admit_check(mp.slice, mp.flow, mp.ncells, t, reason);
    note_admission(mp, t, admitted, reason);
    if (!admitted) begin
      count_drop(mp, reason, t, t + adm_drop_delay, t + adm_drop_delay + ingress_drop_spread);
      return;
    end
    slice_occ[mp.slice] += mp.ncells;
    if (!flow_occ.exists(mp.flow)) flow_occ[mp.flow] = 0;
    flow_occ[mp.flow] += mp.ncells;

    // frame length errors found at tlast release the whole charge
    if (mp.tail_length) begin
      begin
        longint sent;
        sent = ingress_time(mp, mp.pkt.last_cycle + class_delay);
        count_drop(mp, DROP_LENGTH, mp.pkt.last_cycle, sent, sent + ingress_drop_spread);
      end
      add_release(mp, ingress_time(mp, mp.pkt.last_cycle + len_rel_visible), slot_hold(mp) > 0);
      releases[$].from_ingress = 1'b1;
      return;
    end
    mp.class_cycle = ingress_time(mp, mp.pkt.last_cycle + class_delay);
    ev = new_event(mp.class_cycle, EV_CLASSIFY);
    ev.mp = mp;
    add_event(ev);
  endfunction

  // Hand a packet to the release queue
  function void release_pkt(gk_model_pkt mp, longint cycle);
    mp.fate = FATE_RELEASED;
    mp.release_cycle = cycle;
    mp.release_latest = cycle;
    mp.release_index = release_count++;
    out.push_back(mp);
  endfunction

  // Account a packet seen leaving m_axis
  function void egress(gk_model_pkt mp, gk_packet p);
    add_release(mp, p.last_cycle + eg_rel_visible);
    count_tx(mp, p);
  endfunction

  function void count_tx(gk_model_pkt mp, gk_packet p);
    mp.fate = FATE_SENT;
    count(CNT_TX_BYTES, mp.slice, 0, p.last_cycle, mp.pkt.length);
    count(CNT_TX_PACKETS, mp.slice, 0, p.last_cycle, 1);
  endfunction

  // Credits

  function void credit(longint cycle, int unsigned amount);
    int i;
    i = credit_cycles.size();
    while (i > 0 && credit_cycles[i-1] > cycle) i--;
    credit_cycles.insert(i, cycle);
    credit_units.insert(i, amount);
  endfunction

  // Counter a packet with its first beat at cycle could have seen, returns in order with saturation
  function longint credit_balance(longint cycle);
    while (credit_cycles.size() > 0 && credit_cycles[0] + credit_delay <= cycle) begin
      credit_counter += credit_units.pop_front();
      void'(credit_cycles.pop_front());
      if (credit_counter > 65535) credit_counter = 65535;
    end
    return credit_counter;
  endfunction

  function void credit_debit(int unsigned beats);
    credit_counter -= beats;
  endfunction

  // Errors found inside the model
  int unsigned errors;
  string messages[$];

  function void model_error(string msg);
    errors++;
    messages.push_back(msg);
    $display("MODEL ERROR at %0d: %s", now, msg);
  endfunction

endclass
