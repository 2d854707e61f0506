// Model bookkeeping types

// Committed cost format: cycles per byte with 15 fraction bits in 24 bits. COMMIT_RATE counts
// 2^-15 bytes per cycle, and a nonzero rate must lie from the lowest rate to the line rate.
localparam int unsigned COMMIT_INV_BITS = 24;
localparam int unsigned COMMIT_FRAC_BITS = 15;
localparam int unsigned COMMIT_RATE_MIN = 128;
localparam int unsigned COMMIT_RATE_MAX = 1_024_000;
localparam int unsigned COMMIT_INV_MAX = (1 << (15 + COMMIT_FRAC_BITS)) / COMMIT_RATE_MIN;

// COMMIT_INV_RATE for a COMMIT_RATE field, round(2^30 / rate)
function automatic int unsigned commit_inv_for(int unsigned rate);
  longint one;
  one = longint'(1) << (15 + COMMIT_FRAC_BITS);
  return rate == 0 ? 0 : int'((one + rate / 2) / rate);
endfunction

// Weight format: INV_WEIGHT is round(2^22 / weight) in 22 bits, from weight 4,096 (1,024) down
// to weight 1, which takes 2^22 - 1 because 2^22 does not fit
localparam int unsigned INV_WEIGHT_BITS = 22;
localparam int unsigned INV_WEIGHT_MIN = 1024;
localparam int unsigned INV_WEIGHT_MAX = (1 << INV_WEIGHT_BITS) - 1;
localparam int unsigned INV_WEIGHT_RESET = 16384;
localparam longint WEIGHT_ONE = longint'(1) << INV_WEIGHT_BITS;

// Largest weight cost C, one maximum packet at weight 1
localparam longint WEIGHT_COST_MAX = longint'(MAX_PKT_BYTES) << INV_WEIGHT_BITS;

// INV_WEIGHT for a weight
function automatic int unsigned inv_for_weight(int unsigned weight);
  longint inv;
  inv = (WEIGHT_ONE + weight / 2) / weight;
  return inv > INV_WEIGHT_MAX ? INV_WEIGHT_MAX : int'(inv);
endfunction

// Effective weight E of an inverse weight, the weight by which the excess is shared
function automatic real effective_weight(longint inv);
  return real'(WEIGHT_ONE) / real'(inv);
endfunction

// Lag of D behind now that the odd-cycle updates and a committed win allow, in 2^-15 cycle
localparam longint COMMIT_LAG = 64'sd1 << 35;

// D after a committed win. D is held within [now - LAG, now] before the cost is added, so a
// slice that waited keeps its lag and a slice that was served ahead of its deadlines keeps no lead.
function automatic longint commit_deadline(longint deadline, longint now_fine, longint cost);
  longint held;
  held = deadline < now_fine - COMMIT_LAG ? now_fine - COMMIT_LAG : deadline;
  return (held < now_fine ? held : now_fine) + cost;
endfunction

typedef enum int {
  FATE_PENDING,
  FATE_DROPPED,
  FATE_HELD,
  FATE_RELEASED,
  FATE_SENT
} gk_fate_e;

// Counter kinds
localparam int CNT_TX_BYTES = 0;
localparam int CNT_TX_PACKETS = 1;
localparam int CNT_DROP = 2;
localparam int CNT_TUSER = 3;

// Same-cycle order: an arrival is classified before a timer event
typedef enum int {
  EV_ADMIT,
  EV_CLASSIFY,
  EV_TIMEOUT
} gk_event_e;

typedef class gk_cfg_snapshot;

// Packet as the model tracks it
class gk_model_pkt;
  gk_packet pkt;
  int unsigned id;
  int unsigned slice;
  int unsigned flow;
  int unsigned ctx;
  int unsigned ncells;
  gk_drop_e drop;
  gk_drop_e parse_drop;
  gk_fate_e fate;
  bit slotted;
  longint slip;
  bit has_seq;
  bit [SEQ_W-1:0] seq;
  bit tail_length;
  bit reorder_on;
  bit in_order;
  bit open;
  bit seen_out;
  longint adm_cycle;
  longint class_cycle;
  longint release_cycle;
  longint release_latest;
  longint release_index;
  // Arrival-side settings taken at the admission request
  gk_cfg_snapshot cfg;

  function new(gk_packet p);
    pkt = p;
    id = p.id;
    slice = p.slice;
    flow = p.flow;
    ctx = p.ctx;
    ncells = cells_for_len(p.length);
    drop = DROP_NONE;
    parse_drop = DROP_NONE;
    fate = FATE_PENDING;
  endfunction

  function string sprint();
    return $sformatf("%s seq=%0d/%0d", pkt.sprint(), has_seq, seq);
  endfunction
