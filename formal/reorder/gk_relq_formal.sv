// Release queue order harness
module gk_relq_formal
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input gk_ro_job_t job_i,
    input logic       enq_ready_i
);

  `include "gk_assert.svh"

  localparam int unsigned PLACE_W = CELL_CNT_W + 2;

  logic                  enq_valid;
  logic [    CELL_W-1:0] enq_head;
  // The queue's fill level is checked in its own assertion
  /* verilator lint_off UNUSEDSIGNAL */
  logic [CELL_CNT_W-1:0] used;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                  out_pop;
  // The proof starts from this value to hold reset in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic                  first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  gk_reorder_relq u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_i      (job_i),
      .enq_valid_o(enq_valid),
      .enq_ready_i(enq_ready_i),
      .enq_head_o (enq_head),
      .used_o     (used)
  );

  assign out_pop = enq_valid && enq_ready_i;

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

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
  logic [NUM_CELLS-1:0][CELL_W-1:0] model;
  logic [NUM_CELLS-1:0] model_valid;

  for (genvar k = 0; k < NUM_CELLS; k++) begin : gen_model
    assign model[k] = model_q[CELL_W'(model_rd_q+CELL_W'(k))];
    assign model_valid[k] = CELL_CNT_W'(k) < model_count_q;
  end

  // Send jobs as the decision stage does: valid exactly when the mask has an entry, and every
  // entry a handle that is neither queued nor twice in the job
  always_comb begin
    if (rst_ni) begin
      assume (job_i.valid == (job_i.mask != '0));
      for (int j = 0; j < WINDOW; j++) begin
        for (int k = 0; k < NUM_CELLS; k++) begin
          if (job_i.mask[j] && model_valid[k]) begin
            assume (entry[j] != model[k]);
          end
        end
        for (int k = j + 1; k < WINDOW; k++) begin
          if (job_i.mask[j] && job_i.mask[k]) begin
            assume (entry[j] != entry[k]);
          end
        end
      end
    end
  end

  // Append the job's entries and take the leaving handle off the front
  logic [CELL_CNT_W-1:0] pushes;

  always_comb begin
    pushes = '0;
    for (int j = 0; j < WINDOW; j++) begin
      pushes = pushes + CELL_CNT_W'(job_i.valid && job_i.mask[j]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      model_rd_q <= '0;
      model_count_q <= '0;
    end else begin
      model_rd_q <= model_rd_q + CELL_W'(out_pop);
      model_count_q <= model_count_q + pushes - CELL_CNT_W'(out_pop);
    end
  end

  logic [WINDOW-1:0][CELL_W-1:0] push_place;

  always_comb begin
    push_place[0] = model_rd_q + CELL_W'(model_count_q);
    for (int j = 1; j < WINDOW; j++) begin
      push_place[j] = push_place[j-1] + CELL_W'(job_i.mask[j-1]);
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
  `GK_ASSERT_NEVER(LeaveEmpty, out_pop && (model_count_q == '0))
  `GK_ASSERT_NEVER(LeaveOutOfOrder, out_pop && (enq_head != model[0]))

  // Check the queue never reads and writes one bank word at once
  for (genvar b = 0; b < WINDOW; b++) begin : gen_bank_check
    `GK_ASSERT_NEVER(BankReadMeetsWrite,
                     u_dut.g_bank[b].u_bank.rd_en_i && u_dut.g_bank[b].u_bank.wr_en_i
                     && (u_dut.g_bank[b].u_bank.rd_addr_i == u_dut.g_bank[b].u_bank.wr_addr_i))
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
    for (int j = 0; j < WINDOW; j++) begin
      order_empty[j] = POS_W'(!u_dut.order_mask_q[j]);
    end
    order_total = '0;
    for (int j = 0; j < WINDOW; j++) begin
      order_below[j] = order_total;
      order_total = order_total + POS_W'(u_dut.order_mask_q[j]);
    end
    for (int j = 0; j < WINDOW; j++) begin
      count_gaps[j] = '0;
      for (int i = 0; i < j; i++) begin
        count_gaps[j] = count_gaps[j] + POS_W'(!u_dut.count_mask_q[i]);
      end
    end
  end

  assign pending_place = PLACE_W'(u_dut.out_count_q);
  assign stored_place = pending_place + PLACE_W'(u_dut.read_pending_q);
  assign pack_place = stored_place + PLACE_W'(u_dut.stored_q);
  assign count_place = pack_place + (u_dut.pack_valid_q ? PLACE_W'(u_dut.pack_total_q) : '0);
  assign order_place = count_place + (u_dut.count_valid_q ? PLACE_W'(u_dut.count_total_q) : '0);
  assign end_place = order_place + (u_dut.order_valid_q ? PLACE_W'(order_total) : '0);

  `GK_ASSERT(QueueLength, (end_place == PLACE_W'(model_count_q))
             && (model_count_q <= CELL_CNT_W'(NUM_CELLS)))
  `GK_ASSERT(OutputFill, (u_dut.out_count_q + 2'(u_dut.read_pending_q)) <= 2'd2)
  `GK_ASSERT(StoredSpan, CELL_W'(u_dut.write_ptr_q - u_dut.read_ptr_q) == CELL_W'(u_dut.stored_q))
  `GK_ASSERT(PendingBank, !u_dut.read_pending_q
             || (u_dut.read_bank_q == WIN_W'(u_dut.read_ptr_q - CELL_W'(1))))
  `GK_ASSERT(PackTotal, !u_dut.pack_valid_q || (u_dut.pack_total_q <= POS_W'(WINDOW)))
  `GK_ASSERT(CountTotal, !u_dut.count_valid_q
             || (u_dut.count_total_q == POS_W'(WINDOW) - count_gaps[WINDOW-1]
                 - POS_W'(!u_dut.count_mask_q[WINDOW-1])))
  `GK_ASSERT(OrderGaps, !u_dut.order_valid_q || (u_dut.order_gaps_q ==
             count_levels(order_empty, 0, PREFIX_SPLIT)))
  `GK_ASSERT(OrderMask, !u_dut.order_valid_q || (u_dut.order_mask_q != '0))

  for (genvar k = 0; k < NUM_CELLS; k++) begin : gen_model_check
    for (genvar m = k + 1; m < NUM_CELLS; m++) begin : gen_pair
      `GK_ASSERT(ModelDistinct, !model_valid[m] || (model[k] != model[m]))
    end
  end

  for (genvar k = 0; k < 2; k++) begin : gen_out_check
    `GK_ASSERT(OutMatch, (2'(k) >= u_dut.out_count_q) || (u_dut.out_q[k] == model[k]))
  end

  // A pending read returns the front bank word, and the stored words follow it
  logic [WINDOW-1:0][CELL_W-1:0] read_words;
  logic [NUM_CELLS-1:0][CELL_W-1:0] bank_words;
  logic [CELL_W-1:0] pending_data;

  for (genvar b = 0; b < WINDOW; b++) begin : gen_bank_words
    assign read_words[b] = u_dut.g_bank[b].u_bank.g_array.rd_data_q;
    for (genvar a = 0; a < NUM_CELLS / WINDOW; a++) begin : gen_word
      assign bank_words[a*WINDOW+b] = u_dut.g_bank[b].u_bank.g_array.mem_q[a];
    end
  end

  assign pending_data = read_words[u_dut.read_bank_q];

  `GK_ASSERT(PendingMatch, !u_dut.read_pending_q
             || (pending_data == model[CELL_W'(pending_place)]))

  for (genvar i = 0; i < NUM_CELLS; i++) begin : gen_stored_check
    logic [CELL_W-1:0] pointer;
    logic [CELL_W-1:0] word;

    assign pointer = u_dut.read_ptr_q + CELL_W'(i);
    assign word = bank_words[pointer];

    `GK_ASSERT(StoredMatch, (CELL_CNT_W'(i) >= u_dut.stored_q)
               || (word == model[CELL_W'(stored_place+PLACE_W'(i))]))
  end

  for (genvar j = 0; j < WINDOW; j++) begin : gen_stage_check
    `GK_ASSERT(PackMatch, !u_dut.pack_valid_q || (POS_W'(j) >= u_dut.pack_total_q)
               || (u_dut.pack_handle_q[j] == model[CELL_W'(pack_place+PLACE_W'(j))]))
    `GK_ASSERT(CountShift, !u_dut.count_valid_q || !u_dut.count_mask_q[j]
               || (u_dut.count_shift_q[j] == WIN_W'(count_gaps[j])))
    `GK_ASSERT(CountMatch, !u_dut.count_valid_q || !u_dut.count_mask_q[j]
               || (u_dut.count_handle_q[j]
                   == model[CELL_W'(count_place+PLACE_W'(j)-PLACE_W'(count_gaps[j]))]))
    `GK_ASSERT(OrderMatch, !u_dut.order_valid_q || !u_dut.order_mask_q[j]
               || (u_dut.order_handle_q[j]
                   == model[CELL_W'(order_place+PLACE_W'(order_below[j]))]))
  end

  // Reach a full queue and a handle leaving with others behind it
  QueueFull :
  cover property (@(posedge clk_i) rst_ni && (model_count_q == CELL_CNT_W'(NUM_CELLS)));
  LeaveWithFullQueue :
  cover property (@(posedge clk_i) rst_ni && out_pop && (u_dut.stored_q == CELL_CNT_W'(NUM_CELLS - 3)));

endmodule
