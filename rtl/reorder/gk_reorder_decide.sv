// Reorder classification, second stage
module gk_reorder_decide
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input  gk_ctx_row_t                   row_i,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only some descriptor fields matter here
    input  gk_ro_op_t                     op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  gk_ro_scan_t                   scan_i,
    input  logic        [   CELL_CNT_W:0] held_need_i,
    input  logic        [ CELL_CNT_W-1:0] held_cap_i,
    input  logic        [     TICK_W-1:0] now_tick_i,
    input  logic        [  TIMEOUT_W-1:0] timeout_ticks_i,
    output gk_ro_act_e                    act_o,
    output gk_ctx_row_t                   row_o,
    output logic                          row_write_o,
    output gk_ro_job_t                    job_o,
    output logic        [     WINDOW-1:0] released_held_o,
    output logic        [      POS_W-1:0] released_span_o,
    output logic        [    SLICE_W-1:0] count_slice_o,
    output logic        [PKT_CELLS_W-1:0] count_add_o,
    output logic                          insert_valid_o,
    output logic        [   BUCKET_W-1:0] insert_bucket_o,
    output logic                          timeout_skip_o
);

  `include "gk_assert.svh"

  // Advances that E can take, one per kind of action
  localparam int unsigned ADV_ZERO = 0;
  localparam int unsigned ADV_CAP = 1;
  localparam int unsigned ADV_TIMEOUT = 2;
  localparam int unsigned ADV_SEQ = 3;
  localparam int unsigned ADV_JUMP = 4;
  localparam int unsigned NUM_ADV = 5;

  logic [SEQ_W-1:0] expected;
  logic [WIN_W-1:0] base;
  logic [WIN_W-1:0] slot;
  logic [TICK_W-1:0] late_by;
  logic due;
  logic cap_fail;
  logic hold;
  logic in_order;
  logic forward;
  logic flush;
  logic pkt_job;
  logic [WIN_W-1:0] pkt_index;
  logic [WINDOW-1:0] below_base;
  logic [NUM_ADV-1:0][SEQ_W-1:0] adv_option;
  logic [NUM_ADV-1:0][SEQ_W-1:0] limit_option;
  logic [NUM_ADV-1:0][POS_W-1:0] count_option;
  logic [NUM_ADV-1:0][WINDOW-1:0] range_option;
  logic [NUM_ADV-1:0][SEQ_W-1:0] expected_option;
  logic [NUM_ADV-1:0][POS_W-1:0] span_option;
  logic [NUM_ADV-1:0][WINDOW-1:0] passed_option;
  logic [NUM_ADV-1:0][WINDOW-1:0] passed_rot_option;
  logic [NUM_ADV-1:0][WINDOW-1:0] low_option;
  logic [NUM_ADV-1:0] held_left_option;
  logic [NUM_ADV-1:0] adv_select;
  logic [SEQ_W-1:0] next_expected;
  logic adv_nonzero;
  logic held_left;
  logic [WINDOW-1:0] passed;
  logic [WINDOW-1:0] passed_rot;
  logic [WINDOW-1:0] low;
  logic [WINDOW-1:0] released_rot;
  logic [WINDOW-1:0] released;
  logic [WINDOW-1:0] slot_bit;
  logic [TICK_W-1:0] new_deadline;
  logic held_after;
  gk_ctx_row_t row_base;

  assign expected = row_i.expected;
  assign base = expected[WIN_W-1:0];
  assign slot = op_i.desc.seq[WIN_W-1:0];
  assign slot_bit = WINDOW'(1) << slot;

  // Timer deadline
  assign late_by = now_tick_i - row_i.deadline;
  assign due = !late_by[TICK_W-1];
  assign new_deadline = now_tick_i + TICK_W'(timeout_ticks_i) + TICK_W'(1);

  // Held-cell cap, and one slice per context while it holds
  assign cap_fail = (held_need_i > {1'b0, held_cap_i}) ||
                    (scan_i.any_held && (row_i.hold_slice != op_i.desc.slice));

  // Pick the action
  always_comb begin
    act_o = ACT_PASS;
    if (op_i.timer) begin
      if (!row_i.armed) begin
        act_o = ACT_TIMER_DROP;
      end else if (!due) begin
        act_o = ACT_TIMER_WAIT;
      end else begin
        act_o = ACT_TIMEOUT;
      end
    end else if (!op_i.touch) begin
      act_o = ACT_PASS;
    end else if (!op_i.slice_en || !op_i.desc.has_seq) begin
      act_o = ACT_FLUSH;
    end else if (!row_i.synced) begin
      act_o = ACT_SYNC;
    end else if (scan_i.dist_zero) begin
      if (scan_i.held_at_seq) begin
        act_o = ACT_DUPLICATE;
      end else begin
        act_o = ACT_RELEASE;
      end
    end else if (scan_i.in_window) begin
      if (scan_i.held_at_seq) begin
        act_o = ACT_DUPLICATE;
      end else if (cap_fail) begin
        act_o = ACT_CAP;
      end else begin
        act_o = ACT_HOLD;
      end
    end else if (scan_i.jump) begin
      if (scan_i.jump_through) begin
        act_o = ACT_JUMP_RELEASE;
      end else if (cap_fail) begin
        act_o = ACT_JUMP_CAP;
      end else begin
        act_o = ACT_JUMP_HOLD;
      end
    end else if (scan_i.behind_near && scan_i.released_at_seq) begin
      act_o = ACT_DUPLICATE;
    end else if (scan_i.behind_near && scan_i.forward_at_seq) begin
      act_o = ACT_FORWARD;
    end else begin
      act_o = ACT_LATE;
    end
  end

  // Fate of the packet itself
  assign hold = (act_o == ACT_HOLD) || (act_o == ACT_JUMP_HOLD);
  assign in_order = (act_o == ACT_RELEASE) || (act_o == ACT_CAP) ||
                    (act_o == ACT_JUMP_RELEASE) || (act_o == ACT_JUMP_CAP);
  assign forward = act_o == ACT_FORWARD;
  assign flush = act_o == ACT_FLUSH;
  assign pkt_job = in_order || forward || flush || (act_o == ACT_SYNC) || (act_o == ACT_PASS);

  // Work out every advance and what it passes while the action is picked, so that only a
  // select follows the action. An advance below the window end passes one cyclic range of
  // slots from E, which is formed from two thermometer masks instead of per-slot compares.
  assign adv_option[ADV_ZERO] = SEQ_W'(scan_i.adv_zero);
  assign adv_option[ADV_CAP] = SEQ_W'(scan_i.adv_cap);
  assign adv_option[ADV_TIMEOUT] = SEQ_W'(scan_i.adv_timeout);
  assign adv_option[ADV_SEQ] = scan_i.offset + SEQ_W'(1);
  assign adv_option[ADV_JUMP] = scan_i.adv_jump;

  // Take E past the packet from its own number, so no add sits in front of the masks
  assign expected_option[ADV_ZERO] = expected + adv_option[ADV_ZERO];
  assign expected_option[ADV_CAP] = expected + adv_option[ADV_CAP];
  assign expected_option[ADV_TIMEOUT] = expected + adv_option[ADV_TIMEOUT];
  assign expected_option[ADV_SEQ] = op_i.desc.seq + SEQ_W'(1);
  assign expected_option[ADV_JUMP] = expected + adv_option[ADV_JUMP];

  // Compare against the packet's own distance for a jump past it, which cannot wrap
  assign limit_option[ADV_ZERO] = SEQ_W'(scan_i.adv_zero);
  assign limit_option[ADV_CAP] = SEQ_W'(scan_i.adv_cap);
  assign limit_option[ADV_TIMEOUT] = SEQ_W'(scan_i.adv_timeout);
  assign limit_option[ADV_SEQ] = scan_i.offset;
  assign limit_option[ADV_JUMP] = scan_i.adv_jump;

  assign below_base = below_count(POS_W'(base));

  // Mark the slots each advance passes
  always_comb begin
    for (int a = 0; a < NUM_ADV; a++) begin
      span_option[a] = (adv_option[a] >= SEQ_W'(WINDOW)) ? POS_W'(WINDOW) : POS_W'(adv_option[a]);
      count_option[a] = POS_W'(limit_option[a][WIN_W-1:0]) + POS_W'(a == ADV_SEQ);
      range_option[a] = window_range(below_base, base, count_option[a]);
      if (limit_option[a][SEQ_W-1:WIN_W] != '0) begin
        passed_option[a] = '1;
        passed_rot_option[a] = '1;
      end else begin
        passed_option[a] = range_option[a];
        passed_rot_option[a] = below_count(count_option[a]);
      end
      if (limit_option[a][SEQ_W-1:WIN_W+1] != '0) begin
        low_option[a] = '1;
      end else if (limit_option[a][WIN_W]) begin
        low_option[a] = range_option[a];
      end else begin
        low_option[a] = '0;
      end
      held_left_option[a] = |(row_i.held & ~passed_option[a]);
    end
  end

  // Select the advance of the action
  assign adv_select[ADV_ZERO] = act_o == ACT_RELEASE;
  assign adv_select[ADV_CAP] = act_o == ACT_CAP;
  assign adv_select[ADV_TIMEOUT] = act_o == ACT_TIMEOUT;
  assign adv_select[ADV_SEQ] = (act_o == ACT_JUMP_RELEASE) || (act_o == ACT_JUMP_CAP);
  assign adv_select[ADV_JUMP] = act_o == ACT_JUMP_HOLD;

  always_comb begin
    next_expected = (adv_select == '0) ? expected : '0;
    adv_nonzero = 1'b0;
    held_left = (adv_select == '0) && scan_i.any_held;
    passed = flush ? '1 : '0;
    passed_rot = flush ? '1 : '0;
    low = '0;
    released_span_o = flush ? POS_W'(WINDOW) : '0;
    for (int a = 0; a < NUM_ADV; a++) begin
      if (adv_select[a]) begin
        next_expected = next_expected | expected_option[a];
        adv_nonzero = adv_nonzero | (adv_option[a] != '0);
        held_left = held_left | held_left_option[a];
        passed = passed | passed_option[a];
        passed_rot = passed_rot | passed_rot_option[a];
        low = low | low_option[a];
        released_span_o = released_span_o | span_option[a];
      end
    end
  end

  // Held numbers passed by E are released, and leave the released map once E is a window past
  assign released_rot = scan_i.held_rot & passed_rot;
  assign released = row_i.held & passed;
  assign released_held_o = released;

  // Next row
  always_comb begin
    row_base = row_i;
    row_base.expected = next_expected;
    row_base.held = row_i.held & ~passed;
    row_base.released = (row_i.released & ~passed) | (released & ~low);
    row_base.forward = row_i.forward & ~passed;

    if (hold) begin
      row_base.held = row_base.held | slot_bit;
      row_base.handle[slot] = op_i.desc.head;
      row_base.cells[slot] = op_i.desc.ncells;
      row_base.hold_slice = op_i.desc.slice;
    end
    if (in_order || forward) begin
      row_base.released = row_base.released | slot_bit;
      row_base.forward  = row_base.forward & ~slot_bit;
    end

    if (flush) begin
      row_base.synced = 1'b0;
      row_base.held   = '0;
    end
    if (act_o == ACT_SYNC) begin
      row_base.synced = 1'b1;
      row_base.expected = op_i.desc.seq + SEQ_W'(1);
      row_base.held = '0;
      row_base.released = slot_bit;
      row_base.forward = ~slot_bit;
    end
  end

  assign held_after  = !flush && (act_o != ACT_SYNC) && (held_left || hold);
  assign row_write_o = (act_o != ACT_PASS) && (act_o != ACT_DUPLICATE) && (act_o != ACT_LATE);

  // Timer state and wheel insertion
  always_comb begin
    row_o = row_base;
    insert_valid_o = 1'b0;
    insert_bucket_o = row_i.deadline[BUCKET_W-1:0];
    timeout_skip_o = 1'b0;
    if (act_o == ACT_TIMER_DROP) begin
      row_o.on_wheel = 1'b0;
    end else if (act_o == ACT_TIMER_WAIT) begin
      insert_valid_o = 1'b1;
    end else if (act_o == ACT_TIMEOUT) begin
      timeout_skip_o = 1'b1;
      if (held_after) begin
        row_o.deadline  = new_deadline;
        insert_valid_o  = 1'b1;
        insert_bucket_o = new_deadline[BUCKET_W-1:0];
      end else begin
        row_o.armed = 1'b0;
        row_o.on_wheel = 1'b0;
      end
    end else if (row_write_o) begin
      if (row_base.synced && held_after) begin
        if (adv_nonzero || !row_i.armed) begin
          row_o.armed = 1'b1;
          row_o.deadline = new_deadline;
          row_o.timeout_ticks = timeout_ticks_i;
        end
        if (!row_i.on_wheel) begin
          row_o.on_wheel  = 1'b1;
          insert_valid_o  = 1'b1;
          insert_bucket_o = row_o.deadline[BUCKET_W-1:0];
        end
      end else begin
        row_o.armed = 1'b0;
      end
    end
  end

  // Held-cell counter change
  assign count_slice_o = hold ? op_i.desc.slice : row_i.hold_slice;
  assign count_add_o   = hold ? op_i.desc.ncells : '0;

  // Release job, in serial order from its start
  always_comb begin
    pkt_index = '0;
    if (act_o == ACT_CAP) begin
      pkt_index = WIN_W'(scan_i.offset - SEQ_W'(1));
    end else if (flush || (act_o == ACT_JUMP_RELEASE) || (act_o == ACT_JUMP_CAP)) begin
      pkt_index = WIN_W'(WINDOW - 1);
    end

    job_o.start = (act_o == ACT_RELEASE) ? base : base + WIN_W'(1);
    job_o.handle = row_i.handle;
    job_o.pkt_valid = pkt_job;
    job_o.pkt_index = pkt_index;
    job_o.pkt_handle = op_i.desc.head;
    if ((act_o == ACT_SYNC) || forward || (act_o == ACT_PASS) || op_i.timer && !(act_o == ACT_TIMEOUT)) begin
      job_o.mask = '0;
    end else if (act_o == ACT_RELEASE) begin
      job_o.mask = released_rot;
    end else begin
      job_o.mask = released_rot >> 1;
    end
    if (pkt_job) begin
      job_o.mask = job_o.mask | (WINDOW'(1) << pkt_index);
    end
    job_o.valid = |job_o.mask;
  end

  `GK_ASSERT_STATIC(window_power_of_two, (WINDOW >= 4) && ((WINDOW & (WINDOW - 1)) == 0))

endmodule
