// Buffer, reorder and queue proof harness
module gk_cells_formal
  import gk_pkg::*;
  import gk_reorder_pkg::*;
  import gk_qmgr_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  pop_i,
    input logic                                  finish_i,
    input logic                                  drop_i,
    input gk_desc_t                              desc_fields_i,
    input logic [TICK_W-1:0]                     now_tick_i,
    input logic                                  timer_due_valid_i,
    input logic [CTX_W-1:0]                      timer_due_ctx_i,
    input logic                                  deq_i,
    input gk_queue_t                             deq_list_i
);

  `include "gk_assert.svh"

  gk_global_cfg_t global_cfg;

  // Buffer manager ports
  logic                  bufmgr_init_done;
  logic                  wr_slot;
  logic [CELL_CNT_W-1:0] free_cells;
  logic                  alloc_valid;
  logic [    CELL_W-1:0] alloc_cell;
  logic                  alloc_pop;
  logic                  link_wr_valid;
  logic [    CELL_W-1:0] link_wr_cell;
  logic [    CELL_W-1:0] link_wr_next;
  // Row data and link reads play no part in the cell counts
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ROW_DATA_W-1:0] buf_rd_data;
  logic [    CELL_W-1:0] link_rd_next;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  ing_splice_valid;
  logic                  ing_splice_ready;
  gk_chain_t             ing_splice;
  logic                  ro_splice_valid;
  logic                  ro_splice_ready;
  gk_chain_t             ro_splice;
  logic                  eg_splice_valid;
  logic                  eg_splice_ready;
  gk_chain_t             eg_splice;

  // Reorder engine ports
  logic                  reorder_init_done;
  logic                  desc_valid;
  gk_desc_t              desc;
  logic                  desc_afull;
  logic                  enq_valid;
  logic                  enq_ready;
  logic [    CELL_W-1:0] enq_head;
  // Admission releases, drop events and timer requests leave the harness unchecked
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  rel_valid;
  gk_occ_t               rel;
  logic                  drop_valid;
  gk_drop_t              drop;
  logic                  timeout_skip;
  logic                  timer_insert_valid;
  logic [     CTX_W-1:0] timer_insert_ctx;
  logic [  BUCKET_W-1:0] timer_insert_bucket;
  logic                  timer_due_pop;
  /* verilator lint_on UNUSEDSIGNAL */

  // Queue manager ports
  logic                  qmgr_init_done;
  logic                  pinfo_wr_valid;
  gk_pinfo_t             pinfo_wr;
  logic                  enq_note_valid;
  gk_queue_t             enq_note;
  logic                  deq_req_valid;
  logic                  deq_req_ready;
  gk_queue_t             deq_req;
  logic                  deq_rsp_valid;
  gk_pkt_t               deq_rsp;

  logic                  all_init_done;
  // The proof starts from this value to hold reset in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic                  first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  // Drive the flow quantum, the only setting the queue manager reads
  always_comb begin
    global_cfg = '0;
    global_cfg.flow_quantum = QUANTUM_W'(MIN_QUANTUM);
  end

  gk_bufmgr u_bufmgr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (bufmgr_init_done),
      .wr_slot_o         (wr_slot),
      .free_cells_o      (free_cells),
      .alloc_valid_o     (alloc_valid),
      .alloc_cell_o      (alloc_cell),
      .alloc_pop_i       (alloc_pop),
      .link_wr_valid_i   (link_wr_valid),
      .link_wr_cell_i    (link_wr_cell),
      .link_wr_next_i    (link_wr_next),
      .buf_wr_valid_i    (1'b0),
      .buf_wr_row_i      ('0),
      .buf_wr_data_i     ('0),
      .buf_rd_valid_i    (1'b0),
      .buf_rd_row_i      ('0),
      .buf_rd_data_o     (buf_rd_data),
      .link_rd_valid_i   (1'b0),
      .link_rd_cell_i    ('0),
      .link_rd_next_o    (link_rd_next),
      .ing_splice_valid_i(ing_splice_valid),
      .ing_splice_ready_o(ing_splice_ready),
      .ing_splice_i      (ing_splice),
      .ro_splice_valid_i (ro_splice_valid),
      .ro_splice_ready_o (ro_splice_ready),
      .ro_splice_i       (ro_splice),
      .eg_splice_valid_i (eg_splice_valid),
      .eg_splice_ready_o (eg_splice_ready),
      .eg_splice_i       (eg_splice)
  );

  gk_reorder u_reorder (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_o          (reorder_init_done),
      .desc_valid_i         (desc_valid),
      .desc_i               (desc),
      .desc_afull_o         (desc_afull),
      .enq_valid_o          (enq_valid),
      .enq_ready_i          (enq_ready),
      .enq_head_o           (enq_head),
      .splice_valid_o       (ro_splice_valid),
      .splice_ready_i       (ro_splice_ready),
      .splice_o             (ro_splice),
      .rel_valid_o          (rel_valid),
      .rel_o                (rel),
      .drop_valid_o         (drop_valid),
      .drop_o               (drop),
      .timeout_skip_o       (timeout_skip),
      .now_tick_i           (now_tick_i),
      .timer_insert_valid_o (timer_insert_valid),
      .timer_insert_ctx_o   (timer_insert_ctx),
      .timer_insert_bucket_o(timer_insert_bucket),
      .timer_due_valid_i    (timer_due_valid_i),
      .timer_due_ctx_i      (timer_due_ctx_i),
      .timer_due_pop_o      (timer_due_pop)
  );

  gk_qmgr u_qmgr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (qmgr_init_done),
      .global_cfg_i    (global_cfg),
      .pinfo_wr_valid_i(pinfo_wr_valid),
      .pinfo_wr_head_i (desc.head),
      .pinfo_wr_i      (pinfo_wr),
      .enq_valid_i     (enq_valid),
      .enq_ready_o     (enq_ready),
      .enq_head_i      (enq_head),
      .enq_note_valid_o(enq_note_valid),
      .enq_note_o      (enq_note),
      .deq_req_valid_i (deq_req_valid),
      .deq_req_ready_o (deq_req_ready),
      .deq_req_i       (deq_req),
      .deq_rsp_valid_o (deq_rsp_valid),
      .deq_rsp_o       (deq_rsp)
  );

  gk_cells_props u_props (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (bufmgr_init_done),
      .free_cells_i (free_cells),
      .alloc_pop_i  (alloc_pop),
      .desc_valid_i (desc_valid),
      .desc_i       (desc),
      .ing_splice_i (ing_splice_valid && ing_splice_ready),
      .ing_chain_i  (ing_splice),
      .ro_enq_i     (enq_valid && enq_ready),
      .ro_enq_head_i(enq_head),
      .ro_splice_i  (ro_splice_valid && ro_splice_ready),
      .ro_chain_i   (ro_splice),
      .eg_splice_i  (eg_splice_valid && eg_splice_ready),
      .eg_chain_i   (eg_splice),
      .held_count_i (u_reorder.held_count_q)
  );

  assign all_init_done = bufmgr_init_done && reorder_init_done && qmgr_init_done;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Ingress: pop cells into one chain, link each behind the tail, then send the packet to the
  // reorder engine and the queue manager, or return the chain as a LENGTH drop does. A packet
  // may end with the cell popped in the same cycle.
  gk_chain_t build_q;
  gk_chain_t build;
  logic      returning_q;
  logic      finish;

  assign alloc_pop = pop_i && alloc_valid && all_init_done && !returning_q;
  assign link_wr_valid = alloc_pop && (build_q.ncells != '0);
  assign link_wr_cell = build_q.tail;
  assign link_wr_next = alloc_cell;

  always_comb begin
    build = build_q;
    if (alloc_pop) begin
      build.head   = (build_q.ncells == '0) ? alloc_cell : build_q.head;
      build.tail   = alloc_cell;
      build.ncells = build_q.ncells + 1'b1;
    end
  end

  assign finish = finish_i && !returning_q && (build.ncells != '0);
  assign desc_valid = finish && !drop_i && !desc_afull;
  assign ing_splice_valid = returning_q;
  assign ing_splice = build_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      build_q     <= '0;
      returning_q <= 1'b0;
    end else if (desc_valid || (ing_splice_valid && ing_splice_ready)) begin
      build_q     <= '0;
      returning_q <= 1'b0;
    end else begin
      build_q     <= build;
      returning_q <= returning_q || (finish && drop_i);
    end
  end

  always_comb begin
    desc = desc_fields_i;
    desc.head = build.head;
    desc.tail = build.tail;
    desc.ncells = build.ncells;
    pinfo_wr = '{
        len: desc_fields_i.len,
        flow: desc_fields_i.flow,
        slice: desc_fields_i.slice,
        cls: desc_fields_i.cls,
        tail: build.tail,
        ncells: build.ncells
    };
  end

  assign pinfo_wr_valid = desc_valid;

  // Keep packet fields legal
  always_comb begin
    if (rst_ni && desc_valid) begin
      assume (int'(desc_fields_i.ctx) < NUM_CONTEXTS);
      assume (int'(desc_fields_i.slice) < NUM_SLICES);
      assume (desc_fields_i.len != '0);
      assume (int'(desc_fields_i.len) <= MAX_PKT_BYTES);
    end
    if (rst_ni && timer_due_valid_i) begin
      assume (int'(timer_due_ctx_i) < NUM_CONTEXTS);
    end
  end

  // Egress: dequeue one packet at a time from a list with packets, and return its chain
  logic [NUM_LISTS-1:0][PKT_CELLS_W-1:0] list_count_q;
  logic      deq_wait_q;
  logic      returned_q;
  gk_chain_t eg_chain_q;
  logic      deq_fire;

  assign deq_fire = deq_req_valid && deq_req_ready;
  assign deq_req_valid = deq_wait_q;
  assign eg_splice_valid = returned_q;
  assign eg_splice = eg_chain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      list_count_q <= '0;
    end else begin
      for (int l = 0; l < NUM_LISTS; l++) begin
        list_count_q[l] <= list_count_q[l]
            + PKT_CELLS_W'(enq_note_valid && (LIST_W'(enq_note) == LIST_W'(l)))
            - PKT_CELLS_W'(deq_fire && (LIST_W'(deq_req) == LIST_W'(l)));
      end
    end
  end

  logic busy_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      deq_wait_q <= 1'b0;
      deq_req    <= '0;
      busy_q     <= 1'b0;
      returned_q <= 1'b0;
      eg_chain_q <= '0;
    end else begin
      if (!busy_q && deq_i && (list_count_q[LIST_W'(deq_list_i)] != '0)) begin
        deq_wait_q <= 1'b1;
        deq_req    <= deq_list_i;
        busy_q     <= 1'b1;
      end else if (deq_fire) begin
        deq_wait_q <= 1'b0;
      end
      if (deq_rsp_valid) begin
        returned_q <= 1'b1;
        eg_chain_q <= '{head: deq_rsp.head, tail: deq_rsp.info.tail, ncells: deq_rsp.info.ncells};
      end else if (eg_splice_valid && eg_splice_ready) begin
        returned_q <= 1'b0;
        busy_q     <= 1'b0;
      end
    end
  end

  // Check the RAMs never read and write one word at once, because the proof reads the RAM model
  // built for synthesis, which returns the old word there while the macro returns unknown data
  `GK_ASSERT_NEVER(RowReadMeetsWrite,
                   u_reorder.u_rows.rd_en_i && u_reorder.u_rows.wr_en_i
                   && (u_reorder.u_rows.rd_addr_i == u_reorder.u_rows.wr_addr_i))

  // Reach a full buffer, a sequence wrap, a window advance and a packet entering the queues
  FullBuffer :
  cover property (@(posedge clk_i) rst_ni && bufmgr_init_done && (free_cells == '0));
  SequenceWrap :
  cover property (@(posedge clk_i) rst_ni && u_reorder.decide_write_q
      && u_reorder.decide_old_synced_q && u_reorder.decide_row_q.synced
      && (u_reorder.decide_row_q.expected < u_reorder.decide_old_expected_q));
  WindowAdvance :
  cover property (@(posedge clk_i) rst_ni && u_reorder.decide_op_q.valid
      && ((u_reorder.decide_act_q == ACT_JUMP_RELEASE) || (u_reorder.decide_act_q == ACT_JUMP_HOLD)
          || (u_reorder.decide_act_q == ACT_JUMP_CAP)) && (u_reorder.decide_released_q != '0));
  EnteredQueue :
  cover property (@(posedge clk_i) rst_ni && enq_valid && enq_ready);
  DropReturned :
  cover property (@(posedge clk_i) rst_ni && ro_splice_valid && ro_splice_ready);

endmodule
