// Dequeue requests and cost pipeline
module gk_sched_req
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  gk_inv_t   [NUM_SLICES-1:0]                 force_inv_i,
    input  gk_inv_t   [NUM_SLICES-1:0]                 pend_inv_i,
    input  gk_inv_t   [NUM_SLICES-1:0]                 active_inv_i,
    input  logic                                       pend_load_i,
    input  logic      [NUM_SLICES-1:0]                 want_i,
    input  logic      [NUM_SLICES-1:0][   CLASS_W-1:0] cls_i,
    input  logic      [NUM_SLICES-1:0][HEAD_CNT_W-1:0] head_count_i,
    output logic      [NUM_SLICES-1:0]                 pick_o,
    output logic      [   CLASS_W-1:0]                 pick_cls_o,
    output logic                                       deq_req_valid_o,
    input  logic                                       deq_req_ready_i,
    output gk_queue_t                                  deq_req_o,
    input  logic                                       deq_rsp_valid_i,
    input  gk_pkt_t                                    deq_rsp_i,
    output logic                                       push_valid_o,
    output logic      [   SLICE_W-1:0]                 push_slice_o,
    output gk_slot_t                                   push_data_o,
    output logic                                       debit_valid_o,
    output gk_tag_t                                    debit_tag_o,
    output logic      [     LEN_W-1:0]                 debit_len_o,
    output logic                                       cap_take_valid_o,
    output gk_tag_t                                    cap_take_o,
    output logic      [NUM_SLICES-1:0]                 inflight_o
);

  `include "gk_assert.svh"

  localparam int unsigned TAG_PTR_W = $clog2(TAG_DEPTH);

  logic [NUM_SLICES-1:0][HEAD_CNT_W-1:0] inflight_q;
  logic [NUM_SLICES-1:0][HEAD_CNT_W-1:0] fill;
  logic [(1 << HEAD_CNT_W)-1:0] fewer;
  logic [NUM_SLICES-1:0] request, urgent, upper, chosen, grant;
  // The last grant is kept one-hot. As a slice number, Yosys takes it for a state machine and its
  // extraction does not finish on the 64 request inputs.
  logic [NUM_SLICES-1:0] last_q;
  logic [SLICE_W-1:0] grant_idx;
  logic [CLASS_W-1:0] grant_cls;
  logic any_grant, picked_q, take;

  gk_tag_t tag_q[TAG_DEPTH];
  logic [TAG_PTR_W-1:0] tag_rd_q, tag_wr_q;
  logic [TAG_CNT_W-1:0] tag_count_q;
  gk_tag_t rsp_tag;
  gk_inv_t rsp_force_inv, rsp_pend_inv;

  logic rsp_valid_q;
  gk_pkt_t rsp_pkt_q;
  gk_tag_t rsp_tag_q;
  gk_cost_part_t part_q, next_q;

  // Lowest set bit, by a prefix OR of the bits below each position
  function automatic logic [NUM_SLICES-1:0] first_set(logic [NUM_SLICES-1:0] bits);
    logic [NUM_SLICES-1:0] below;
    below = bits << 1;
    for (int step = 1; step < NUM_SLICES; step *= 2) begin
      below |= below << step;
    end
    return bits & ~below;
  endfunction

  // Slices above the one-hot position
  function automatic logic [NUM_SLICES-1:0] above(logic [NUM_SLICES-1:0] position);
    logic [NUM_SLICES-1:0] mask;
    mask = position << 1;
    for (int step = 1; step < NUM_SLICES; step *= 2) begin
      mask |= mask << step;
    end
    return mask;
  endfunction

  // Request for slices with a class to serve and room in the head FIFO
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      fill[s] = head_count_i[s] + inflight_q[s];
      request[s] = want_i[s] && (32'(fill[s]) < HEAD_DEPTH) && !(picked_q && last_q[s]);
    end
  end

  // Serve the emptiest head FIFOs first, so that a slice that wins many decisions in a row is
  // refilled before slices that are merely topping up. A slice is urgent when no requesting
  // slice holds fewer, which needs one OR per fill level instead of a search over the levels.
  always_comb begin
    fewer = '0;
    for (int level = 1; level < HEAD_DEPTH; level++) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        fewer[level] |= request[s] && (32'(fill[s]) < level);
      end
    end
    for (int s = 0; s < NUM_SLICES; s++) begin
      urgent[s] = request[s] && !fewer[fill[s]];
    end
  end

  // Grant round robin, and never to the slice granted in the cycle before, so that its class
  // counts and cap debits are seen by its next pick. The first urgent slice above the last grant
  // is found by a prefix OR, so the search is six levels deep rather than a chain of 64.
  always_comb begin
    upper = urgent & above(last_q);
    any_grant = urgent != '0;
    chosen = (upper != '0) ? first_set(upper) : first_set(urgent);
    take = any_grant && (!deq_req_valid_o || deq_req_ready_i)
        && (tag_count_q < TAG_CNT_W'(TAG_DEPTH));
    grant = take ? chosen : '0;
  end

  // Encode the grant and read its class through the one-hot select
  always_comb begin
    grant_idx = '0;
    grant_cls = any_grant ? '0 : cls_i[0];
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (chosen[s]) begin
        grant_idx |= SLICE_W'(s);
        grant_cls |= cls_i[s];
      end
    end
  end

  // Count the pick in the class picker one cycle after the grant, to keep the grant off the
  // count path. The slice is not granted in that cycle, so no pick sees a stale count.
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      pick_o[s] = picked_q && last_q[s];
    end
  end

  assign pick_cls_o = cap_take_o.cls;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_req_valid_o  <= 1'b0;
      deq_req_o        <= '0;
      last_q           <= NUM_SLICES'(1);
      picked_q         <= 1'b0;
      cap_take_valid_o <= 1'b0;
      cap_take_o       <= '0;
    end else begin
      picked_q         <= take;
      cap_take_valid_o <= take && (grant_cls < CLASS_W'(NUM_CAPS));
      cap_take_o       <= '{slice: grant_idx, cls: grant_cls};
      if (take) begin
        deq_req_valid_o <= 1'b1;
        deq_req_o       <= '{slice: grant_idx, cls: grant_cls};
        last_q          <= chosen;
      end else if (deq_req_ready_i) begin
        deq_req_valid_o <= 1'b0;
      end
    end
  end

  // Track each request until its response
  always_ff @(posedge clk_i) begin
    if (take) begin
      tag_q[tag_wr_q] <= '{slice: grant_idx, cls: grant_cls};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_rd_q    <= '0;
      tag_wr_q    <= '0;
      tag_count_q <= '0;
    end else begin
      if (take) begin
        tag_wr_q <= tag_wr_q + 1'b1;
      end
      if (deq_rsp_valid_i) begin
        tag_rd_q <= tag_rd_q + 1'b1;
      end
      tag_count_q <= tag_count_q + TAG_CNT_W'(take) - TAG_CNT_W'(deq_rsp_valid_i);
    end
  end

  assign rsp_tag = tag_q[tag_rd_q];

  // Cost a response with the set being recomputed, or with the active set in the cycle that set
  // is loaded. Both are indexed before the select, so the commit pulse only drives the last step.
  assign rsp_force_inv = force_inv_i[rsp_tag.slice];
  assign rsp_pend_inv = pend_load_i ? active_inv_i[rsp_tag.slice] : pend_inv_i[rsp_tag.slice];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        inflight_q[s] <= inflight_q[s] + HEAD_CNT_W'(grant[s])
                       - HEAD_CNT_W'(push_valid_o && (push_slice_o == SLICE_W'(s)));
      end
    end
  end

  // Flag slices with a request in flight
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      inflight_o[s] = inflight_q[s] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_pkt_q   <= '0;
      rsp_tag_q   <= '0;
      part_q      <= '0;
      next_q      <= '0;
    end else begin
      rsp_valid_q <= deq_rsp_valid_i;
      if (deq_rsp_valid_i) begin
        rsp_pkt_q <= deq_rsp_i;
        rsp_tag_q <= rsp_tag;
        part_q    <= cost_part(deq_rsp_i.info.len, rsp_force_inv);
        next_q    <= cost_part(deq_rsp_i.info.len, rsp_pend_inv);
      end
    end
  end

  // Add the halves on the way into the head FIFO, costed with the set in force and with the set
  // being recomputed
  assign push_valid_o = rsp_valid_q;
  assign push_slice_o = rsp_tag_q.slice;
  assign push_data_o = '{
          head: '{pkt: rsp_pkt_q, cost: cost_total(part_q)},
          cost_next: cost_total(next_q)
      };

  // Return the length to the class picker and the caps
  assign debit_valid_o = rsp_valid_q;
  assign debit_tag_o = rsp_tag_q;
  assign debit_len_o = rsp_pkt_q.info.len;

  // Counts never underflow, and the last grant names exactly one slice
  `GK_ASSERT(last_onehot_a, $onehot(last_q))
  `GK_ASSERT_NEVER(inflight_underflow_a, push_valid_o && (inflight_q[push_slice_o] == '0))
  `GK_ASSERT_NEVER(rsp_without_request_a, deq_rsp_valid_i && (tag_count_q == '0))
  `GK_ASSERT(req_stable_a, deq_req_valid_o && !deq_req_ready_i |=> $stable(deq_req_o))
  `GK_ASSERT_KNOWN(req_valid_known_a, deq_req_valid_o)
  `GK_ASSERT_STATIC(tag_depth_pow2_a, (1 << TAG_PTR_W) == TAG_DEPTH)

endmodule
