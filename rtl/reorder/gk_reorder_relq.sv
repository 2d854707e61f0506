// Reorder release queue
module gk_reorder_relq
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  gk_ro_job_t                  job_i,
    output logic                        enq_valid_o,
    input  logic                        enq_ready_i,
    output logic       [    CELL_W-1:0] enq_head_o,
    output logic       [CELL_CNT_W-1:0] used_o
);

  `include "gk_assert.svh"

  localparam int unsigned LEVELS = WIN_W;
  localparam int unsigned OUT_DEPTH = 2;

  typedef logic [WINDOW-1:0][CELL_W-1:0] handle_vec_t;
  typedef logic [WINDOW-1:0][WIN_W-1:0] shift_vec_t;

  // Rotate handles so that entry i of the result is entry (i + amount) of the input
  function automatic handle_vec_t rot_handles_down(handle_vec_t value, logic [WIN_W-1:0] amount);
    handle_vec_t result;
    result = value;
    for (int level = 0; level < WIN_W; level++) begin
      if (amount[level]) begin
        result = handle_vec_t'({result, result} >> ((1 << level) * CELL_W));
      end
    end
    return result;
  endfunction

  // Serial-order stage
  logic order_valid_q;
  logic [WINDOW-1:0] order_mask_q;
  handle_vec_t order_handle_q;
  handle_vec_t order_handle_d;
  gk_gap_counts_t empty_slots;
  gk_gap_counts_t order_gaps_q;

  // Count the empty slots in two halves of a prefix network, the first half here
  always_comb begin
    for (int j = 0; j < WINDOW; j++) begin
      empty_slots[j] = POS_W'(!job_i.mask[j]);
    end
  end

  always_comb begin
    order_handle_d = rot_handles_down(job_i.handle, job_i.start);
    for (int j = 0; j < WINDOW; j++) begin
      if (job_i.pkt_valid && (job_i.pkt_index == WIN_W'(j))) begin
        order_handle_d[j] = job_i.pkt_handle;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_valid_q  <= 1'b0;
      order_mask_q   <= '0;
      order_handle_q <= '0;
      order_gaps_q   <= '0;
    end else begin
      order_valid_q <= job_i.valid;
      if (job_i.valid) begin
        order_mask_q   <= job_i.mask;
        order_handle_q <= order_handle_d;
        order_gaps_q   <= count_levels(empty_slots, 0, PREFIX_SPLIT);
      end
    end
  end

  // Count stage: gaps below every entry
  logic count_valid_q;
  logic [WINDOW-1:0] count_mask_q;
  handle_vec_t count_handle_q;
  shift_vec_t count_shift_q;
  logic [POS_W-1:0] count_total_q;
  shift_vec_t shift_d;
  logic [POS_W-1:0] total_d;
  gk_gap_counts_t gaps;

  // Finish the prefix counts, so entry j holds the empty slots from 0 to j
  assign gaps = count_levels(order_gaps_q, PREFIX_SPLIT, WIN_W);

  always_comb begin
    shift_d[0] = '0;
    for (int j = 1; j < WINDOW; j++) begin
      shift_d[j] = WIN_W'(gaps[j-1]);
    end
    total_d = POS_W'(WINDOW) - gaps[WINDOW-1];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_valid_q  <= 1'b0;
      count_mask_q   <= '0;
      count_handle_q <= '0;
      count_shift_q  <= '0;
      count_total_q  <= '0;
    end else begin
      count_valid_q <= order_valid_q;
      if (order_valid_q) begin
        count_mask_q   <= order_mask_q;
        count_handle_q <= order_handle_q;
        count_shift_q  <= shift_d;
        count_total_q  <= total_d;
      end
    end
  end

  // Compact stage: shift every entry down by its gap count, one bit per level
  logic pack_valid_q;
  handle_vec_t pack_handle_q;
  logic [POS_W-1:0] pack_total_q;
  handle_vec_t packed_handle;

  // Keep the levels in locals of one function, because levels that are parts of one signal
  // read as a combinational loop to a simulator that orders whole signals
  function automatic handle_vec_t compact(logic [WINDOW-1:0] mask, handle_vec_t handle,
                                          shift_vec_t shift);
    logic [LEVELS:0][WINDOW-1:0] level_mask;
    handle_vec_t level_handle[LEVELS+1];
    shift_vec_t level_shift[LEVELS+1];
    logic stay;
    level_mask[0]   = mask;
    level_handle[0] = handle;
    level_shift[0]  = shift;
    for (int level = 0; level < LEVELS; level++) begin
      for (int p = 0; p < WINDOW; p++) begin
        stay = level_mask[level][p] && !level_shift[level][p][level];
        level_mask[level+1][p] = stay;
        level_handle[level+1][p] = level_handle[level][p];
        level_shift[level+1][p] = level_shift[level][p];
        if (p + (1 << level) < WINDOW) begin
          if (level_mask[level][p+(1<<level)] && level_shift[level][p+(1<<level)][level]) begin
            level_mask[level+1][p] = 1'b1;
          end
          if (!stay) begin
            level_handle[level+1][p] = level_handle[level][p+(1<<level)];
            level_shift[level+1][p]  = level_shift[level][p+(1<<level)];
          end
        end
      end
    end
    return level_handle[LEVELS];
  endfunction

  assign packed_handle = compact(count_mask_q, count_handle_q, count_shift_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_valid_q  <= 1'b0;
      pack_handle_q <= '0;
      pack_total_q  <= '0;
    end else begin
      pack_valid_q <= count_valid_q;
      if (count_valid_q) begin
        pack_handle_q <= packed_handle;
        pack_total_q  <= count_total_q;
      end
    end
  end

  // Bank words of consecutive handles side by side
  logic [CELL_W-1:0] write_ptr_q;
  logic [CELL_W-1:0] read_ptr_q;
  logic [CELL_CNT_W-1:0] stored_q;
  gk_relq_word_t tail_q;
  gk_relq_word_t tail_d;
  logic [WINDOW-1:0] lane_valid;
  handle_vec_t lane_data;
  logic [WIN_W-1:0] write_lane;
  logic [RELQ_ROW_W-1:0] write_row;
  logic [RELQ_BANK_W-1:0] write_bank;
  logic [RELQ_LANE_W-1:0] write_slot;
  logic [CELL_W-1:0] next_write_ptr;
  logic [RELQ_BANK_W-1:0] next_bank;
  logic [RELQ_BANKS-1:0] bank_wr_en;
  logic [RELQ_BANKS-1:0][RELQ_ROW_W-1:0] bank_wr_addr;
  gk_relq_word_t [RELQ_BANKS-1:0] bank_wr_data;

  assign write_lane = write_ptr_q[WIN_W-1:0];
  assign write_row = write_ptr_q[CELL_W-1:WIN_W];
  assign write_bank = write_ptr_q[WIN_W-1:RELQ_LANE_W];
  assign write_slot = write_ptr_q[RELQ_LANE_W-1:0];
  assign next_write_ptr = write_ptr_q + CELL_W'(pack_total_q);
  assign next_bank = next_write_ptr[WIN_W-1:RELQ_LANE_W];

  // Rotate the packed entries to the write pointer
  assign lane_data = rot_handles_down(pack_handle_q, -write_lane);

  always_comb begin
    for (int p = 0; p < WINDOW; p++) begin
      lane_valid[p] = POS_W'(WIN_W'(WIN_W'(p) - write_lane)) < pack_total_q;
    end
  end

  // Write every word that the job completes. The macros have no write mask, so the entries
  // below the write pointer in its word come from the tail copy. Lanes below the pointer in
  // its own bank belong to the next row and are never written here.
  always_comb begin
    for (int b = 0; b < RELQ_BANKS; b++) begin
      gk_relq_word_t word;
      for (int k = 0; k < RELQ_LANES; k++) begin
        word[k] = lane_data[b*RELQ_LANES+k];
        if ((RELQ_BANK_W'(b) == write_bank) && (RELQ_LANE_W'(k) < write_slot)) begin
          word[k] = tail_q[k];
        end
      end
      bank_wr_en[b]   = pack_valid_q && lane_valid[b*RELQ_LANES+RELQ_LANES-1];
      bank_wr_addr[b] = write_row + RELQ_ROW_W'(RELQ_BANK_W'(b) < write_bank);
      bank_wr_data[b] = word;
    end
  end

  // Keep the word at the next write pointer, which stays out of the banks until it fills
  always_comb begin
    for (int k = 0; k < RELQ_LANES; k++) begin
      tail_d[k] = tail_q[k];
      if (lane_valid[{next_bank, RELQ_LANE_W'(k)}]) begin
        tail_d[k] = lane_data[{next_bank, RELQ_LANE_W'(k)}];
      end
    end
  end

  // Bank read for the output buffer
  logic read_issue;
  logic read_from_tail;
  logic read_pending_q;
  logic read_tail_q;
  logic [RELQ_BANK_W-1:0] read_bank;
  logic [RELQ_BANK_W-1:0] read_bank_q;
  logic [RELQ_LANE_W-1:0] read_slot_q;
  logic [CELL_W-1:0] tail_entry_q;
  logic [RELQ_BANKS-1:0] bank_rd_en;
  gk_relq_word_t [RELQ_BANKS-1:0] bank_rd_data;
  gk_relq_word_t read_word;
  logic [OUT_DEPTH-1:0][CELL_W-1:0] out_q;
  logic [1:0] out_count_q;
  logic out_pop;
  logic [CELL_W-1:0] read_data;

  assign out_pop = enq_valid_o && enq_ready_i;
  assign read_issue = (stored_q != '0) &&
                      ((2'(out_count_q) + 2'(read_pending_q) - 2'(out_pop)) < 2'(OUT_DEPTH));

  // Read entries of the unfilled word from the tail copy. A full queue has both pointers on
  // one entry, and then the word is in the banks.
  assign read_from_tail = (read_ptr_q[CELL_W-1:RELQ_LANE_W] == write_ptr_q[CELL_W-1:RELQ_LANE_W]) &&
                          (read_ptr_q[RELQ_LANE_W-1:0] < write_slot);

  assign read_bank = read_ptr_q[WIN_W-1:RELQ_LANE_W];

  always_comb begin
    for (int b = 0; b < RELQ_BANKS; b++) begin
      bank_rd_en[b] = read_issue && !read_from_tail && (read_bank == RELQ_BANK_W'(b));
    end
  end

  assign read_word = bank_rd_data[read_bank_q];
  assign read_data = read_tail_q ? tail_entry_q : read_word[read_slot_q];

  for (genvar b = 0; b < RELQ_BANKS; b++) begin : g_bank
    gk_ram_1r1w #(
        .DEPTH     (RELQ_DEPTH),
        .WIDTH     ($bits(gk_relq_word_t)),
        .ARRAY_BITS(NUM_CELLS * CELL_W)
    ) u_bank (
        .clk_i    (clk_i),
        .rd_en_i  (bank_rd_en[b]),
        .rd_addr_i(read_ptr_q[CELL_W-1:WIN_W]),
        .rd_data_o(bank_rd_data[b]),
        .wr_en_i  (bank_wr_en[b]),
        .wr_addr_i(bank_wr_addr[b]),
        .wr_data_i(bank_wr_data[b])
    );
  end

  // Pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q <= '0;
      stored_q <= '0;
      tail_q <= '0;
      read_pending_q <= 1'b0;
      read_tail_q <= 1'b0;
      read_bank_q <= '0;
      read_slot_q <= '0;
      tail_entry_q <= '0;
    end else begin
      if (pack_valid_q) begin
        write_ptr_q <= next_write_ptr;
        tail_q <= tail_d;
      end
      if (read_issue) begin
        read_ptr_q   <= read_ptr_q + CELL_W'(1);
        read_tail_q  <= read_from_tail;
        read_bank_q  <= read_bank;
        read_slot_q  <= read_ptr_q[RELQ_LANE_W-1:0];
        tail_entry_q <= tail_q[read_ptr_q[RELQ_LANE_W-1:0]];
      end
      stored_q <= stored_q + (pack_valid_q ? CELL_CNT_W'(pack_total_q) : '0) -
                  CELL_CNT_W'(read_issue);
      read_pending_q <= read_issue;
    end
  end

  // Output buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q <= '0;
      out_count_q <= '0;
    end else begin
      if (out_pop) begin
        out_q[0] <= out_q[1];
      end
      if (read_pending_q) begin
        out_q[out_count_q-2'(out_pop)] <= read_data;
      end
      out_count_q <= out_count_q + 2'(read_pending_q) - 2'(out_pop);
    end
  end

  assign enq_valid_o = out_count_q != '0;
  assign enq_head_o = out_q[0];
  assign used_o = stored_q + CELL_CNT_W'(read_pending_q) + CELL_CNT_W'(out_count_q);

  `GK_ASSERT_STATIC(cells_fill_banks, (NUM_CELLS % WINDOW) == 0)
  `GK_ASSERT_STATIC(cells_above_window, NUM_CELLS > WINDOW)
  `GK_ASSERT_STATIC(window_fills_words, (WINDOW % RELQ_LANES) == 0)
  `GK_ASSERT_NEVER(
      relq_read_meets_write,
      bank_rd_en[read_bank] && bank_wr_en[read_bank] && (bank_wr_addr[read_bank] == read_ptr_q[CELL_W-1:WIN_W]))
  `GK_ASSERT(
      relq_no_overflow,
      {1'b0, used_o} + (pack_valid_q ? (CELL_CNT_W + 1)'(pack_total_q) : '0) <= (CELL_CNT_W + 1)'(NUM_CELLS))
  `GK_ASSERT(relq_enq_stable, enq_valid_o && !enq_ready_i |=> enq_valid_o && $stable(enq_head_o))
  `GK_ASSERT_KNOWN(relq_enq_known, enq_valid_o ? enq_head_o : '0)

endmodule
