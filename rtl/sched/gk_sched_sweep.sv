// Head cost recompute after a commit
module gk_sched_sweep
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  logic                                           commit_i,
    input  logic                                           phase_b_i,
    input  gk_slice_cfg_t  [  NUM_SLICES-1:0]               slice_cfg_i,
    // Only the link inverse is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gk_global_cfg_t                                 global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [HEAD_LEVEL_W-1:0]               peek_level_o,
    input  logic           [  NUM_SLICES-1:0]               peek_busy_i,
    input  logic           [  NUM_SLICES-1:0][   LEN_W-1:0] peek_len_i,
    output logic                                           fix_valid_o,
    output logic           [     SLICE_W-1:0]               fix_slice_o,
    output logic           [HEAD_LEVEL_W-1:0]               fix_level_o,
    output gk_cost_t                                       fix_cost_o,
    output logic                                           reload_o,
    output logic                                           busy_o
);

  `include "gk_assert.svh"

  logic scan_q, last;
  logic [HEAD_LEVEL_W-1:0] level_q;
  logic [SLICE_W-1:0] slice_q;

  logic read_valid_q, read_busy_q, read_last_q;
  logic [HEAD_LEVEL_W-1:0] read_level_q;
  logic [SLICE_W-1:0] read_slice_q;
  logic [LEN_W-1:0] read_len_q;

  logic mul_valid_q, mul_busy_q, mul_last_q;
  logic [HEAD_LEVEL_W-1:0] mul_level_q;
  logic [SLICE_W-1:0] mul_slice_q;
  gk_part_t part_w_q, part_l_q, part_c_q;

  logic reload_q;

  // Walk every slot, slices inside levels, and start again on every commit
  assign last = (level_q == HEAD_LEVEL_W'(HEAD_DEPTH - 1)) && (slice_q == SLICE_W'(NUM_SLICES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q  <= 1'b0;
      level_q <= '0;
      slice_q <= '0;
    end else if (commit_i) begin
      scan_q  <= 1'b1;
      level_q <= '0;
      slice_q <= '0;
    end else if (scan_q) begin
      scan_q  <= !last;
      slice_q <= slice_q + 1'b1;
      if (slice_q == SLICE_W'(NUM_SLICES - 1)) begin
        slice_q <= '0;
        level_q <= level_q + 1'b1;
      end
    end
  end

  assign peek_level_o = level_q;

  // Read the length of the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_busy_q  <= 1'b0;
      read_last_q  <= 1'b0;
      read_level_q <= '0;
      read_slice_q <= '0;
      read_len_q   <= '0;
    end else begin
      read_valid_q <= scan_q && !commit_i;
      read_busy_q  <= peek_busy_i[slice_q];
      read_last_q  <= last;
      read_level_q <= level_q;
      read_slice_q <= slice_q;
      read_len_q   <= peek_len_i[slice_q];
    end
  end

  // Multiply with the new inverses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_busy_q  <= 1'b0;
      mul_last_q  <= 1'b0;
      mul_level_q <= '0;
      mul_slice_q <= '0;
      part_w_q    <= '0;
      part_l_q    <= '0;
      part_c_q    <= '0;
    end else begin
      mul_valid_q <= read_valid_q && !commit_i;
      mul_busy_q  <= read_busy_q;
      mul_last_q  <= read_last_q;
      mul_level_q <= read_level_q;
      mul_slice_q <= read_slice_q;
      part_w_q    <= part_mul(read_len_q, slice_cfg_i[read_slice_q].inv_weight);
      part_l_q    <= part_mul(read_len_q, global_cfg_i.link_inv);
      part_c_q    <= part_mul(read_len_q, slice_cfg_i[read_slice_q].commit_inv_rate);
    end
  end

  // Write the costs back, then have every leaf reload F and its key in the next second cycle
  assign fix_valid_o = mul_valid_q && mul_busy_q && !commit_i;
  assign fix_slice_o = mul_slice_q;
  assign fix_level_o = mul_level_q;
  assign fix_cost_o = '{
          wcost: part_sum(part_w_q),
          lcost: part_sum(part_l_q),
          ccost: part_sum(part_c_q)
      };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reload_q <= 1'b0;
    end else if (commit_i) begin
      reload_q <= 1'b0;
    end else if (mul_valid_q && mul_last_q) begin
      reload_q <= 1'b1;
    end else if (phase_b_i) begin
      reload_q <= 1'b0;
    end
  end

  assign reload_o = reload_q && phase_b_i;
  assign busy_o = commit_i || scan_q || read_valid_q || mul_valid_q || reload_q;

  // The walk ends exactly once per commit
  `GK_ASSERT(reload_after_walk_a, mul_valid_q && mul_last_q && !commit_i |=> reload_q)
  `GK_ASSERT_STATIC(level_fit_a, (1 << HEAD_LEVEL_W) >= HEAD_DEPTH)

endmodule
