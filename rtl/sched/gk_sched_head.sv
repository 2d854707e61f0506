// Head FIFOs of all slices
module gk_sched_head
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                                   clk_i,
    input  logic                                                   rst_ni,
    input  logic                                                   push_valid_i,
    input  logic     [    SLICE_W-1:0]                             push_slice_i,
    input  gk_slot_t                                               push_data_i,
    input  logic     [ NUM_SLICES-1:0]                             pop_i,
    input  logic                                                   pop_valid_i,
    input  logic     [    SLICE_W-1:0]                             pop_slice_i,
    input  gk_inv_t  [ NUM_SLICES-1:0]                             force_inv_i,
    input  gk_inv_t  [ NUM_SLICES-1:0]                             pend_inv_i,
    input  gk_inv_t  [ NUM_SLICES-1:0]                             active_inv_i,
    input  logic                                                   pend_load_i,
    output logic     [ NUM_SLICES-1:0]                             head_valid_o,
    output logic     [ NUM_SLICES-1:0]                             next_valid_o,
    output gk_head_t [ NUM_SLICES-1:0]                             head_o,
    output gk_cost_t [ NUM_SLICES-1:0]                             next_cost_o,
    output gk_pkt_t  [ NUM_SLICES-1:0]                             popped_o,
    output logic     [ NUM_SLICES-1:0][ HEAD_CNT_W-1:0]            count_o,
    output logic     [ NUM_SLICES-1:0][FRONT_DEPTH-1:0][LEN_W-1:0] slot_len_o,
    output logic     [            1:0]                             write_valid_o,
    output logic     [            1:0][    SLICE_W-1:0]            write_slice_o,
    output logic     [            1:0][FRONT_PTR_W-1:0]            write_slot_o,
    output logic     [            1:0][      LEN_W-1:0]            write_len_o,
    input  logic                                                   fix_i,
    input  logic     [    SLICE_W-1:0]                             fix_slice_i,
    input  logic     [FRONT_DEPTH-1:0][      LEN_W-1:0]            fix_len_i,
    input  gk_cost_t [FRONT_DEPTH-1:0]                             fix_cost_i,
    input  logic                                                   soon_i,
    input  logic                                                   switch_i,
    input  logic                                                   idle_i
);

  `include "gk_assert.svh"

  localparam int unsigned RAM_DEPTH = NUM_SLICES * HEAD_DEPTH;
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  // Slice state
  logic [NUM_SLICES-1:0][ HEAD_CNT_W-1:0] count_q;
  logic [NUM_SLICES-1:0][ HEAD_PTR_W-1:0] rd_slot_q;
  logic [NUM_SLICES-1:0][FRONT_CNT_W-1:0] front_fill;
  logic [NUM_SLICES-1:0][FRONT_PTR_W-1:0] front_slot, front_rd_slot;
  gk_head_desc_t [NUM_SLICES-1:0] desc_q;
  logic [NUM_SLICES-1:0][LEN_W-1:0] last_len;

  // Pushes
  logic [HEAD_PTR_W-1:0] push_slot;
  logic push_front, push_empty;
  logic [NUM_SLICES-1:0] push_hit;
  gk_cost_pair_t push_cost;

  // Pops and descriptor reloads
  logic pop_q, desc_read, desc_load_q;
  logic [SLICE_W-1:0] pop_slice_q, desc_slice_q;
  gk_pkt_t desc_rd_data;

  // Refills
  logic [NUM_SLICES-1:0] need, pick;
  logic refill, first;
  logic [SLICE_W-1:0] refill_slice;
  logic [NUM_SLICES-1:0][RAM_ADDR_W-1:0] refill_row;
  logic [RAM_ADDR_W-1:0] refill_addr, desc_addr, push_addr;
  logic [LEN_W-1:0] len_rd_data;
  logic read_valid_q, take_valid_q, cost_valid_q;
  logic [SLICE_W-1:0] read_slice_q, take_slice_q, cost_slice_q;
  logic [FRONT_PTR_W-1:0] refill_front, read_front_q, take_front_q, cost_front_q;
  logic [LEN_W-1:0] take_len_q, cost_len_q;
  gk_cost_part_t part_q, next_part_q;
  gk_cost_pair_t refill_cost;
  gk_inv_t take_force_inv, take_pend_inv;

  // Costs of packets that a pop moves up to the third place
  logic [NUM_SLICES-1:0] third_held;
  logic [NUM_SLICES-1:0][LEN_W-1:0] third_len;
  logic lift;
  logic [LEN_W-1:0] lift_len;
  gk_inv_t lift_force_inv, lift_pend_inv;
  gk_cost_part_t lift_force_part, lift_pend_part;
  logic raise_q;
  logic [SLICE_W-1:0] raise_slice_q;
  gk_cost_part_t raise_force_part_q, raise_pend_part_q;
  gk_cost_pair_t raise_cost;

  function automatic logic [HEAD_PTR_W-1:0] slot_add(logic [HEAD_PTR_W-1:0] slot,
                                                     logic [HEAD_CNT_W-1:0] offset);
    logic [HEAD_PTR_W:0] sum;
    sum = (HEAD_PTR_W + 1)'(slot) + (HEAD_PTR_W + 1)'(offset);
    return (sum >= (HEAD_PTR_W + 1)'(HEAD_DEPTH)) ? HEAD_PTR_W'(sum - (HEAD_PTR_W + 1)'(HEAD_DEPTH))
        : HEAD_PTR_W'(sum);
  endfunction

  function automatic logic [RAM_ADDR_W-1:0] ram_addr(logic [SLICE_W-1:0] slice,
                                                     logic [HEAD_PTR_W-1:0] slot);
    return RAM_ADDR_W'(slice) * RAM_ADDR_W'(HEAD_DEPTH) + RAM_ADDR_W'(slot);
  endfunction

  // Lowest set bit, by a prefix OR of the bits below each position
  function automatic logic [NUM_SLICES-1:0] first_set(logic [NUM_SLICES-1:0] bits);
    logic [NUM_SLICES-1:0] below;
    below = bits << 1;
    for (int step = 1; step < NUM_SLICES; step *= 2) begin
      below |= below << step;
    end
    return bits & ~below;
  endfunction

  // The length of a held descriptor is dropped here
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic gk_head_desc_t desc_keep(gk_pkt_t pkt);
    return
    '{
        head: pkt.head,
        flow : pkt.info.flow,
        slice: pkt.info.slice,
        cls: pkt.info.cls,
        tail: pkt.info.tail,
        ncells: pkt.info.ncells
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic gk_pkt_t desc_full(gk_head_desc_t desc, logic [LEN_W-1:0] len);
    gk_pkt_t pkt;
    pkt.head = desc.head;
    pkt.info = '{
        len: len,
        flow : desc.flow,
        slice: desc.slice,
        cls: desc.cls,
        tail: desc.tail,
        ncells: desc.ncells
    };
    return pkt;
  endfunction

  // Place a push behind the last entry of its slice. It goes straight to the front when no entry
  // of the slice waits in the RAM, behind the slots that refills in flight have reserved, and to
  // the RAM otherwise.
  assign push_slot = slot_add(rd_slot_q[push_slice_i], count_q[push_slice_i]);
  assign push_front = (HEAD_CNT_W'(front_fill[push_slice_i]) == count_q[push_slice_i])
      && (front_fill[push_slice_i] < FRONT_CNT_W'(FRONT_DEPTH));
  assign push_addr = ram_addr(push_slice_i, push_slot);
  assign push_empty = count_q[push_slice_i] == '0;
  assign push_cost = '{cost: push_data_i.head.cost, cost_next: push_data_i.cost_next};

  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      push_hit[s] = push_valid_i && (push_slice_i == SLICE_W'(s));
    end
  end

  // Count entries and advance the head slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      rd_slot_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        count_q[s] <= count_q[s] + HEAD_CNT_W'(push_hit[s]) - HEAD_CNT_W'(pop_i[s]);
        if (pop_i[s]) begin
          rd_slot_q[s] <= slot_add(rd_slot_q[s], HEAD_CNT_W'(1));
        end
      end
    end
  end

  // Store every descriptor, and every length for the refills
  gk_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH($bits(gk_pkt_t))
  ) u_desc (
      .clk_i,
      .rd_en_i  (desc_read),
      .rd_addr_i(desc_addr),
      .rd_data_o(desc_rd_data),
      .wr_en_i  (push_valid_i),
      .wr_addr_i(push_addr),
      .wr_data_i(push_data_i.head.pkt)
  );

  gk_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(LEN_W)
  ) u_len (
      .clk_i,
      .rd_en_i  (refill),
      .rd_addr_i(refill_addr),
      .rd_data_o(len_rd_data),
      .wr_en_i  (push_valid_i),
      .wr_addr_i(push_addr),
      .wr_data_i(push_data_i.head.pkt.info.len)
  );

  // Read the descriptor of the new head in the cycle after a pop. The old one stays in place
  // until then, as the decided packet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pop_q        <= 1'b0;
      pop_slice_q  <= '0;
      desc_load_q  <= 1'b0;
      desc_slice_q <= '0;
    end else begin
      pop_q        <= pop_valid_i;
      pop_slice_q  <= pop_slice_i;
      desc_load_q  <= desc_read;
      desc_slice_q <= pop_slice_q;
    end
  end

  assign desc_read = pop_q && (count_q[pop_slice_q] != '0);
  assign desc_addr = ram_addr(pop_slice_q, rd_slot_q[pop_slice_q]);

  // Load a descriptor from a push into an empty FIFO or from the RAM, payload is not reset
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (desc_load_q && (desc_slice_q == SLICE_W'(s))) begin
        desc_q[s] <= desc_keep(desc_rd_data);
      end else if (push_hit[s] && push_empty) begin
        desc_q[s] <= desc_keep(push_data_i.head.pkt);
      end
    end
  end

  // Refill a front that has room while the RAM holds entries of its slice. The slice that has
  // just won goes first, so that it can win every decision.
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      need[s] = (HEAD_CNT_W'(front_fill[s]) < count_q[s])
          && (front_fill[s] < FRONT_CNT_W'(FRONT_DEPTH));
    end
  end

  assign first  = pop_q && need[pop_slice_q];
  assign pick   = first ? (NUM_SLICES'(1) << pop_slice_q) : first_set(need);
  assign refill = need != '0;

  // Form the row of every slice and select through the one-hot pick, to keep the pick off the
  // slot adders
  always_comb begin
    refill_slice = '0;
    refill_addr  = '0;
    refill_front = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      refill_row[s] = ram_addr(SLICE_W'(s), slot_add(rd_slot_q[s], HEAD_CNT_W'(front_fill[s])));
      if (pick[s]) begin
        refill_slice |= SLICE_W'(s);
        refill_addr |= refill_row[s];
        refill_front |= front_slot[s];
      end
    end
  end

  // Cost a refilled length as a response is costed, with the set in force and with the set being
  // recomputed, so that a commit also switches the entries that wait in the RAM
  assign take_force_inv = force_inv_i[take_slice_q];
  assign take_pend_inv  = pend_load_i ? active_inv_i[take_slice_q] : pend_inv_i[take_slice_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_slice_q <= '0;
      read_front_q <= '0;
      take_valid_q <= 1'b0;
      take_slice_q <= '0;
      take_front_q <= '0;
      take_len_q   <= '0;
      cost_valid_q <= 1'b0;
      cost_slice_q <= '0;
      cost_front_q <= '0;
      cost_len_q   <= '0;
      part_q       <= '0;
      next_part_q  <= '0;
    end else begin
      read_valid_q <= refill;
      read_slice_q <= refill_slice;
      read_front_q <= refill_front;
      take_valid_q <= read_valid_q;
      take_slice_q <= read_slice_q;
      take_front_q <= read_front_q;
      take_len_q   <= len_rd_data;
      cost_valid_q <= take_valid_q;
      cost_slice_q <= take_slice_q;
      cost_front_q <= take_front_q;
      cost_len_q   <= take_len_q;
      part_q       <= cost_part(take_len_q, take_force_inv);
      next_part_q  <= cost_part(take_len_q, take_pend_inv);
    end
  end

  assign refill_cost   = '{cost: cost_total(part_q), cost_next: cost_total(next_part_q)};

  // Show the lengths that the fronts take in this cycle to the recompute walk
  assign write_valid_o = {cost_valid_q, push_valid_i && push_front};
  assign write_slice_o = {cost_slice_q, push_slice_i};
  assign write_slot_o  = {cost_front_q, front_slot[push_slice_i]};
  assign write_len_o   = {cost_len_q, push_data_i.head.pkt.info.len};

  // Turn the rewrites of the swept slice from slots into places, once for all fronts
  logic [FRONT_PTR_W-1:0] fix_rd_slot;
  gk_cost_t [FRONT_DEPTH-1:0] fix_place_cost;

  assign fix_rd_slot = front_rd_slot[fix_slice_i];

  always_comb begin
    for (int k = 0; k < FRONT_DEPTH; k++) begin
      fix_place_cost[k] = fix_cost_i[fix_rd_slot+FRONT_PTR_W'(k)];
    end
  end

  // Cost the packet that the last pop moved up to the third place, in the cycle after it. It needs
  // its costs by the time it is the next packet, which is two cycles after a pop at the earliest.
  // Only one slice pops per decision.
  assign lift = pop_q && third_held[pop_slice_q];
  assign lift_len = third_len[pop_slice_q];
  assign lift_force_inv = force_inv_i[pop_slice_q];
  assign lift_pend_inv = pend_load_i ? active_inv_i[pop_slice_q] : pend_inv_i[pop_slice_q];

  always_comb begin
    lift_force_part = cost_part(lift_len, lift_force_inv);
    lift_pend_part  = cost_part(lift_len, lift_pend_inv);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      raise_q            <= 1'b0;
      raise_slice_q      <= '0;
      raise_force_part_q <= '0;
      raise_pend_part_q  <= '0;
    end else begin
      raise_q            <= lift;
      raise_slice_q      <= pop_slice_q;
      raise_force_part_q <= lift_force_part;
      raise_pend_part_q  <= lift_pend_part;
    end
  end

  assign raise_cost = '{
          cost: cost_total(raise_force_part_q),
          cost_next: cost_total(raise_pend_part_q)
      };

  // Hold the head and the three entries after it in flops
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_front
    gk_cost_t head_cost;
    logic [LEN_W-1:0] head_len;

    gk_sched_front u_front (
        .clk_i,
        .rst_ni,
        .reserve_i   (pick[s] && refill),
        .push_i      (push_hit[s] && push_front),
        .push_len_i  (push_data_i.head.pkt.info.len),
        .push_cost_i (push_cost),
        .land_i      (cost_valid_q && (cost_slice_q == SLICE_W'(s))),
        .land_slot_i (cost_front_q),
        .land_len_i  (cost_len_q),
        .land_cost_i (refill_cost),
        .pop_i       (pop_i[s]),
        .head_valid_o(head_valid_o[s]),
        .next_valid_o(next_valid_o[s]),
        .head_len_o  (head_len),
        .head_cost_o (head_cost),
        .next_cost_o (next_cost_o[s]),
        .third_held_o(third_held[s]),
        .third_len_o (third_len[s]),
        .raise_i     (raise_q && (raise_slice_q == SLICE_W'(s))),
        .raise_cost_i(raise_cost),
        .last_len_o  (last_len[s]),
        .fill_o      (front_fill[s]),
        .rd_slot_o   (front_rd_slot[s]),
        .wr_slot_o   (front_slot[s]),
        .slot_len_o  (slot_len_o[s]),
        .fix_i       (fix_i && (fix_slice_i == SLICE_W'(s))),
        .fix_len_i,
        .fix_cost_i  (fix_place_cost),
        .soon_i,
        .switch_i,
        .idle_i
    );

    // The descriptor of a new head follows its length by two cycles. The leaves read only the
    // length, and a slice wins at most every second cycle. A popped descriptor is read in the
    // cycle after its pop, when the front still holds its length in the slot it left.
    assign head_o[s]   = '{pkt: desc_full(desc_q[s], head_len), cost: head_cost};
    assign popped_o[s] = desc_full(desc_q[s], last_len[s]);
    assign count_o[s]  = count_q[s];

    // Refills keep a next packet in the front for a slice that wins every decision
    `GK_ASSERT(front_keep_a, count_q[s] > HEAD_CNT_W'(1) |-> next_valid_o[s])

`ifndef SYNTHESIS
    // Keep every head descriptor whole, to check the stored slice and the length that is not. The
    // descriptor of a head agrees with its length from the second cycle after a pop, and a popped
    // descriptor is whole in the cycle after its pop.
    logic [1:0] popped_q;
    gk_pkt_t whole_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        popped_q <= '0;
      end else begin
        popped_q <= {popped_q[0], pop_i[s]};
      end
    end

    always_ff @(posedge clk_i) begin
      if (desc_load_q && (desc_slice_q == SLICE_W'(s))) begin
        whole_q <= desc_rd_data;
      end else if (push_hit[s] && push_empty) begin
        whole_q <= push_data_i.head.pkt;
      end
    end

    `GK_ASSERT(desc_len_a, head_valid_o[s] && (popped_q == '0) |-> whole_q.info.len == head_len)
    `GK_ASSERT(
        desc_slice_a,
        head_valid_o[s] && (popped_q == '0) |-> whole_q.info.slice == head_o[s].pkt.info.slice)
    `GK_ASSERT(popped_whole_a, popped_q[0] |-> popped_o[s] == whole_q)
`endif
  end

  // Never overfill or pop an empty FIFO, and never refill a full front
  `GK_ASSERT_NEVER(
      head_overflow_a,
      push_valid_i && !pop_i[push_slice_i] && (count_q[push_slice_i] == HEAD_CNT_W'(HEAD_DEPTH)))
  `GK_ASSERT_NEVER(head_underflow_a, (pop_i & ~head_valid_o) != '0)
  `GK_ASSERT(one_pop_a, $onehot0(pop_i) && (pop_valid_i == (pop_i != '0)))
  `GK_ASSERT(pop_slice_a, pop_valid_i |-> pop_i[pop_slice_i])

  // A read never meets a write on one address
  `GK_ASSERT_NEVER(desc_collide_a, desc_read && push_valid_i && (desc_addr == push_addr))
  `GK_ASSERT_NEVER(len_collide_a, refill && push_valid_i && (refill_addr == push_addr))

`ifndef SYNTHESIS
  // Keep what was written, to compare every read back with it
  gk_pkt_t written[RAM_DEPTH];
  logic [RAM_ADDR_W-1:0] desc_addr_q, len_addr_q;

  always_ff @(posedge clk_i) begin
    if (push_valid_i) begin
      written[push_addr] <= push_data_i.head.pkt;
    end
    desc_addr_q <= desc_addr;
    len_addr_q  <= refill_addr;
  end

  `GK_ASSERT(desc_read_back_a, desc_load_q |-> desc_rd_data == written[desc_addr_q])
  `GK_ASSERT(len_read_back_a, read_valid_q |-> len_rd_data == written[len_addr_q].info.len)
`endif

endmodule
