// Head cost recompute after a commit
module gk_sched_sweep
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   commit_i,
    input  logic                                                   phase_b_i,
    input  gk_inv_t  [ NUM_SLICES-1:0]                             pend_inv_i,
    input  gk_inv_t  [ NUM_SLICES-1:0]                             force_inv_i,
    input  logic     [ NUM_SLICES-1:0][   WEIGHT_W-1:0]            weight_i,
    input  logic     [ NUM_SLICES-1:0][FRONT_DEPTH-1:0][LEN_W-1:0] slot_len_i,
    input  logic     [            1:0]                             write_valid_i,
    input  logic     [            1:0][    SLICE_W-1:0]            write_slice_i,
    input  logic     [            1:0][FRONT_PTR_W-1:0]            write_slot_i,
    input  logic     [            1:0][      LEN_W-1:0]            write_len_i,
    output logic                                                   fix_valid_o,
    output logic     [    SLICE_W-1:0]                             fix_slice_o,
    output logic     [FRONT_DEPTH-1:0][      LEN_W-1:0]            fix_len_o,
    output gk_cost_t [FRONT_DEPTH-1:0]                             fix_cost_o,
    output logic                                                   scan_o,
    output logic     [    SLICE_W-1:0]                             scan_slice_o,
    output logic                                                   soon_o,
    output logic                                                   switch_o,
    output logic                                                   pend_load_o,
    output logic                                                   idle_o,
    output logic     [ NUM_SLICES-1:0]                             reweigh_o,
    output logic     [ NUM_SLICES-1:0][     COST_W-1:0]            hold_span_o,
    output gk_scale_t [NUM_SLICES-1:0]                             scale_o
);

  `include "gk_assert.svh"

  logic commit_q, after_q, start, busy, again_q;
  logic scan_q, scanning, last;
  logic [SLICE_W-1:0] slice_q, read_slice;
  logic [FRONT_DEPTH-1:0][LEN_W-1:0] slot_len;

  logic read_valid_q, read_last_q;
  logic [SLICE_W-1:0] read_slice_q;
  logic [FRONT_DEPTH-1:0][LEN_W-1:0] read_len_q;

  logic mul_valid_q, mul_last_q;
  logic [SLICE_W-1:0] mul_slice_q;
  logic [FRONT_DEPTH-1:0][LEN_W-1:0] mul_len_q;
  gk_cost_part_t [FRONT_DEPTH-1:0] part_q;

  logic done_q, soon_q;

  // Register the commit pulse and mark the cycle after a switch
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= 1'b0;
      after_q  <= 1'b0;
    end else begin
      commit_q <= commit_i;
      after_q  <= switch_o;
    end
  end

  // Start a recompute a cycle after a commit, or in the cycle after the switch when commits came
  // during the last one. The first slice is read in the start cycle, so the switch falls where it
  // would for a recompute started by the pulse itself. A commit never cancels a recompute, so
  // every switch comes at most two recomputes after it.
  assign busy  = scan_q || read_valid_q || mul_valid_q || done_q || soon_q;
  assign start = (commit_q && !busy) || (after_q && again_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      again_q <= 1'b0;
    end else if (start) begin
      again_q <= 1'b0;
    end else if (commit_q) begin
      again_q <= 1'b1;
    end
  end

  // Walk the slices, every front slot of one slice per cycle. Slots do not move when a packet
  // leaves, so a walk by slot sees every packet held throughout. Entries behind the front are
  // costed with both sets on their way in from the RAM and need no walk.
  assign scanning = start || scan_q;
  assign read_slice = scan_q ? slice_q : '0;
  assign last = read_slice == SLICE_W'(NUM_SLICES - 1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q  <= 1'b0;
      slice_q <= '0;
    end else if (scanning) begin
      scan_q  <= !last;
      slice_q <= read_slice + 1'b1;
    end
  end

  // The effective weights of the recomputed set follow the same walk
  assign scan_o = scanning;
  assign scan_slice_o = read_slice;

  // Take the lengths written in this cycle as well. A packet costed in the switch cycle when a
  // commit comes in that cycle carries the old pending set, and this is the read that sees it.
  always_comb begin
    slot_len = slot_len_i[read_slice];
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      for (int w = 0; w < 2; w++) begin
        if (write_valid_i[w] && (write_slice_i[w] == read_slice)
            && (write_slot_i[w] == FRONT_PTR_W'(p))) begin
          slot_len[p] = write_len_i[w];
        end
      end
    end
  end

  // Read the lengths held in the slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_slice_q <= '0;
      read_len_q   <= '0;
    end else begin
      read_valid_q <= scanning;
      read_last_q  <= scanning && last;
      read_slice_q <= read_slice;
      read_len_q   <= slot_len;
    end
  end

  // Multiply with the inverses of the recomputed set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_last_q  <= 1'b0;
      mul_slice_q <= '0;
      mul_len_q   <= '0;
      part_q      <= '0;
    end else begin
      mul_valid_q <= read_valid_q;
      mul_last_q  <= read_last_q;
      mul_slice_q <= read_slice_q;
      mul_len_q   <= read_len_q;
      for (int p = 0; p < FRONT_DEPTH; p++) begin
        part_q[p] <= cost_part(read_len_q[p], pend_inv_i[read_slice_q]);
      end
    end
  end

  // Note on the walk whether the weight of the slice changes at the switch, and one maximum cost
  // under its new weight. Both are read in the switch cycle only, and the set in force holds
  // still during a walk.
  logic [NUM_SLICES-1:0] reweigh_q;
  logic [NUM_SLICES-1:0][COST_W-1:0] hold_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reweigh_q   <= '0;
      hold_span_q <= '0;
    end else if (read_valid_q) begin
      reweigh_q[read_slice_q] <=
          pend_inv_i[read_slice_q].inv_weight != force_inv_i[read_slice_q].inv_weight;
      hold_span_q[read_slice_q] <= hold_span(pend_inv_i[read_slice_q].inv_weight);
    end
  end

  assign reweigh_o   = reweigh_q;
  assign hold_span_o = hold_span_q;

  // Form the scale of S - V on the same walk, as the new inverse times the old effective weight.
  // The multiply is split in two halves of the inverse a register apart, like the costs, and the
  // scale of the last slice is written in the cycle after its sum, in time for the earliest
  // switch.
  logic [INV_W-HALF_W-1:0] ratio_hi;
  logic [HALF_W-1:0] ratio_lo;
  logic [HALF_W+WEIGHT_W-1:0] ratio_lo_q;
  logic [INV_W-HALF_W+WEIGHT_W-1:0] ratio_hi_q;
  logic ratio_valid_q;
  logic [SLICE_W-1:0] ratio_slice_q;
  logic [RATIO_W-1:0] ratio_q, ratio_trim;
  gk_scale_t [NUM_SLICES-1:0] scale_q;

  assign ratio_lo = pend_inv_i[read_slice_q].inv_weight[HALF_W-1:0];
  assign ratio_hi = pend_inv_i[read_slice_q].inv_weight[INV_W-1:HALF_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_lo_q <= '0;
      ratio_hi_q <= '0;
    end else if (read_valid_q) begin
      ratio_lo_q <= (HALF_W + WEIGHT_W)'(ratio_lo) * (HALF_W + WEIGHT_W)'(weight_i[read_slice_q]);
      ratio_hi_q <= (INV_W - HALF_W + WEIGHT_W)'(ratio_hi)
          * (INV_W - HALF_W + WEIGHT_W)'(weight_i[read_slice_q]);
    end
  end

  // Add the halves
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ratio_valid_q <= 1'b0;
      ratio_slice_q <= '0;
      ratio_q       <= '0;
    end else begin
      ratio_valid_q <= mul_valid_q;
      ratio_slice_q <= mul_slice_q;
      if (mul_valid_q) begin
        ratio_q <= RATIO_W'(ratio_lo_q) + (RATIO_W'(ratio_hi_q) << HALF_W);
      end
    end
  end

  // Trim, round down and keep per slice
  assign ratio_trim = ratio_q - (ratio_q >> RATIO_TRIM);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scale_q <= '0;
    end else if (ratio_valid_q) begin
      scale_q[ratio_slice_q] <= scale_of(ratio_trim);
    end
  end

  assign scale_o = scale_q;

  // Write the new costs into the second field of every slot of the slice
  assign fix_valid_o = mul_valid_q;
  assign fix_slice_o = mul_slice_q;
  assign fix_len_o   = mul_len_q;

  always_comb begin
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      fix_cost_o[p] = cost_total(part_q[p]);
    end
  end

  // Switch in the first second cycle after the last write. The cycle before it is a first cycle,
  // in which the in-force settings are loaded and the winner precomputes with the new costs.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      soon_q <= 1'b0;
    end else begin
      soon_q <= soon_o;
      if (soon_o) begin
        done_q <= 1'b0;
      end else if (mul_valid_q && mul_last_q) begin
        done_q <= 1'b1;
      end
    end
  end

  assign soon_o = done_q && !phase_b_i;
  assign switch_o = soon_q;

  // The recomputed set follows the active set until a recompute starts, and the set in force
  // follows the recomputed set while none is pending. The set is loaded for a recompute in the
  // cycle of its commit, or in the switch cycle when commits came during the last recompute. A
  // commit in the switch cycle itself is seen a cycle late, so its set is loaded in the start
  // cycle, and the read of the written lengths above covers what was costed in between.
  assign idle_o = !(commit_q || busy || start);
  assign pend_load_o = (!busy && !start) || (start && after_q && commit_q)
      || (switch_o && (again_q || commit_q));

  // The walk ends exactly once per start, and the switch falls in a second cycle
  `GK_ASSERT(done_after_walk_a, mul_valid_q && mul_last_q |=> done_q)
  `GK_ASSERT(switch_in_phase_b_a, switch_o |-> phase_b_i)
  `GK_ASSERT_NEVER(fix_after_done_a, fix_valid_o && done_q)
  `GK_ASSERT_NEVER(start_while_walking_a, start && (scan_q || read_valid_q || mul_valid_q))

  // The scale of the last slice is written before the switch reads it
  `GK_ASSERT_NEVER(scale_at_switch_a, ratio_valid_q && switch_o)

endmodule
