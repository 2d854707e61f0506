// Scheduler definitions
package gk_sched_pkg;

  import gk_pkg::*;

  // Costs and virtual time
  localparam int unsigned COST_W = LEN_W + INV_W;
  localparam int unsigned VT_W = VTIME_W;
  localparam int unsigned WEIGHT_SHIFT = INV_W;
  localparam logic [VT_W-1:0] MAX_COST = VT_W'(MAX_PKT_BYTES) << WEIGHT_SHIFT;

  // Effective weights 2^22 / INV_WEIGHT with 16 fraction bits, at most 4,096 for the smallest
  // inverse, and their sum over every slice
  localparam int unsigned WEIGHT_FRAC_W = 16;
  localparam int unsigned WEIGHT_W = INV_W - $clog2(MIN_INV_WEIGHT) + 1 + WEIGHT_FRAC_W;
  localparam int unsigned WSUM_W = WEIGHT_W + $clog2(NUM_SLICES);

  // Reciprocals: a mantissa in [1, 2) with 18 fraction bits, and the Newton error 1 - u r in
  // 2^-24, below 2^-8.9 in magnitude
  localparam int unsigned MANT_W = 19;
  localparam int unsigned EPS_W = 18;
  localparam int unsigned EPS_FRAC_W = 24;

  // Margins on the Newton error in 2^-24, so that every weight is at or above its exact value and
  // every link cost at or below its exact quotient. They cover the error of one Newton step
  // (2^-17.98), the truncated mantissa (2^-18) and the truncated weight (one unit).
  localparam int unsigned WEIGHT_MARGIN = 512;
  localparam int unsigned LINK_MARGIN = 256;

  // Committed deadlines and now, in 2^-15 cycle. A committed cost is below 2^37 because
  // COMMIT_INV_RATE is at most 2^23. D leads now by at most LEAD_COSTS maximum committed costs
  // of its slice plus one cost and falls at most LAG behind it, so keys span 3 x 7.73e10 + 2^35
  // of the 2^38 half range.
  localparam int unsigned TIME_W = 39;
  localparam int unsigned TIME_FRAC_W = 15;
  localparam int unsigned CCOST_W = 37;
  localparam int unsigned LEAD_COSTS = 1;

  // The tree compares committed keys and excess finish times in one field wide enough for both
  localparam int unsigned KEY_W = (TIME_W > VT_W) ? TIME_W : VT_W;
  localparam int unsigned KEY_PAD_W = KEY_W - TIME_W;
  localparam int unsigned FINISH_PAD_W = KEY_W - VT_W;
  localparam logic [TIME_W-1:0] NOW_STEP = TIME_W'(1) << TIME_FRAC_W;
  localparam logic [TIME_W-1:0] LAG = TIME_W'(1) << 35;

  // Largest committed cost, and the largest lead of D over now after a win
  localparam logic [TIME_W-1:0] MAX_COMMIT_COST = TIME_W'(MAX_PKT_BYTES) * TIME_W'(MAX_COMMIT_INV);
  localparam logic [TIME_W-1:0] MAX_LEAD = TIME_W'(LEAD_COSTS + 1) * MAX_COMMIT_COST;

  // Head FIFO and request tracking
  localparam int unsigned HEAD_DEPTH = 10;
  localparam int unsigned HEAD_PTR_W = $clog2(HEAD_DEPTH);
  localparam int unsigned HEAD_CNT_W = $clog2(HEAD_DEPTH + 1);
  // The head and three more entries of each FIFO are kept in flops, the rest in RAM. A slice that
  // wins every decision reaches the fourth entry just as the refill read at its first win lands.
  // The head and the next two entries carry their costs, and the fourth its length alone.
  localparam int unsigned FRONT_DEPTH = 4;
  localparam int unsigned FRONT_PTR_W = $clog2(FRONT_DEPTH);
  localparam int unsigned FRONT_CNT_W = $clog2(FRONT_DEPTH + 1);
  localparam int unsigned TAG_DEPTH = 16;
  localparam int unsigned TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;

  // Selection tree
  localparam int unsigned GROUP_SIZE = (NUM_SLICES < 8) ? NUM_SLICES : 8;
  localparam int unsigned NUM_GROUPS = NUM_SLICES / GROUP_SIZE;

  // Class picker
  localparam int unsigned DEFICIT_W = QUANTUM_W + 2;
  localparam int unsigned DRR_PTR_W = $clog2(NUM_DRR_CLASSES);

  // Cells decided and not yet sent at which new decisions wait. The read-ahead after a returned
  // maximum packet needs 31 with a 13-cycle loop, and the WF2Q+ lag allows up to 37.
  localparam int unsigned AHEAD_LIMIT_CELLS = 32;
  localparam int unsigned AHEAD_W = $clog2(AHEAD_LIMIT_CELLS + MAX_PKT_CELLS + 1);

  // Decided packets that have not started on the link. Every one of them holds a cell of the count
  // above until it starts, and a started packet leaves the queue a cycle after its start, so one
  // decision past the limit fits.
  localparam int unsigned WAIT_DEPTH = AHEAD_LIMIT_CELLS + 1;
  localparam int unsigned WAIT_PTR_W = $clog2(WAIT_DEPTH);
  localparam int unsigned WAIT_CNT_W = $clog2(WAIT_DEPTH + 1);

  // Cells decided at or above which a decision that only rule 3 could make waits for a pending
  // slice. Below it every slot decides, because a credit return needs the full count of decided
  // work behind it.
  localparam int unsigned HOLD_CELLS = AHEAD_LIMIT_CELLS - 1;

  // Depth floor of a committed bucket in maximum packets. A committed slice that holds tokens can
  // wait behind up to 143 cells of link time (71 below the limit above, the decision that passes
  // it and the decision already started), 36,608 bytes, and its tokens grow by at most that.
  localparam int unsigned COMMIT_FLOOR_PACKETS = 4;

  // Capped classes
  localparam int unsigned NUM_CAPS = 2;

  typedef struct packed {
    logic [COST_W-1:0]  wcost;
    logic [CCOST_W-1:0] ccost;
  } gk_cost_t;

  typedef struct packed {
    gk_pkt_t  pkt;
    gk_cost_t cost;
  } gk_head_t;

  // Head FIFO slot with the costs of the set in force and of the newest committed set
  typedef struct packed {
    gk_head_t head;
    gk_cost_t cost_next;
  } gk_slot_t;

  // Inverses of one slice, in force or being recomputed
  typedef struct packed {
    logic [INV_W-1:0] inv_weight;
    logic [COMMIT_INV_W-1:0] commit_inv_rate;
  } gk_inv_t;

  // Settings of one slice that decide its tier
  typedef struct packed {
    logic rate_set;
    logic peak_unlimited;
  } gk_tier_cfg_t;

  // Cost multiply in two halves of the inverse
  localparam int unsigned HALF_W = INV_W / 2;
  localparam int unsigned PART_W = LEN_W + HALF_W;

  typedef struct packed {
    logic [PART_W-1:0] lo;
    logic [PART_W-1:0] hi;
  } gk_part_t;

  // The committed inverse is split the same way
  localparam int unsigned COMMIT_HALF_W = COMMIT_INV_W / 2;
  localparam int unsigned COMMIT_PART_W = LEN_W + COMMIT_HALF_W;

  typedef struct packed {
    logic [COMMIT_PART_W-1:0] lo;
    logic [COMMIT_PART_W-1:0] hi;
  } gk_commit_part_t;


  // Costs of a packet held in the front, under both sets
  typedef struct packed {
    gk_cost_t cost;
    gk_cost_t cost_next;
  } gk_cost_pair_t;

  // Head descriptor kept per slice. Its length is the one in the front. Its slice is the packet's
  // own, which differs from the FIFO's when the packet joined a flow bound to another slice.
  typedef struct packed {
    logic [CELL_W-1:0]       head;
    logic [FLOW_W-1:0] flow;
    logic [SLICE_W-1:0]      slice;
    logic [CLASS_W-1:0]      cls;
    logic [CELL_W-1:0]       tail;
    logic [PKT_CELLS_W-1:0]  ncells;
  } gk_head_desc_t;

  // Request in flight to the queue manager
  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic [CLASS_W-1:0] cls;
  } gk_tag_t;

  // Slice state offered to the selection tree
  typedef struct packed {
    logic              key_valid;
    logic              key_tier;
    logic [KEY_W-1:0]  key;
    logic              fb_valid;
    logic              fb_ready;
    logic [VT_W-1:0]   s;
    logic [VT_W-1:0]   f;
    logic [COST_W-1:0] wcost;
    logic [LEN_W-1:0]  len;
  } gk_cand_t;

  // Bounds of S after a V update, one of which is the new V - C
  typedef enum int unsigned {
    RAISE_KEEP,
    RAISE_MIN_LOW,
    RAISE_T1_LOW,
    RAISE_MIN_S,
    NUM_RAISE
  } gk_raise_e;

  // Raises of the V update cycle, offered to the leaves: every S to the new V - C, and the S of a
  // slice that took no part in the decision to the new V. The bounds V + link cost - C and
  // V + link cost are offered as V - C or V and the link cost, which the leaf subtracts together.
  typedef struct packed {
    logic [NUM_RAISE-1:0]           sel;
    logic [NUM_RAISE-1:0][VT_W-1:0] bound;
    logic [NUM_RAISE-1:0][VT_W-1:0] join_bound;
    logic [VT_W-1:0]                step;
    logic [VT_W-1:0]                floor;
    logic [VT_W-1:0]                vtime;
  } gk_raise_t;

  // Winner of one group or of the whole tree
  typedef struct packed {
    logic              valid;
    logic              ready;
    logic              tier;
    logic [KEY_W-1:0]  key;
    logic [VT_W-1:0]   s;
    logic [VT_W-1:0]   f;
    logic [COST_W-1:0] wcost;
    logic [LEN_W-1:0]  len;
  } gk_best_t;

  // Bucket level in whole bytes, saturated, with a flag for a nonzero fraction in the lowest bit
  localparam int unsigned LEVEL_W = LEN_W + 3;

  // Shaper state seen by the scheduler
  typedef struct packed {
    logic signed [LEVEL_W-1:0] commit;
    logic signed [LEVEL_W-1:0] peak;
  } gk_tier_t;

  // Tokens above a length, compared on the level
  function automatic logic level_above(logic signed [LEVEL_W-1:0] level, logic [LEN_W-1:0] len);
    return level > $signed({2'b00, len, 1'b0});
  endfunction

  // Multiply the low and high halves of an inverse, then add the halves
  function automatic gk_part_t part_mul(logic [LEN_W-1:0] len, logic [INV_W-1:0] inv);
    gk_part_t part;
    part.lo = PART_W'(len) * PART_W'(inv[HALF_W-1:0]);
    part.hi = PART_W'(len) * PART_W'(inv[INV_W-1:HALF_W]);
    return part;
  endfunction

  function automatic logic [COST_W-1:0] part_sum(gk_part_t part);
    return COST_W'(part.lo) + (COST_W'(part.hi) << HALF_W);
  endfunction

  function automatic gk_commit_part_t commit_part_mul(logic [LEN_W-1:0] len,
                                                      logic [COMMIT_INV_W-1:0] inv);
    gk_commit_part_t part;
    part.lo = COMMIT_PART_W'(len) * COMMIT_PART_W'(inv[COMMIT_HALF_W-1:0]);
    part.hi = COMMIT_PART_W'(len) * COMMIT_PART_W'(inv[COMMIT_INV_W-1:COMMIT_HALF_W]);
    return part;
  endfunction

  // The sum fits in CCOST_W bits while the inverse is at most MAX_COMMIT_INV
  function automatic logic [CCOST_W-1:0] commit_part_sum(gk_commit_part_t part);
    return CCOST_W'(part.lo) + (CCOST_W'(part.hi) << COMMIT_HALF_W);
  endfunction

  // Costs of one packet, as partial products and summed. Every costing of a head packet goes
  // through these two steps, a register apart.
  typedef struct packed {
    gk_part_t        w;
    gk_commit_part_t c;
  } gk_cost_part_t;

  function automatic gk_cost_part_t cost_part(logic [LEN_W-1:0] len, gk_inv_t inv);
    gk_cost_part_t part;
    part.w = part_mul(len, inv.inv_weight);
    part.c = commit_part_mul(len, inv.commit_inv_rate);
    return part;
  endfunction

  function automatic gk_cost_t cost_total(gk_cost_part_t part);
    gk_cost_t cost;
    cost.wcost = part_sum(part.w);
    cost.ccost = commit_part_sum(part.c);
    return cost;
  endfunction

  function automatic logic [VT_W-1:0] cost_ext(logic [COST_W-1:0] cost);
    return VT_W'(cost);
  endfunction

  function automatic logic [TIME_W-1:0] commit_cost_ext(logic [CCOST_W-1:0] cost);
    return TIME_W'(cost);
  endfunction

  // Lead limit of D, LEAD_COSTS maximum committed costs of the slice
  function automatic logic [TIME_W-1:0] lead_limit(logic [COMMIT_INV_W-1:0] inv);
    return TIME_W'(LEAD_COSTS * MAX_PKT_BYTES) * TIME_W'(inv);
  endfunction

  // One maximum weight cost of a slice, the distance from V within which S is held when the
  // weight changes at a switch
  function automatic logic [COST_W-1:0] hold_span(logic [INV_W-1:0] inv);
    return COST_W'(MAX_PKT_BYTES) * COST_W'(inv);
  endfunction

  // Ratio of the new to the old inverse weight at a switch, new INV_WEIGHT times the old
  // effective weight, with WEIGHT_FRAC_W + INV_W fraction bits
  localparam int unsigned RATIO_W = INV_W + WEIGHT_W;
  localparam int unsigned RATIO_FRAC_W = INV_W + WEIGHT_FRAC_W;

  // The ratio is taken down by 2^-12 before it is rounded down, because the effective weight can
  // lie above its exact value by up to 2^-14. The scale then never exceeds the exact ratio, and
  // a held S stays within one new maximum cost of V.
  localparam int unsigned RATIO_TRIM = 12;

  // Scale applied at the switch: an 8-bit mantissa in [1, 2) and a shift. The distance S - V is
  // shifted left by SCALE_LEFT, right by the shift, then multiplied by the mantissa, so that
  // ratios from 2^-12 to 2^12 are covered.
  localparam int unsigned SCALE_MANT_W = 8;
  localparam int unsigned SCALE_SHIFT_W = 5;
  localparam int unsigned SCALE_LEFT = 5;
  localparam int unsigned SCALE_TOP = RATIO_FRAC_W + SCALE_MANT_W - 1 + SCALE_LEFT;

  typedef struct packed {
    logic [SCALE_MANT_W-1:0]  mant;
    logic [SCALE_SHIFT_W-1:0] shift;
  } gk_scale_t;

  // Scaled F of a group winner at a switch, as its offset from V. Only a winner takes its old F as
  // S, so each group scales the F of its two winners and no leaf scales its own.
  typedef struct packed {
    logic [VT_W-1:0] offset;
    logic            not_after;
  } gk_f_scale_t;

  // Round a trimmed ratio down to the scale
  function automatic gk_scale_t scale_of(logic [RATIO_W-1:0] ratio);
    gk_scale_t scale;
    int unsigned lead;
    lead = 0;
    for (int b = 0; b < RATIO_W; b++) begin
      if (ratio[b]) begin
        lead = b;
      end
    end
    scale.mant = '0;
    scale.shift = '0;
    if (lead >= SCALE_MANT_W - 1 && SCALE_TOP - lead < (1 << SCALE_SHIFT_W)) begin
      scale.mant = SCALE_MANT_W'(ratio >> (lead - (SCALE_MANT_W - 1)));
      scale.shift = SCALE_SHIFT_W'(SCALE_TOP - lead);
    end
    return scale;
  endfunction

  // Shifted distance, taken as a signed 40-bit value. Bits shifted out on the right are dropped,
  // which loses less than one mantissa of the result.
  function automatic logic [VT_W-1:0] scale_shift(logic [VT_W-1:0] distance,
                                                 logic [SCALE_SHIFT_W-1:0] shift);
    logic signed [VT_W+SCALE_LEFT-1:0] wide;
    wide = $signed({{SCALE_LEFT{distance[VT_W-1]}}, distance}) <<< SCALE_LEFT;
    wide = wide >>> shift;
    return VT_W'(wide);
  endfunction

  function automatic logic [VT_W-1:0] scale_mul(logic [VT_W-1:0] distance,
                                               logic [SCALE_MANT_W-1:0] mant);
    return distance * VT_W'(mant);
  endfunction

  // The shifted distance is multiplied in SCALED_W bits. Where it is used, the distance lies within
  // one old maximum cost (below 2^35.2), and the scale, at most the ratio of the inverses and with a
  // mantissa of at least 128, leaves the shifted distance below 2^28.3 in magnitude.
  localparam int unsigned SCALED_W = 32;

  function automatic logic [VT_W-1:0] scale_mul_short(logic [SCALED_W-1:0] distance,
                                                     logic [SCALE_MANT_W-1:0] mant);
    logic signed [VT_W-1:0] product;
    product = $signed(distance) * $signed({1'b0, mant});
    return product;
  endfunction

  // Offset of a held S or F from V: one new maximum cost beyond one old one, else the product
  function automatic logic [VT_W-1:0] hold_offset(logic above, logic below, logic [VT_W-1:0] span,
                                                 logic [VT_W-1:0] move);
    return above ? span : below ? '0 - span : move;
  endfunction

  // Keys and finish times go in the top bits of a tree key, so that the modular order on tree
  // keys is the 39-bit one on keys and the 40-bit one on F
  function automatic logic [KEY_W-1:0] commit_key(logic [TIME_W-1:0] key);
    return KEY_W'(key) << KEY_PAD_W;
  endfunction

  function automatic logic [KEY_W-1:0] finish_key(logic [VT_W-1:0] f);
    return KEY_W'(f) << FINISH_PAD_W;
  endfunction

  function automatic logic key_lt(logic [KEY_W-1:0] a, logic [KEY_W-1:0] b);
    logic [KEY_W-1:0] diff;
    diff = a - b;
    return diff[KEY_W-1];
  endfunction

  // Modular order on 40-bit virtual times
  function automatic logic vt_le(logic [VT_W-1:0] a, logic [VT_W-1:0] b);
    logic [VT_W-1:0] diff;
    diff = a - b;
    return diff[VT_W-1] || (diff == '0);
  endfunction

  function automatic logic vt_lt(logic [VT_W-1:0] a, logic [VT_W-1:0] b);
    logic [VT_W-1:0] diff;
    diff = a - b;
    return diff[VT_W-1];
  endfunction

  // a below b + step, in one three-input subtract
  function automatic logic vt_lt_sum(logic [VT_W-1:0] a, logic [VT_W-1:0] b, logic [VT_W-1:0] step);
    logic [VT_W-1:0] diff;
    diff = a - b - step;
    return diff[VT_W-1];
  endfunction

  // a + step below b, in one three-input subtract
  function automatic logic vt_sum_lt(logic [VT_W-1:0] a, logic [VT_W-1:0] step, logic [VT_W-1:0] b);
    logic [VT_W-1:0] diff;
    diff = a + step - b;
    return diff[VT_W-1];
  endfunction

  // Modular order on 39-bit real times
  function automatic logic time_le(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return diff[TIME_W-1] || (diff == '0);
  endfunction

  function automatic logic time_lt(logic [TIME_W-1:0] a, logic [TIME_W-1:0] b);
    logic [TIME_W-1:0] diff;
    diff = a - b;
    return diff[TIME_W-1];
  endfunction

endpackage
