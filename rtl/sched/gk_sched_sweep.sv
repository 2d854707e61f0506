// Head cost recompute after a commit
module gk_sched_sweep
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       commit_i,
    input  logic                                       phase_b_i,
    input  gk_slice_cfg_t  [NUM_SLICES-1:0]            slice_cfg_i,
    // Only the link inverse is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  gk_global_cfg_t                             global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic           [HEAD_PTR_W-1:0]            peek_slot_o,
    input  logic           [NUM_SLICES-1:0][LEN_W-1:0] peek_len_i,
    output logic                                       fix_valid_o,
    output logic           [   SLICE_W-1:0]            fix_slice_o,
    output logic           [HEAD_PTR_W-1:0]            fix_slot_o,
    output logic           [     LEN_W-1:0]            fix_len_o,
    output gk_cost_t                                   fix_cost_o,
    output logic                                       soon_o,
    output logic                                       switch_o,
    output logic                                       load_o,
    output logic                                       idle_o
);

  `include "gk_assert.svh"

  logic scan_q, last;
  logic [HEAD_PTR_W-1:0] slot_q;
  logic [SLICE_W-1:0] slice_q;

  logic read_valid_q, read_last_q;
  logic [HEAD_PTR_W-1:0] read_slot_q;
  logic [SLICE_W-1:0] read_slice_q;
  logic [LEN_W-1:0] read_len_q;

  logic mul_valid_q, mul_last_q;
  logic [HEAD_PTR_W-1:0] mul_slot_q;
  logic [SLICE_W-1:0] mul_slice_q;
  logic [LEN_W-1:0] mul_len_q;
  gk_part_t part_w_q, part_l_q, part_c_q;

  logic done_q, soon_q;

  // Walk every physical slot, slices inside slots, and start again on every commit. Slots do not
  // move when a packet leaves, so a walk by slot sees every packet held throughout.
  assign last = (slot_q == HEAD_PTR_W'(HEAD_DEPTH - 1)) && (slice_q == SLICE_W'(NUM_SLICES - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_q  <= 1'b0;
      slot_q  <= '0;
      slice_q <= '0;
    end else if (commit_i) begin
      scan_q  <= 1'b1;
      slot_q  <= '0;
      slice_q <= '0;
    end else if (scan_q) begin
      scan_q  <= !last;
      slice_q <= slice_q + 1'b1;
      if (slice_q == SLICE_W'(NUM_SLICES - 1)) begin
        slice_q <= '0;
        slot_q  <= slot_q + 1'b1;
      end
    end
  end

  assign peek_slot_o = slot_q;

  // Read the length held in the slot
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
      read_last_q  <= 1'b0;
      read_slot_q  <= '0;
      read_slice_q <= '0;
      read_len_q   <= '0;
    end else begin
      read_valid_q <= scan_q && !commit_i;
      read_last_q  <= last;
      read_slot_q  <= slot_q;
      read_slice_q <= slice_q;
      read_len_q   <= peek_len_i[slice_q];
    end
  end

  // Multiply with the newest inverses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mul_valid_q <= 1'b0;
      mul_last_q  <= 1'b0;
      mul_slot_q  <= '0;
      mul_slice_q <= '0;
      mul_len_q   <= '0;
      part_w_q    <= '0;
      part_l_q    <= '0;
      part_c_q    <= '0;
    end else begin
      mul_valid_q <= read_valid_q && !commit_i;
      mul_last_q  <= read_last_q;
      mul_slot_q  <= read_slot_q;
      mul_slice_q <= read_slice_q;
      mul_len_q   <= read_len_q;
      part_w_q    <= part_mul(read_len_q, slice_cfg_i[read_slice_q].inv_weight);
      part_l_q    <= part_mul(read_len_q, global_cfg_i.link_inv);
      part_c_q    <= part_mul(read_len_q, slice_cfg_i[read_slice_q].commit_inv_rate);
    end
  end

  // Write the new costs into the second field of the slot
  assign fix_valid_o = mul_valid_q && !commit_i;
  assign fix_slice_o = mul_slice_q;
  assign fix_slot_o = mul_slot_q;
  assign fix_len_o = mul_len_q;
  assign fix_cost_o = '{
          wcost: part_sum(part_w_q),
          lcost: part_sum(part_l_q),
          ccost: part_sum(part_c_q)
      };

  // Switch in the first second cycle after the last write. The cycle before it is a first cycle,
  // in which the in-force settings are loaded and the winner precomputes with the new costs, so a
  // commit that arrives in the switch cycle itself no longer cancels it.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= 1'b0;
      soon_q <= 1'b0;
    end else begin
      soon_q <= soon_o;
      if (commit_i || soon_o) begin
        done_q <= 1'b0;
      end else if (mul_valid_q && mul_last_q) begin
        done_q <= 1'b1;
      end
    end
  end

  assign soon_o   = done_q && !phase_b_i && !commit_i;
  assign switch_o = soon_q;
  assign idle_o   = !(commit_i || scan_q || read_valid_q || mul_valid_q || done_q || soon_q);
  assign load_o   = soon_o || idle_o;

  // The walk ends exactly once per commit, and the switch falls in a second cycle
  `GK_ASSERT(done_after_walk_a, mul_valid_q && mul_last_q && !commit_i |=> done_q)
  `GK_ASSERT(switch_in_phase_b_a, switch_o |-> phase_b_i)
  `GK_ASSERT_NEVER(fix_after_done_a, fix_valid_o && done_q)

endmodule
