// Scheduler cover points

// Skip the file in the loopback bench, which holds no design to bind into
`ifndef GK_LOOPBACK
module gk_cover_sched_leaf (
    input logic clk_i,
    input logic rst_ni,
    input logic in_commit,
    input logic in_excess
);

  typedef enum logic [1:0] {
    TIER_COMMIT,
    TIER_EXCESS,
    TIER_BLOCKED
  } tier_e;

  // Track the tier the leaf resolves for its slice
  tier_e tier;
  tier_e tier_q;
  logic seen_q;

  assign tier = in_commit ? TIER_COMMIT : (in_excess ? TIER_EXCESS : TIER_BLOCKED);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tier_q <= TIER_BLOCKED;
      seen_q <= 1'b0;
    end else begin
      tier_q <= tier;
      seen_q <= 1'b1;
    end
  end

  commit_to_excess_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      seen_q && (tier_q == TIER_COMMIT) && (tier == TIER_EXCESS));
  commit_to_blocked_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      seen_q && (tier_q == TIER_COMMIT) && (tier == TIER_BLOCKED));
  excess_to_commit_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      seen_q && (tier_q == TIER_EXCESS) && (tier == TIER_COMMIT));
  excess_to_blocked_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      seen_q && (tier_q == TIER_EXCESS) && (tier == TIER_BLOCKED));
  blocked_to_commit_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      seen_q && (tier_q == TIER_BLOCKED) && (tier == TIER_COMMIT));
  blocked_to_excess_c : cover property (@(posedge clk_i) disable iff (!rst_ni)
      seen_q && (tier_q == TIER_BLOCKED) && (tier == TIER_EXCESS));

endmodule

module gk_cover_sched
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input logic                                     clk_i,
    input logic                                     rst_ni,
    input gk_slice_cfg_t [NUM_SLICES-1:0]           slice_cfg_i,
    input logic          [NUM_SLICES-1:0]           head_valid,
    input logic          [NUM_SLICES-1:0][VT_W-1:0] leaf_f
);

  // Find the backlogged slice with the least finish time, in modular order
  logic [NUM_SLICES-1:0] holds_min;
  logic [NUM_SLICES-1:0] weight_lowered;
  logic [INV_W-1:0] inv_weight_q[NUM_SLICES];
  logic seen_q;

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      holds_min[s] = head_valid[s];
      for (int t = 0; t < NUM_SLICES; t++) begin
        if ((t != s) && head_valid[t] && vt_lt(leaf_f[t], leaf_f[s])) begin
          holds_min[s] = 1'b0;
        end
      end
      weight_lowered[s] = seen_q && (slice_cfg_i[s].inv_weight > inv_weight_q[s]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q <= 1'b0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        inv_weight_q[s] <= '0;
      end
    end else begin
      seen_q <= 1'b1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        inv_weight_q[s] <= slice_cfg_i[s].inv_weight;
      end
    end
  end

  // A larger inverse weight is a lower weight
  weight_drop_at_min_finish_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |(weight_lowered & holds_min));

endmodule

bind gk_sched_leaf gk_cover_sched_leaf u_cover_sched_leaf (.*);
bind gk_sched gk_cover_sched u_cover_sched (.*);

`endif
