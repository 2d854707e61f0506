// Reorder classification, first stage
module gk_reorder_scan
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // The scan reads the maps and the sequence number only
    input  gk_ctx_row_t row_i,
    input  gk_ro_op_t   op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output gk_ro_scan_t scan_o
);

  `include "gk_assert.svh"

  logic [ SEQ_W-1:0] seq;
  logic [ WIN_W-1:0] slot;
  logic [ WIN_W-1:0] base;
  logic [ SEQ_W-1:0] offset;
  logic [WINDOW-1:0] held_rot;
  logic [WINDOW-1:0] run_end;
  logic [ POS_W-1:0] adv_timeout;
  logic [ SEQ_W-1:0] jump_excess;
  logic [ WIN_W-1:0] jump_shift;
  logic [WINDOW-1:0] held_from_jump;
  logic [ POS_W-1:0] run_from_jump;
  logic [ POS_W-1:0] run_limit;
  logic [ POS_W-1:0] jump_run;

  assign seq = op_i.desc.seq;
  assign slot = seq[WIN_W-1:0];
  assign base = row_i.expected[WIN_W-1:0];

  // Read the distance and the rotated map from local signals, never back from scan_o, because
  // a block that reads the struct it writes is not rerun by a simulator that orders whole signals

  // Serial distance and its class
  assign offset = seq - row_i.expected;
  assign scan_o.offset = offset;
  assign scan_o.dist_zero = offset == '0;
  assign scan_o.in_window = (offset != '0) && (offset < SEQ_W'(WINDOW));
  assign scan_o.jump = !offset[SEQ_W-1] && (offset >= SEQ_W'(WINDOW));
  assign scan_o.behind_near = &offset[SEQ_W-1:WIN_W];

  // Slot lookups
  assign scan_o.held_at_seq = row_i.held[slot];
  assign scan_o.released_at_seq = row_i.released[slot];
  assign scan_o.forward_at_seq = row_i.forward[slot];

  // Rotate the held map so that bit i is number E + i
  assign held_rot = rot_down(row_i.held, base);
  assign scan_o.held_rot = held_rot;
  assign scan_o.any_held = |row_i.held;

  // End of the held run after E
  assign scan_o.adv_zero = first_zero(held_rot | WINDOW'(1));

  // End of the held run after the packet
  assign scan_o.adv_cap = first_zero(held_rot | below(offset + SEQ_W'(1)));

  // End of the first held run, for a timeout: the lowest number after a held one that is free
  assign run_end = {held_rot[WINDOW-2:0] & ~held_rot[WINDOW-1:1], 1'b0};
  assign adv_timeout = first_zero(~run_end);
  assign scan_o.adv_timeout = adv_timeout;

  // Jump target E = seq - 63 and the held run that starts there
  assign jump_excess = offset - SEQ_W'(WINDOW - 1);
  assign jump_shift = slot + WIN_W'(1) - base;

  // Rotate the map to the target by the packet's own number, which is known before the row is
  // read, and cut the run at the end of the window instead of shifting the map by the distance
  assign held_from_jump = rot_down(row_i.held, slot + WIN_W'(1));
  assign run_from_jump = first_zero(held_from_jump);
  assign run_limit = POS_W'(WINDOW) - POS_W'(jump_shift);
  assign jump_run = (run_from_jump < run_limit) ? run_from_jump : run_limit;

  // Add within the window, where the excess equals the shift
  always_comb begin
    if (jump_excess >= SEQ_W'(WINDOW)) begin
      scan_o.adv_jump = jump_excess;
      scan_o.jump_through = 1'b0;
    end else begin
      scan_o.adv_jump = SEQ_W'(POS_W'(jump_shift) + jump_run);
      scan_o.jump_through = (jump_shift == WIN_W'(1)) && (jump_run == POS_W'(WINDOW - 1));
    end
  end

  `GK_ASSERT_STATIC(window_power_of_two, (WINDOW >= 4) && ((WINDOW & (WINDOW - 1)) == 0))

endmodule
