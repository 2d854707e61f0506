// Classification proof harness
module fv_reorder_class
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input logic             clk_i,
    input logic             rst_ni,
    input logic             timer_i,
    input logic             touch_i,
    input logic             slice_en_i,
    input logic             has_seq_i,
    input logic [SEQ_W-1:0] seq_i,
    input logic [WIN_W-1:0] cells_i
);

  // Watched sequence number: a register with no reset keeps its free initial value
  logic [SEQ_W-1:0] watch;

  always_ff @(posedge clk_i) begin
    watch <= watch;
  end

  gk_ctx_row_t row_q;
  gk_ro_op_t op;
  gk_ro_scan_t scan;
  gk_ro_act_e act;
  gk_ctx_row_t row_next;
  logic row_write;
  gk_ro_job_t job;
  logic [WINDOW-1:0] released_held;
  logic [POS_W-1:0] released_span;
  logic [SLICE_W-1:0] count_slice;
  logic [PKT_CELLS_W-1:0] count_add;
  logic insert_valid;
  logic [BUCKET_W-1:0] insert_bucket;
  logic skip;

  // One context, one operation per cycle
  always_comb begin
    op = '0;
    op.valid = 1'b1;
    op.timer = timer_i;
    op.touch = timer_i || touch_i;
    op.slice_en = slice_en_i;
    op.desc.has_seq = has_seq_i;
    op.desc.seq = seq_i;
    op.desc.ncells = PKT_CELLS_W'(cells_i);
  end

  gk_reorder_scan u_scan (
      .row_i (row_q),
      .op_i  (op),
      .scan_o(scan)
  );

  gk_reorder_decide u_decide (
      .row_i          (row_q),
      .op_i           (op),
      .scan_i         (scan),
      .held_need_i    ((CELL_CNT_W + 1)'(op.desc.ncells)),
      .held_cap_i     (CELL_CNT_W'(8)),
      .now_tick_i     ('0),
      .timeout_ticks_i('0),
      .act_o          (act),
      .row_o          (row_next),
      .row_write_o    (row_write),
      .job_o          (job),
      .released_held_o(released_held),
      .released_span_o(released_span),
      .count_slice_o  (count_slice),
      .count_add_o    (count_add),
      .insert_valid_o (insert_valid),
      .insert_bucket_o(insert_bucket),
      .timeout_skip_o (skip)
  );

  // Releases of the watched number
  logic [SEQ_W-1:0] from_old;
  logic [SEQ_W-1:0] passed;
  logic [SEQ_W-1:0] from_new;
  logic held_release;
  logic packet_release;
  logic in_order_release;
  logic seen_q;

  assign from_old = watch - row_q.expected;
  assign passed = row_next.expected - row_q.expected;
  assign from_new = watch - row_next.expected;
  assign held_release = released_held[watch[WIN_W-1:0]] && (from_old < SEQ_W'(WINDOW));
  assign packet_release = (seq_i == watch) &&
                          ((act == ACT_RELEASE) || (act == ACT_CAP) || (act == ACT_JUMP_RELEASE) ||
                           (act == ACT_JUMP_CAP) || (act == ACT_FORWARD) || (act == ACT_SYNC));
  assign in_order_release = held_release ||
                            (packet_release && (act != ACT_FORWARD) && (act != ACT_SYNC));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q  <= '0;
      seen_q <= 1'b0;
    end else begin
      if (row_write) begin
        row_q <= row_next;
      end
      if (act == ACT_FLUSH) begin
        seen_q <= 1'b0;
      end else if (held_release || packet_release) begin
        seen_q <= 1'b1;
      end else if (!from_new[SEQ_W-1]) begin
        seen_q <= 1'b0;
      end
    end
  end

  // Start in reset
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_ni);
    end
  end

  // Properties
  always_comb begin
    if (rst_ni && started_q) begin
      if (row_q.synced) begin
        assert (!row_q.held[row_q.expected[WIN_W-1:0]]);
      end else begin
        assert (row_q.held == '0);
      end
      if (row_q.synced && (act != ACT_SYNC) && (act != ACT_FLUSH)) begin
        assert (!((held_release || packet_release) && seen_q));
        assert (!in_order_release || (from_old < passed));
        assert (passed <= SEQ_W'(1 << (SEQ_W - 1)));
        assert ((released_held & ~row_q.held) == '0);
      end
      assert (released_held == rot_up(
          scan.held_rot & below(SEQ_W'(released_span)), row_q.expected[WIN_W-1:0]
      ));
    end
  end

endmodule
