// Slice head FIFO
module gk_sched_head
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 push_i,
    input  gk_slot_t                             push_data_i,
    input  logic                                 pop_i,
    output logic                                 head_valid_o,
    output logic                                 next_valid_o,
    output gk_head_t                             head_o,
    output gk_cost_t                             next_cost_o,
    output gk_pkt_t                              popped_o,
    output logic     [HEAD_CNT_W-1:0]            count_o,
    output logic     [HEAD_DEPTH-1:0][LEN_W-1:0] slot_len_o,
    input  logic                                 fix_i,
    input  logic     [HEAD_DEPTH-1:0][LEN_W-1:0] fix_len_i,
    input  gk_cost_t [HEAD_DEPTH-1:0]            fix_cost_i,
    input  logic                                 soon_i,
    input  logic                                 switch_i,
    input  logic                                 idle_i
);

  `include "gk_assert.svh"

gk_slot_t mem_q[HEAD_DEPTH];
  logic [HEAD_PTR_W-1:0] rd_ptr_q, wr_ptr_q, popped_ptr_q, next_ptr;
  logic [HEAD_CNT_W-1:0] count_q;
  logic [HEAD_DEPTH-1:0] fix_hit;

  function automatic logic [HEAD_PTR_W-1:0] ptr_inc(logic [HEAD_PTR_W-1:0] ptr);
    return (ptr == HEAD_PTR_W'(HEAD_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign next_ptr = ptr_inc(rd_ptr_q);

  // Rewrite the new costs only where the slot still holds a packet of the length that was costed.
  // A slot can be popped and pushed again between the read and the write, and a packet of the
  // same length has the same costs.
  always_comb begin
    for (int p = 0; p < HEAD_DEPTH; p++) begin
      fix_hit[p] = fix_i && (mem_q[p].head.pkt.info.len == fix_len_i[p])
          && !(push_i && (wr_ptr_q == HEAD_PTR_W'(p)));
    end
  end

  // Store entries, rewrite new costs and switch every slot to them, payload is not reset
  always_ff @(posedge clk_i) begin
    for (int p = 0; p < HEAD_DEPTH; p++) begin
      if (push_i && (wr_ptr_q == HEAD_PTR_W'(p))) begin
        mem_q[p] <= push_data_i;
        if (switch_i) begin
          mem_q[p].head.cost <= push_data_i.cost_next;
        end
      end else begin
        if (fix_hit[p]) begin
          mem_q[p].cost_next <= fix_cost_i[p];
        end
        if (switch_i) begin
          mem_q[p].head.cost <= mem_q[p].cost_next;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q     <= '0;
      wr_ptr_q     <= '0;
      popped_ptr_q <= '0;
      count_q      <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= ptr_inc(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q     <= next_ptr;
        popped_ptr_q <= rd_ptr_q;
      end
      count_q <= count_q + HEAD_CNT_W'(push_i) - HEAD_CNT_W'(pop_i);
    end
  end

  // Show the new costs of the next packet in the cycle before the switch, for the winner's
  // precompute, and those of the head in the switch cycle, for the reload
  assign head_valid_o = count_q != '0;
  assign next_valid_o = count_q > HEAD_CNT_W'(1);
  assign head_o = '{
          pkt: mem_q[rd_ptr_q].head.pkt,
          cost: switch_i ? mem_q[rd_ptr_q].cost_next : mem_q[rd_ptr_q].head.cost
      };
  assign next_cost_o = soon_i ? mem_q[next_ptr].cost_next : mem_q[next_ptr].head.cost;
  assign popped_o = mem_q[popped_ptr_q].head.pkt;
  assign count_o = count_q;
  always_comb begin
    for (int p = 0; p < HEAD_DEPTH; p++) begin
      slot_len_o[p] = mem_q[p].head.pkt.info.len;
    end
  end

  // Never overfill or pop an empty FIFO
  `GK_ASSERT_NEVER(head_overflow_a, push_i && !pop_i && (count_q == HEAD_CNT_W'(HEAD_DEPTH)))
  `GK_ASSERT_NEVER(head_underflow_a, pop_i && (count_q == '0))

  // Every rewrite lands before the switch
  `GK_ASSERT_NEVER(fix_at_switch_a, fix_i && (soon_i || switch_i))

  // Both cost sets agree on every held packet while no recompute is pending
  for (genvar p = 0; p < HEAD_DEPTH; p++) begin : g_held
    logic [HEAD_PTR_W:0] offset, level;
    assign offset = (HEAD_PTR_W + 1)'(p) + (HEAD_PTR_W + 1)'(HEAD_DEPTH)
        - (HEAD_PTR_W + 1)'(rd_ptr_q);
    assign level = (offset >= (HEAD_PTR_W + 1)'(HEAD_DEPTH))
        ? offset - (HEAD_PTR_W + 1)'(HEAD_DEPTH) : offset;
    `GK_ASSERT(costs_agree_a,
               idle_i && (32'(level) < 32'(count_q)) |-> mem_q[p].head.cost == mem_q[p].cost_next)
  end

endmodule
