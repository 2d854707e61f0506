// Release queue order checks
module gk_relq_props
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input logic                                             clk_i,
    input logic                                             rst_ni,
    input gk_ro_job_t                                       job_i,
    input logic                                             enq_valid_i,
    input logic                                             enq_ready_i,
    input logic           [     CELL_W-1:0]                 enq_head_i,
    input logic                                             order_valid_i,
    input logic           [     WINDOW-1:0]                 order_mask_i,
    input logic           [     WINDOW-1:0][    CELL_W-1:0] order_handle_i,
    input gk_gap_counts_t                                   order_gaps_i,
    input logic                                             count_valid_i,
    input logic           [     WINDOW-1:0]                 count_mask_i,
    input logic           [     WINDOW-1:0][    CELL_W-1:0] count_handle_i,
    input logic           [     WINDOW-1:0][     WIN_W-1:0] count_shift_i,
    input logic           [      POS_W-1:0]                 count_total_i,
    input logic                                             pack_valid_i,
    input logic           [     WINDOW-1:0][    CELL_W-1:0] pack_handle_i,
    input logic           [      POS_W-1:0]                 pack_total_i,
    input logic           [     CELL_W-1:0]                 write_ptr_i,
    input logic           [     CELL_W-1:0]                 read_ptr_i,
    input logic           [ CELL_CNT_W-1:0]                 stored_i,
    input gk_relq_word_t                                    tail_i,
    input logic                                             read_pending_i,
    input logic           [RELQ_BANK_W-1:0]                 read_bank_i,
    input logic           [RELQ_LANE_W-1:0]                 read_slot_i,
    input logic           [     CELL_W-1:0]                 read_data_i,
    input logic           [ RELQ_BANKS-1:0]                 bank_rd_en_i,
    input logic           [ RELQ_BANKS-1:0]                 bank_wr_en_i,
    input logic           [ RELQ_BANKS-1:0][RELQ_ROW_W-1:0] bank_wr_addr_i,
    input gk_relq_word_t  [ RELQ_BANKS-1:0]                 bank_wr_data_i,
    input logic           [            1:0]                 out_count_i,
    input logic           [            1:0][    CELL_W-1:0] out_i
);

  `include "gk_assert.svh"

  localparam int unsigned PLACE_W = CELL_CNT_W + 2;
  localparam int unsigned OUT_DEPTH = 2;

  logic out_pop;

  assign out_pop = enq_valid_i && enq_ready_i;

  // List the entries of a job in serial order, as the decision stage lays them out
  logic [WINDOW-1:0][CELL_W-1:0] entry;

  always_comb begin
    for (int j = 0; j < WINDOW; j++) begin
      entry[j] = job_i.handle[WIN_W'(job_i.start+WIN_W'(j))];
      if (job_i.pkt_valid && (job_i.pkt_index == WIN_W'(j))) begin
        entry[j] = job_i.pkt_handle;
      end
    end
  end

  // Reference queue of the handles in the order they entered
  logic [CELL_W-1:0] model_q[NUM_CELLS];
  logic [CELL_W-1:0] model_rd_q;
  logic [CELL_CNT_W-1:0] model_count_q;
  logic [CELL_CNT_W-1:0] pushes;
  logic [WINDOW-1:0][CELL_W-1:0] push_place;

  always_comb begin
    pushes = '0;
    for (int j = 0; j < WINDOW; j++) begin
      pushes = pushes + CELL_CNT_W'(job_i.valid && job_i.mask[j]);
    end
    push_place[0] = model_rd_q + CELL_W'(model_count_q);
    for (int j = 1; j < WINDOW; j++) begin
      push_place[j] = push_place[j-1] + CELL_W'(job_i.mask[j-1]);
    end
  end

  // Append the job's entries and take the leaving handle off the front
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_rd_q <= '0;
      model_count_q <= '0;
    end else begin
      model_rd_q <= model_rd_q + CELL_W'(out_pop);
      model_count_q <= model_count_q + pushes - CELL_CNT_W'(out_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < WINDOW; j++) begin
      if (job_i.valid && job_i.mask[j]) begin
        model_q[push_place[j]] <= entry[j];
      end
    end
  end

  // Check every handle leaves once, in the order it entered
  logic [CELL_W-1:0] model_front;

  assign model_front = model_q[model_rd_q];

  `GK_ASSERT_NEVER(LeaveEmpty, out_pop && (model_count_q == '0))
  `GK_ASSERT_NEVER(LeaveOutOfOrder, out_pop && (enq_head_i != model_front))

  // Check the queue never reads and writes one bank row at once
  for (genvar b = 0; b < RELQ_BANKS; b++) begin : gen_bank_check
    `GK_ASSERT_NEVER(
        BankReadMeetsWrite,
        bank_rd_en_i[b] && bank_wr_en_i[b] && (bank_wr_addr_i[b] == read_ptr_i[CELL_W-1:WIN_W]))
  end

  // Induction invariants: every stage of the queue holds a stretch of the reference queue.
  // Places count from the front of the reference queue.
  logic [PLACE_W-1:0] pending_place;
  logic [PLACE_W-1:0] stored_place;
  logic [PLACE_W-1:0] pack_place;
  logic [PLACE_W-1:0] count_place;
  logic [PLACE_W-1:0] order_place;
  logic [PLACE_W-1:0] end_place;
  logic [POS_W-1:0] order_total;
  logic [WINDOW-1:0][POS_W-1:0] order_below;
  logic [WINDOW-1:0][POS_W-1:0] count_gaps;
  gk_gap_counts_t order_empty;

  always_comb begin
    order_total = '0;
    for (int j = 0; j < WINDOW; j++) begin
      order_empty[j] = POS_W'(!order_mask_i[j]);
      order_below[j] = order_total;
      order_total = order_total + POS_W'(order_mask_i[j]);
    end
    count_gaps[0] = '0;
    for (int j = 1; j < WINDOW; j++) begin
      count_gaps[j] = count_gaps[j-1] + POS_W'(!count_mask_i[j-1]);
    end
  end

  assign pending_place = PLACE_W'(out_count_i);
  assign stored_place = pending_place + PLACE_W'(read_pending_i);
  assign pack_place = stored_place + PLACE_W'(stored_i);
  assign count_place = pack_place + (pack_valid_i ? PLACE_W'(pack_total_i) : '0);
  assign order_place = count_place + (count_valid_i ? PLACE_W'(count_total_i) : '0);
  assign end_place = order_place + (order_valid_i ? PLACE_W'(order_total) : '0);

  `GK_ASSERT(QueueLength,
             (end_place == PLACE_W'(model_count_q)) && (model_count_q <= CELL_CNT_W'(NUM_CELLS)))
  `GK_ASSERT(OutputFill, (out_count_i + 2'(read_pending_i)) <= 2'd2)
  `GK_ASSERT(StoredSpan, CELL_W'(write_ptr_i - read_ptr_i) == CELL_W'(stored_i))
  `GK_ASSERT(PendingSlot,
             !read_pending_i || ({read_bank_i, read_slot_i} == WIN_W'(read_ptr_i - CELL_W'(1))))
  `GK_ASSERT(PackTotal, !pack_valid_i || (pack_total_i <= POS_W'(WINDOW)))
  `GK_ASSERT(
      CountTotal,
      !count_valid_i || (count_total_i == POS_W'(WINDOW) - count_gaps[WINDOW-1] - POS_W'(!count_mask_i[WINDOW-1])))
  `GK_ASSERT(OrderGaps, !order_valid_i || (order_gaps_i == count_levels(
             order_empty, 0, PREFIX_SPLIT)))
  `GK_ASSERT(OrderMask, !order_valid_i || (order_mask_i != '0))

  // Look up the expected handles by place. Yosys reads a memory only in an assignment.
  logic [OUT_DEPTH-1:0][CELL_W-1:0] out_expected;
  logic [CELL_W-1:0] pending_expected;

  for (genvar k = 0; k < OUT_DEPTH; k++) begin : gen_out_check
    assign out_expected[k] = model_q[CELL_W'(model_rd_q+CELL_W'(k))];

    `GK_ASSERT(OutMatch, (2'(k) >= out_count_i) || (out_i[k] == out_expected[k]))
  end

  assign pending_expected = model_q[CELL_W'(model_rd_q+CELL_W'(pending_place))];

  `GK_ASSERT(PendingMatch, !read_pending_i || (read_data_i == pending_expected))

  // The tail copy holds the stored entries below the write pointer in its word
  for (genvar k = 0; k < RELQ_LANES; k++) begin : gen_tail_check
    logic [CELL_W-1:0] distance;
    logic [CELL_W-1:0] expected;

    assign distance = {write_ptr_i[CELL_W-1:RELQ_LANE_W], RELQ_LANE_W'(k)} - read_ptr_i;
    assign expected = model_q[CELL_W'(model_rd_q+CELL_W'(stored_place)+distance)];

    `GK_ASSERT(TailMatch,
               (RELQ_LANE_W'(k) >= write_ptr_i[RELQ_LANE_W-1:0])
               || (CELL_CNT_W'(distance) >= stored_i) || (tail_i[k] == expected))
  end

  // A bank row is written whole, and every lane of it that is still queued matches
  for (genvar b = 0; b < RELQ_BANKS; b++) begin : gen_write_check
    for (genvar k = 0; k < RELQ_LANES; k++) begin : gen_lane
      logic [CELL_W-1:0] distance;
      logic [CELL_W-1:0] expected;

      assign distance = {bank_wr_addr_i[b], RELQ_BANK_W'(b), RELQ_LANE_W'(k)} - read_ptr_i;
      assign expected = model_q[CELL_W'(model_rd_q+CELL_W'(stored_place)+distance)];

      `GK_ASSERT(WriteMatch,
                 !bank_wr_en_i[b]
                 || (PLACE_W'(distance) >= PLACE_W'(stored_i) + PLACE_W'(pack_total_i))
                 || (bank_wr_data_i[b][k] == expected))
    end
  end

  for (genvar j = 0; j < WINDOW; j++) begin : gen_stage_check
    logic [CELL_W-1:0] pack_expected;
    logic [CELL_W-1:0] count_expected;
    logic [CELL_W-1:0] order_expected;

    assign pack_expected = model_q[CELL_W'(model_rd_q+CELL_W'(pack_place)+CELL_W'(j))];
    assign count_expected = model_q[CELL_W'(model_rd_q+CELL_W'(count_place)+CELL_W'(j)
                                            -CELL_W'(count_gaps[j]))];
    assign order_expected = model_q[CELL_W'(model_rd_q+CELL_W'(order_place)
                                            +CELL_W'(order_below[j]))];

    `GK_ASSERT(PackMatch,
               !pack_valid_i || (POS_W'(j) >= pack_total_i) || (pack_handle_i[j] == pack_expected))
    `GK_ASSERT(CountShift,
               !count_valid_i || !count_mask_i[j] || (count_shift_i[j] == WIN_W'(count_gaps[j])))
    `GK_ASSERT(CountMatch,
               !count_valid_i || !count_mask_i[j] || (count_handle_i[j] == count_expected))
    `GK_ASSERT(OrderMatch,
               !order_valid_i || !order_mask_i[j] || (order_handle_i[j] == order_expected))
  end

`ifndef SYNTHESIS
  // Check in simulation what the proof assumes of the decision stage: every handle of a job is
  // neither queued nor twice in the job
  logic [NUM_CELLS-1:0] queued_q;
  logic [NUM_CELLS-1:0] queued_d;
  logic job_fresh;

  always_comb begin
    queued_d  = queued_q;
    job_fresh = 1'b1;
    for (int j = 0; j < WINDOW; j++) begin
      if (job_i.valid && job_i.mask[j]) begin
        job_fresh = job_fresh && !queued_d[entry[j]];
        queued_d[entry[j]] = 1'b1;
      end
    end
    if (out_pop) begin
      queued_d[enq_head_i] = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queued_q <= '0;
    end else begin
      queued_q <= queued_d;
    end
  end

  `GK_ASSERT(JobFresh, job_fresh)
  `GK_ASSERT(JobValid, job_i.valid == (job_i.mask != '0))
`endif

endmodule
