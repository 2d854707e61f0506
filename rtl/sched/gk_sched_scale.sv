// Finish scale of a group winner
module gk_sched_scale
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic        [VT_W-1:0] f_i,
    input  logic        [VT_W-1:0] vtime_i,
    input  logic        [VT_W-1:0] span_i,
    input  logic        [VT_W-1:0] span_old_i,
    input  gk_scale_t              scale_i,
    output gk_f_scale_t            scaled_o
);

  logic [SCALED_W-1:0] distance;
  logic above, below;

  // Scale F - V by the new over the old inverse weight
  assign distance = SCALED_W'(scale_shift(f_i - vtime_i, scale_i.shift));

  // Hold a distance beyond one old maximum cost at one new maximum cost
  assign above = vt_sum_lt(vtime_i, span_old_i, f_i);
  assign below = vt_sum_lt(f_i, span_old_i, vtime_i);
  assign scaled_o.offset = hold_offset(above, below, span_i,
                                       scale_mul_short(distance, scale_i.mant));

  // The mantissa is at least one, so the held F is at or below V exactly when the shifted
  // distance is
  assign scaled_o.not_after = below || (!above && (distance[SCALED_W-1] || distance == '0));

endmodule
