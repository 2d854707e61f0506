// Slice scheduler
module gk_sched
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           init_done_i,
    input  logic                                           commit_i,
    input  gk_slice_cfg_t  [ NUM_SLICES-1:0]               slice_cfg_i,
    // No global setting orders the slices
    /* verilator lint_off UNUSEDSIGNAL */
    input  gk_global_cfg_t                                 global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                           enq_note_valid_i,
    input  gk_queue_t                                      enq_note_i,
    output logic                                           deq_req_valid_o,
    input  logic                                           deq_req_ready_i,
    output gk_queue_t                                      deq_req_o,
    input  logic                                           deq_rsp_valid_i,
    input  gk_pkt_t                                        deq_rsp_i,
    output logic                                           dec_valid_o,
    input  logic                                           dec_ready_i,
    output gk_pkt_t                                        dec_o,
    input  logic                                           sent_valid_i,
    input  logic           [PKT_CELLS_W-1:0]               sent_cells_i,
    input  logic                                           start_i,
    input  gk_tier_t       [ NUM_SLICES-1:0]               tier_i,
    input  logic           [ NUM_SLICES-1:0][NUM_CAPS-1:0] cap_ok_i,
    output logic                                           shp_deq_valid_o,
    output logic                                           shp_deq_commit_o,
    output logic           [    SLICE_W-1:0]               shp_deq_slice_o,
    output logic           [      LEN_W-1:0]               shp_deq_len_o,
    output logic                                           shp_cap_take_valid_o,
    output gk_tag_t                                        shp_cap_take_o,
    output logic                                           shp_cap_fix_valid_o,
    output gk_tag_t                                        shp_cap_fix_o,
    output logic           [      LEN_W-1:0]               shp_cap_fix_len_o,
    output gk_tier_cfg_t   [ NUM_SLICES-1:0]               shp_tier_cfg_o,
    output logic           [           31:0]               commit_decisions_o
);

  `include "gk_assert.svh"

  localparam int unsigned OUT_PTR_W = $clog2(OUT_DEPTH);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_DEPTH + 1);

  // Decision phase and time
  logic phase_b_q;
  logic [VT_W-1:0] vtime_q, vlow_q;
  logic [TIME_W-1:0] now_q, now_lag_q;
  logic [NUM_SLICES-1:0][TIME_W-1:0] now_lead_q;

  // Class pickers and requests
  logic [NUM_SLICES-1:0] want, pick, busy, inflight;
  logic [NUM_SLICES-1:0][CLASS_W-1:0] pick_cls;
  logic [CLASS_W-1:0] picked_cls;
  logic push_valid, debit_valid;
  logic [SLICE_W-1:0] push_slice;
  gk_slot_t push_data;
  gk_tag_t debit_tag;
  logic [LEN_W-1:0] debit_len;

  // Head FIFOs and leaves
  logic [NUM_SLICES-1:0] head_valid, next_valid, leaf_win, live, share, absent;
  gk_head_t [NUM_SLICES-1:0] head;
  gk_cost_t [NUM_SLICES-1:0] next_cost;
  gk_pkt_t [NUM_SLICES-1:0] popped;
  logic [NUM_SLICES-1:0][HEAD_CNT_W-1:0] head_count;
  gk_cand_t [NUM_SLICES-1:0] cand;
  logic [NUM_SLICES-1:0][VT_W-1:0] leaf_s, leaf_f;
  logic [NUM_SLICES-1:0][TIME_W-1:0] leaf_d;

  // Cost recompute after a commit, and the inverses in force
  logic [NUM_SLICES-1:0][FRONT_DEPTH-1:0][LEN_W-1:0] slot_len;
  logic [1:0] write_valid;
  logic [1:0][SLICE_W-1:0] write_slice;
  logic [1:0][FRONT_PTR_W-1:0] write_slot;
  logic [1:0][LEN_W-1:0] write_len;
  logic [FRONT_DEPTH-1:0][LEN_W-1:0] fix_len;
  logic fix_valid, soon, switch_set, pend_load, set_idle;
  logic [SLICE_W-1:0] fix_slice;
  gk_cost_t [FRONT_DEPTH-1:0] fix_cost;
  gk_inv_t [NUM_SLICES-1:0] active_inv, force_inv_q, pend_inv_q, pend_inv_d;
  gk_tier_cfg_t [NUM_SLICES-1:0] active_tier, force_tier_q, pend_tier_q, pend_tier_d;

  // Slices whose weight changes at the switch, one maximum cost under the new weight and the
  // scale of S - V
  logic [NUM_SLICES-1:0] reweigh_q;
  logic [NUM_SLICES-1:0][COST_W-1:0] hold_span_q;
  gk_scale_t [NUM_SLICES-1:0] scale_q;
  logic [NUM_SLICES-1:0][VT_W-1:0] span_old;
  gk_f_scale_t [NUM_GROUPS-1:0] group_f_scale;

  // Effective weights in force and the link cost of the decision in its V update cycle
  logic scan;
  logic [SLICE_W-1:0] scan_slice;
  logic [NUM_SLICES-1:0][INV_W-1:0] follow_weight_inv, pend_weight_inv;
  logic started_q;
  logic [NUM_SLICES-1:0][WEIGHT_W-1:0] weight;
  logic weights_ready;
  logic [COST_W-1:0] lcost;

  // Decisions made since reset, and the first one of the set in force
  logic [31:0] decisions_q, decisions_next, commit_decisions_q;

  // Tree
  gk_best_t [NUM_GROUPS-1:0] group_key_q, group_fb_q;
  logic [NUM_GROUPS-1:0][GROUP_SIZE-1:0] local_key_q, local_fb_q;
  logic [NUM_GROUPS-1:0] final_key_onehot, final_fb_onehot;
  // Only some fields of the tree results are read
  /* verilator lint_off UNUSEDSIGNAL */
  gk_best_t final_key, final_fb, winner;
  /* verilator lint_on UNUSEDSIGNAL */
  logic use_key, use_fb, decide, win_commit, go, go_q, work, work_q;
  logic [SLICE_W-1:0] win_slice;

  // Results of a decision, applied in the following cycle
  logic made_q, made_commit_q;
  logic [SLICE_W-1:0] made_slice_q;
  logic [LEN_W-1:0] made_len_q;
  logic [VT_W-1:0] made_min_s_q;

  // V update of an excess decision, two cycles on and then with every bound formed from the V
  // of the decision before
  logic hold_q, upd_q;
  logic [VT_W-1:0] hold_min_s_q;
  logic [VT_W-1:0] upd_min_s_q, upd_min_low_q, upd_min_top_q, upd_to_min_q, upd_to_top_q;
  logic [VT_W-1:0] step;

  // V update and the raise of S that goes with it
  logic v_update, v_keep_high, v_case_low, v_case_mid;
  gk_raise_t raise;

  // Cells decided and not yet sent
  logic [AHEAD_W-1:0] ahead_q, ahead_made, ahead_d;

  // Decided packets not yet started, by winner slice in decision order, and the slices pending
  logic start_q;
  logic [SLICE_W-1:0] wait_q[WAIT_DEPTH];
  logic [WAIT_PTR_W-1:0] wait_rd_q, wait_wr_q;
  logic [WAIT_CNT_W-1:0] wait_count_q;
  logic [SLICE_W-1:0] wait_slice;
  logic [NUM_SLICES-1:0][WAIT_CNT_W-1:0] waiting_q;
  logic [NUM_SLICES-1:0] pending_q;

  // Decision held for a pending slice that has no head competing
  logic hold_pick, hold_pick_q, any_key, any_absent, deep_q;

  // Output FIFO
  gk_pkt_t out_q[OUT_DEPTH];
  logic [OUT_PTR_W-1:0] out_rd_q, out_wr_q;
  logic [OUT_CNT_W-1:0] out_count_q;

  // Alternate compare and update cycles, and count time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_b_q <= 1'b0;
      now_q     <= '0;
      now_lag_q <= '0 - LAG;
    end else begin
      phase_b_q <= !phase_b_q;
      now_q     <= now_q + NOW_STEP;
      now_lag_q <= now_lag_q + NOW_STEP;
    end
  end

  // Keep now plus the lead limit of each slice under the inverse in force, so that the leaf
  // tests the lead of D with one compare. The limit is a multiple of 9,216, so the product is
  // two shifted copies of the inverse.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_lead_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        now_lead_q[s] <= now_q + NOW_STEP + lead_limit(force_inv_q[s].commit_inv_rate);
      end
    end
  end

  // Pick a class per slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_class
    gk_sched_class u_class (
        .clk_i,
        .rst_ni,
        .quantum_i    (slice_cfg_i[s].class_quantum),
        .cap_ok_i     (cap_ok_i[s]),
        .note_valid_i (enq_note_valid_i && (enq_note_i.slice == SLICE_W'(s))),
        .note_cls_i   (enq_note_i.cls),
        .pick_i       (pick[s]),
        .pick_cls_i   (picked_cls),
        .debit_valid_i(debit_valid && (debit_tag.slice == SLICE_W'(s))),
        .debit_cls_i  (debit_tag.cls),
        .debit_len_i  (debit_len),
        .want_o       (want[s]),
        .cls_o        (pick_cls[s]),
        .busy_o       (busy[s])
    );
  end

  gk_sched_req u_req (
      .clk_i,
      .rst_ni,
      .force_inv_i     (force_inv_q),
      .pend_inv_i      (pend_inv_q),
      .active_inv_i    (active_inv),
      .pend_load_i     (pend_load),
      .want_i          (want),
      .cls_i           (pick_cls),
      .head_count_i    (head_count),
      .pick_o          (pick),
      .pick_cls_o      (picked_cls),
      .deq_req_valid_o,
      .deq_req_ready_i,
      .deq_req_o,
      .deq_rsp_valid_i,
      .deq_rsp_i,
      .push_valid_o    (push_valid),
      .push_slice_o    (push_slice),
      .push_data_o     (push_data),
      .debit_valid_o   (debit_valid),
      .debit_tag_o     (debit_tag),
      .debit_len_o     (debit_len),
      .cap_take_valid_o(shp_cap_take_valid_o),
      .cap_take_o      (shp_cap_take_o),
      .inflight_o      (inflight)
  );

  assign shp_cap_fix_valid_o = debit_valid && (debit_tag.cls < CLASS_W'(NUM_CAPS));
  assign shp_cap_fix_o = debit_tag;
  assign shp_cap_fix_len_o = debit_len;

  // Recompute the costs of held packets after a commit
  gk_sched_sweep u_sweep (
      .clk_i,
      .rst_ni,
      .commit_i,
      .phase_b_i    (phase_b_q),
      .pend_inv_i   (pend_inv_q),
      .force_inv_i  (force_inv_q),
      .weight_i     (weight),
      .slot_len_i   (slot_len),
      .write_valid_i(write_valid),
      .write_slice_i(write_slice),
      .write_slot_i (write_slot),
      .write_len_i  (write_len),
      .fix_valid_o  (fix_valid),
      .fix_slice_o  (fix_slice),
      .fix_len_o    (fix_len),
      .fix_cost_o   (fix_cost),
      .scan_o       (scan),
      .scan_slice_o (scan_slice),
      .soon_o       (soon),
      .switch_o     (switch_set),
      .pend_load_o  (pend_load),
      .idle_o       (set_idle),
      .reweigh_o    (reweigh_q),
      .hold_span_o  (hold_span_q),
      .scale_o      (scale_q)
  );

  // Departure settings of the active set
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      active_inv[s] = '{
          inv_weight: slice_cfg_i[s].inv_weight,
          commit_inv_rate: slice_cfg_i[s].commit_inv_rate
      };
      // A slice without a committed inverse has no committed tier, so that a deadline always
      // advances
      active_tier[s] = '{
          rate_set: (slice_cfg_i[s].commit.rate != '0) && (slice_cfg_i[s].commit_inv_rate != '0),
          peak_unlimited: slice_cfg_i[s].peak_unlimited
      };
    end
  end

  // Take the departure settings being recomputed from the active set when a recompute starts,
  // and follow it while none runs. A response costed in the start cycle takes the new set too,
  // because the walk reads slice 0 before that response is pushed.
  assign pend_inv_d  = pend_load ? active_inv : pend_inv_q;
  assign pend_tier_d = pend_load ? active_tier : pend_tier_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_inv_q  <= '0;
      pend_tier_q <= '0;
    end else begin
      pend_inv_q  <= pend_inv_d;
      pend_tier_q <= pend_tier_d;
    end
  end

  // Put them in force in the cycle before the switch, and follow the recomputed set while no
  // recompute is pending. The commit pulse is registered, so the active set of a commit cycle
  // must not be followed; the recomputed set lags it by a cycle. In the first cycle after reset
  // that set is still empty and the active set is taken instead.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      force_inv_q  <= '0;
      force_tier_q <= '0;
    end else if (soon || (set_idle && started_q)) begin
      force_inv_q  <= pend_inv_q;
      force_tier_q <= pend_tier_q;
    end else if (set_idle) begin
      force_inv_q  <= active_inv;
      force_tier_q <= active_tier;
    end
  end

  assign shp_tier_cfg_o = force_tier_q;

  // Derive the effective weights on the recompute walk, and from the recomputed set while no
  // recompute is pending. They switch with the other settings. A recompute that starts in the
  // cycle after a switch can load its set in its first cycle, which reads slice 0, so slice 0 is
  // read as it is loaded.
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      follow_weight_inv[s] = pend_inv_q[s].inv_weight;
      pend_weight_inv[s]   = pend_inv_q[s].inv_weight;
    end
    pend_weight_inv[0] = pend_inv_d[0].inv_weight;
    if (!started_q) begin
      follow_weight_inv[0] = active_inv[0].inv_weight;
    end
  end

  gk_sched_weight u_weight (
      .clk_i,
      .rst_ni,
      .scan_i      (scan),
      .scan_slice_i(scan_slice),
      .pend_inv_i  (pend_weight_inv),
      .follow_inv_i(follow_weight_inv),
      .idle_i      (set_idle),
      .soon_i      (soon),
      .weight_o    (weight),
      .ready_o     (weights_ready)
  );

  // Hold picked packets
  gk_sched_head u_head (
      .clk_i,
      .rst_ni,
      .push_valid_i (push_valid),
      .push_slice_i (push_slice),
      .push_data_i  (push_data),
      .pop_i        (leaf_win),
      .pop_valid_i  (decide),
      .pop_slice_i  (win_slice),
      .force_inv_i  (force_inv_q),
      .pend_inv_i   (pend_inv_q),
      .active_inv_i (active_inv),
      .pend_load_i  (pend_load),
      .head_valid_o (head_valid),
      .next_valid_o (next_valid),
      .head_o       (head),
      .next_cost_o  (next_cost),
      .popped_o     (popped),
      .count_o      (head_count),
      .slot_len_o   (slot_len),
      .write_valid_o(write_valid),
      .write_slice_o(write_slice),
      .write_slot_o (write_slot),
      .write_len_o  (write_len),
      .fix_i        (fix_valid),
      .fix_slice_i  (fix_slice),
      .fix_len_i    (fix_len),
      .fix_cost_i   (fix_cost),
      .soon_i       (soon),
      .switch_i     (switch_set),
      .idle_i       (set_idle)
  );

  // Keep the leaf state per slice
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    gk_sched_leaf u_leaf (
        .clk_i,
        .rst_ni,
        .phase_b_i   (phase_b_q),
        .head_valid_i(head_valid[s]),
        .next_valid_i(next_valid[s]),
        .pending_i   (pending_q[s]),
        .inv_weight_i(force_inv_q[s].inv_weight),
        .head_i      (head[s]),
        .next_cost_i (next_cost[s]),
        .tier_i      (tier_i[s]),
        .vtime_i     (vtime_q),
        .now_i       (now_q),
        .now_lead_i  (now_lead_q[s]),
        .now_lag_i   (now_lag_q),
        .win_i       (leaf_win[s]),
        .win_commit_i(win_commit),
        .reload_i    (switch_set),
        .hold_i      (switch_set && reweigh_q[s]),
        .hold_span_i (hold_span_q[s]),
        .scale_i     (scale_q[s]),
        .f_scale_i   (group_f_scale[s/GROUP_SIZE]),
        .raise_i     (raise),
        .cand_o      (cand[s]),
        .live_o      (live[s]),
        .share_o     (share[s]),
        .absent_o    (absent[s]),
        .s_o         (leaf_s[s]),
        .f_o         (leaf_f[s]),
        .d_o         (leaf_d[s]),
        .span_old_o  (span_old[s])
    );
  end

  // First cycle: minimum key and minimum start within each group
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_group
    gk_best_t [GROUP_SIZE-1:0] key_entry, fb_entry;
    gk_best_t key_best, fb_best;
    logic [GROUP_SIZE-1:0] key_onehot, fb_onehot;

    for (genvar i = 0; i < GROUP_SIZE; i++) begin : g_entry
      gk_cand_t c;
      assign c = cand[g*GROUP_SIZE+i];
      assign key_entry[i] = '{
              valid: c.key_valid,
              ready: 1'b1,
              tier: c.key_tier,
              key: c.key,
              s: c.s,
              f: c.f,
              wcost: c.wcost,
              len: c.len
          };
      assign fb_entry[i] = '{
              valid: c.fb_valid && c.fb_ready,
              ready: 1'b1,
              tier: 1'b1,
              key: finish_key(c.f),
              s: c.s,
              f: c.f,
              wcost: c.wcost,
              len: c.len
          };
    end

    gk_sched_argmin #(
        .N       (GROUP_SIZE),
        .BY_START(1'b0)
    ) u_key (
        .entries_i(key_entry),
        .onehot_o (key_onehot),
        .best_o   (key_best)
    );

    gk_sched_argmin #(
        .N       (GROUP_SIZE),
        .BY_START(1'b1)
    ) u_fb (
        .entries_i(fb_entry),
        .onehot_o (fb_onehot),
        .best_o   (fb_best)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        group_key_q[g] <= '0;
        group_fb_q[g]  <= '0;
        local_key_q[g] <= '0;
        local_fb_q[g]  <= '0;
      end else if (!phase_b_q) begin
        group_key_q[g] <= key_best;
        group_fb_q[g]  <= fb_best;
        local_key_q[g] <= key_onehot;
        local_fb_q[g]  <= fb_onehot;
      end
    end

    // Scale the F of both group winners for a switch in the second cycle, and give the leaves of
    // the group the one of the tier that decides. F does not change in the first cycle, so the key
    // winner's F is taken from its leaf rather than registered with the group minimum, which would
    // keep 40 flops per group that nothing else reads.
    gk_scale_t key_scale, fb_scale;
    logic [VT_W-1:0] key_f, key_span, fb_span, key_span_old, fb_span_old;
    gk_f_scale_t key_f_scale, fb_f_scale;

    always_comb begin
      key_f        = '0;
      key_scale    = '0;
      fb_scale     = '0;
      key_span     = '0;
      fb_span      = '0;
      key_span_old = '0;
      fb_span_old  = '0;
      for (int i = 0; i < GROUP_SIZE; i++) begin
        key_f        |= local_key_q[g][i] ? leaf_f[g*GROUP_SIZE+i] : '0;
        key_scale    |= local_key_q[g][i] ? scale_q[g*GROUP_SIZE+i] : '0;
        fb_scale     |= local_fb_q[g][i] ? scale_q[g*GROUP_SIZE+i] : '0;
        key_span     |= local_key_q[g][i] ? cost_ext(hold_span_q[g*GROUP_SIZE+i]) : '0;
        fb_span      |= local_fb_q[g][i] ? cost_ext(hold_span_q[g*GROUP_SIZE+i]) : '0;
        key_span_old |= local_key_q[g][i] ? span_old[g*GROUP_SIZE+i] : '0;
        fb_span_old  |= local_fb_q[g][i] ? span_old[g*GROUP_SIZE+i] : '0;
      end
    end

    gk_sched_scale u_key_scale (
        .f_i       (key_f),
        .vtime_i   (vtime_q),
        .span_i    (key_span),
        .span_old_i(key_span_old),
        .scale_i   (key_scale),
        .scaled_o  (key_f_scale)
    );

    gk_sched_scale u_fb_scale (
        .f_i       (group_fb_q[g].f),
        .vtime_i   (vtime_q),
        .span_i    (fb_span),
        .span_old_i(fb_span_old),
        .scale_i   (fb_scale),
        .scaled_o  (fb_f_scale)
    );

    assign group_f_scale[g] = use_key ? key_f_scale : fb_f_scale;
  end

  // Leave room in the output FIFO for the decision in flight. After reset no decision starts
  // before the effective weights are derived, which takes NUM_SLICES + 3 cycles.
  assign go = init_done_i && weights_ready && ((32'(out_count_q) + 32'(made_q) + 1) <= OUT_DEPTH)
      && (ahead_d < AHEAD_W'(AHEAD_LIMIT_CELLS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      go_q <= 1'b0;
    end else if (!phase_b_q) begin
      go_q <= go;
    end
  end

  // Hold a decision that only rule 3 could make while a pending excess slice has no head
  // competing and decided work is one cell short of the limit. The next slot tries again.
  always_comb begin
    any_key = 1'b0;
    any_absent = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      any_key |= cand[s].key_valid;
      any_absent |= absent[s];
    end
  end

  assign hold_pick = !any_key && any_absent && (ahead_d >= AHEAD_W'(HOLD_CELLS));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_pick_q <= 1'b0;
      deep_q      <= 1'b0;
    end else if (!phase_b_q) begin
      hold_pick_q <= hold_pick;
      deep_q      <= ahead_d >= AHEAD_W'(HOLD_CELLS);
    end
  end

  // Second cycle: compare group winners and fall back to the minimum start
  gk_sched_argmin #(
      .N       (NUM_GROUPS),
      .BY_START(1'b0)
  ) u_final_key (
      .entries_i(group_key_q),
      .onehot_o (final_key_onehot),
      .best_o   (final_key)
  );

  gk_sched_argmin #(
      .N       (NUM_GROUPS),
      .BY_START(1'b1)
  ) u_final_fb (
      .entries_i(group_fb_q),
      .onehot_o (final_fb_onehot),
      .best_o   (final_fb)
  );

  // Take the tier of the decision from the group flags, not from the compare
  always_comb begin
    use_key = 1'b0;
    use_fb = 1'b0;
    win_commit = 1'b0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      use_key |= group_key_q[g].valid;
      use_fb |= group_fb_q[g].valid;
      win_commit |= group_key_q[g].valid && !group_key_q[g].tier;
    end
  end

  assign winner = use_key ? final_key : final_fb;
  assign decide = phase_b_q && go_q && !hold_pick_q && (use_key || use_fb);

  always_comb begin
    leaf_win  = '0;
    win_slice = '0;
    for (int g = 0; g < NUM_GROUPS; g++) begin
      for (int i = 0; i < GROUP_SIZE; i++) begin
        if (use_key ? (final_key_onehot[g] && local_key_q[g][i])
                    : (final_fb_onehot[g] && local_fb_q[g][i])) begin
          leaf_win[g*GROUP_SIZE+i] = decide;
          win_slice |= SLICE_W'(g * GROUP_SIZE + i);
        end
      end
    end
  end

  // Count decisions, and keep the count at the switch as the first decision of the new set
  assign decisions_next = decisions_q + 32'(decide);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decisions_q        <= '0;
      commit_decisions_q <= '0;
    end else begin
      decisions_q <= decisions_next;
      if (switch_set) begin
        commit_decisions_q <= decisions_next;
      end
    end
  end

  assign commit_decisions_o = commit_decisions_q;

  // Keep what the V update and the shaper need from the decision
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      made_q        <= 1'b0;
      made_commit_q <= 1'b0;
      made_slice_q  <= '0;
      made_len_q    <= '0;
      made_min_s_q  <= '0;
    end else begin
      made_q <= decide;
      if (decide) begin
        made_commit_q <= win_commit;
        made_slice_q  <= win_slice;
        made_len_q    <= winner.len;
        made_min_s_q  <= final_fb.s;
      end
    end
  end

  // Form the link cost from the weights compared in the first cycle
  gk_sched_link u_link (
      .clk_i,
      .rst_ni,
      .live_i  (share),
      .weight_i(weight),
      .excess_i(decide && !win_commit),
      .len_i   (winner.len),
      .wcost_i (winner.wcost),
      .lcost_o (lcost)
  );

  // Carry min S to the cycle before the update, where V holds the update of the decision before,
  // and take every bound from it there
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q        <= 1'b0;
      hold_min_s_q  <= '0;
      upd_q         <= 1'b0;
      upd_min_s_q   <= '0;
      upd_min_low_q <= '0;
      upd_min_top_q <= '0;
      upd_to_min_q  <= '0;
      upd_to_top_q  <= '0;
    end else begin
      hold_q        <= made_q && !made_commit_q;
      hold_min_s_q  <= made_min_s_q;
      upd_q         <= hold_q;
      upd_min_s_q   <= hold_min_s_q;
      upd_min_low_q <= hold_min_s_q - MAX_COST;
      upd_min_top_q <= hold_min_s_q + MAX_COST;
      upd_to_min_q  <= hold_min_s_q - vtime_q;
      upd_to_top_q  <= hold_min_s_q + MAX_COST - vtime_q;
    end
  end

  // Pick the case of the V update by one compare of the link cost with each bound
  assign step = VT_W'(lcost);
  assign v_update = upd_q;
  assign v_case_low = !vt_lt(upd_to_min_q, step);
  assign v_case_mid = !vt_lt(upd_to_top_q, step);
  assign v_keep_high = upd_to_top_q[VT_W-1];

  // Offer the leaves every value that the new V and the new V - C can take, and the one that
  // applies. A leaf compares its S with each in parallel, so that no compare waits for the new V.
  always_comb begin
    raise.sel = '0;
    raise.bound[RAISE_KEEP] = vlow_q;
    raise.bound[RAISE_MIN_LOW] = upd_min_low_q;
    raise.bound[RAISE_T1_LOW] = vlow_q;
    raise.bound[RAISE_MIN_S] = upd_min_s_q;
    raise.join_bound[RAISE_KEEP] = vtime_q;
    raise.join_bound[RAISE_MIN_LOW] = upd_min_s_q;
    raise.join_bound[RAISE_T1_LOW] = vtime_q;
    raise.join_bound[RAISE_MIN_S] = upd_min_top_q;
    raise.step = step;
    if (v_update) begin
      if (v_case_low) begin
        raise.sel[RAISE_MIN_LOW] = 1'b1;
      end else if (v_case_mid) begin
        raise.sel[RAISE_T1_LOW] = 1'b1;
      end else begin
        raise.sel[v_keep_high?RAISE_KEEP : RAISE_MIN_S] = 1'b1;
      end
    end
    raise.floor = '0;
    raise.vtime = '0;
    for (int r = 0; r < NUM_RAISE; r++) begin
      if (r == RAISE_T1_LOW) begin
        raise.floor |= raise.sel[r] ? raise.bound[r] + raise.step : '0;
        raise.vtime |= raise.sel[r] ? raise.join_bound[r] + raise.step : '0;
      end else begin
        raise.floor |= raise.sel[r] ? raise.bound[r] : '0;
        raise.vtime |= raise.sel[r] ? raise.join_bound[r] : '0;
      end
    end
  end

  // Advance V after an excess decision to V + link cost, clamped to [min S, min S + C] and never
  // below the old V, and keep V - C with it. A link cost at or below min S - V gives min S, which
  // is then above the old V.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      vtime_q <= '0;
      vlow_q  <= '0 - MAX_COST;
    end else if (v_update) begin
      vlow_q  <= raise.floor;
      vtime_q <= raise.vtime;
    end
  end

  // Debit the shaper with the packet decided
  assign shp_deq_valid_o = made_q;
  assign shp_deq_commit_o = made_commit_q;
  assign shp_deq_slice_o = made_slice_q;
  assign shp_deq_len_o = made_len_q;

  // Count the cells decided and not yet sent. The start condition reads the count after this
  // cycle's report, so a cell that leaves frees its place one cycle earlier.
  assign ahead_made = made_q ? AHEAD_W'(popped[made_slice_q].info.ncells) : '0;
  assign ahead_d = ahead_q + ahead_made - (sent_valid_i ? AHEAD_W'(sent_cells_i) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_d;
    end
  end

  // Queue the winner slice of every decision until its packet starts on the link. Decisions leave
  // in the order they are made, so each start belongs to the oldest entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= start_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (decide) begin
      wait_q[wait_wr_q] <= win_slice;
    end
  end

  assign wait_slice = wait_q[wait_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_rd_q    <= '0;
      wait_wr_q    <= '0;
      wait_count_q <= '0;
    end else begin
      if (decide) begin
        wait_wr_q <= (32'(wait_wr_q) == WAIT_DEPTH - 1) ? '0 : wait_wr_q + 1'b1;
      end
      if (start_q) begin
        wait_rd_q <= (32'(wait_rd_q) == WAIT_DEPTH - 1) ? '0 : wait_rd_q + 1'b1;
      end
      wait_count_q <= wait_count_q + WAIT_CNT_W'(decide) - WAIT_CNT_W'(start_q);
    end
  end

  // Count waiting packets per slice, and flag every slice that holds a packet it was told of and
  // that has not started
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      pending_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        waiting_q[s] <= waiting_q[s] + WAIT_CNT_W'(leaf_win[s])
                      - WAIT_CNT_W'(start_q && (wait_slice == SLICE_W'(s)));
        pending_q[s] <= busy[s] || inflight[s] || (head_count[s] != '0) || (waiting_q[s] != '0);
      end
    end
  end

  // Queue decided packets for the egress
  always_ff @(posedge clk_i) begin
    if (made_q) begin
      out_q[out_wr_q] <= popped[made_slice_q];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_rd_q    <= '0;
      out_wr_q    <= '0;
      out_count_q <= '0;
    end else begin
      if (made_q) begin
        out_wr_q <= out_wr_q + 1'b1;
      end
      if (dec_valid_o && dec_ready_i) begin
        out_rd_q <= out_rd_q + 1'b1;
      end
      out_count_q <= out_count_q + OUT_CNT_W'(made_q) - OUT_CNT_W'(dec_valid_o && dec_ready_i);
    end
  end

  assign dec_valid_o = out_count_q != '0;
  assign dec_o = out_q[out_rd_q];

  // Virtual times stay within the modular range. Every S is at or above V - C, and every slice
  // in the excess set has S at most V + 3C and F at most V + 4C, in every cycle.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_range
    logic [VT_W-1:0] s_off, f_off;
    assign s_off = leaf_s[s] - vtime_q + MAX_COST;
    assign f_off = leaf_f[s] - vtime_q + MAX_COST;
    `GK_ASSERT(s_floor_a, !s_off[VT_W-1])
    // F is compared only among eligible slices, which stay within 2C of each other
    `GK_ASSERT(f_eligible_a,
               !phase_b_q && cand[s].key_valid && cand[s].key_tier |-> f_off <= 2 * MAX_COST)
    `GK_ASSERT(s_range_a, live[s] |-> s_off <= 4 * MAX_COST)
    `GK_ASSERT(f_range_a, live[s] |-> f_off <= 5 * MAX_COST)
  end

  `GK_ASSERT(v_low_a, vlow_q == vtime_q - MAX_COST)

  // D leads now by at most its lead limit and one committed cost, and falls behind it by less
  // than the margin left in the modular range. Every inverse in force fits the committed cost.
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_lead
    logic [TIME_W-1:0] lead;
    assign lead = leaf_d[s] - now_q;
    `GK_ASSERT(d_lead_a, lead[TIME_W-1] || (lead <= MAX_LEAD))
    `GK_ASSERT(d_lag_a, !lead[TIME_W-1] || (-lead <= LAG + 2 * NOW_STEP))
    `GK_ASSERT(inv_range_a, force_inv_q[s].commit_inv_rate <= COMMIT_INV_W'(MAX_COMMIT_INV))
  end

  // Serve every decision slot while a slice is ready in a tier
  always_comb begin
    work = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      work |= cand[s].key_valid || (cand[s].fb_valid && cand[s].fb_ready);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      work_q <= 1'b0;
    end else if (!phase_b_q) begin
      work_q <= work;
    end
  end

  `GK_ASSERT(decision_rate_a, phase_b_q && go_q && !deep_q && work_q |-> decide)
  `GK_ASSERT(hold_deep_a, hold_pick_q |-> deep_q)
  `GK_ASSERT(one_winner_a, $onehot0(leaf_win))
  `GK_ASSERT_NEVER(ahead_underflow_a,
                   sent_valid_i && ((32'(ahead_q) + 32'(ahead_made)) < 32'(sent_cells_i)))
  `GK_ASSERT_NEVER(ahead_overflow_a, (32'(ahead_q) + 32'(ahead_made)) >= (1 << AHEAD_W))
  `GK_ASSERT(ahead_bound_a, 32'(ahead_q) + 32'(ahead_made) <= AHEAD_LIMIT_CELLS - 1 + MAX_PKT_CELLS)
  `GK_ASSERT_NEVER(
      out_overflow_a,
      made_q && (out_count_q == OUT_CNT_W'(OUT_DEPTH)) && !(dec_valid_o && dec_ready_i))
  `GK_ASSERT(dec_stable_a, dec_valid_o && !dec_ready_i |=> dec_valid_o && $stable(dec_o))
  `GK_ASSERT_KNOWN(dec_valid_known_a, dec_valid_o)
  `GK_ASSERT_STATIC(group_fit_a, NUM_GROUPS * GROUP_SIZE == NUM_SLICES)
  `GK_ASSERT_STATIC(out_depth_pow2_a, (1 << OUT_PTR_W) == OUT_DEPTH)

  // Every start has a decision waiting, and the waiting decisions fit their queue
  `GK_ASSERT_NEVER(wait_underflow_a, start_q && (wait_count_q == '0))
  `GK_ASSERT_NEVER(wait_overflow_a,
                   decide && !start_q && (32'(wait_count_q) == WAIT_DEPTH))
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_wait
    `GK_ASSERT_NEVER(waiting_underflow_a,
                     start_q && (wait_slice == SLICE_W'(s)) && !leaf_win[s] && (waiting_q[s] == '0))
    `GK_ASSERT(waiting_pending_a, (waiting_q[s] != '0) |=> pending_q[s])
  end

endmodule
