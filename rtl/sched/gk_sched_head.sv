// Slice head FIFO
module gk_sched_head
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      push_i,
    input  gk_head_t                  push_data_i,
    input  logic                      pop_i,
    output logic                      head_valid_o,
    output logic                      next_valid_o,
    output gk_head_t                  head_o,
    output gk_cost_t                  next_cost_o,
    output gk_pkt_t                   popped_o,
    output logic     [HEAD_CNT_W-1:0] count_o,
    input  logic     [HEAD_LEVEL_W-1:0] peek_level_i,
    output logic                        peek_busy_o,
    output logic     [       LEN_W-1:0] peek_len_o,
    input  logic                        fix_i,
    input  logic     [HEAD_LEVEL_W-1:0] fix_level_i,
    input  gk_cost_t                    fix_cost_i
);

  `include "gk_assert.svh"

  gk_head_t mem_q[HEAD_DEPTH];
  logic [HEAD_PTR_W-1:0] rd_ptr_q, wr_ptr_q, popped_ptr_q, next_ptr, peek_ptr, fix_ptr;
  logic [HEAD_CNT_W-1:0] count_q;

  function automatic logic [HEAD_PTR_W-1:0] ptr_inc(logic [HEAD_PTR_W-1:0] ptr);
    return (ptr == HEAD_PTR_W'(HEAD_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Slot of an entry counted from the head
  function automatic logic [HEAD_PTR_W-1:0] ptr_add(logic [HEAD_PTR_W-1:0] ptr,
                                                    logic [HEAD_LEVEL_W-1:0] level);
    logic [HEAD_PTR_W:0] sum;
    sum = (HEAD_PTR_W + 1)'(ptr) + (HEAD_PTR_W + 1)'(level);
    return (sum >= (HEAD_PTR_W + 1)'(HEAD_DEPTH)) ? HEAD_PTR_W'(sum - HEAD_DEPTH) : HEAD_PTR_W'(sum);
  endfunction

  assign next_ptr = ptr_inc(rd_ptr_q);
  assign peek_ptr = ptr_add(rd_ptr_q, peek_level_i);
  assign fix_ptr  = ptr_add(rd_ptr_q, fix_level_i);

  // Store entries and rewrite costs, payload is not reset
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
    if (fix_i) begin
      mem_q[fix_ptr].cost <= fix_cost_i;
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

  assign head_valid_o = count_q != '0;
  assign next_valid_o = count_q > HEAD_CNT_W'(1);
  assign head_o = mem_q[rd_ptr_q];
  assign next_cost_o = mem_q[next_ptr].cost;
  assign popped_o = mem_q[popped_ptr_q].pkt;
  assign count_o = count_q;
  assign peek_busy_o = HEAD_CNT_W'(peek_level_i) < count_q;
  assign peek_len_o = mem_q[peek_ptr].pkt.info.len;

  // Never overfill or pop an empty FIFO
  `GK_ASSERT_NEVER(head_overflow_a, push_i && !pop_i && (count_q == HEAD_CNT_W'(HEAD_DEPTH)))
  `GK_ASSERT_NEVER(head_underflow_a, pop_i && (count_q == '0))

  // A cost rewrite hits a held entry that neither moves nor is replaced
  `GK_ASSERT_NEVER(fix_moved_a, fix_i && (pop_i || (HEAD_CNT_W'(fix_level_i) >= count_q)))

endmodule
