// Head FIFO front of one slice
module gk_sched_front
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       reserve_i,
    input  logic                                       push_i,
    input  logic          [      LEN_W-1:0]            push_len_i,
    input  gk_cost_pair_t                              push_cost_i,
    input  logic                                       land_i,
    input  logic          [FRONT_PTR_W-1:0]            land_slot_i,
    input  logic          [      LEN_W-1:0]            land_len_i,
    input  gk_cost_pair_t                              land_cost_i,
    input  logic                                       pop_i,
    output logic                                       head_valid_o,
    output logic                                       next_valid_o,
    output logic          [      LEN_W-1:0]            head_len_o,
    output gk_cost_t                                   head_cost_o,
    output gk_cost_t                                   next_cost_o,
    output logic                                       third_held_o,
    output logic          [      LEN_W-1:0]            third_len_o,
    input  logic                                       raise_i,
    input  gk_cost_pair_t                              raise_cost_i,
    output logic          [      LEN_W-1:0]            last_len_o,
    output logic          [FRONT_CNT_W-1:0]            fill_o,
    output logic          [FRONT_PTR_W-1:0]            rd_slot_o,
    output logic          [FRONT_PTR_W-1:0]            wr_slot_o,
    output logic          [FRONT_DEPTH-1:0][LEN_W-1:0] slot_len_o,
    input  logic                                       fix_i,
    input  logic          [FRONT_DEPTH-1:0][LEN_W-1:0] fix_len_i,
    input  gk_cost_t      [FRONT_DEPTH-1:0]            fix_cost_i,
    input  logic                                       soon_i,
    input  logic                                       switch_i,
    input  logic                                       idle_i
);

  `include "gk_assert.svh"

  // Places by distance from the head. The fourth place holds no costs, so it only exists for
  // the cycle in which a pop moves its packet up to the third.
  localparam int unsigned HELD = 3;
  localparam int unsigned AT_THIRD = 2;

  logic [FRONT_DEPTH-1:0][LEN_W-1:0] len_q;
  logic [FRONT_DEPTH-1:0] valid_q, push_hit, land_hit, write, fix_slot_hit;
  logic [FRONT_PTR_W-1:0] rd_ptr_q, wr_ptr_q, next_ptr, third_ptr;
  logic [FRONT_CNT_W-1:0] fill_q;

  gk_cost_pair_t [HELD-1:0] place_q;
  gk_cost_pair_t [FRONT_DEPTH-1:0] before_pop;
  logic [FRONT_DEPTH-1:0] push_place, land_place, fix_place;

  assign next_ptr  = rd_ptr_q + FRONT_PTR_W'(1);
  assign third_ptr = rd_ptr_q + FRONT_PTR_W'(2);

  // A slot is taken by a push, or reserved by a refill read and written when the refill lands,
  // so that entries stay in order while a refill is in flight
  always_comb begin
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      push_hit[p] = push_i && (wr_ptr_q == FRONT_PTR_W'(p));
      land_hit[p] = land_i && (land_slot_i == FRONT_PTR_W'(p));
      write[p] = push_hit[p] || land_hit[p];
    end
  end

  // Rewrite the new cost only where the slot still holds a packet of the length that was costed.
  // A slot can be popped and filled again between the read and the write, and a packet of the
  // same length has the same costs.
  always_comb begin
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      fix_slot_hit[p] = fix_i && (len_q[p] == fix_len_i[p]) && !write[p];
    end
  end

  // Find the place of every slot before the pop
  always_comb begin
    for (int k = 0; k < FRONT_DEPTH; k++) begin
      push_place[k] = push_hit[rd_ptr_q+FRONT_PTR_W'(k)];
      land_place[k] = land_hit[rd_ptr_q+FRONT_PTR_W'(k)];
      fix_place[k]  = fix_slot_hit[rd_ptr_q+FRONT_PTR_W'(k)];
    end
  end

  // Apply writes, rewrites, the raise and the switch in the places as they stand, and let the
  // pop only shift the result. The pop comes late from the tree, so it selects between two
  // neighbouring places and never between two ways of forming one.
  always_comb begin
    for (int k = 0; k < FRONT_DEPTH; k++) begin
      gk_cost_pair_t pair;
      pair = place_q[(k<HELD)?k : AT_THIRD];
      if (land_place[k]) begin
        pair = land_cost_i;
      end else if (push_place[k]) begin
        pair = push_cost_i;
      end else if (fix_place[k]) begin
        pair.cost_next = fix_cost_i[k];
      end

      // The raised costs are those of the packet that moved up to the third place at the pop two
      // cycles before
      if (raise_i && (k == AT_THIRD)) begin
        pair = raise_cost_i;
      end

      if (switch_i) begin
        pair.cost = pair.cost_next;
      end
      before_pop[k] = pair;
    end
  end

  // Store lengths and costs, payload is not reset
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      if (land_hit[p]) begin
        len_q[p] <= land_len_i;
      end else if (push_hit[p]) begin
        len_q[p] <= push_len_i;
      end
    end
    for (int k = 0; k < HELD; k++) begin
      place_q[k] <= pop_i ? before_pop[k+1] : before_pop[k];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      fill_q   <= '0;
      valid_q  <= '0;
    end else begin
      if (push_i || reserve_i) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop_i) begin
        rd_ptr_q <= next_ptr;
      end
      fill_q <= fill_q + FRONT_CNT_W'(push_i || reserve_i) - FRONT_CNT_W'(pop_i);
      for (int p = 0; p < FRONT_DEPTH; p++) begin
        if (write[p]) begin
          valid_q[p] <= 1'b1;
        end else if (pop_i && (rd_ptr_q == FRONT_PTR_W'(p))) begin
          valid_q[p] <= 1'b0;
        end
      end
    end
  end

  // Show the new costs of the next packet from the cycle before the switch, for the winner's
  // precompute and a raised winner's F, and those of the head in the switch cycle, for the reload
  assign head_valid_o = valid_q[rd_ptr_q];
  assign next_valid_o = valid_q[next_ptr] && (fill_q > FRONT_CNT_W'(1));
  assign head_len_o = len_q[rd_ptr_q];
  assign head_cost_o = switch_i ? place_q[0].cost_next : place_q[0].cost;
  assign next_cost_o = (soon_i || switch_i) ? place_q[1].cost_next : place_q[1].cost;
  assign last_len_o = len_q[rd_ptr_q-FRONT_PTR_W'(1)];
  assign fill_o = fill_q;
  assign rd_slot_o = rd_ptr_q;
  assign wr_slot_o = wr_ptr_q;
  assign slot_len_o = len_q;

  // Packet that a pop has just moved up to the third place, for the shared cost pipeline
  assign third_held_o = valid_q[third_ptr] && (fill_q > FRONT_CNT_W'(2));
  assign third_len_o = len_q[third_ptr];

  // Never overfill or pop an empty front, and land only in a reserved slot
  `GK_ASSERT_NEVER(front_overflow_a,
                   (push_i || reserve_i) && !pop_i && (fill_q == FRONT_CNT_W'(FRONT_DEPTH)))
  `GK_ASSERT_NEVER(front_underflow_a, pop_i && !valid_q[rd_ptr_q])
  `GK_ASSERT_NEVER(front_both_a, push_i && reserve_i)
  `GK_ASSERT_NEVER(land_taken_a, land_i && valid_q[land_slot_i])
  `GK_ASSERT_NEVER(push_on_land_a, (push_hit & land_hit) != '0)

  // Every rewrite lands before the switch
  `GK_ASSERT_NEVER(fix_at_switch_a, fix_i && (soon_i || switch_i))

  // Raised costs arrive in the second cycle after a pop
  `GK_ASSERT(raise_after_pop_a, raise_i |-> $past(pop_i, 2))

`ifndef SYNTHESIS
  // Both cost sets agree on every held packet while no recompute is pending. The next packet is
  // checked once no raise is due.
  logic [1:0] popped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      popped_q <= '0;
    end else begin
      popped_q <= {popped_q[0], pop_i};
    end
  end

  `GK_ASSERT(head_agree_a, idle_i && valid_q[rd_ptr_q] |-> place_q[0].cost == place_q[0].cost_next)
  `GK_ASSERT(next_agree_a,
             idle_i && next_valid_o && (popped_q == '0) |-> place_q[1].cost == place_q[1].cost_next)
  `GK_ASSERT(third_agree_a,
             idle_i && third_held_o && (popped_q == '0) |-> place_q[2].cost == place_q[2].cost_next)
`endif

  `GK_ASSERT_STATIC(front_depth_pow2_a, (1 << FRONT_PTR_W) == FRONT_DEPTH)
  `GK_ASSERT_STATIC(front_depth_four_a, FRONT_DEPTH == HELD + 1)

endmodule
