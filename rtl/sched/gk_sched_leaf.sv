// Slice leaf of the selection tree
module gk_sched_leaf
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                phase_b_i,
    input  logic                head_valid_i,
    input  logic                next_valid_i,
    input  gk_head_t            head_i,
    // The link cost of the next packet is read once it is the head
    /* verilator lint_off UNUSEDSIGNAL */
    input  gk_cost_t            next_cost_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gk_tier_t            tier_i,
    input  logic     [VT_W-1:0] vtime_i,
    input  logic     [VT_W-1:0] now_i,
    input  logic                win_i,
    input  logic                win_commit_i,
    input  logic                reload_i,
    output gk_cand_t            cand_o,
    output logic                live_o,
    output logic     [VT_W-1:0] s_o,
    output logic     [VT_W-1:0] f_o,
    output logic     [VT_W-1:0] d_o
);

  `include "gk_assert.svh"

  logic [VT_W-1:0] s_q, f_q, d_q, key_q, s_reach_q;
  logic [VT_W-1:0] s_d, f_d, d_d, key_d;
  logic ready_f_q, ready_k_q, elig_q, commit_ok_q, peak_ok_q, trailed_q;
  logic ready_f_d, ready_k_d, elig_d, commit_ok_d, peak_ok_d, trailed_d;
  logic f_ok;

  // Precomputed next state, sampled in the first cycle of a decision
  logic [VT_W-1:0] win_f_excess_q, win_f_commit_q, win_key_excess_q, win_key_commit_q;
  logic [VT_W-1:0] win_d_commit_q;
  logic next_valid_q;
  logic retire_s, retire_d, trail_s;

  logic [VT_W-1:0] head_w, head_c, next_w, next_c;
  logic in_commit, in_excess, live, commit_live, d_behind;

  assign head_w = cost_ext(head_i.cost.wcost);
  assign head_c = cost_ext(head_i.cost.ccost);
  assign next_w = cost_ext(next_cost_i.wcost);
  assign next_c = cost_ext(next_cost_i.ccost);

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

  // F follows S one second cycle after S is pulled up behind V
  assign f_ok = ready_f_q && !trailed_q;

  // A slice whose head is still loading counts as outside the excess set, so it retires
  // against V in the same cycle that it loads
  assign live = head_valid_i && in_excess && f_ok;
  assign commit_live = head_valid_i && in_commit;
  assign d_behind = vt_le(d_q, now_i);

  // Offer the leaf to the tree
  always_comb begin
    cand_o = '0;
    cand_o.key_valid = head_valid_i && ((in_commit && ready_k_q) || (in_excess && f_ok && elig_q));
    cand_o.key_tier = !in_commit;
    cand_o.key = in_commit ? key_q : f_q;
    cand_o.fb_valid = head_valid_i && in_excess;
    cand_o.fb_ready = f_ok;
    cand_o.s = s_q;
    cand_o.f = f_q;
    cand_o.lcost = head_i.cost.lcost;
    cand_o.len = head_i.pkt.info.len;
  end

  // Precompute every outcome while the tree compares
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      win_f_excess_q   <= '0;
      win_f_commit_q   <= '0;
      win_key_excess_q <= '0;
      win_key_commit_q <= '0;
      win_d_commit_q   <= '0;
      next_valid_q     <= 1'b0;
      s_reach_q        <= '0;
    end else if (!phase_b_i) begin
      s_reach_q        <= s_q + MAX_COST;
      win_f_excess_q   <= f_q + next_w;
      win_f_commit_q   <= s_q + next_w;
      win_key_excess_q <= d_q + next_c;
      win_key_commit_q <= d_behind ? key_q + next_c : now_i + head_c + next_c;
      win_d_commit_q   <= d_behind ? key_q : now_i + head_c;
      next_valid_q     <= next_valid_i;
    end
  end

  // Retire S to V only while the slice has no head or its head is still loading, so that a slice
  // joins at S = max(S, V) and keeps its S through a committed visit. Retiring takes V as it is in
  // the second cycle, after the update of the previous decision. D retires once now passes it
  // outside the committed tier.
  assign retire_s = (!head_valid_i || !ready_f_q) && vt_le(s_q, vtime_i);
  assign retire_d = !commit_live && d_behind;

  // Keep the S of a slice held outside the excess set within C of V. S + C is kept in a register,
  // so the test is one compare with V.
  assign trail_s  = !live && !retire_s && vt_lt(s_reach_q, vtime_i);

  // Update on a win, retire or load in the second cycle
  always_comb begin
    s_d       = s_q;
    f_d       = f_q;
    d_d       = d_q;
    key_d     = key_q;
    ready_f_d = ready_f_q;
    ready_k_d = ready_k_q;
    elig_d    = elig_q;
    trailed_d = trailed_q;
    if (phase_b_i) begin
      trailed_d = !win_i && trail_s;
      if (win_i && win_commit_i) begin
        f_d       = win_f_commit_q;
        d_d       = win_d_commit_q;
        key_d     = win_key_commit_q;
        ready_f_d = next_valid_q;
        ready_k_d = next_valid_q;
      end else if (win_i) begin
        s_d       = f_q;
        f_d       = win_f_excess_q;
        key_d     = win_key_excess_q;
        ready_f_d = next_valid_q;
        ready_k_d = next_valid_q;
      end else begin
        if (retire_s) begin
          s_d = vtime_i;
          f_d = vtime_i + head_w;
        end else if (trail_s) begin
          s_d = vtime_i - MAX_COST;
        end else if (!f_ok || reload_i) begin
          f_d = s_q + head_w;
        end
        if (retire_d) begin
          d_d   = now_i;
          key_d = now_i + head_c;
        end else if (!ready_k_q || reload_i) begin
          key_d = d_q + head_c;
        end
        ready_f_d = head_valid_i;
        ready_k_d = head_valid_i;
      end

      // Eligibility for the next decision uses V as it is now
      if (win_i && !win_commit_i) begin
        elig_d = vt_le(f_q, vtime_i);
      end else if (!win_i && (retire_s || trail_s)) begin
        elig_d = 1'b1;
      end else begin
        elig_d = vt_le(s_q, vtime_i);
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
      trailed_q   <= 1'b0;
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
      trailed_q   <= trailed_d;
      commit_ok_q <= commit_ok_d;
      peak_ok_q   <= peak_ok_d;
    end
  end

  assign live_o = live;
  assign s_o = s_q;
  assign f_o = f_q;
  assign d_o = d_q;

  // A leaf only wins with a ready head
  `GK_ASSERT(win_needs_head_a, win_i |-> phase_b_i && head_valid_i)
  `GK_ASSERT(reload_in_phase_b_a, reload_i |-> phase_b_i)

endmodule
