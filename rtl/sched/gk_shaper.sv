// Committed, peak and class rate buckets
module gk_shaper
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    input  logic                                         commit_i,
    input  gk_slice_cfg_t [NUM_SLICES-1:0]               slice_cfg_i,
    input  gk_tier_cfg_t  [NUM_SLICES-1:0]               tier_cfg_i,
    input  logic                                         deq_valid_i,
    input  logic                                         deq_commit_i,
    input  logic          [   SLICE_W-1:0]               deq_slice_i,
    input  logic          [     LEN_W-1:0]               deq_len_i,
    input  logic                                         cap_take_valid_i,
    input  gk_tag_t                                      cap_take_i,
    input  logic                                         cap_fix_valid_i,
    input  gk_tag_t                                      cap_fix_i,
    input  logic          [     LEN_W-1:0]               cap_fix_len_i,
    output gk_tier_t      [NUM_SLICES-1:0]               tier_o,
    output logic          [NUM_SLICES-1:0][NUM_CAPS-1:0] cap_ok_o
);

  `include "gk_assert.svh"

  localparam int unsigned PERIOD_W = $clog2(SHAPER_PERIOD);
  localparam int unsigned FILL_CYCLES = 3;
  localparam int unsigned SETTLE_CYCLES = 2;

  typedef logic signed [LEN_W+1:0] take_t;

  logic [PERIOD_W-1:0] period_q;
  logic [1:0] fill_q, settle_q;
  logic refill, fill, due, settling, pending_q;

  // Refill every bucket once per period, fill them after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      period_q <= '0;
      fill_q   <= '0;
    end else begin
      period_q <= period_q + 1'b1;
      if (fill_q != 2'(FILL_CYCLES)) begin
        fill_q <= fill_q + 1'b1;
      end
    end
  end

  assign fill = fill_q != 2'(FILL_CYCLES);

  // Hold a refill due in the commit cycle or the two after it until the third. The pulse is taken
  // straight from the port, because a refill due in the commit cycle itself must already wait.
  assign due = period_q == '0;
  assign settling = commit_i || (settle_q != '0);
  assign refill = (due || pending_q) && !settling;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q  <= '0;
      pending_q <= 1'b0;
    end else begin
      if (commit_i) begin
        settle_q <= 2'(SETTLE_CYCLES);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end
      pending_q <= (due || pending_q) && settling;
    end
  end

  // Form the cap debits once for all slices. A pick takes a maximum packet and its length fix
  // returns the rest, and each tags one bucket, so a bucket only selects among them.
  take_t cap_return, cap_pick, cap_both;

  assign cap_pick = take_t'(MAX_PKT_BYTES);
  assign cap_return = take_t'(0) - (take_t'(MAX_PKT_BYTES) - take_t'(cap_fix_len_i));
  assign cap_both = cap_pick + cap_return;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    take_t deq_take, cap_take[NUM_CAPS];
    logic signed [LEVEL_W-1:0] commit_level, peak_level;

    assign deq_take = (deq_valid_i && (deq_slice_i == SLICE_W'(s))) ? take_t'(deq_len_i) : '0;

    for (genvar c = 0; c < NUM_CAPS; c++) begin : g_cap_take
      logic picked, fixed;

      assign picked = cap_take_valid_i && (cap_take_i.slice == SLICE_W'(s))
          && (cap_take_i.cls == CLASS_W'(c));
      assign fixed = cap_fix_valid_i && (cap_fix_i.slice == SLICE_W'(s))
          && (cap_fix_i.cls == CLASS_W'(c));

      always_comb begin
        case ({picked, fixed})
          2'b11: cap_take[c] = cap_both;
          2'b10: cap_take[c] = cap_pick;
          2'b01: cap_take[c] = cap_return;
          default: cap_take[c] = '0;
        endcase
      end
    end

    // The tiers read levels and the caps read the sign only
    /* verilator lint_off PINCONNECTEMPTY */
    gk_shaper_bucket #(
        .FLOOR_PACKETS(COMMIT_FLOOR_PACKETS)
    ) u_commit (
        .clk_i,
        .rst_ni,
        .cfg_i      (slice_cfg_i[s].commit),
        .unlimited_i(1'b0),
        .fill_i     (fill),
        .refill_i   (refill),
        .take_i     (deq_commit_i ? deq_take : '0),
        .pos_o      (),
        .level_o    (commit_level)
    );

    gk_shaper_bucket u_peak (
        .clk_i,
        .rst_ni,
        .cfg_i      (slice_cfg_i[s].peak),
        .unlimited_i(tier_cfg_i[s].peak_unlimited),
        .fill_i     (fill),
        .refill_i   (refill),
        .take_i     (deq_take),
        .pos_o      (),
        .level_o    (peak_level)
    );

    // Caps are only tested for tokens above zero
    gk_shaper_bucket u_cap0 (
        .clk_i,
        .rst_ni,
        .cfg_i      (slice_cfg_i[s].cap0),
        .unlimited_i(slice_cfg_i[s].cap0_unlimited),
        .fill_i     (fill),
        .refill_i   (refill),
        .take_i     (cap_take[0]),
        .pos_o      (cap_ok_o[s][0]),
        .level_o    ()
    );

    gk_shaper_bucket u_cap1 (
        .clk_i,
        .rst_ni,
        .cfg_i      (slice_cfg_i[s].cap1),
        .unlimited_i(slice_cfg_i[s].cap1_unlimited),
        .fill_i     (fill),
        .refill_i   (refill),
        .take_i     (cap_take[1]),
        .pos_o      (cap_ok_o[s][1]),
        .level_o    ()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // A zero committed rate in force keeps the slice out of the committed tier
    assign tier_o[s] = '{commit: tier_cfg_i[s].rate_set ? commit_level : '0, peak: peak_level};
  end

  `GK_ASSERT_STATIC(period_pow2_a, (1 << PERIOD_W) == SHAPER_PERIOD)
  `GK_ASSERT_NEVER(refill_lost_a, pending_q && due)

endmodule
