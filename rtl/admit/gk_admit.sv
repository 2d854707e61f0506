// Packet admission
module gk_admit
  import gk_pkg::*;
  import gk_admit_pkg::*;
(
    input  logic                           clk_i,
    input  logic                           rst_ni,
    output logic                           init_done_o,
    input  gk_slice_cfg_t [NUM_SLICES-1:0] slice_cfg_i,
    input  logic          [ TIMEOUT_W-1:0] timeout_ticks_i,
    input  logic                           commit_i,
    output logic                           commit_busy_o,
    input  logic                           adm_req_valid_i,
    output logic                           adm_req_ready_o,
    input  gk_occ_t                        adm_req_i,
    output logic                           adm_rsp_valid_o,
    output gk_adm_rsp_t                    adm_rsp_o,
    input  logic                           eg_rel_valid_i,
    input  gk_occ_t                        eg_rel_i,
    input  logic                           ing_rel_valid_i,
    input  gk_occ_t                        ing_rel_i,
    input  logic                           ro_rel_valid_i,
    input  gk_occ_t                        ro_rel_i,
    output logic                           rel_afull_o,
    input  logic                           cap_req_valid_i,
    output logic                           cap_req_ready_o,
    input  logic                           cap_req_write_i,
    input  logic          [    FLOW_W-1:0] cap_req_flow_i,
    input  logic          [CELL_CNT_W-1:0] cap_req_value_i,
    output logic                           cap_rsp_valid_o,
    output logic          [CELL_CNT_W-1:0] cap_rsp_value_o
);

  `include "gk_assert.svh"

  localparam int unsigned PAUSE_W = $clog2(COMMIT_PAUSE);
  localparam int unsigned X_W = CELL_CNT_W + 2;

  logic                                              init_done;
  logic                                              first_q;
  logic          [      PAUSE_W-1:0]                 pause_q;
  logic                                              paused;
  logic                                              req_go;
  logic                                              cap_go;
  logic                                              rel_pop;
  logic                                              req_held;
  logic                                              cap_held;

  logic          [NUM_REL_PORTS-1:0]                 rel_valid;
  gk_occ_t                                           rel             [NUM_REL_PORTS];
  gk_rel_entry_t                                     rel_entry       [NUM_REL_PORTS];
  logic                                              relq_valid;
  gk_rel_entry_t                                     relq_head;
  logic          [       PEND_W-1:0]                 pend_cells;

  logic                                              cmd_valid;
  gk_flow_cmd_t                                      cmd;
  logic          [   CELL_CNT_W-1:0]                 check_occ;
  logic          [   CELL_CNT_W-1:0]                 check_cap;

  logic          [   NUM_SLICES-1:0][CELL_CNT_W-1:0] reserved;
  logic          [   CELL_CNT_W-1:0]                 view_occ;
  logic          [   CELL_CNT_W-1:0]                 view_total;
  logic          [  PKT_CELLS_W-1:0]                 view_extra;
  logic          [       USED_W-1:0]                 used;

  // Stage 1: request with its slice settings
  logic                                              s1_valid_q;
  logic          [      SLICE_W-1:0]                 s1_slice_q;
  logic          [  PKT_CELLS_W-1:0]                 s1_ncells_q;
  logic          [   CELL_CNT_W-1:0]                 s1_reserved_q;
  logic signed   [      ALPHA_W-1:0]                 s1_alpha_q;
  gk_ro_cfg_t                                        s1_ro_cfg_q;
  logic signed   [          X_W-1:0]                 s1_over;
  logic          [          X_W-1:0]                 s1_need;
  logic                                              s1_buffer_ok;

  // Stage 2: slice terms ready for the shared-pool check
  logic                                              s2_valid_q;
  logic          [      SLICE_W-1:0]                 s2_slice_q;
  logic          [  PKT_CELLS_W-1:0]                 s2_ncells_q;
  logic signed   [      ALPHA_W-1:0]                 s2_alpha_q;
  gk_ro_cfg_t                                        s2_ro_cfg_q;
  logic                                              s2_in_reserve_q;
  logic          [          X_W-1:0]                 s2_over_q;
  logic          [          X_W-1:0]                 s2_need_q;
  logic                                              s2_buffer_ok_q;
  logic          [  PKT_CELLS_W-1:0]                 s2_extra_q;
  logic          [       PEND_W-1:0]                 s2_pend_q;
  logic          [        CMP_W-1:0]                 s2_used;
  logic          [        CMP_W-1:0]                 s2_need_sum;
  logic          [        CMP_W-1:0]                 s2_alpha_lhs;
  logic          [        CMP_W-1:0]                 s2_alpha_rhs;
  logic                                              s2_flow_ok;
  logic                                              s2_shared_ok;
  logic                                              s2_slice_ok;

  // Stage 3: decision
  logic                                              s3_valid_q;
  logic                                              s3_admit_q;
  gk_drop_e                                          s3_reason_q;
  logic          [      SLICE_W-1:0]                 s3_slice_q;
  logic          [  PKT_CELLS_W-1:0]                 s3_ncells_q;
  gk_ro_cfg_t                                        s3_ro_cfg_q;

  // Count the pause after a commit
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b1;
      pause_q <= '0;
    end else begin
      first_q <= 1'b0;
      if (commit_i) begin
        pause_q <= PAUSE_W'(COMMIT_PAUSE - 1);
      end else if (pause_q != '0) begin
        pause_q <= pause_q - 1'b1;
      end
    end
  end

  assign paused = commit_i || (pause_q != '0);
  assign commit_busy_o = paused;
  assign init_done_o = init_done;

  // Pick one flow command per cycle, admissions first
  assign adm_req_ready_o = init_done && !paused;
  assign req_go = adm_req_valid_i && adm_req_ready_o;
  assign cap_req_ready_o = init_done && !req_go;
  assign cap_go = cap_req_valid_i && cap_req_ready_o;
  assign rel_pop = init_done && !req_go && !cap_go && relq_valid;

  always_comb begin
    cmd_valid = req_go || cap_go || rel_pop;
    cmd.op = OP_RELEASE;
    cmd.flow = relq_head.flow;
    cmd.ncells = relq_head.ncells;
    cmd.value = cap_req_value_i;
    if (req_go) begin
      cmd.op = OP_ADMIT;
      cmd.flow = adm_req_i.flow;
      cmd.ncells = adm_req_i.ncells;
    end else if (cap_go) begin
      cmd.op   = cap_req_write_i ? OP_CAP_WRITE : OP_CAP_READ;
      cmd.flow = cap_req_flow_i;
    end
  end

  // Queue releases for the flow RAM
  assign rel_valid = {ro_rel_valid_i, ing_rel_valid_i, eg_rel_valid_i};
  assign rel[0] = eg_rel_i;
  assign rel[1] = ing_rel_i;
  assign rel[2] = ro_rel_i;

  always_comb begin
    for (int p = 0; p < NUM_REL_PORTS; p++) begin
      rel_entry[p].flow   = rel[p].flow;
      rel_entry[p].ncells = rel[p].ncells;
    end
  end

  gk_admit_relq u_relq (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (rel_valid),
      .push_i       (rel_entry),
      .pop_i        (rel_pop),
      .head_valid_o (relq_valid),
      .head_o       (relq_head),
      .lookup_flow_i(adm_req_i.flow),
      .pend_cells_o (pend_cells),
      .afull_o      (rel_afull_o)
  );

  gk_admit_flow u_flow (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (init_done),
      .cmd_valid_i    (cmd_valid),
      .cmd_i          (cmd),
      .admit_i        (s3_admit_q),
      .check_occ_o    (check_occ),
      .check_cap_o    (check_cap),
      .cap_rsp_valid_o(cap_rsp_valid_o),
      .cap_rsp_value_o(cap_rsp_value_o)
  );

  // Slice occupancy
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      reserved[s] = slice_cfg_i[s].reserved;
    end
  end

  gk_admit_occ u_occ (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .start_i        (commit_i || first_q),
      .reserved_i     (reserved),
      .rel_valid_i    (rel_valid),
      .rel_i          (rel),
      .charge_valid_i (s3_valid_q && s3_admit_q),
      .charge_slice_i (s3_slice_q),
      .charge_ncells_i(s3_ncells_q),
      .query_slice_i  (s1_slice_q),
      .view_occ_o     (view_occ),
      .view_total_o   (view_total),
      .view_extra_o   (view_extra),
      .used_o         (used)
  );

  // Sample the request and its slice settings
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_slice_q    <= '0;
      s1_ncells_q   <= '0;
      s1_reserved_q <= '0;
      s1_alpha_q    <= '0;
      s1_ro_cfg_q   <= '0;
    end else begin
      s1_valid_q    <= req_go;
      s1_slice_q    <= adm_req_i.slice;
      s1_ncells_q   <= adm_req_i.ncells;
      s1_reserved_q <= slice_cfg_i[adm_req_i.slice].reserved;
      s1_alpha_q    <= slice_cfg_i[adm_req_i.slice].alpha_shift;
      s1_ro_cfg_q   <= '{
          reorder_enable: slice_cfg_i[adm_req_i.slice].reorder_enable,
          held_cap: slice_cfg_i[adm_req_i.slice].held_cap,
          timeout_ticks: timeout_ticks_i
      };
    end
  end

  // Work out the cells past the reservation and the shared cells needed
  assign s1_over = $signed(
      X_W'(view_occ)
  ) + $signed(
      X_W'(s1_ncells_q)
  ) - $signed(
      X_W'(s1_reserved_q)
  );
  assign s1_need = (view_occ >= s1_reserved_q) ? X_W'(s1_ncells_q) : X_W'(s1_over);
  assign s1_buffer_ok = ({1'b0, view_total} + (CELL_CNT_W + 1)'(s1_ncells_q))
      <= (CELL_CNT_W + 1)'(NUM_CELLS);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q      <= 1'b0;
      s2_slice_q      <= '0;
      s2_ncells_q     <= '0;
      s2_alpha_q      <= '0;
      s2_ro_cfg_q     <= '0;
      s2_in_reserve_q <= 1'b0;
      s2_over_q       <= '0;
      s2_need_q       <= '0;
      s2_buffer_ok_q  <= 1'b0;
      s2_extra_q      <= '0;
      s2_pend_q       <= '0;
    end else begin
      s2_valid_q      <= s1_valid_q;
      s2_slice_q      <= s1_slice_q;
      s2_ncells_q     <= s1_ncells_q;
      s2_alpha_q      <= s1_alpha_q;
      s2_ro_cfg_q     <= s1_ro_cfg_q;
      s2_in_reserve_q <= (s1_over <= 0);
      s2_over_q       <= (s1_over <= 0) ? '0 : X_W'(s1_over);
      s2_need_q       <= (s1_over <= 0) ? '0 : s1_need;
      s2_buffer_ok_q  <= s1_buffer_ok;
      s2_extra_q      <= view_extra;
      s2_pend_q       <= pend_cells;
    end
  end

  // Check the flow cap against occupancy less the releases still queued
  assign s2_flow_ok = ((CELL_CNT_W + 1)'(check_occ) + (CELL_CNT_W + 1)'(s2_ncells_q))
      <= ((CELL_CNT_W + 1)'(check_cap) + (CELL_CNT_W + 1)'(s2_pend_q));

  // Check need <= free and over <= alpha x free, with free = N - used and
  // the shift moved to the other side so no subtraction comes first
  assign s2_used = CMP_W'(used) + CMP_W'(s2_extra_q);
  assign s2_need_sum = CMP_W'(s2_need_q) + s2_used;

  always_comb begin
    if (s2_alpha_q >= 0) begin
      s2_alpha_lhs = CMP_W'(s2_over_q) + (s2_used << s2_alpha_q);
      s2_alpha_rhs = CMP_W'(NUM_CELLS) << s2_alpha_q;
    end else begin
      s2_alpha_lhs = (CMP_W'(s2_over_q) << (-s2_alpha_q)) + s2_used;
      s2_alpha_rhs = CMP_W'(NUM_CELLS);
    end
  end

  assign s2_shared_ok = ((s2_need_q == '0) || (s2_need_sum <= CMP_W'(NUM_CELLS)))
      && (s2_alpha_lhs <= s2_alpha_rhs);
  assign s2_slice_ok = s2_in_reserve_q || s2_shared_ok;

  // Decide, flow cap before buffer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q  <= 1'b0;
      s3_admit_q  <= 1'b0;
      s3_reason_q <= DROP_NONE;
      s3_slice_q  <= '0;
      s3_ncells_q <= '0;
      s3_ro_cfg_q <= '0;
    end else begin
      s3_valid_q  <= s2_valid_q;
      s3_admit_q  <= s2_valid_q && s2_flow_ok && s2_buffer_ok_q && s2_slice_ok;
      s3_slice_q  <= s2_slice_q;
      s3_ncells_q <= s2_ncells_q;
      s3_ro_cfg_q <= s2_ro_cfg_q;
      if (!s2_flow_ok) begin
        s3_reason_q <= DROP_FLOW_CAP;
      end else if (!(s2_buffer_ok_q && s2_slice_ok)) begin
        s3_reason_q <= DROP_BUFFER;
      end else begin
        s3_reason_q <= DROP_NONE;
      end
    end
  end

  assign adm_rsp_valid_o = s3_valid_q;
  assign adm_rsp_o.admit = s3_admit_q;
  assign adm_rsp_o.reason = s3_reason_q;
  assign adm_rsp_o.ro_cfg = s3_ro_cfg_q;

  // Check the request timing
  assign req_held = adm_req_valid_i && !adm_req_ready_o;
  assign cap_held = cap_req_valid_i && !cap_req_ready_o;

  `GK_ASSERT(RequestSpacing, req_go |=> !adm_req_valid_i)
  `GK_ASSERT(RequestStays, req_held |=> adm_req_valid_i)
  `GK_ASSERT(RequestStable, req_held |=> $stable(adm_req_i))
  `GK_ASSERT(ResponseAfterRequest, req_go |-> ##3 adm_rsp_valid_o)
  `GK_ASSERT(ResponseHasRequest, adm_rsp_valid_o |-> $past(req_go, 3))
  `GK_ASSERT(CapRequestStays, cap_held |=> cap_req_valid_i)
  `GK_ASSERT(CapRequestStable, cap_held |=> $stable({cap_req_write_i, cap_req_flow_i,
                                                     cap_req_value_i}))
  `GK_ASSERT(CapResponse, cap_go |-> ##2 cap_rsp_valid_o)
  `GK_ASSERT(NoReleaseDuringInit, init_done || (rel_valid == '0))
  `GK_ASSERT_KNOWN(ResponseKnown, adm_rsp_valid_o ? adm_rsp_o : '0)

  `GK_ASSERT_STATIC(PauseFits, COMMIT_PAUSE <= (1 << PAUSE_W))

endmodule
