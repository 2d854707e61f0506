// Slice leaf of the selection tree
module gk_sched_leaf
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   phase_b_i,
    input  logic                   head_valid_i,
    input  logic                   next_valid_i,
    input  logic                   pending_i,
    input  logic      [ INV_W-1:0] inv_weight_i,
    input  gk_head_t               head_i,
    input  gk_cost_t               next_cost_i,
    input  gk_tier_t               tier_i,
    input  logic      [  VT_W-1:0] vtime_i,
    input  logic      [TIME_W-1:0] now_i,
    input  logic      [TIME_W-1:0] now_lead_i,
    input  logic      [TIME_W-1:0] now_lag_i,
    input  logic                   win_i,
    input  logic                   win_commit_i,
    input  logic                   reload_i,
    input  logic                   hold_i,
    input  logic      [COST_W-1:0] hold_span_i,
    input  gk_scale_t              scale_i,
    input  gk_f_scale_t            f_scale_i,
    input  gk_raise_t              raise_i,
    output gk_cand_t               cand_o,
    output logic                   live_o,
    output logic                   share_o,
    output logic                   absent_o,
    output logic      [  VT_W-1:0] s_o,
    output logic      [  VT_W-1:0] f_o,
    output logic      [TIME_W-1:0] d_o,
    output logic      [  VT_W-1:0] span_old_o
);

  `include "gk_assert.svh"

  logic [VT_W-1:0] s_q, f_q, s_d, f_d;
  logic [TIME_W-1:0] d_q, key_q, d_d, key_d;
  logic ready_f_q, ready_k_q, elig_q, commit_ok_q, peak_ok_q, raised_q, above_q;
  logic ready_f_d, ready_k_d, elig_d, commit_ok_d, peak_ok_d, raised_d;
  logic [NUM_RAISE-1:0] below, rejoin_below;
  logic [1:0] apart_q;
  logic raise, rejoin, keep_raised;

  // Precomputed next state, sampled in the first cycle of a decision
  logic [VT_W-1:0] win_f_excess_q, win_f_commit_q;
  logic [TIME_W-1:0] win_key_excess_q, win_key_commit_q, win_d_commit_q;
  logic next_valid_q;
  logic retire_s, retire_d;

  logic [VT_W-1:0] head_w, next_w, raised_f;
  logic [TIME_W-1:0] head_c, next_c;
  logic in_commit, in_excess, live, commit_live, d_behind, d_over, d_under;

  // Lag that a pending slice without a head keeps, one maximum cost under its own weight
  logic [VT_W-1:0] claim_span, claim_low;
  logic claim_cap;

  // Scale of S - V at a change of weight, held within one new maximum cost of V
  logic [INV_W-1:0] inv_old_q;
  logic [VT_W-1:0] span, span_old, s_offset, vtime_next, vtime_head;
  logic [SCALED_W-1:0] s_dist;
  logic [VT_W-1:0] f_held, s_held, f_held_next, s_held_next, s_held_head;
  logic s_above, s_below, s_not_after;
  logic from_f, hold;

  // Select by AND and OR, not by a multiplexer. Synthesis merges two adders or compares that
  // feed one multiplexer into a single one behind it, which would put the late win before a
  // carry chain.
  function automatic logic [VT_W-1:0] vt_pick(logic sel, logic [VT_W-1:0] a, logic [VT_W-1:0] b);
    return ({VT_W{sel}} & a) | ({VT_W{!sel}} & b);
  endfunction

  assign head_w = cost_ext(head_i.cost.wcost);
  assign head_c = commit_cost_ext(head_i.cost.ccost);
  assign next_w = cost_ext(next_cost_i.wcost);
  assign next_c = commit_cost_ext(next_cost_i.ccost);

  // Take the tier of the next decision from the buckets as they will be after this one. The
  // debit of a decision reaches the buckets only after the next decision has started, so the
  // winner's own length is taken off here.
  always_comb begin
    commit_ok_d = commit_ok_q;
    peak_ok_d   = peak_ok_q;
    if (phase_b_i) begin
      commit_ok_d = (win_i && win_commit_i) ? level_above(tier_i.commit, head_i.pkt.info.len) :
          level_above(tier_i.commit, '0);
      peak_ok_d = win_i ? level_above(tier_i.peak, head_i.pkt.info.len) :
          level_above(tier_i.peak, '0);
    end
  end

  assign in_commit = commit_ok_q && peak_ok_q;
  assign in_excess = peak_ok_q && !commit_ok_q;

  // A slice whose head is still loading, or whose S was just raised, counts as outside the
  // excess set until its F is loaded
  assign live = head_valid_i && in_excess && ready_f_q;
  assign commit_live = head_valid_i && in_commit;
  assign d_behind = time_le(d_q, now_i);
  assign d_over = time_lt(now_lead_i, d_q);
  assign d_under = time_lt(d_q, now_lag_i);

  // Offer the leaf to the tree
  always_comb begin
    cand_o = '0;
    cand_o.key_valid = head_valid_i &&
        ((in_commit && ready_k_q) || (in_excess && ready_f_q && elig_q));
    cand_o.key_tier = !in_commit;
    cand_o.key = in_commit ? commit_key(key_q) : finish_key(f_q);
    cand_o.fb_valid = head_valid_i && in_excess;
    cand_o.fb_ready = ready_f_q;
    cand_o.s = s_q;
    cand_o.f = f_q;
    cand_o.wcost = head_i.cost.wcost;
    cand_o.len = head_i.pkt.info.len;
  end

  // Precompute every outcome while the tree compares. A committed win adds the cost to D held
  // within [now - LAG, now + lead limit].
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_f_excess_q   <= '0;
      win_f_commit_q   <= '0;
      win_key_excess_q <= '0;
      win_key_commit_q <= '0;
      win_d_commit_q   <= '0;
      next_valid_q     <= 1'b0;
    end else if (!phase_b_i) begin
      win_f_excess_q <= f_q + next_w;
      win_f_commit_q <= s_q + next_w;
      win_key_excess_q <= d_q + next_c;
      win_key_commit_q <= d_over ? now_lead_i + head_c + next_c :
          d_under ? now_lag_i + head_c + next_c : key_q + next_c;
      win_d_commit_q <= d_over ? now_lead_i + head_c : d_under ? now_lag_i + head_c : key_q;
      next_valid_q <= next_valid_i;
    end
  end

  // Retire S to V only while the slice has no head or its head is still loading, so that a slice
  // joins at S = max(S, V) and keeps its S through a committed visit. A pending slice keeps its S,
  // because the link is still busy with its packets or they are on their way to the head FIFO.
  // Retiring takes V as it is in the second cycle, after the update of the previous decision. D
  // retires once now passes it outside the committed tier.
  assign retire_s = !pending_i && (!head_valid_i || (!ready_f_q && !raised_q))
      && vt_le(s_q, vtime_i);

  // Raise a pending slice without a head to one maximum cost of its own below V. V can jump past
  // it to the least S of the slices compared, and the lag it keeps would otherwise grow with
  // every such update.
  assign claim_span = cost_ext(hold_span(inv_weight_i));
  assign claim_low = vtime_i - claim_span;
  assign claim_cap = pending_i && !head_valid_i && vt_sum_lt(s_q, claim_span, vtime_i);
  assign retire_d = !commit_live && d_behind;

  // Note in the first cycle of every decision whether the slice takes part in it. A slice without
  // a head, or with a head still loading, does not, and unless it is pending it joins at the new V
  // of that decision's update, two decisions later.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      apart_q <= '0;
    end else if (!phase_b_i) begin
      apart_q <= {apart_q[0], !head_valid_i || (!ready_f_q && !raised_q)};
    end
  end

  // Raise S to the new V - C in the V update cycle, and to the new V for a slice that took no part
  // in the decision and is not pending. S is compared with every bound that the new V can take, so the compares run
  // beside the choice of V. The bounds with the link cost come as V - C or V and the link cost,
  // because the link cost lands in that cycle.
  always_comb begin
    for (int r = 0; r < NUM_RAISE; r++) begin
      if (r == RAISE_T1_LOW) begin
        below[r] = vt_lt_sum(s_q, raise_i.bound[r], raise_i.step);
        rejoin_below[r] = vt_lt_sum(s_q, raise_i.join_bound[r], raise_i.step);
      end else begin
        below[r] = vt_lt(s_q, raise_i.bound[r]);
        rejoin_below[r] = vt_lt(s_q, raise_i.join_bound[r]);
      end
    end
  end

  assign raise = |(below & raise_i.sel);
  assign rejoin = apart_q[1] && !pending_i && |(rejoin_below & raise_i.sel);

  // A raised winner keeps the raised S when the win would give less. Its F is formed in the
  // second cycle from the S it keeps, beside the F precomputed from the S before the raise, so
  // that it takes part in the next decision.
  assign keep_raised = raised_q && vt_lt(f_q, s_q);
  assign raised_f = s_q + next_w;

  // Keep the inverse of the set in force a cycle, so that the old one is at hand in the switch
  // cycle, after the new set is loaded
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inv_old_q <= '0;
    end else begin
      inv_old_q <= inv_weight_i;
    end
  end

  // Scale S - V by the new over the old inverse weight when the weight changes at the switch, so
  // that the claim of the slice in bytes is kept. A distance beyond one old maximum cost is held
  // at one new maximum cost. The old F of a winner is scaled by its group (f_scale_i). Each held
  // value is V, V plus the next cost or V plus the head cost, plus the offset, and the sums of V
  // are formed while the multiply runs.
  assign span = cost_ext(hold_span_i);
  assign span_old = cost_ext(hold_span(inv_old_q));
  assign vtime_next = vtime_i + next_w;
  assign vtime_head = vtime_i + head_w;

  assign s_above = vt_sum_lt(vtime_i, span_old, s_q);
  assign s_below = vt_sum_lt(s_q, span_old, vtime_i);
  assign s_dist = SCALED_W'(scale_shift(s_q - vtime_i, scale_i.shift));
  assign s_offset = hold_offset(s_above, s_below, span, scale_mul_short(s_dist, scale_i.mant));

  assign f_held = vtime_i + f_scale_i.offset;
  assign s_held = vtime_i + s_offset;
  assign f_held_next = vtime_next + f_scale_i.offset;
  assign s_held_next = vtime_next + s_offset;
  assign s_held_head = vtime_head + s_offset;

  // The mantissa is at least one, so the held S is at or below V exactly when the shifted
  // distance is
  assign s_not_after = s_below || (!s_above && (s_dist[SCALED_W-1] || s_dist == '0));

  // A slice retired to V stays there
  assign from_f = win_i && !win_commit_i && !keep_raised;
  assign hold = hold_i && (win_i || !retire_s);

  // Update on a win, retire or load in the second cycle
  always_comb begin
    s_d       = s_q;
    f_d       = f_q;
    d_d       = d_q;
    key_d     = key_q;
    ready_f_d = ready_f_q;
    ready_k_d = ready_k_q;
    elig_d    = elig_q;
    raised_d  = raised_q;
    if (!phase_b_i) begin
      if (rejoin || raise) begin
        s_d = rejoin ? raise_i.vtime : raise_i.floor;
        if (head_valid_i && ready_f_q) begin
          ready_f_d = 1'b0;
          raised_d  = 1'b1;
        end
      end
    end else begin
      raised_d = 1'b0;
      if (win_i && win_commit_i) begin
        f_d       = raised_q ? raised_f : win_f_commit_q;
        d_d       = win_d_commit_q;
        key_d     = win_key_commit_q;
        ready_f_d = next_valid_q;
        ready_k_d = next_valid_q;
      end else if (win_i) begin
        s_d   = keep_raised ? s_q : f_q;
        f_d   = keep_raised ? raised_f : win_f_excess_q;
        key_d = win_key_excess_q;
        if (d_under) begin
          d_d   = now_lag_i;
          key_d = now_lag_i + next_c;
        end
        ready_f_d = next_valid_q;
        ready_k_d = next_valid_q;
      end else begin
        if (retire_s) begin
          s_d = vtime_i;
          f_d = vtime_i + head_w;
        end else if (claim_cap) begin
          s_d = claim_low;
        end else if (!ready_f_q || reload_i) begin
          f_d = s_q + head_w;
        end
        if (retire_d) begin
          d_d   = now_i;
          key_d = now_i + head_c;
        end else if (d_under) begin
          d_d   = now_lag_i;
          key_d = now_lag_i + head_c;
        end else if (!ready_k_q || reload_i) begin
          key_d = d_q + head_c;
        end
        ready_f_d = head_valid_i;
        ready_k_d = head_valid_i;
      end

      // Eligibility for the next decision uses V as it is now
      if (win_i && !win_commit_i) begin
        elig_d = vt_le(keep_raised ? s_q : f_q, vtime_i);
      end else if (!win_i && retire_s) begin
        elig_d = 1'b1;
      end else begin
        elig_d = vt_le(s_q, vtime_i);
      end

      // Apply the scale over the outcome above
      if (hold) begin
        s_d    = vt_pick(from_f, f_held, s_held);
        f_d    = vt_pick(from_f, f_held_next, vt_pick(win_i, s_held_next, s_held_head));
        elig_d = from_f ? f_scale_i.not_after : s_not_after;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s_q         <= '0;
      f_q         <= '0;
      d_q         <= '0;
      key_q       <= '0;
      ready_f_q   <= 1'b0;
      ready_k_q   <= 1'b0;
      elig_q      <= 1'b0;
      raised_q    <= 1'b0;
      commit_ok_q <= 1'b0;
      peak_ok_q   <= 1'b0;
    end else begin
      s_q         <= s_d;
      f_q         <= f_d;
      d_q         <= d_d;
      key_q       <= key_d;
      ready_f_q   <= ready_f_d;
      ready_k_q   <= ready_k_d;
      elig_q      <= elig_d;
      raised_q    <= raised_d;
      commit_ok_q <= commit_ok_d;
      peak_ok_q   <= peak_ok_d;
    end
  end

  // Note S above V, one cycle late, for the share of a slice without a head competing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= 1'b0;
    end else begin
      above_q <= !vt_le(s_q, vtime_i);
    end
  end

  // Share the excess with a slice of the excess tier that has no head competing while it is
  // pending, or while its S is above V. The fluid reference still serves a slice whose last
  // packet went out ahead of its share until V reaches that packet's finish.
  assign live_o = live;
  assign share_o = live || (in_excess && (pending_i || above_q));
  assign absent_o = in_excess && pending_i && !head_valid_i;
  assign s_o = s_q;
  assign f_o = f_q;
  assign d_o = d_q;
  assign span_old_o = span_old;

  // A leaf only wins with a ready head
  `GK_ASSERT(win_needs_head_a, win_i |-> phase_b_i && head_valid_i)
  `GK_ASSERT(reload_in_phase_b_a, reload_i |-> phase_b_i)
  `GK_ASSERT(hold_at_reload_a, hold_i |-> reload_i)

  // A held slice leaves the switch within one new maximum cost of V, and V does not move in that
  // cycle
  `GK_ASSERT(hold_range_a,
             $past(hold_i) |-> !vt_sum_lt(vtime_i, span, s_q) && !vt_sum_lt(s_q, span, vtime_i))

  // A scaled slice at or below V stays there
  `GK_ASSERT(hold_side_a,
             $past(hold && !from_f && vt_le(s_q, vtime_i)) |-> vt_le(s_q, vtime_i))
  `GK_ASSERT(scale_set_a, hold_i |-> scale_i.mant[SCALE_MANT_W-1])

`ifndef SYNTHESIS
  // The group scales the F of this leaf, and both scales multiply in SCALED_W bits, exactly as a
  // full-width multiply would
  logic [VT_W-1:0] f_dist_full, s_dist_full;
  logic f_above_full, f_below_full;
  gk_f_scale_t f_scale_full;

  assign f_dist_full = scale_shift(f_q - vtime_i, scale_i.shift);
  assign f_above_full = vt_sum_lt(vtime_i, span_old, f_q);
  assign f_below_full = vt_sum_lt(f_q, span_old, vtime_i);
  assign f_scale_full.offset = hold_offset(f_above_full, f_below_full, span,
                                           scale_mul(f_dist_full, scale_i.mant));
  assign f_scale_full.not_after = f_below_full
      || (!f_above_full && (f_dist_full[VT_W-1] || f_dist_full == '0));
  assign s_dist_full = scale_shift(s_q - vtime_i, scale_i.shift);

  `GK_ASSERT(f_scale_agree_a, hold && from_f |-> f_scale_i == f_scale_full)
  `GK_ASSERT(s_scale_agree_a,
             hold_i |-> s_offset == hold_offset(s_above, s_below, span,
                                                scale_mul(s_dist_full, scale_i.mant))
                 && s_not_after == (s_below
                 || (!s_above && (s_dist_full[VT_W-1] || s_dist_full == '0))))
`endif

endmodule
