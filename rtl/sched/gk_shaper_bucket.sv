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

  localparam int unsigned TOKEN_W = DEPTH_W + RATE_FRAC_W + 3;

  typedef logic signed [TOKEN_W-1:0] token_t;

  localparam token_t MAX_TOKENS = token_t'(MAX_PKT_BYTES) <<< RATE_FRAC_W;

  token_t tokens_q, tokens_d, rate, depth, take;
  token_t min_depth_q, depth_q, thresh_q;
  logic [RATE_W-1:0] rate_q;

  assign rate  = token_t'(cfg_i.rate);
  assign depth = token_t'(cfg_i.depth) <<< RATE_FRAC_W;
  assign take  = token_t'(take_i) <<< RATE_FRAC_W;

  localparam token_t FLOOR_TOKENS = MAX_TOKENS * token_t'(FLOOR_PACKETS);

  // Raise the depth to one refill plus the floor. The refill adds a registered copy of the
  // rate, because the rate comes from the configuration port too late for the token adder. A
  // commit holds the refill for three cycles, so the copy always holds the rate in force.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q      <= '0;
      min_depth_q <= '0;
      depth_q     <= '0;
      thresh_q    <= '0;
    end else begin
      rate_q      <= cfg_i.rate;
      min_depth_q <= rate + FLOOR_TOKENS;
      depth_q     <= (depth > min_depth_q) ? depth : min_depth_q;
      thresh_q    <= depth_q - rate;
    end
  end

  // Refill up to the depth and take debits
  always_comb begin
    if (fill_i || unlimited_i) begin
      tokens_d = depth_q;
    end else if (refill_i && (tokens_q > thresh_q)) begin
      tokens_d = depth_q - take;
    end else if (refill_i) begin
      tokens_d = tokens_q + token_t'(rate_q) - take;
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

  // Every refill adds the rate in force
  `GK_ASSERT(refill_rate_a, refill_i && !fill_i && !unlimited_i |-> rate_q == cfg_i.rate)

  // Tokens stay above one packet of debt
  `GK_ASSERT(bucket_floor_a, unlimited_i || fill_i || (tokens_q >= -MAX_TOKENS))

endmodule