endclass

// Timed event of the model
class gk_event;
  longint cycle;
  longint order;
  gk_event_e kind;
  gk_model_pkt mp;
  int unsigned index;
  int unsigned value;
endclass

// Occupancy release, seen by requests from cycle visible
class gk_release;
  longint visible;
  int unsigned slice;
  int unsigned flow;
  int unsigned ncells;
  bit from_ingress;
  bit held;
endclass

// Counter value over time
class gk_counter_track;
  longint cycles[$];
  longint unsigned values[$];

  function void add(longint cycle, longint unsigned amount);
    int i;
    // keep the history sorted, events may be logged slightly out of order
    i = cycles.size();
    while (i > 0 && cycles[i-1] > cycle) i--;
    cycles.insert(i, cycle);
    values.insert(i, (i > 0 ? values[i-1] : 0));
    for (int j = i; j < values.size(); j++) values[j] += amount;
  endfunction

  function longint unsigned at(longint cycle);
    for (int i = cycles.size() - 1; i >= 0; i--) begin
      if (cycles[i] <= cycle) return values[i];
    end
    return 0;
  endfunction
endclass

// Active configuration captured by a commit
class gk_cfg_snapshot;
  gk_slice_cfg_t slice[NUM_SLICES];
  // INV_WEIGHT as the register holds it, kept apart from the design's config struct
  longint inv_weight[NUM_SLICES];
  // COMMIT_INV_RATE as the register holds it, kept apart from the design's config struct
  longint commit_inv[NUM_SLICES];
  gk_global_cfg_t global_cfg;
  longint effective;
  int unsigned generation;
endclass

// Packet whose outcome differs between the settings before and after a commit
class gk_witness;
  gk_model_pkt mp;
  bit after;
  bit reorder;
  int expect_code;
  int other_code;
  bit contradicted;
endclass

// Packet and decision at which the settings of one commit apply
class gk_boundary;
  int unsigned generation;
  longint access;
  longint effective;
  bit named;
  int unsigned first_id;
  longint first_request;
  int unsigned admitted_before;
  gk_witness witnesses[$];
  bit need_admission;
  bit need_reorder;
  int unsigned in_flight;
  longint decision;
endclass

// Flow cap written through the indirect window
class gk_cap_change;
  longint effective;
  int unsigned value;
endclass

// Entry of the hole timer wheel. Its placement falls somewhere from first to last, and entries
// placed the same way keep their order.
class gk_wheel_entry;
  int unsigned ctx;
  int tick;
  int late_tick;
  bit by_timer;
  longint first;
  longint last;
  longint order;
  bit fired;
  longint window_end;
  gk_model_pkt released[$];
endclass

// Reorder context row
class gk_ctx;
  bit synced;
  bit [SEQ_W-1:0] expected;
  gk_model_pkt held[WINDOW];
  bit [WINDOW-1:0] released;
  bit [WINDOW-1:0] forward;
  int unsigned held_count;
  int unsigned hold_slice;
  bit armed;
  longint arm_cycle;
  longint arm_latest;
  int unsigned timeout_ticks;
  longint deadline;
  int due_tick;
  int late_tick;
  gk_wheel_entry entry;
  gk_wheel_entry fired_entry;
  gk_ctx pending;
  int unsigned pending_held[NUM_SLICES];
  longint window_end;
  gk_model_pkt pend_pkts[$];
  int pend_codes[$];
  gk_model_pkt act_pkts[$];
  int act_codes[$];

  function gk_ctx clone();
    gk_ctx c;
    c = new();
    c.synced = synced;
    c.expected = expected;
    c.held = held;
    c.released = released;
    c.forward = forward;
    c.held_count = held_count;
    c.hold_slice = hold_slice;
    c.armed = armed;
    c.arm_cycle = arm_cycle;
    c.arm_latest = arm_latest;
    c.timeout_ticks = timeout_ticks;
    c.deadline = deadline;
    c.due_tick = due_tick;
    c.late_tick = late_tick;
    return c;
  endfunction
endclass
