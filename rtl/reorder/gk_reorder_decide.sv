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

  logic [SEQ_W-1:0] expected;
  logic [WIN_W-1:0] base;
  logic [WIN_W-1:0] slot;
  logic [TICK_W-1:0] late_by;
  logic due;
  logic cap_fail;
  logic [SEQ_W-1:0] adv;
  logic hold;
  logic in_order;
  logic forward;
  logic flush;
  logic pkt_job;
  logic [WIN_W-1:0] pkt_index;
  logic [WINDOW-1:0] passed_rot;
  logic [WINDOW-1:0] low_rot;
  logic [WINDOW-1:0] released_rot;
  logic [WINDOW-1:0] held_next_rot;
  logic [WINDOW-1:0] released_next_rot;
  logic [WINDOW-1:0] forward_next_rot;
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
    adv   = '0;
    if (op_i.timer) begin
      if (!row_i.armed) begin
        act_o = ACT_TIMER_DROP;
      end else if (!due) begin
        act_o = ACT_TIMER_WAIT;
      end else begin
        act_o = ACT_TIMEOUT;
        adv   = SEQ_W'(scan_i.adv_timeout);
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
        adv   = SEQ_W'(scan_i.adv_zero);
      end
    end else if (scan_i.in_window) begin
      if (scan_i.held_at_seq) begin
        act_o = ACT_DUPLICATE;
      end else if (cap_fail) begin
        act_o = ACT_CAP;
        adv   = SEQ_W'(scan_i.adv_cap);
      end else begin
        act_o = ACT_HOLD;
      end
    end else if (scan_i.jump) begin
      if (scan_i.jump_through) begin
        act_o = ACT_JUMP_RELEASE;
        adv   = scan_i.offset + SEQ_W'(1);
      end else if (cap_fail) begin
        act_o = ACT_JUMP_CAP;
        adv   = scan_i.offset + SEQ_W'(1);
      end else begin
        act_o = ACT_JUMP_HOLD;
        adv   = scan_i.adv_jump;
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

  // Numbers passed by E, and those that fall out of the released map
  assign passed_rot = flush ? '1 : below(adv);
  assign low_rot = below_beyond_window(adv);
  assign released_rot = scan_i.held_rot & passed_rot;
  assign held_next_rot = scan_i.held_rot & ~passed_rot;
  assign released_next_rot = (scan_i.released_rot & ~passed_rot) | (released_rot & ~low_rot);
  assign forward_next_rot = scan_i.forward_rot & ~passed_rot;
  assign released_held_o = rot_up(released_rot, base);
  assign released_span_o = (flush || (adv >= SEQ_W'(WINDOW))) ? POS_W'(WINDOW) : POS_W'(adv);

  // Next row
  always_comb begin
    row_base = row_i;
    row_base.expected = expected + adv;
    row_base.held = rot_up(held_next_rot, base);
    row_base.released = rot_up(released_next_rot, base);
    row_base.forward = rot_up(forward_next_rot, base);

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

  // Take the held flag from the unrotated maps to keep the rotation off the timer path
  assign held_after  = !flush && (act_o != ACT_SYNC) && ((|held_next_rot) || hold);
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
        if ((adv != '0) || !row_i.armed) begin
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
