// Effective weights of the set in force
module gk_sched_weight
  import gk_pkg::*;
  import gk_sched_pkg::*;
  import gk_sched_seed_pkg::*;
(
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                scan_i,
    input  logic [   SLICE_W-1:0]               scan_slice_i,
    input  logic [NUM_SLICES-1:0][   INV_W-1:0] pend_inv_i,
    input  logic [NUM_SLICES-1:0][   INV_W-1:0] follow_inv_i,
    input  logic                                idle_i,
    input  logic                                soon_i,
    output logic [NUM_SLICES-1:0][WEIGHT_W-1:0] weight_o,
    output logic                                ready_o
);

  `include "gk_assert.svh"

  localparam int unsigned POS_W = $clog2(INV_W);
  localparam int unsigned PROD_W = MANT_W + SEED_W;
  localparam int unsigned ONE_SHIFT = MANT_W - 1 + SEED_W;
  localparam int unsigned EPS_SHIFT = ONE_SHIFT - EPS_FRAC_W;
  localparam int unsigned NEWTON_W = SEED_W + EPS_FRAC_W + 1;
  localparam int unsigned CORR_W = SEED_W + EPS_W + 1;
  // The weight is the Newton result shifted right by the leading-one position and this many bits
  localparam int unsigned PLACE_SHIFT = SEED_W + EPS_FRAC_W - INV_W - WEIGHT_FRAC_W;

  // Walk of the active set while no recompute runs
  logic [SLICE_W-1:0] walk_q, slice;
  logic follow, take, pass, pass_q;
  logic [INV_W-1:0] inv;
  logic [POS_W-1:0] pos;
  // Bits below the mantissa are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  logic [INV_W-1:0] aligned;
  /* verilator lint_on UNUSEDSIGNAL */

  // Normalized inverse
  logic norm_valid_q, norm_force_q, norm_done_q;
  logic [SLICE_W-1:0] norm_slice_q;
  logic [ MANT_W-1:0] norm_mant_q;
  logic [  POS_W-1:0] norm_pos_q;

  // Seed and its error
  logic [ SEED_W-1:0] seed;
  logic [ PROD_W-1:0] prod;
  // The error keeps the bits of its range, with its sign, above 2^-24
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ PROD_W-1:0] err;
  /* verilator lint_on UNUSEDSIGNAL */
  logic seed_valid_q, seed_force_q, seed_done_q;
  logic [SLICE_W-1:0] seed_slice_q;
  logic [SEED_W-1:0] seed_q;
  logic [EPS_W-1:0] eps_q;
  logic [POS_W-1:0] seed_pos_q;

  // Newton step and placement
  logic signed [CORR_W-1:0] corr;
  logic [NEWTON_W-1:0] newton;
  logic [WEIGHT_W-1:0] weight;

  logic [NUM_SLICES-1:0][WEIGHT_W-1:0] pend_q, force_q;
  logic ready_q;

  // Index of the highest set bit
  function automatic logic [POS_W-1:0] lead_one(logic [INV_W-1:0] value);
    logic [POS_W-1:0] position;
    position = '0;
    for (int b = 0; b < INV_W; b++) begin
      if (value[b]) begin
        position = POS_W'(b);
      end
    end
    return position;
  endfunction

  // Take the slice of a recompute walk, or else the next slice of the followed set while no
  // recompute is pending. A pass counts once it covers every slice without a break.
  assign follow = !scan_i && idle_i;
  assign take = scan_i || follow;
  assign slice = scan_i ? scan_slice_i : walk_q;
  assign inv = scan_i ? pend_inv_i[scan_slice_i] : follow_inv_i[walk_q];
  assign pass = follow && ((walk_q == '0) || pass_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_q <= '0;
      pass_q <= 1'b0;
    end else begin
      walk_q <= (walk_q == SLICE_W'(NUM_SLICES - 1)) ? '0 : walk_q + 1'b1;
      pass_q <= pass;
    end
  end

  // Normalize the inverse to a mantissa in [1, 2)
  assign pos = lead_one(inv);
  assign aligned = inv << (POS_W'(INV_W - 1) - pos);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      norm_valid_q <= 1'b0;
      norm_force_q <= 1'b0;
      norm_done_q  <= 1'b0;
      norm_slice_q <= '0;
      norm_mant_q  <= '0;
      norm_pos_q   <= '0;
    end else begin
      norm_valid_q <= take;
      norm_force_q <= follow;
      norm_done_q  <= pass && (walk_q == SLICE_W'(NUM_SLICES - 1));
      norm_slice_q <= slice;
      norm_mant_q  <= aligned[INV_W-1-:MANT_W];
      norm_pos_q   <= pos;
    end
  end

  // Look up the seed and form its error 1 - u r, raised by the margin. The error is below 2^-8.9,
  // so the low bits of the difference hold it with its sign.
  assign seed = seed_of(norm_mant_q[MANT_W-2-:SEED_INDEX_W]);
  assign prod = PROD_W'(norm_mant_q) * PROD_W'(seed);
  assign err  = ((PROD_W'(1) << ONE_SHIFT) + (PROD_W'(WEIGHT_MARGIN) << EPS_SHIFT)) - prod;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seed_valid_q <= 1'b0;
      seed_force_q <= 1'b0;
      seed_done_q  <= 1'b0;
      seed_slice_q <= '0;
      seed_q       <= '0;
      eps_q        <= '0;
      seed_pos_q   <= '0;
    end else begin
      seed_valid_q <= norm_valid_q;
      seed_force_q <= norm_force_q;
      seed_done_q  <= norm_done_q;
      seed_slice_q <= norm_slice_q;
      seed_q       <= seed;
      eps_q        <= err[EPS_SHIFT+:EPS_W];
      seed_pos_q   <= norm_pos_q;
    end
  end

  // Newton step r (1 + e), then place the weight by the leading-one position
  assign corr   = $signed(eps_q) * $signed({1'b0, seed_q});
  assign newton = (NEWTON_W'(seed_q) << EPS_FRAC_W) + NEWTON_W'(corr);
  assign weight = WEIGHT_W'(newton >> (seed_pos_q + POS_W'(PLACE_SHIFT)));

  // Keep the weights of the recomputed set apart until the switch, and write the walk of the
  // active set straight into the set in force
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q  <= '0;
      force_q <= '0;
      ready_q <= 1'b0;
    end else begin
      if (seed_valid_q && !seed_force_q) begin
        pend_q[seed_slice_q] <= weight;
      end
      if (soon_i) begin
        force_q <= pend_q;
      end else if (seed_valid_q && seed_force_q) begin
        force_q[seed_slice_q] <= weight;
      end
      if (soon_i || (seed_valid_q && seed_done_q)) begin
        ready_q <= 1'b1;
      end
    end
  end

  assign weight_o = force_q;
  assign ready_o  = ready_q;

  // Every inverse taken is one the registers accept, so the weight fits its field
  `GK_ASSERT(inv_range_a, take |-> inv >= INV_W'(MIN_INV_WEIGHT))
  `GK_ASSERT_NEVER(write_at_switch_a, soon_i && seed_valid_q && seed_force_q)
  `GK_ASSERT_STATIC(place_shift_a, SEED_W + EPS_FRAC_W >= INV_W + WEIGHT_FRAC_W)

endmodule
