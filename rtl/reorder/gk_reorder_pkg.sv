// Reorder engine types
package gk_reorder_pkg;

  import gk_pkg::*;

  localparam int unsigned TICK_W = 7;
  localparam int unsigned BUCKET_W = 6;
  localparam int unsigned NUM_BUCKETS = 64;
  localparam int unsigned POS_W = WIN_W + 1;
  localparam int unsigned STAMP_W = 8;
  localparam int unsigned HELD_SUM_W = PKT_CELLS_W + WIN_W;
  localparam int unsigned PREFIX_SPLIT = WIN_W / 2;

  // Release queue banks, each row holding consecutive handles side by side. A window of fewer
  // than 16 numbers, as in the proofs, keeps two banks.
  localparam int unsigned RELQ_LANES = (WINDOW >= 16) ? 4 : WINDOW / 2;
  localparam int unsigned RELQ_LANE_W = $clog2(RELQ_LANES);
  localparam int unsigned RELQ_BANKS = WINDOW / RELQ_LANES;
  localparam int unsigned RELQ_BANK_W = WIN_W - RELQ_LANE_W;
  localparam int unsigned RELQ_DEPTH = NUM_CELLS / WINDOW;
  localparam int unsigned RELQ_ROW_W = $clog2(RELQ_DEPTH);

  typedef logic [WINDOW-1:0][PKT_CELLS_W-1:0] gk_cells_t;
  typedef logic [WINDOW-1:0][HELD_SUM_W-1:0] gk_cell_sums_t;
  typedef logic [WINDOW-1:0][POS_W-1:0] gk_gap_counts_t;

  // Context row
  typedef struct packed {
    logic [WINDOW-1:0][CELL_W-1:0] handle;
    gk_cells_t                     cells;
    logic [SLICE_W-1:0]            hold_slice;
    logic [TICK_W-1:0]             deadline;
    logic [TIMEOUT_W-1:0]          timeout_ticks;
    logic                          armed;
    logic                          on_wheel;
    logic [WINDOW-1:0]             forward;
    logic [WINDOW-1:0]             released;
    logic [WINDOW-1:0]             held;
    logic [SEQ_W-1:0]              expected;
    logic                          synced;
  } gk_ctx_row_t;

  localparam int unsigned CTX_ROW_W = $bits(gk_ctx_row_t);

  // Operation in the classification pipeline
  typedef struct packed {
    logic               valid;
    logic               timer;
    logic               touch;
    logic               slice_en;
    logic [STAMP_W-1:0] stamp;
    gk_desc_t           desc;
  } gk_ro_op_t;

  // Outcome of a classification
  typedef enum logic [3:0] {
    ACT_PASS,
    ACT_FLUSH,
    ACT_SYNC,
    ACT_RELEASE,
    ACT_HOLD,
    ACT_CAP,
    ACT_JUMP_HOLD,
    ACT_JUMP_RELEASE,
    ACT_JUMP_CAP,
    ACT_FORWARD,
    ACT_DUPLICATE,
    ACT_LATE,
    ACT_TIMER_DROP,
    ACT_TIMER_WAIT,
    ACT_TIMEOUT
  } gk_ro_act_e;

  // Results of the first classification stage
  typedef struct packed {
    logic [SEQ_W-1:0]  offset;
    logic              dist_zero;
    logic              in_window;
    logic              jump;
    logic              behind_near;
    logic              held_at_seq;
    logic              released_at_seq;
    logic              forward_at_seq;
    logic [WINDOW-1:0] held_rot;
    logic              any_held;
    logic [POS_W-1:0]  adv_zero;
    logic [POS_W-1:0]  adv_cap;
    logic [POS_W-1:0]  adv_timeout;
    logic [SEQ_W-1:0]  adv_jump;
    logic              jump_through;
  } gk_ro_scan_t;

  // Release job, handles still in slot order
  typedef struct packed {
    logic                          valid;
    logic [WIN_W-1:0]              start;
    logic [WINDOW-1:0]             mask;
    logic [WINDOW-1:0][CELL_W-1:0] handle;
    logic                          pkt_valid;
    logic [WIN_W-1:0]              pkt_index;
    logic [CELL_W-1:0]             pkt_handle;
  } gk_ro_job_t;

  typedef logic [RELQ_LANES-1:0][CELL_W-1:0] gk_relq_word_t;

  // Rotate so that bit i of the result is bit (i + amount) of the input
  function automatic logic [WINDOW-1:0] rot_down(logic [WINDOW-1:0] value,
                                                 logic [WIN_W-1:0] amount);
    return WINDOW'({value, value} >> amount);
  endfunction

  // Inverse of rot_down
  function automatic logic [WINDOW-1:0] rot_up(logic [WINDOW-1:0] value, logic [WIN_W-1:0] amount);
    return WINDOW'({value, value} >> (WIN_W'(WINDOW) - amount));
  endfunction

  // Index of the lowest zero bit, WINDOW when there is none. Pairs of ranges are merged level
  // by level, so the search is a tree of WIN_W levels rather than a chain of WINDOW muxes.
  function automatic logic [POS_W-1:0] first_zero(logic [WINDOW-1:0] value);
    logic [WINDOW-1:0] found;
    logic [WINDOW-1:0][WIN_W-1:0] index;
    found = ~value;
    index = '0;
    for (int level = 0; level < WIN_W; level++) begin
      for (int j = 0; j < (WINDOW >> (level + 1)); j++) begin
        index[j] = found[2*j] ? index[2*j] : (index[2*j+1] | WIN_W'(1 << level));
        found[j] = found[2*j] || found[2*j+1];
      end
    end
    return found[0] ? POS_W'(index[0]) : POS_W'(WINDOW);
  endfunction

  // Bits below a count, saturating at WINDOW
  function automatic logic [WINDOW-1:0] below(logic [SEQ_W-1:0] count);
    logic [WINDOW-1:0] mask;
    for (int i = 0; i < WINDOW; i++) begin
      mask[i] = SEQ_W'(i) < count;
    end
    return mask;
  endfunction

  // Bits below a window position count of 0 to WINDOW
  function automatic logic [WINDOW-1:0] below_count(logic [POS_W-1:0] count);
    logic [WINDOW-1:0] mask;
    for (int i = 0; i < WINDOW; i++) begin
      mask[i] = POS_W'(i) < count;
    end
    return mask;
  endfunction

  // Slots of the count window positions from base on, in slot order. The range wraps when it
  // ends past the last slot, and below_base is below_count(base), shared by every caller.
  function automatic logic [WINDOW-1:0] window_range(logic [WINDOW-1:0] below_base,
                                                     logic [WIN_W-1:0] base,
                                                     logic [POS_W-1:0] count);
    logic [POS_W-1:0] range_end;
    logic [WINDOW-1:0] below_end;
    range_end = POS_W'(base) + count;
    below_end = below_count(POS_W'(range_end[WIN_W-1:0]));
    return range_end[WIN_W] ? (~below_base | below_end) : (~below_base & below_end);
  endfunction

  // Bits i for which i + WINDOW is below a count, as below(count - WINDOW) without the subtraction
  function automatic logic [WINDOW-1:0] below_beyond_window(logic [SEQ_W-1:0] count);
    logic [WINDOW-1:0] mask;
    for (int i = 0; i < WINDOW; i++) begin
      mask[i] = SEQ_W'(i + WINDOW) < count;
    end
    return mask;
  endfunction

  // Sum of every entry, added in pairs level by level
  function automatic logic [HELD_SUM_W-1:0] sum_tree(gk_cell_sums_t value);
    gk_cell_sums_t level_sum;
    level_sum = value;
    for (int level = 0; level < WIN_W; level++) begin
      for (int i = 0; i < (WINDOW >> (level + 1)); i++) begin
        level_sum[i] = level_sum[2*i] + level_sum[2*i+1];
      end
    end
    return level_sum[0];
  endfunction

  // The same prefix levels on counts of empty slots
  function automatic gk_gap_counts_t count_levels(gk_gap_counts_t value, int first, int last);
    gk_gap_counts_t result;
    result = value;
    for (int level = 0; level < WIN_W; level++) begin
      if ((level >= first) && (level < last)) begin
        for (int i = WINDOW - 1; i >= (1 << level); i--) begin
          result[i] = result[i] + result[i-(1<<level)];
        end
      end
    end
    return result;
  endfunction

endpackage
