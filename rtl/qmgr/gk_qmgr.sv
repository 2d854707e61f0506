// Flow queue manager
`include "gk_assert.svh"

module gk_qmgr
  import gk_pkg::*;
  import gk_qmgr_pkg::*;
(
    input  logic                        clk_i,
    // The assertions sample the reset in disable iff
    /* verilator lint_off SYNCASYNCNET */
    input  logic                        rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                        init_done_o,
    // Only the flow quantum is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gk_global_cfg_t              global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                        pinfo_wr_valid_i,
    input  logic           [CELL_W-1:0] pinfo_wr_head_i,
    input  gk_pinfo_t                   pinfo_wr_i,
    input  logic                        enq_valid_i,
    output logic                        enq_ready_o,
    input  logic           [CELL_W-1:0] enq_head_i,
    output logic                        enq_note_valid_o,
    output gk_queue_t                   enq_note_o,
    input  logic                        deq_req_valid_i,
    output logic                        deq_req_ready_o,
    input  gk_queue_t                   deq_req_i,
    output logic                        deq_rsp_valid_o,
    output gk_pkt_t                     deq_rsp_o
);

  localparam int unsigned FLOW_ROW_W = $bits(gk_flow_row_t);
  localparam int unsigned INFO_W = $bits(gk_pinfo_t);
  localparam int unsigned LINK_W = $bits(gk_pkt_link_t);
  localparam int unsigned RSP_LATENCY = 3;
  localparam int unsigned NOTE_LATENCY = 3;

  logic         [QUANTUM_W-1:0] quantum;

  // Init sweep and slot phase
  logic                         init_done_q;
  logic         [   FLOW_W-1:0] sweep_q;
  logic                         deq_slot_q;

  // RAM ports
  logic                         flow_rd_en;
  logic         [   FLOW_W-1:0] flow_rd_addr;
  gk_flow_row_t                 flow_rd_data;
  logic                         flow_wr_en;
  logic         [   FLOW_W-1:0] flow_wr_addr;
  gk_flow_row_t                 flow_wr_data;

  logic                         next_rd_en;
  logic         [   FLOW_W-1:0] next_rd_addr;
  logic         [   FLOW_W-1:0] next_rd_data;
  logic                         next_wr_en;
  logic         [   FLOW_W-1:0] next_wr_addr;
  logic         [   FLOW_W-1:0] next_wr_data;

  logic                         info_rd_en;
  logic         [   CELL_W-1:0] info_rd_addr;
  gk_pinfo_t                    info_rd_data;

  logic                         link_rd_en;
  logic         [   CELL_W-1:0] link_rd_addr;
  gk_pkt_link_t                 link_rd_data;

  // Accept
  logic                         enq_fire;
  logic                         deq_fire;
  logic                         lookup_deq;
  logic                         row_deq;
  logic                         row_enq;
  logic                         update_deq;
  logic                         update_enq;
  logic                         enq_held;
  logic                         deq_held;
  logic                         late_source;
  logic                         update_deficit_low;

  // Lookup stage
  logic                         lookup_valid_q;
  gk_qmgr_op_e                  lookup_op_q;
  logic         [   CELL_W-1:0] lookup_handle_q;
  gk_queue_t                    lookup_list_q;
  logic         [QUANTUM_W-1:0] lookup_quantum_q;
  logic                         lookup_nonempty;
  logic         [   FLOW_W-1:0] lookup_flow;

  // Row stage
  logic                         row_valid_q;
  gk_qmgr_op_e                  row_op_q;
  logic         [   FLOW_W-1:0] row_flow_q;
  logic         [   CELL_W-1:0] row_handle_q;
  logic         [    LEN_W-1:0] row_len_q;
  gk_queue_t                    row_own_q;
  gk_queue_t                    row_list_q;
  logic         [QUANTUM_W-1:0] row_quantum_q;
  gk_flow_row_t                 row_fwd;
  logic                         row_late;
  logic         [   FLOW_W-1:0] row_next;
  logic                         row_empty;
  logic                         row_move;
  logic         [DEFICIT_W-1:0] row_head_len;
  logic         [DEFICIT_W-1:0] row_remain;
  logic                         row_join;
  gk_queue_t                    row_enq_list;
  gk_flow_row_t                 row_enq_new;

  // Update stage
  logic                         update_valid_q;
  gk_qmgr_op_e                  update_op_q;
  logic         [   FLOW_W-1:0] update_flow_q;
  gk_flow_row_t                 update_row_q;
  gk_queue_t                    update_list_q;
  logic                         update_empty_q;
  logic                         update_move_q;
  logic         [DEFICIT_W-1:0] update_remain_q;
  logic         [   FLOW_W-1:0] update_next_q;
  logic                         update_join_q;
  logic         [QUANTUM_W-1:0] update_quantum_q;
  logic                         update_late_q;
  logic                         update_link_we_q;
  logic         [   CELL_W-1:0] update_link_addr_q;
  gk_pkt_link_t                 update_link_q;
  gk_pkt_link_t                 update_link;
  logic         [DEFICIT_W-1:0] update_refill;
  gk_flow_row_t                 update_enq_row;
  gk_flow_row_t                 update_row;
  gk_list_t                     list_cur;
  gk_list_t                     list_next;
  logic                         list_we;

  // Link write of the previous cycle
  logic                         link_last_we_q;
  logic         [   CELL_W-1:0] link_last_addr_q;
  gk_pkt_link_t                 link_last_q;

  // Flow-next write of the previous cycle
  logic                         next_last_we_q;
  logic         [   FLOW_W-1:0] next_last_addr_q;
  logic         [   FLOW_W-1:0] next_last_q;

  // Write stage and the row written one cycle before
  logic                         write_valid_q;
  gk_qmgr_op_e                  write_op_q;
  logic         [   FLOW_W-1:0] write_flow_q;
  gk_flow_row_t                 write_row_q;
  logic                         written_valid_q;
  logic         [   FLOW_W-1:0] written_flow_q;
  gk_flow_row_t                 written_row_q;

  // Active lists
  gk_list_t                     list_q             [NUM_LISTS];

  // Sweep the flow table, then open the ports
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_q     <= '0;
    end else if (!init_done_q) begin
      sweep_q <= sweep_q + 1'b1;
      if (sweep_q == FLOW_W'(NUM_FLOWS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;
  assign quantum     = global_cfg_i.flow_quantum;

  // Alternate enqueue and dequeue slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_slot_q <= 1'b0;
    end else begin
      deq_slot_q <= !deq_slot_q;
    end
  end

  assign enq_ready_o     = init_done_q && !deq_slot_q;
  assign deq_req_ready_o = init_done_q && deq_slot_q;
  assign enq_fire        = enq_valid_i && enq_ready_o;
  assign deq_fire        = deq_req_valid_i && deq_req_ready_o;

  // Operation in each stage
  assign lookup_deq      = lookup_valid_q && (lookup_op_q == OP_DEQ);
  assign row_deq         = row_valid_q && (row_op_q == OP_DEQ);
  assign row_enq         = row_valid_q && (row_op_q == OP_ENQ);
  assign update_deq      = update_valid_q && (update_op_q == OP_DEQ);
  assign update_enq      = update_valid_q && (update_op_q == OP_ENQ);

  // Register the accepted operation
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q   <= 1'b0;
      lookup_op_q      <= OP_ENQ;
      lookup_handle_q  <= '0;
      lookup_list_q    <= '0;
      lookup_quantum_q <= '0;
    end else begin
      lookup_valid_q <= enq_fire || deq_fire;
      lookup_op_q    <= deq_fire ? OP_DEQ : OP_ENQ;
      lookup_quantum_q <= quantum;
      if (enq_fire) begin
        lookup_handle_q <= enq_head_i;
      end
      if (deq_fire) begin
        lookup_list_q <= deq_req_i;
      end
    end
  end

  // Look up the head flow of the requested list
  always_comb begin
    lookup_nonempty = list_q[lookup_list_q].nonempty;
    lookup_flow     = list_q[lookup_list_q].head;
    if (list_we && (update_list_q == lookup_list_q)) begin
      lookup_nonempty = list_next.nonempty;
      lookup_flow     = list_next.head;
    end
    if (lookup_op_q == OP_ENQ) begin
      lookup_flow = info_rd_data.flow;
    end
  end

  // Read the flow row and its list successor
  assign flow_rd_en   = lookup_valid_q;
  assign flow_rd_addr = lookup_flow;
  assign next_rd_en   = lookup_deq;
  assign next_rd_addr = lookup_flow;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q   <= 1'b0;
      row_op_q      <= OP_ENQ;
      row_flow_q    <= '0;
      row_handle_q  <= '0;
      row_len_q     <= '0;
      row_own_q     <= '0;
      row_list_q    <= '0;
      row_quantum_q <= '0;
    end else begin
      row_valid_q <= lookup_valid_q;
      row_op_q    <= lookup_op_q;
      if (lookup_valid_q) begin
        row_flow_q   <= lookup_flow;
        row_handle_q <= lookup_handle_q;
        row_len_q    <= info_rd_data.len;
        row_own_q    <= gk_queue_t'{slice: info_rd_data.slice, cls: info_rd_data.cls};
        row_list_q   <= lookup_list_q;
        row_quantum_q <= lookup_quantum_q;
      end
    end
  end

  // Forward the rows of operations in flight over the RAM data, latest last.
  // A dequeue in the update stage has not read its next packet yet, so an
  // enqueue behind it takes the empty flag, tail and binding here and the
  // head, head length and deficit one cycle later.
  always_comb begin
    row_fwd  = flow_rd_data;
    row_late = 1'b0;
    if (written_valid_q && (written_flow_q == row_flow_q)) begin
      row_fwd = written_row_q;
    end
    if (write_valid_q && (write_flow_q == row_flow_q)) begin
      row_fwd = write_row_q;
    end
    if (update_valid_q && (update_flow_q == row_flow_q)) begin
      if (update_op_q == OP_ENQ) begin
        row_fwd = update_enq_row;
      end else begin
        row_fwd          = update_row_q;
        row_fwd.nonempty = !update_empty_q;
        row_late         = 1'b1;
      end
    end
  end

  // Forward flow-next writes
  always_comb begin
    row_next = next_rd_data;
    if (next_last_we_q && (next_last_addr_q == row_flow_q)) begin
      row_next = next_last_q;
    end
    if (next_wr_en && (next_wr_addr == row_flow_q)) begin
      row_next = next_wr_data;
    end
  end

  // Charge the head packet
  assign row_empty    = (row_fwd.head == row_fwd.tail);
  assign row_head_len = DEFICIT_W'(row_fwd.head_len);
  assign row_move     = $signed(row_fwd.deficit) <= $signed(row_head_len);
  assign row_remain   = row_fwd.deficit - row_head_len;

  // Bind an empty flow, or append to the tail packet
  assign row_join     = !row_fwd.nonempty;
  assign row_enq_list = row_join ? row_own_q : row_fwd.bound;

  always_comb begin
    row_enq_new = row_fwd;
    row_enq_new.tail = row_handle_q;
    if (row_join) begin
      row_enq_new.nonempty = 1'b1;
      row_enq_new.head     = row_handle_q;
      row_enq_new.head_len = row_len_q;
      row_enq_new.deficit  = DEFICIT_W'(row_quantum_q);
      row_enq_new.bound    = row_enq_list;
    end
  end

  // Read packet info and link of the removed packet
  assign link_rd_en   = row_deq;
  assign link_rd_addr = row_fwd.head;
  assign info_rd_en   = enq_fire || link_rd_en;
  assign info_rd_addr = link_rd_en ? row_fwd.head : enq_head_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      update_valid_q     <= 1'b0;
      update_op_q        <= OP_ENQ;
      update_flow_q      <= '0;
      update_row_q       <= '0;
      update_list_q      <= '0;
      update_empty_q     <= 1'b0;
      update_move_q      <= 1'b0;
      update_remain_q    <= '0;
      update_next_q      <= '0;
      update_join_q      <= 1'b0;
      update_quantum_q   <= '0;
      update_late_q      <= 1'b0;
      update_link_we_q   <= 1'b0;
      update_link_addr_q <= '0;
      update_link_q      <= '0;
    end else begin
      update_valid_q   <= row_valid_q;
      update_op_q      <= row_op_q;
      update_link_we_q <= row_enq && !row_join;
      if (row_valid_q) begin
        update_flow_q      <= row_flow_q;
        update_empty_q     <= row_empty;
        update_move_q      <= row_move;
        update_remain_q    <= row_remain;
        update_next_q      <= row_next;
        update_join_q      <= row_join;
        update_quantum_q   <= row_quantum_q;
        update_late_q      <= row_late && (row_op_q == OP_ENQ) && !row_join;
        update_link_addr_q <= row_fwd.tail;
        update_link_q      <= gk_pkt_link_t'{next: row_handle_q, next_len: row_len_q};
        if (row_op_q == OP_DEQ) begin
          update_row_q  <= row_fwd;
          update_list_q <= row_list_q;
        end else begin
          update_row_q  <= row_enq_new;
          update_list_q <= row_enq_list;
        end
      end
    end
  end

  // Forward the link written one cycle ago
  always_comb begin
    update_link = link_rd_data;
    if (link_last_we_q && (link_last_addr_q == update_row_q.head)) begin
      update_link = link_last_q;
    end
  end

  assign update_refill = update_remain_q + DEFICIT_W'(update_quantum_q);

  // Take the late fields of an enqueue from the dequeue ahead of it
  always_comb begin
    update_enq_row = update_row_q;
    if (update_late_q) begin
      update_enq_row.head     = write_row_q.head;
      update_enq_row.head_len = write_row_q.head_len;
      update_enq_row.deficit  = write_row_q.deficit;
    end
  end

  // Finish the new flow row. Only the enqueue row above is forwarded to the
  // row stage, to keep the link read and the quantum add off that path.
  always_comb begin
    update_row = update_enq_row;
    if (update_op_q == OP_DEQ) begin
      update_row = update_row_q;
      if (update_empty_q) begin
        update_row.nonempty = 1'b0;
        update_row.deficit  = '0;
      end else begin
        update_row.head = update_link.next;
        update_row.head_len = update_link.next_len;
        update_row.deficit = update_move_q ? update_refill : update_remain_q;
      end
    end
  end

  // Update the active list in one cycle
  always_comb begin
    list_cur     = list_q[update_list_q];
    list_next    = list_cur;
    list_we      = 1'b0;
    next_wr_en   = 1'b0;
    next_wr_addr = list_cur.tail;
    next_wr_data = update_flow_q;
    if (update_enq && update_join_q) begin
      list_we        = 1'b1;
      list_next.tail = update_flow_q;
      if (list_cur.nonempty) begin
        next_wr_en = 1'b1;
      end else begin
        list_next.nonempty = 1'b1;
        list_next.head     = update_flow_q;
      end
    end
    if (update_deq) begin
      if (update_empty_q) begin
        list_we = 1'b1;
        if (list_cur.tail == update_flow_q) begin
          list_next.nonempty = 1'b0;
        end else begin
          list_next.head = update_next_q;
        end
      end else if (update_move_q && (list_cur.tail != update_flow_q)) begin
        list_we        = 1'b1;
        list_next.head = update_next_q;
        list_next.tail = update_flow_q;
        next_wr_en     = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NUM_LISTS; i++) begin
        list_q[i] <= '0;
      end
    end else if (list_we) begin
      list_q[update_list_q] <= list_next;
    end
  end

  // Report the binding and return the packet
  assign enq_note_valid_o = update_enq;
  assign enq_note_o       = update_list_q;
  assign deq_rsp_valid_o  = update_deq;
  assign deq_rsp_o        = gk_pkt_t'{head: update_row_q.head, info: info_rd_data};

  // Keep the last link and flow-next writes for forwarding
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_last_we_q   <= 1'b0;
      link_last_addr_q <= '0;
      link_last_q      <= '0;
      next_last_we_q   <= 1'b0;
      next_last_addr_q <= '0;
      next_last_q      <= '0;
    end else begin
      link_last_we_q   <= update_link_we_q;
      link_last_addr_q <= update_link_addr_q;
      link_last_q      <= update_link_q;
      next_last_we_q   <= next_wr_en;
      next_last_addr_q <= next_wr_addr;
      next_last_q      <= next_wr_data;
    end
  end

  // Write the flow row, and keep it one more cycle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_valid_q <= 1'b0;
      write_op_q    <= OP_ENQ;
      write_flow_q  <= '0;
      write_row_q   <= '0;
      written_valid_q <= 1'b0;
      written_flow_q  <= '0;
      written_row_q   <= '0;
    end else begin
      write_valid_q <= update_valid_q;
      write_op_q    <= update_op_q;
      if (update_valid_q) begin
        write_flow_q <= update_flow_q;
        write_row_q  <= update_row;
      end
      written_valid_q <= write_valid_q;
      if (write_valid_q) begin
        written_flow_q <= write_flow_q;
        written_row_q  <= write_row_q;
      end
    end
  end

  assign flow_wr_en   = write_valid_q || !init_done_q;
  assign flow_wr_addr = init_done_q ? write_flow_q : sweep_q;
  assign flow_wr_data = init_done_q ? write_row_q : '0;

  // RAMs
  gk_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(FLOW_ROW_W)
  ) u_flow_ram (
      .clk_i    (clk_i),
      .rd_en_i  (flow_rd_en),
      .rd_addr_i(flow_rd_addr),
      .rd_data_o(flow_rd_data),
      .wr_en_i  (flow_wr_en),
      .wr_addr_i(flow_wr_addr),
      .wr_data_i(flow_wr_data)
  );

  gk_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(FLOW_W)
  ) u_next_ram (
      .clk_i    (clk_i),
      .rd_en_i  (next_rd_en),
      .rd_addr_i(next_rd_addr),
      .rd_data_o(next_rd_data),
      .wr_en_i  (next_wr_en),
      .wr_addr_i(next_wr_addr),
      .wr_data_i(next_wr_data)
  );

  gk_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(INFO_W)
  ) u_info_ram (
      .clk_i    (clk_i),
      .rd_en_i  (info_rd_en),
      .rd_addr_i(info_rd_addr),
      .rd_data_o(info_rd_data),
      .wr_en_i  (pinfo_wr_valid_i),
      .wr_addr_i(pinfo_wr_head_i),
      .wr_data_i(pinfo_wr_i)
  );

  gk_ram_1r1w #(
      .DEPTH(NUM_CELLS),
      .WIDTH(LINK_W)
  ) u_link_ram (
      .clk_i    (clk_i),
      .rd_en_i  (link_rd_en),
      .rd_addr_i(link_rd_addr),
      .rd_data_o(link_rd_data),
      .wr_en_i  (update_link_we_q),
      .wr_addr_i(update_link_addr_q),
      .wr_data_i(update_link_q)
  );

  // Assertion terms
  assign enq_held = enq_valid_i && !enq_ready_o;
  assign deq_held = deq_req_valid_i && !deq_req_ready_o;
  assign late_source = write_valid_q && (write_op_q == OP_DEQ) && (write_flow_q == update_flow_q);
  assign update_deficit_low = $signed(update_row.deficit) <= 0;

  // Assertions
  `GK_ASSERT_STATIC(flows_pow2_check, NUM_FLOWS == (1 << FLOW_W))
  `GK_ASSERT_STATIC(list_width_check, $bits(gk_queue_t) == LIST_W)

  `GK_ASSERT_KNOWN(enq_ready_known, enq_ready_o)
  `GK_ASSERT_KNOWN(deq_ready_known, deq_req_ready_o)
  `GK_ASSERT_KNOWN(rsp_valid_known, deq_rsp_valid_o)
  `GK_ASSERT_KNOWN(note_valid_known, enq_note_valid_o)
  `GK_ASSERT_NEVER(slot_overlap, enq_ready_o && deq_req_ready_o)
  `GK_ASSERT_NEVER(info_port_overlap, enq_fire && link_rd_en)
  `GK_ASSERT_NEVER(info_rd_wr_collide,
                   info_rd_en && pinfo_wr_valid_i && (info_rd_addr == pinfo_wr_head_i))
  `GK_ASSERT(enq_payload_stable, enq_held |=> enq_valid_i && $stable(enq_head_i))
  `GK_ASSERT(deq_payload_stable, deq_held |=> deq_req_valid_i && $stable(deq_req_i))
  // Check the latencies only after the sweep. $past keeps its history across a reset, so a reset
  // shorter than the latency would otherwise compare against a transfer the reset cancelled.
  `GK_ASSERT(rsp_per_request, init_done_q |-> (deq_rsp_valid_o == $past(deq_fire, RSP_LATENCY)))
  `GK_ASSERT(note_per_enqueue, init_done_q |-> (enq_note_valid_o == $past(enq_fire, NOTE_LATENCY)))
  `GK_ASSERT_NEVER(deq_empty_list, lookup_deq && !lookup_nonempty)
  `GK_ASSERT_NEVER(deq_empty_flow, row_deq && !row_fwd.nonempty)
  `GK_ASSERT_NEVER(deq_flow_unbound, row_deq && (row_fwd.bound != row_list_q))
  `GK_ASSERT_NEVER(deq_not_list_head,
                   update_deq && (!list_cur.nonempty || (list_cur.head != update_flow_q)))
  `GK_ASSERT_NEVER(late_fields_missing, update_valid_q && update_late_q && !late_source)
  `GK_ASSERT_NEVER(deficit_not_positive, update_deq && !update_empty_q && update_deficit_low)
  `GK_ASSUME(quantum_legal, (enq_fire || deq_fire) |-> (quantum >= QUANTUM_W'(MIN_QUANTUM)))

  `GK_COVER(enq_behind_deq_same_flow, row_enq && update_valid_q && (update_flow_q == row_flow_q))
  `GK_COVER(refill_behind_empty, row_enq && row_late && row_join)
  `GK_COVER(late_fields_merged, update_valid_q && update_late_q)
  `GK_COVER(deq_behind_enq_same_flow, row_deq && update_valid_q && (update_flow_q == row_flow_q))
  `GK_COVER(deq_behind_deq_same_list, lookup_deq && list_we && (update_list_q == lookup_list_q))
  `GK_COVER(next_forward_previous,
            row_valid_q && next_last_we_q && (next_last_addr_q == row_flow_q))
  `GK_COVER(link_forward_previous,
            update_deq && link_last_we_q && (link_last_addr_q == update_row_q.head))

`ifndef SYNTHESIS
  // Track queued handles
  logic [NUM_CELLS-1:0] queued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      if (enq_fire) begin
        queued_q[enq_head_i] <= 1'b1;
      end
      if (deq_rsp_valid_o) begin
        queued_q[deq_rsp_o.head] <= 1'b0;
      end
    end
  end

  `GK_ASSERT_NEVER(enq_handle_queued, enq_fire && queued_q[enq_head_i])
  `GK_ASSERT_NEVER(rsp_handle_not_queued, deq_rsp_valid_o && !queued_q[deq_rsp_o.head])
  `GK_ASSERT_NEVER(pinfo_of_queued, pinfo_wr_valid_i && queued_q[pinfo_wr_head_i])
`endif

endmodule
