// Head FIFO front of one slice
module gk_sched_front
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   reserve_i,
    input  logic                                   push_i,
    input  gk_front_t                              push_data_i,
    input  logic                                   land_i,
    input  logic      [FRONT_PTR_W-1:0]            land_slot_i,
    input  gk_front_t                              land_data_i,
    input  logic                                   pop_i,
    output logic                                   head_valid_o,
    output logic                                   next_valid_o,
    output logic      [      LEN_W-1:0]            head_len_o,
    output gk_cost_t                               head_cost_o,
    output gk_cost_t                               next_cost_o,
    output logic      [FRONT_CNT_W-1:0]            fill_o,
    output logic      [FRONT_PTR_W-1:0]            wr_slot_o,
    output logic      [FRONT_DEPTH-1:0][LEN_W-1:0] slot_len_o,
    input  logic                                   fix_i,
    input  logic      [FRONT_DEPTH-1:0][LEN_W-1:0] fix_len_i,
    input  gk_cost_t  [FRONT_DEPTH-1:0]            fix_cost_i,
    input  logic                                   soon_i,
    input  logic                                   switch_i,
    input  logic                                   idle_i
);

  `include "gk_assert.svh"

gk_front_t [FRONT_DEPTH-1:0] mem_q;
  logic [FRONT_DEPTH-1:0] valid_q, write;
  logic [FRONT_PTR_W-1:0] rd_ptr_q, wr_ptr_q, next_ptr;
  logic [FRONT_CNT_W-1:0] fill_q;
  logic [FRONT_DEPTH-1:0] fix_hit;
  gk_front_t [FRONT_DEPTH-1:0] write_data;

  assign next_ptr = rd_ptr_q + 1'b1;

  // A slot is taken by a push, or reserved by a refill read and written when the refill lands,
  // so that entries stay in order while a refill is in flight
  always_comb begin
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      write[p] = (push_i && (wr_ptr_q == FRONT_PTR_W'(p)))
          || (land_i && (land_slot_i == FRONT_PTR_W'(p)));
      write_data[p] = (push_i && (wr_ptr_q == FRONT_PTR_W'(p))) ? push_data_i : land_data_i;
    end
  end

  // Rewrite the new costs only where the slot still holds a packet of the length that was costed.
  // A slot can be popped and filled again between the read and the write, and a packet of the
  // same length has the same costs.
  always_comb begin
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      fix_hit[p] = fix_i && (mem_q[p].len == fix_len_i[p]) && !write[p];
    end
  end

  // Store entries, rewrite new costs and switch every slot to them, payload is not reset
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      if (write[p]) begin
        mem_q[p] <= write_data[p];
        if (switch_i) begin
          mem_q[p].cost <= write_data[p].cost_next;
        end
      end else begin
        if (fix_hit[p]) begin
          mem_q[p].cost_next <= fix_cost_i[p];
        end
        if (switch_i) begin
          mem_q[p].cost <= mem_q[p].cost_next;
        end
      end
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

  // Show the new costs of the next packet in the cycle before the switch, for the winner's
  // precompute, and those of the head in the switch cycle, for the reload
  assign head_valid_o = valid_q[rd_ptr_q];
  assign next_valid_o = valid_q[next_ptr] && (fill_q > FRONT_CNT_W'(1));
  assign head_len_o = mem_q[rd_ptr_q].len;
  assign head_cost_o = switch_i ? mem_q[rd_ptr_q].cost_next : mem_q[rd_ptr_q].cost;
  assign next_cost_o = soon_i ? mem_q[next_ptr].cost_next : mem_q[next_ptr].cost;
  assign fill_o = fill_q;
  assign wr_slot_o = wr_ptr_q;

  always_comb begin
    for (int p = 0; p < FRONT_DEPTH; p++) begin
      slot_len_o[p] = mem_q[p].len;
    end
  end

  // Never overfill or pop an empty front, and land only in a reserved slot
  `GK_ASSERT_NEVER(front_overflow_a,
                   (push_i || reserve_i) && !pop_i && (fill_q == FRONT_CNT_W'(FRONT_DEPTH)))
  `GK_ASSERT_NEVER(front_underflow_a, pop_i && !valid_q[rd_ptr_q])
  `GK_ASSERT_NEVER(front_both_a, push_i && reserve_i)
  `GK_ASSERT_NEVER(land_taken_a, land_i && valid_q[land_slot_i])

  // Every rewrite lands before the switch
  `GK_ASSERT_NEVER(fix_at_switch_a, fix_i && (soon_i || switch_i))

  // Both cost sets agree on every held packet while no recompute is pending
  for (genvar p = 0; p < FRONT_DEPTH; p++) begin : g_held
    `GK_ASSERT(costs_agree_a, idle_i && valid_q[p] |-> mem_q[p].cost == mem_q[p].cost_next)
  end

  `GK_ASSERT_STATIC(front_depth_pow2_a, (1 << FRONT_PTR_W) == FRONT_DEPTH)

endmodule
