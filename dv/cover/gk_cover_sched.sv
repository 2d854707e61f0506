// Scheduler cover points

// Skip the file in the loopback bench, which holds no design to bind into
`ifndef GK_LOOPBACK
module gk_cover_sched
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input gk_slice_cfg_t [NUM_SLICES-1:0]        slice_cfg_i,
    input gk_tier_t      [NUM_SLICES-1:0]        tier_i,
    input logic          [NUM_SLICES-1:0]        head_valid,
    input logic          [NUM_SLICES-1:0][VT_W-1:0] leaf_f
);

  typedef enum logic [1:0] {
    TIER_COMMIT,
    TIER_EXCESS,
    TIER_BLOCKED
  } tier_e;

  function automatic tier_e tier_of(gk_tier_t tier);
    if (!tier.peak_pos) begin
      return TIER_BLOCKED;
    end
    return tier.commit_pos ? TIER_COMMIT : TIER_EXCESS;
  endfunction

  // Find every tier change of a slice
  tier_e tier_q[NUM_SLICES];
  logic [NUM_SLICES-1:0] seen_q;
  logic [2:0][2:0] moved;

  always_comb begin
    moved = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (seen_q[s] && (tier_q[s] != tier_of(tier_i[s]))) begin
        moved[tier_q[s]][tier_of(tier_i[s])] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        tier_q[s] <= TIER_BLOCKED;
      end
    end else begin
      seen_q <= '1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        tier_q[s] <= tier_of(tier_i[s]);
      end
    end
  end

  commit_to_excess_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      moved[TIER_COMMIT][TIER_EXCESS]);
  commit_to_blocked_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      moved[TIER_COMMIT][TIER_BLOCKED]);
  excess_to_commit_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      moved[TIER_EXCESS][TIER_COMMIT]);
  excess_to_blocked_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      moved[TIER_EXCESS][TIER_BLOCKED]);
  blocked_to_commit_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      moved[TIER_BLOCKED][TIER_COMMIT]);
  blocked_to_excess_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      moved[TIER_BLOCKED][TIER_EXCESS]);

  // Find the backlogged slice with the least finish time, in modular order
  logic [NUM_SLICES-1:0] weight_lowered;
  logic [NUM_SLICES-1:0] holds_min;
  logic [INV_W-1:0] inv_weight_q[NUM_SLICES];

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      holds_min[s] = head_valid[s];
      for (int t = 0; t < NUM_SLICES; t++) begin
        if ((t != s) && head_valid[t] && vt_lt(leaf_f[t], leaf_f[s])) begin
          holds_min[s] = 1'b0;
        end
      end
      weight_lowered[s] = seen_q[s] && (slice_cfg_i[s].inv_weight > inv_weight_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        inv_weight_q[s] <= '0;
      end
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        inv_weight_q[s] <= slice_cfg_i[s].inv_weight;
      end
    end
  end

  // The weight of the slice holding the least finish time is lowered
  weight_drop_at_min_finish_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      |(weight_lowered & holds_min & head_valid));

endmodule

bind gk_sched gk_cover_sched u_cover_sched (.*);

`endif
