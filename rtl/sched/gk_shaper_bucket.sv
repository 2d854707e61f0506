// Token bucket
module gk_shaper_bucket
  import gk_pkg::*;
  import gk_sched_pkg::*;
#(
    parameter int unsigned FLOOR_PACKETS = 1
) (
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  gk_bucket_cfg_t               cfg_i,
    input  logic                         unlimited_i,
    input  logic                         fill_i,
    input  logic                         refill_i,
    input  logic signed    [  LEN_W+1:0] take_i,
    output logic                         pos_o,
    output logic signed    [LEVEL_W-1:0] level_o
);

  `include "gk_assert.svh"

  // Size the whole bytes for twice the largest depth, and a sign. A cap bucket can pass its depth
  // when length fixes return the rest of picks in flight after a refill has filled it, by at most
  // one packet for each of the 10 head packets of a slice.
  localparam int unsigned TOKEN_W = DEPTH_W + 2 + RATE_FRAC_W;

  typedef logic signed [TOKEN_W-1:0] token_t;

  localparam token_t MAX_TOKENS = token_t'(MAX_PKT_BYTES) <<< RATE_FRAC_W;
  localparam token_t FLOOR_TOKENS = MAX_TOKENS * token_t'(FLOOR_PACKETS);

  token_t tokens_q, tokens_d, rate, depth, take, floor_depth, full, refill_full;
  logic raised, raised_q, clip;

  assign rate  = token_t'(cfg_i.rate);
  assign depth = token_t'(cfg_i.depth) <<< RATE_FRAC_W;
  assign take  = token_t'(take_i) <<< RATE_FRAC_W;

  // Raise the depth to one refill plus the floor
  assign floor_depth = rate + FLOOR_TOKENS;
  assign raised = depth > floor_depth;
  assign full = raised ? depth : floor_depth;

  // Keep the raise of the cycle before for the refill. A refill never follows a change of the
  // settings in the cycle before it, so the registered choice is the current one, and the clipped
  // refill then needs one subtraction instead of one per depth.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raised_q <= 1'b0;
    end else begin
      raised_q <= raised;
    end
  end

  assign refill_full = raised_q ? depth : floor_depth;

  // Refill up to the depth and take debits. The clip test is split over both depths, because
  // tokens + rate above rate + floor is tokens above the floor.
  assign clip = (tokens_q + rate > depth) && (tokens_q > FLOOR_TOKENS);

  always_comb begin
    if (fill_i || unlimited_i) begin
      tokens_d = full;
    end else if (refill_i && clip) begin
      tokens_d = refill_full - take;
    end else if (refill_i) begin
      tokens_d = tokens_q + rate - take;
    end else begin
      tokens_d = tokens_q - take;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tokens_q <= '0;
    end else begin
      tokens_q <= tokens_d;
    end
  end

  assign pos_o = unlimited_i || (tokens_q > 0);

  // Saturate the whole bytes and flag a nonzero fraction, so that a level compares with a length
  // exactly as the tokens do
  localparam token_t WHOLE_MAX = token_t'((1 << (LEVEL_W - 2)) - 1);

  token_t whole;

  assign whole = tokens_q >>> RATE_FRAC_W;

  always_comb begin
    if (unlimited_i || (whole > WHOLE_MAX)) begin
      level_o = {WHOLE_MAX[LEVEL_W-2:0], 1'b1};
    end else if (whole < -WHOLE_MAX) begin
      level_o = {1'b1, {(LEVEL_W - 1) {1'b0}}};
    end else begin
      level_o = {whole[LEVEL_W-2:0], tokens_q[RATE_FRAC_W-1:0] != '0};
    end
  end

  // Every refill sees the settings of the cycle before
  `GK_ASSERT(refill_stable_a, refill_i && !fill_i && !unlimited_i |-> $stable(cfg_i))

  // Tokens stay above one packet of debt, which also catches a wrap past the top
  `GK_ASSERT(bucket_floor_a, unlimited_i || fill_i || (tokens_q >= -MAX_TOKENS))

endmodule
