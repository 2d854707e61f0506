// Reorder decision order harness
module gk_reorder_job_formal
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    desc_valid_i,
    input gk_desc_t                desc_i,
    input logic     [TICK_W-1:0]   now_tick_i,
    input logic                    timer_due_valid_i,
    input logic     [ CTX_W-1:0]   timer_due_ctx_i,
    input logic                    enq_ready_i,
    input logic                    splice_ready_i
);

  `include "gk_assert.svh"

  localparam int unsigned PROGRESS_W = SEQ_W + 1;
  localparam logic [SEQ_W-1:0] HALF = SEQ_W'(1 << (SEQ_W - 1));
  localparam int unsigned IN_DEPTH = 24;
  localparam int unsigned IN_AFULL = 10;
  localparam int unsigned IN_PTR_W = $clog2(IN_DEPTH);

  typedef enum logic [1:0] {
    KIND_PASS,
    KIND_FLUSH,
    KIND_SEQ
  } kind_e;

  // Releases, drops and timer requests are read inside the unit
  /* verilator lint_off UNUSEDSIGNAL */
  logic                  init_done;
  logic                  desc_afull;
  logic                  enq_valid;
  logic [    CELL_W-1:0] enq_head;
  logic                  splice_valid;
  gk_chain_t             splice;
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
  // The proof starts from this value to hold reset in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic                  first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  gk_reorder u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_o          (init_done),
      .desc_valid_i         (desc_valid_i),
      .desc_i               (desc_i),
      .desc_afull_o         (desc_afull),
      .enq_valid_o          (enq_valid),
      .enq_ready_i          (enq_ready_i),
      .enq_head_o           (enq_head),
      .splice_valid_o       (splice_valid),
      .splice_ready_i       (splice_ready_i),
      .splice_o             (splice),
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

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Packets between arrival and the decision that releases or drops them
  logic [NUM_CELLS-1:0] flight_q;
  logic [NUM_CELLS-1:0] issued_q;
  kind_e                kind_q  [NUM_CELLS];
  logic [   CTX_W-1:0]  ctx_q   [NUM_CELLS];
  logic [   SEQ_W-1:0]  seq_q   [NUM_CELLS];

  // Send descriptors as the ingress does: after init, not past afull, each with a cell not in
  // flight and a legal context, slice and size. A cell may come back as soon as its packet
  // is decided, which is sooner than the ingress can reuse it.
  always_comb begin
    if (rst_ni && desc_valid_i) begin
      assume (init_done);
      assume (!desc_afull);
      assume (!flight_q[desc_i.head]);
      assume (int'(desc_i.ctx) < NUM_CONTEXTS);
      assume (int'(desc_i.slice) < NUM_SLICES);
      assume (desc_i.ncells != '0);
      assume (int'(desc_i.ncells) <= NUM_CELLS);
      assume (desc_i.flow == '0);
      assume (desc_i.len == '0);
      assume (desc_i.cls == '0);
      assume (desc_i.tail == '0);
    end
  end

  always_comb begin
    if (rst_ni && timer_due_valid_i) begin
      assume (int'(timer_due_ctx_i) < NUM_CONTEXTS);
    end
  end

  // Classify each packet as the unit issues it
  kind_e issue_kind;

  always_comb begin
    if (!u_dut.in_head.desc.reorder_en) begin
      issue_kind = KIND_PASS;
    end else if (!u_dut.in_head.desc.has_seq || !u_dut.issue_op.slice_en) begin
      issue_kind = KIND_FLUSH;
    end else begin
      issue_kind = KIND_SEQ;
    end
  end

  always_ff @(posedge clk_i) begin
    if (u_dut.in_pop) begin
      kind_q[u_dut.in_head.desc.head] <= issue_kind;
      ctx_q[u_dut.in_head.desc.head]  <= u_dut.in_head.desc.ctx;
      seq_q[u_dut.in_head.desc.head]  <= u_dut.in_head.desc.seq;
    end
  end

  // List the entries of the decided job in serial order
  logic job_take;
  logic drop_take;
  logic [WINDOW-1:0][CELL_W-1:0] entry;

  assign job_take = u_dut.scan_op_q.valid && u_dut.job.valid;
  assign drop_take = u_dut.scan_op_q.valid &&
                     ((u_dut.act == ACT_DUPLICATE) || (u_dut.act == ACT_LATE));

  always_comb begin
    for (int j = 0; j < WINDOW; j++) begin
      entry[j] = u_dut.job.handle[WIN_W'(u_dut.job.start+WIN_W'(j))];
      if (u_dut.job.pkt_valid && (u_dut.job.pkt_index == WIN_W'(j))) begin
        entry[j] = u_dut.job.pkt_handle;
      end
    end
  end

  // Release history of each context since it synced
  logic [NUM_CONTEXTS-1:0] synced_q;
  logic [SEQ_W-1:0] sync_seq_q[NUM_CONTEXTS];
  logic [SEQ_W-1:0] last_q[NUM_CONTEXTS];
  logic [PROGRESS_W-1:0] progress_q[NUM_CONTEXTS];
  logic [WINDOW-1:0] forwarded_q[NUM_CONTEXTS];

  logic [NUM_CONTEXTS-1:0] synced_d;
  logic [SEQ_W-1:0] sync_seq_d[NUM_CONTEXTS];
  logic [SEQ_W-1:0] last_d[NUM_CONTEXTS];
  logic [PROGRESS_W-1:0] progress_d[NUM_CONTEXTS];
  logic [WINDOW-1:0] forwarded_d[NUM_CONTEXTS];
  logic [NUM_CELLS-1:0] leaving;
  logic [NUM_CELLS-1:0] unreleased;
  logic order_ok;
  logic issued_ok;

  // Apply the job's entries one after another, with the rules of ReleaseSerialOrder
  always_comb begin
    logic [CELL_W-1:0] handle;
    logic [CTX_W-1:0] ctx;
    logic [SEQ_W-1:0] seq;
    logic [SEQ_W-1:0] step;
    logic [SEQ_W-1:0] back;
    logic in_order;
    logic forward_ok;

    synced_d = synced_q;
    sync_seq_d = sync_seq_q;
    last_d = last_q;
    progress_d = progress_q;
    forwarded_d = forwarded_q;
    leaving = '0;
    unreleased = issued_q;
    order_ok = 1'b1;
    issued_ok = 1'b1;
    if (drop_take) begin
      leaving[u_dut.scan_op_q.desc.head] = 1'b1;
    end
    for (int j = 0; j < WINDOW; j++) begin
      handle = entry[j];
      ctx = ctx_q[handle];
      seq = seq_q[handle];
      step = seq - last_d[ctx];
      back = sync_seq_d[ctx] - seq;
      in_order = (step != '0) && (step <= HALF);
      forward_ok = (back != '0) && (back < SEQ_W'(WINDOW)) &&
                   ((progress_d[ctx] + PROGRESS_W'(back)) < PROGRESS_W'(WINDOW)) &&
                   !forwarded_d[ctx][seq[WIN_W-1:0]];
      if (job_take && u_dut.job.mask[j]) begin
        leaving[handle] = 1'b1;
        if (!unreleased[handle]) begin
          issued_ok = 1'b0;
        end
        unreleased[handle] = 1'b0;
        if (kind_q[handle] == KIND_FLUSH) begin
          synced_d[ctx] = 1'b0;
        end else if ((kind_q[handle] == KIND_SEQ) && !synced_d[ctx]) begin
          synced_d[ctx] = 1'b1;
          sync_seq_d[ctx] = seq;
          last_d[ctx] = seq;
          progress_d[ctx] = '0;
          forwarded_d[ctx] = '0;
        end else if (kind_q[handle] == KIND_SEQ) begin
          if (!in_order && !forward_ok) begin
            order_ok = 1'b0;
          end
          if (in_order) begin
            last_d[ctx] = seq;
            if (!progress_d[ctx][PROGRESS_W-1]) begin
              progress_d[ctx] = progress_d[ctx] + PROGRESS_W'(step);
            end
          end else begin
            forwarded_d[ctx][seq[WIN_W-1:0]] = 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      issued_q <= '0;
      synced_q <= '0;
    end else begin
      flight_q <= (flight_q & ~leaving) |
                  (desc_valid_i ? (NUM_CELLS'(1) << desc_i.head) : '0);
      issued_q <= (issued_q & ~leaving) |
                  (u_dut.in_pop ? (NUM_CELLS'(1) << u_dut.in_head.desc.head) : '0);
      synced_q <= synced_d;
    end
  end

  always_ff @(posedge clk_i) begin
    sync_seq_q  <= sync_seq_d;
    last_q      <= last_d;
    progress_q  <= progress_d;
    forwarded_q <= forwarded_d;
  end

  // Check each context's decisions release numbers once, in serial order or as a first forward
  `GK_ASSERT(JobSerialOrder, order_ok)
  `GK_ASSERT(JobReleaseIssued, issued_ok)
  `GK_ASSERT_NEVER(DropNotIssued, drop_take && !issued_q[u_dut.scan_op_q.desc.head])
  `GK_ASSERT(JobValidMask, u_dut.decide_job_q.valid == (u_dut.decide_job_q.mask != '0))

  // Check the input FIFO holds each waiting cell once, and only cells not yet issued
  logic [IN_PTR_W:0] in_end;

  assign in_end = {1'b0, u_dut.in_rd_q} + IN_PTR_W'(u_dut.in_count_q);

  `GK_ASSERT(InputPointers,
             (u_dut.in_count_q <= IN_AFULL)
             && (u_dut.in_rd_q < IN_PTR_W'(IN_DEPTH)) && (u_dut.in_wr_q < IN_PTR_W'(IN_DEPTH))
             && (u_dut.in_wr_q == ((in_end >= (IN_PTR_W + 1)'(IN_DEPTH))
                                   ? IN_PTR_W'(in_end - (IN_PTR_W + 1)'(IN_DEPTH))
                                   : IN_PTR_W'(in_end))))
  `GK_ASSERT(IssuedInFlight, (issued_q & ~flight_q) == '0)

  logic [IN_DEPTH-1:0] waiting;
  logic [IN_DEPTH-1:0][CELL_W-1:0] waiting_head;

  for (genvar i = 0; i < IN_DEPTH; i++) begin : gen_input_check
    assign waiting[i] = (((i >= u_dut.in_rd_q) ? (i - u_dut.in_rd_q) :
                          (i + IN_DEPTH - u_dut.in_rd_q)) < u_dut.in_count_q);
    assign waiting_head[i] = u_dut.in_mem_q[i].desc.head;

    `GK_ASSERT(InputWaiting, !waiting[i] || (flight_q[waiting_head[i]] && !issued_q[waiting_head[i]]))
  end

  for (genvar h = 0; h < NUM_CELLS; h++) begin : gen_cell_check
    logic [IN_PTR_W:0] copies;

    always_comb begin
      copies = '0;
      for (int i = 0; i < IN_DEPTH; i++) begin
        if (waiting[i] && (waiting_head[i] == CELL_W'(h))) begin
          copies = copies + (IN_PTR_W + 1)'(1);
        end
      end
    end

    `GK_ASSERT(InputOnce, copies <= (IN_PTR_W + 1)'(1))
  end

  // Check ops run one every second cycle and the row of the op ahead is forwarded
  `GK_ASSERT(ReadPhase, !u_dut.read_op_q.valid || (u_dut.init_done_q && u_dut.phase_q))
  `GK_ASSERT(ScanPhase, !u_dut.scan_op_q.valid || (u_dut.init_done_q && !u_dut.phase_q))
  `GK_ASSERT(DecidePhase, !u_dut.decide_op_q.valid || (u_dut.init_done_q && u_dut.phase_q))
  `GK_ASSERT(WriteHasOp, !u_dut.decide_write_q || u_dut.decide_op_q.valid)
  `GK_ASSERT(ForwardMatches, u_dut.forward_q == (u_dut.decide_op_q.valid && u_dut.decide_op_q.touch
             && (u_dut.decide_op_q.desc.ctx == u_dut.read_op_q.desc.ctx)))
  `GK_ASSERT_NEVER(RowReadMeetsWrite, u_dut.u_rows.rd_en_i && u_dut.u_rows.wr_en_i
                   && (u_dut.u_rows.rd_addr_i == u_dut.u_rows.wr_addr_i))

  // Check each op in the pipeline carries an issued cell, recorded as the op describes it
  for (genvar stage = 0; stage < 2; stage++) begin : gen_op_check
    gk_ro_op_t op;
    logic [CELL_W-1:0] head;
    kind_e kind;
    logic tracked;

    assign op = (stage == 0) ? u_dut.read_op_q : u_dut.scan_op_q;
    assign head = op.desc.head;
    assign kind = !op.touch ? KIND_PASS : (!op.desc.has_seq || !op.slice_en) ? KIND_FLUSH : KIND_SEQ;
    assign tracked = issued_q[head] && (kind_q[head] == kind) && (ctx_q[head] == op.desc.ctx)
                     && (seq_q[head] == op.desc.seq);

    `GK_ASSERT(OpTracked, !op.valid || op.timer || tracked)
    `GK_ASSERT(OpTouch, !op.valid || (op.timer ? op.touch : (op.touch == op.desc.reorder_en)))
  end

  // Check the rows held in the scan and write stages are those in the RAM, so that a row passed
  // on by ops that write nothing stays current
  gk_ctx_row_t [NUM_CONTEXTS-1:0] stored_rows;
  gk_ctx_row_t [NUM_CONTEXTS-1:0] current_rows;
  gk_ro_scan_t scan_expected;

  gk_reorder_scan u_scan_check (
      .row_i (u_dut.scan_row),
      .op_i  (u_dut.scan_op_q),
      .scan_o(scan_expected)
  );

  `GK_ASSERT(ReadRowCurrent, !u_dut.read_op_q.valid || !u_dut.read_op_q.touch
             || (u_dut.read_row == current_rows[u_dut.read_op_q.desc.ctx]))
  `GK_ASSERT(ScanResult, !u_dut.scan_op_q.valid || !u_dut.scan_op_q.touch
             || (u_dut.scan_q == scan_expected))
  `GK_ASSERT(ScanRowCurrent, !u_dut.scan_op_q.valid || !u_dut.scan_op_q.touch
             || (u_dut.scan_row == stored_rows[u_dut.scan_op_q.desc.ctx]))
  `GK_ASSERT(DecideRowKept, !u_dut.decide_op_q.valid || !u_dut.decide_op_q.touch
             || u_dut.decide_write_q || (u_dut.decide_row_q == stored_rows[u_dut.decide_op_q.desc.ctx]))

  // Check every row agrees with its context's release history. A row being written is read from
  // the write stage, where it is newer than the RAM.
  `GK_ASSERT(SweepClean, init_done || ((synced_q == '0) && (flight_q == '0)))

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : gen_row_check
    gk_ctx_row_t stored;
    gk_ctx_row_t row;
    logic [SEQ_W-1:0] gap;
    logic [WIN_W-1:0] first_ahead;
    logic [SEQ_W-1:0] last;
    logic [SEQ_W-1:0] sync_seq;
    logic [PROGRESS_W-1:0] progress;
    logic [WINDOW-1:0] forwarded;

    assign last = last_q[c];
    assign sync_seq = sync_seq_q[c];
    assign progress = progress_q[c];
    assign forwarded = forwarded_q[c];
    assign stored = u_dut.u_rows.g_array.mem_q[c];
    assign stored_rows[c] = stored;
    assign current_rows[c] = row;
    assign row = (u_dut.decide_write_q && (u_dut.decide_op_q.desc.ctx == CTX_W'(c)))
                 ? u_dut.decide_row_q : stored;
    assign gap = row.expected - last;

    `GK_ASSERT(SweptRowZero, init_done || (int'(u_dut.sweep_q) <= c) || (stored == '0))
    `GK_ASSERT(RowSynced, !init_done || (row.synced == synced_q[c]))
    `GK_ASSERT(UnsyncedEmpty, !init_done || row.synced || (row.held == '0))
    `GK_ASSERT(ArmedHolds, !init_done || !row.armed || (row.held != '0))

    // Find the nearest held number ahead of E
    always_comb begin
      first_ahead = '0;
      for (int d = WINDOW - 1; d > 0; d--) begin
        if (row.held[WIN_W'(row.expected[WIN_W-1:0]+WIN_W'(d))]) begin
          first_ahead = WIN_W'(d);
        end
      end
    end

    // A jump that holds its packet can leave E almost half the number space past the last
    // release, and a second jump short of the held packet can take E further, so only the
    // nearest held number is bounded
    `GK_ASSERT(GapBound, !init_done || !row.synced || ((gap != '0) && (gap <= HALF)))
    `GK_ASSERT(FirstHeldBound, !init_done || !row.synced || (row.held == '0)
               || (({1'b0, gap} + PROGRESS_W'(first_ahead)) <= PROGRESS_W'(HALF)))
    `GK_ASSERT(GapEmpty, !init_done || !row.synced || (row.held != '0) || (gap == SEQ_W'(1)))
    `GK_ASSERT(ProgressExact, !synced_q[c] || progress[PROGRESS_W-1]
               || (progress[SEQ_W-1:0] == (last - sync_seq)))

    for (genvar s = 0; s < WINDOW; s++) begin : gen_slot_check
      logic [CELL_W-1:0] handle;
      logic tracked;
      logic [SEQ_W-1:0] ahead;
      logic [WIN_W-1:0] distance;
      logic [SEQ_W-1:0] behind;
      logic [SEQ_W-1:0] back;

      assign handle = row.handle[s];
      assign tracked = issued_q[handle] && (ctx_q[handle] == CTX_W'(c))
                       && (kind_q[handle] == KIND_SEQ) && (seq_q[handle][WIN_W-1:0] == WIN_W'(s));
      assign ahead = seq_q[handle] - row.expected;
      assign distance = WIN_W'(s) - row.expected[WIN_W-1:0];
      assign behind = row.expected - SEQ_W'(WINDOW) + SEQ_W'(distance);
      assign back = sync_seq - behind;

      `GK_ASSERT(HeldTracked, !init_done || !row.held[s]
                 || (tracked && (ahead != '0) && (ahead < SEQ_W'(WINDOW))))
      `GK_ASSERT(OpNotHeld, !init_done || !row.held[s]
                 || !((u_dut.read_op_q.valid && !u_dut.read_op_q.timer
                       && (u_dut.read_op_q.desc.head == handle))
                      || (u_dut.scan_op_q.valid && !u_dut.scan_op_q.timer
                          && (u_dut.scan_op_q.desc.head == handle))))
      `GK_ASSERT(ForwardOpen, !init_done || !row.synced || !row.forward[s]
                 || ((back != '0) && (back < SEQ_W'(WINDOW)) && !forwarded[s]
                     && !progress[PROGRESS_W-1]
                     && ((progress + PROGRESS_W'(back)) < PROGRESS_W'(WINDOW))))
    end
  end

endmodule
