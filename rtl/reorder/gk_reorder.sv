// Reorder engine
module gk_reorder
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    output logic                     init_done_o,
    input  logic                     desc_valid_i,
    input  gk_desc_t                 desc_i,
    output logic                     desc_afull_o,
    output logic                     enq_valid_o,
    input  logic                     enq_ready_i,
    output logic      [  CELL_W-1:0] enq_head_o,
    output logic                     splice_valid_o,
    input  logic                     splice_ready_i,
    output gk_chain_t                splice_o,
    output logic                     rel_valid_o,
    output gk_occ_t                  rel_o,
    output logic                     drop_valid_o,
    output gk_drop_t                 drop_o,
    output logic                     timeout_skip_o,
    input  logic      [  TICK_W-1:0] now_tick_i,
    output logic                     timer_insert_valid_o,
    output logic      [   CTX_W-1:0] timer_insert_ctx_o,
    output logic      [BUCKET_W-1:0] timer_insert_bucket_o,
    input  logic                     timer_due_valid_i,
    input  logic      [   CTX_W-1:0] timer_due_ctx_i,
    output logic                     timer_due_pop_o
);

  `include "gk_assert.svh"

  localparam int unsigned IN_DEPTH = 24;
  localparam int unsigned IN_CNT_W = $clog2(IN_DEPTH + 1);
  localparam int unsigned IN_PTR_W = $clog2(IN_DEPTH);
  localparam int unsigned INGRESS_SLACK = 14;
  localparam int unsigned GUARD = 3;
  localparam int unsigned DROP_DEPTH = 64;
  localparam int unsigned DROP_PTR_W = $clog2(DROP_DEPTH);
  localparam int unsigned SPLICE_DEPTH = 64;
  localparam int unsigned SPLICE_PTR_W = $clog2(SPLICE_DEPTH);
  localparam int unsigned PIPE_OPS = 2;
  // Fixed drop latency, above the worst input-FIFO wait plus the pipeline
  localparam int unsigned DROP_LAT = 80;
  localparam int unsigned SWEEP_W = (NUM_CONTEXTS > 1) ? $clog2(NUM_CONTEXTS) : 1;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    gk_desc_t           desc;
  } in_entry_t;

  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    gk_occ_t            occ;
    gk_drop_e           reason;
  } drop_entry_t;

  // Cycle stamp
  logic [STAMP_W-1:0] now_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + STAMP_W'(1);
    end
  end

  // Init sweep of the context rows
  logic init_done_q;
  logic [SWEEP_W-1:0] sweep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_q <= '0;
    end else if (!init_done_q) begin
      sweep_q <= sweep_q + SWEEP_W'(1);
      if (sweep_q == SWEEP_W'(NUM_CONTEXTS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Input FIFO
  in_entry_t in_mem_q[IN_DEPTH];
  logic [IN_PTR_W-1:0] in_wr_q;
  logic [IN_PTR_W-1:0] in_rd_q;
  logic [IN_CNT_W-1:0] in_count_q;
  logic in_pop;
  in_entry_t in_head;

  assign in_head = in_mem_q[in_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_wr_q <= '0;
      in_rd_q <= '0;
      in_count_q <= '0;
      for (int i = 0; i < IN_DEPTH; i++) begin
        in_mem_q[i] <= '0;
      end
    end else begin
      if (desc_valid_i) begin
        in_mem_q[in_wr_q] <= '{stamp: now_q, desc: desc_i};
        in_wr_q <= (in_wr_q == IN_PTR_W'(IN_DEPTH - 1)) ? '0 : in_wr_q + IN_PTR_W'(1);
      end
      if (in_pop) begin
        in_rd_q <= (in_rd_q == IN_PTR_W'(IN_DEPTH - 1)) ? '0 : in_rd_q + IN_PTR_W'(1);
      end
      in_count_q <= in_count_q + IN_CNT_W'(desc_valid_i) - IN_CNT_W'(in_pop);
    end
  end

  // Issue: one op every second cycle, arrivals first
  logic phase_q;
  logic [1:0] skipped_q;
  logic slot_free;
  logic due_valid;
  logic [CTX_W-1:0] due_ctx;
  logic take_timer;
  gk_ro_op_t issue_op;

  assign slot_free = init_done_q && !phase_q;
  assign take_timer = slot_free && due_valid && ((in_count_q == '0) || (skipped_q >= 2'(GUARD)));
  assign in_pop = slot_free && (in_count_q != '0) && !take_timer;

  always_comb begin
    issue_op = '0;
    if (in_pop) begin
      issue_op.valid = 1'b1;
      issue_op.touch = in_head.desc.reorder_en;
      issue_op.slice_en = in_head.desc.ro_cfg.reorder_enable;
      issue_op.stamp = in_head.stamp;
      issue_op.desc = in_head.desc;
    end else if (take_timer) begin
      issue_op.valid = 1'b1;
      issue_op.timer = 1'b1;
      issue_op.touch = 1'b1;
      issue_op.desc.ctx = due_ctx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q   <= 1'b0;
      skipped_q <= '0;
    end else begin
      phase_q <= init_done_q ? !phase_q : 1'b0;
      if (take_timer) begin
        skipped_q <= '0;
      end else if (in_pop && due_valid && (skipped_q < 2'(GUARD))) begin
        skipped_q <= skipped_q + 2'd1;
      end
    end
  end

  // Context row RAM
  logic row_wr_en;
  logic [CTX_W-1:0] row_wr_addr;
  gk_ctx_row_t row_wr_data;
  gk_ctx_row_t row_rd_data;

  logic row_rd_en;
  logic [CTX_W-1:0] row_rd_addr;

  gk_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(CTX_ROW_W)
  ) u_rows (
      .clk_i    (clk_i),
      .rd_en_i  (row_rd_en),
      .rd_addr_i(row_rd_addr),
      .rd_data_o(row_rd_data),
      .wr_en_i  (row_wr_en),
      .wr_addr_i(row_wr_addr),
      .wr_data_i(row_wr_data)
  );

  // Read stage
  gk_ro_op_t read_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_op_q <= '0;
    end else begin
      read_op_q <= issue_op;
    end
  end

  // Scan stage, with the row of the op one slot ahead forwarded
  gk_ro_op_t scan_op_q;
  gk_ctx_row_t scan_row;
  gk_ro_scan_t scan_q;
  gk_ctx_row_t read_row;
  gk_ro_scan_t scan;
  logic forward_held_q;

  /* verilator lint_off UNUSEDSIGNAL */
  // The slice-enable bit is used before this stage
  gk_ro_op_t decide_op_q;
  /* verilator lint_on UNUSEDSIGNAL */
  gk_ctx_row_t decide_row_q;
  logic decide_write_q;

  // Compare the contexts a cycle ahead, so the wide row mux has a registered select
  logic forward_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_q <= 1'b0;
    end else begin
      forward_q <= scan_op_q.valid && scan_op_q.touch && (scan_op_q.desc.ctx == issue_op.desc.ctx);
    end
  end

  // Read the row again in the scan cycle, which has no issue, so that the RAM output and the
  // forwarded row both still hold it in the decision cycle and the decision stage needs no copy
  // of its own. The read is skipped when the row is forwarded, as the write of that row would
  // meet it.
  assign row_rd_en = (issue_op.valid && issue_op.touch) ||
                     (read_op_q.valid && read_op_q.touch && !forward_q);
  assign row_rd_addr = read_op_q.valid ? read_op_q.desc.ctx : issue_op.desc.ctx;

  // The second read takes the port only in the cycle after an issue, which never issues
  `GK_ASSERT_NEVER(reread_meets_issue, read_op_q.valid && issue_op.valid)

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      forward_held_q <= 1'b0;
    end else begin
      forward_held_q <= forward_q;
    end
  end

  // Forward in the scan cycle and again in the decision cycle, which never overlap
  assign read_row = (forward_q || forward_held_q) ? decide_row_q : row_rd_data;
  assign scan_row = read_row;

  gk_reorder_scan u_scan (
      .row_i (read_row),
      .op_i  (read_op_q),
      .scan_o(scan)
  );

  // Held cells the op will see, with the pending update of the op in the write stage forwarded
  logic [NUM_SLICES-1:0][CELL_CNT_W-1:0] held_count_q;
  logic [CELL_CNT_W-1:0] held_next;
  logic [SLICE_W-1:0] decide_slice_q;
  logic held_forward;
  logic [CELL_CNT_W-1:0] held_seen;
  logic [CELL_CNT_W:0] scan_held_need_q;

  assign held_forward = decide_op_q.valid && decide_op_q.touch &&
                        (decide_slice_q == read_op_q.desc.slice);
  assign held_seen = held_forward ? held_next : held_count_q[read_op_q.desc.slice];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_op_q <= '0;
      scan_q <= '0;
      scan_held_need_q <= '0;
    end else begin
      scan_op_q <= read_op_q;
      if (read_op_q.valid) begin
        scan_q <= scan;
        scan_held_need_q <= {1'b0, held_seen} + (CELL_CNT_W + 1)'(read_op_q.desc.ncells);
      end
    end
  end

  // Decide stage
  logic [TICK_W-1:0] now_tick;
  gk_ro_act_e act;
  gk_ctx_row_t next_row;
  logic next_write;
  gk_ro_job_t job;
  logic [WINDOW-1:0] released_held;
  /* verilator lint_off UNUSEDSIGNAL */
  // The released cells are added up from the released map instead
  logic [POS_W-1:0] released_span;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [SLICE_W-1:0] count_slice;
  logic [PKT_CELLS_W-1:0] count_add;
  logic insert_valid;
  logic [BUCKET_W-1:0] insert_bucket;
  logic skip;
  logic [TIMEOUT_W-1:0] timeout_ticks;

  // Take the timeout of the arming packet, or the one the context keeps for a timer event
  assign timeout_ticks = scan_op_q.timer ? scan_row.timeout_ticks :
                         scan_op_q.desc.ro_cfg.timeout_ticks;

  gk_reorder_decide u_decide (
      .row_i          (scan_row),
      .op_i           (scan_op_q),
      .scan_i         (scan_q),
      .held_need_i    (scan_held_need_q),
      .held_cap_i     (scan_op_q.desc.ro_cfg.held_cap),
      .now_tick_i     (now_tick),
      .timeout_ticks_i(timeout_ticks),
      .act_o          (act),
      .row_o          (next_row),
      .row_write_o    (next_write),
      .job_o          (job),
      .released_held_o(released_held),
      .released_span_o(released_span),
      .count_slice_o  (count_slice),
      .count_add_o    (count_add),
      .insert_valid_o (insert_valid),
      .insert_bucket_o(insert_bucket),
      .timeout_skip_o (skip)
  );

  gk_ro_act_e decide_act_q;
  gk_ro_job_t decide_job_q;
  logic [WINDOW-1:0] decide_released_q;
  logic [WINDOW-1:0] decide_old_held_q;
  logic [SEQ_W-1:0] decide_old_expected_q;
  logic decide_old_synced_q;
  logic [PKT_CELLS_W-1:0] decide_displaced_q;
  logic [PKT_CELLS_W-1:0] decide_add_q;
  logic decide_insert_q;
  logic [BUCKET_W-1:0] decide_bucket_q;
  logic decide_skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide_op_q <= '0;
      decide_row_q <= '0;
      decide_write_q <= 1'b0;
      decide_act_q <= ACT_PASS;
      decide_job_q <= '0;
      decide_released_q <= '0;
      decide_old_held_q <= '0;
      decide_old_expected_q <= '0;
      decide_old_synced_q <= 1'b0;
      decide_displaced_q <= '0;
      decide_slice_q <= '0;
      decide_add_q <= '0;
      decide_insert_q <= 1'b0;
      decide_bucket_q <= '0;
      decide_skip_q <= 1'b0;
    end else begin
      decide_op_q <= scan_op_q;
      decide_write_q <= scan_op_q.valid && scan_op_q.touch && next_write;
      decide_job_q <= '0;
      decide_insert_q <= 1'b0;
      decide_skip_q <= 1'b0;
      decide_add_q <= '0;
      decide_released_q <= '0;
      if (scan_op_q.valid) begin
        decide_row_q <= next_row;
        decide_act_q <= act;
        decide_job_q <= job;
        decide_released_q <= released_held;
        decide_old_held_q <= scan_row.held;
        decide_old_expected_q <= scan_row.expected;
        decide_old_synced_q <= scan_row.synced;
        decide_displaced_q <= scan_row.cells[scan_op_q.desc.seq[WIN_W-1:0]];
        decide_slice_q <= count_slice;
        decide_add_q <= count_add;
        decide_insert_q <= insert_valid;
        decide_bucket_q <= insert_bucket;
        decide_skip_q <= skip;
      end
    end
  end

  // Row write, the sweep writes zero rows first
  assign row_wr_en   = !init_done_q || decide_write_q;
  assign row_wr_addr = init_done_q ? decide_op_q.desc.ctx : CTX_W'(sweep_q);
  assign row_wr_data = init_done_q ? decide_row_q : '0;

  // Held-cell counters fall by the cells released from holds. A hold can take the slot of a
  // packet it releases, so that slot's cells come from the copy taken before the write.
  logic [HELD_SUM_W-1:0] released_cells;
  gk_cell_sums_t released_slot_cells;

  always_comb begin
    for (int s = 0; s < WINDOW; s++) begin
      released_slot_cells[s] = '0;
      if (decide_released_q[s]) begin
        released_slot_cells[s] = (WIN_W'(s) == decide_op_q.desc.seq[WIN_W-1:0]) ?
                                 HELD_SUM_W'(decide_displaced_q) :
                                 HELD_SUM_W'(decide_row_q.cells[s]);
      end
    end
  end

  assign released_cells = sum_tree(released_slot_cells);
  assign held_next = held_count_q[decide_slice_q] + CELL_CNT_W'(decide_add_q) -
                     CELL_CNT_W'(released_cells);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_count_q <= '0;
    end else if (decide_op_q.valid && decide_op_q.touch) begin
      held_count_q[decide_slice_q] <= held_next;
    end
  end

  // Release queue
  logic [CELL_CNT_W-1:0] relq_used;

  gk_reorder_relq u_relq (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (decide_job_q),
      .enq_valid_o(enq_valid_o),
      .enq_ready_i(enq_ready_i),
      .enq_head_o (enq_head_o),
      .used_o     (relq_used)
  );

  // Hole timer, placed beside this unit
  assign now_tick              = now_tick_i;
  assign due_valid             = timer_due_valid_i;
  assign due_ctx               = timer_due_ctx_i;
  assign timer_due_pop_o       = take_timer;
  assign timer_insert_valid_o  = decide_insert_q;
  assign timer_insert_ctx_o    = decide_op_q.desc.ctx;
  assign timer_insert_bucket_o = decide_bucket_q;

  assign timeout_skip_o        = decide_skip_q;

  // Drops: a splice as soon as possible, the release and the event at a fixed time
  logic drop_push;
  drop_entry_t drop_mem_q[DROP_DEPTH];
  logic [DROP_PTR_W-1:0] drop_wr_q;
  logic [DROP_PTR_W-1:0] drop_rd_q;
  logic [DROP_PTR_W:0] drop_count_q;
  logic drop_pop;
  drop_entry_t drop_head;
  gk_drop_e drop_reason;

  assign drop_push = decide_op_q.valid &&
                     ((decide_act_q == ACT_DUPLICATE) || (decide_act_q == ACT_LATE));
  assign drop_reason = (decide_act_q == ACT_LATE) ? DROP_LATE : DROP_DUPLICATE;
  assign drop_head = drop_mem_q[drop_rd_q];
  assign drop_pop = (drop_count_q != '0) &&
                    (STAMP_W'(now_q - drop_head.stamp) == STAMP_W'(DROP_LAT - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_wr_q <= '0;
      drop_rd_q <= '0;
      drop_count_q <= '0;
      for (int i = 0; i < DROP_DEPTH; i++) begin
        drop_mem_q[i] <= '0;
      end
      rel_valid_o <= 1'b0;
      rel_o <= '0;
      drop_valid_o <= 1'b0;
      drop_o <= '0;
    end else begin
      if (drop_push) begin
        drop_mem_q[drop_wr_q] <= '{
            stamp: decide_op_q.stamp,
            occ: '{
                flow : decide_op_q.desc.flow,
                slice: decide_op_q.desc.slice,
                ncells: decide_op_q.desc.ncells
            },
            reason: drop_reason
        };
        drop_wr_q <= drop_wr_q + DROP_PTR_W'(1);
      end
      if (drop_pop) begin
        drop_rd_q <= drop_rd_q + DROP_PTR_W'(1);
      end
      drop_count_q <= drop_count_q + (DROP_PTR_W + 1)'(drop_push) - (DROP_PTR_W + 1)'(drop_pop);
      rel_valid_o  <= drop_pop;
      drop_valid_o <= drop_pop;
      if (drop_pop) begin
        rel_o  <= drop_head.occ;
        drop_o <= '{slice: drop_head.occ.slice, reason: drop_head.reason};
      end
    end
  end

  // Splice FIFO
  gk_chain_t splice_mem_q[SPLICE_DEPTH];
  logic [SPLICE_PTR_W-1:0] splice_wr_q;
  logic [SPLICE_PTR_W-1:0] splice_rd_q;
  logic [SPLICE_PTR_W:0] splice_count_q;
  logic splice_pop;

  assign splice_valid_o = splice_count_q != '0;
  assign splice_o = splice_mem_q[splice_rd_q];
  assign splice_pop = splice_valid_o && splice_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      splice_wr_q <= '0;
      splice_rd_q <= '0;
      splice_count_q <= '0;
      for (int i = 0; i < SPLICE_DEPTH; i++) begin
        splice_mem_q[i] <= '0;
      end
    end else begin
      if (drop_push) begin
        splice_mem_q[splice_wr_q] <= '{
            head: decide_op_q.desc.head,
            tail: decide_op_q.desc.tail,
            ncells: decide_op_q.desc.ncells
        };
        splice_wr_q <= splice_wr_q + SPLICE_PTR_W'(1);
      end
      if (splice_pop) begin
        splice_rd_q <= splice_rd_q + SPLICE_PTR_W'(1);
      end
      splice_count_q <= splice_count_q + (SPLICE_PTR_W + 1)'(drop_push) -
                        (SPLICE_PTR_W + 1)'(splice_pop);
    end
  end

  // Leave room for the descriptors the ingress sends after seeing afull
  assign desc_afull_o = (in_count_q >= IN_CNT_W'(IN_DEPTH - INGRESS_SLACK)) ||
                        ((32'(splice_count_q) + 32'(in_count_q) + PIPE_OPS + INGRESS_SLACK) >=
                         SPLICE_DEPTH);

  // Invariants
  logic [SEQ_W-1:0] e_advance;

  assign e_advance = decide_row_q.expected - decide_old_expected_q;

  `GK_ASSERT_NEVER(desc_before_init, desc_valid_i && !init_done_q)
  `GK_ASSERT_NEVER(in_fifo_overflow, desc_valid_i && !in_pop && (in_count_q == IN_CNT_W'(IN_DEPTH)))
  `GK_ASSERT_NEVER(drop_fifo_overflow,
                   drop_push && !drop_pop && (drop_count_q == (DROP_PTR_W + 1)'(DROP_DEPTH)))
  `GK_ASSERT_NEVER(
      splice_fifo_overflow,
      drop_push && !splice_pop && (splice_count_q == (SPLICE_PTR_W + 1)'(SPLICE_DEPTH)))
  `GK_ASSERT(drop_in_time,
             drop_push |-> (STAMP_W'(now_q - decide_op_q.stamp) < STAMP_W'(DROP_LAT - 2)))
  `GK_ASSERT(splice_stable, splice_valid_o && !splice_ready_i |=> splice_valid_o && $stable
                            (splice_o))
  `GK_ASSERT(
      slot_e_never_held,
      decide_write_q && decide_row_q.synced |-> !decide_row_q.held[decide_row_q.expected[WIN_W-1:0]])
  `GK_ASSERT(release_only_held, (decide_released_q & ~decide_old_held_q) == '0)
  `GK_ASSERT(
      release_serial,
      decide_write_q && decide_old_synced_q && decide_row_q.synced |-> (e_advance <= SEQ_W'(1 << (SEQ_W - 1))))
  `GK_ASSERT(unsynced_holds_nothing,
             decide_write_q && !decide_row_q.synced |-> decide_row_q.held == '0)
  `GK_ASSERT(
      held_count_no_wrap,
      decide_op_q.valid && decide_op_q.touch |-> ({1'b0, held_count_q[decide_slice_q]} + (CELL_CNT_W + 1)'(decide_add_q)) >= (CELL_CNT_W + 1)'(released_cells))
  `GK_ASSERT(
      held_need_forwarded,
      scan_op_q.valid && scan_op_q.touch |-> scan_held_need_q == ({1'b0, held_count_q[scan_op_q.desc.slice]} + (CELL_CNT_W + 1)'(scan_op_q.desc.ncells)))
  `GK_ASSERT(
      forward_matches,
      forward_q == (decide_op_q.valid && decide_op_q.touch && (decide_op_q.desc.ctx == read_op_q.desc.ctx)))
  // gk_rtimer takes an insert into the running tick's bucket in the first cycle of a tick as due
  // at once. That holds only if every insert lands one cycle after the tick it was computed from,
  // so its deadline is 1 to 64 ticks after the tick of the cycle before it.
  `GK_ASSERT(timer_insert_next_cycle,
             timer_insert_valid_o |->
                 (timer_insert_bucket_o == decide_row_q.deadline[BUCKET_W-1:0]) &&
                 (TICK_W'(decide_row_q.deadline - $past(now_tick_i) - TICK_W'(1)) <
                  TICK_W'(NUM_BUCKETS)))
  `GK_ASSERT(timer_insert_deadline,
             timer_insert_valid_o && (decide_row_q.deadline != $past(scan_row.deadline)) |->
                 decide_row_q.deadline == $past(now_tick_i + TICK_W'(timeout_ticks) + TICK_W'(1)))
  `GK_ASSERT_KNOWN(enq_known, enq_valid_o)
  `GK_ASSERT_KNOWN(rel_known, rel_valid_o)

`ifndef SYNTHESIS
  // Add up the released cells one slot at a time to check the prefix sums
  logic [PKT_CELLS_W-1:0] decide_old_cells_q;
  logic [HELD_SUM_W-1:0] released_reference;
  logic hold_slot_reused;

  assign hold_slot_reused = (decide_act_q == ACT_HOLD) || (decide_act_q == ACT_JUMP_HOLD);

  always_ff @(posedge clk_i) begin
    if (scan_op_q.valid) begin
      decide_old_cells_q <= scan_row.cells[scan_op_q.desc.seq[WIN_W-1:0]];
    end
  end

  always_comb begin
    released_reference = '0;
    for (int s = 0; s < WINDOW; s++) begin
      if (decide_released_q[s]) begin
        if (hold_slot_reused && (WIN_W'(s) == decide_op_q.desc.seq[WIN_W-1:0])) begin
          released_reference = released_reference + HELD_SUM_W'(decide_old_cells_q);
        end else begin
          released_reference = released_reference + HELD_SUM_W'(decide_row_q.cells[s]);
        end
      end
    end
  end

  `GK_ASSERT(released_sum_matches,
             decide_op_q.valid && decide_op_q.touch |-> released_cells == released_reference)

  // Packet conservation: arrivals leave as drops, holds or release-job entries
  int unsigned arrived_q;
  int unsigned dropped_q;
  int unsigned released_q;
  int unsigned held_q;
  int unsigned enqueued_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= 0;
      dropped_q <= 0;
      released_q <= 0;
      held_q <= 0;
      enqueued_q <= 0;
    end else begin
      if (decide_op_q.valid && !decide_op_q.timer) begin
        arrived_q <= arrived_q + 1;
      end
      if (drop_push) begin
        dropped_q <= dropped_q + 1;
      end
      released_q <= released_q + (decide_op_q.valid ? $countones(decide_job_q.mask) : 0);
      held_q <= held_q + int'(hold_slot_reused && decide_op_q.valid) -
                (decide_op_q.valid ? $countones(
          decide_released_q
      ) : 0);
      enqueued_q <= enqueued_q + int'(enq_valid_o && enq_ready_i);
    end
  end

  `GK_ASSERT(packets_conserved, arrived_q == dropped_q + held_q + released_q)
  `GK_ASSERT(enqueued_within_released, enqueued_q + int'(relq_used) <= released_q)
`endif

endmodule
