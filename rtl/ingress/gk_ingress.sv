// Ingress stream sink
module gk_ingress
  import gk_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset in their disable clause
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Stream from the classifier
    input  logic [    DATA_W-1:0] s_axis_tdata_i,
    input  logic [    KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                  s_axis_tlast_i,
    input  logic [TUSER_IN_W-1:0] s_axis_tuser_i,
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,
    input  logic                  init_done_i,
    output logic                  open_o,

    // Admission
    output logic        adm_req_valid_o,
    input  logic        adm_req_ready_i,
    output gk_occ_t     adm_req_o,
    input  logic        adm_rsp_valid_i,
    input  gk_adm_rsp_t adm_rsp_i,
    input  logic        adm_rel_afull_i,
    output logic        rel_valid_o,
    output gk_occ_t     rel_o,

    // Buffer manager
    input  logic                       wr_slot_i,
    input  logic                       alloc_valid_i,
    input  logic      [    CELL_W-1:0] alloc_cell_i,
    output logic                       alloc_pop_o,
    output logic                       link_wr_valid_o,
    output logic      [    CELL_W-1:0] link_wr_cell_o,
    output logic      [    CELL_W-1:0] link_wr_next_o,
    output logic                       buf_wr_valid_o,
    output logic      [     ROW_W-1:0] buf_wr_row_o,
    output logic      [ROW_DATA_W-1:0] buf_wr_data_o,
    output logic                       splice_valid_o,
    input  logic                       splice_ready_i,
    output gk_chain_t                  splice_o,

    // Descriptors, packet info and drops
    output logic                   desc_valid_o,
    output gk_desc_t               desc_o,
    input  logic                   desc_afull_i,
    output logic                   pinfo_wr_valid_o,
    output logic      [CELL_W-1:0] pinfo_wr_head_o,
    output gk_pinfo_t              pinfo_wr_o,
    output logic                   drop_valid_o,
    output gk_drop_t               drop_o,
    input  logic                   drop_afull_i
);

  `include "gk_assert.svh"

  localparam int unsigned ID_W = 5;
  localparam int unsigned NUM_IDS = 1 << ID_W;
  localparam int unsigned HDR1_BYTES = 34;
  localparam int unsigned ROW_DEPTH = 16;
  localparam int unsigned ROW_LIMIT = 8;
  localparam int unsigned FATE_DEPTH = 32;
  localparam int unsigned CACHE_DEPTH = 16;
  localparam int unsigned SPARE_W = $clog2(CACHE_DEPTH) + 3;
  localparam logic signed [SPARE_W-1:0] SPARE_MIN = 4;
  localparam int unsigned ALIVE_LIMIT = NUM_IDS - 4;
  localparam int unsigned SPLICE_DEPTH = 16;
  localparam int unsigned DROP_DEPTH = 8;
  localparam int unsigned STAMP_W = 8;
  localparam int unsigned ROW_COUNT_W = $clog2(ROW_DEPTH) + 1;
  localparam int unsigned FATE_COUNT_W = $clog2(FATE_DEPTH) + 1;
  localparam int unsigned SPLICE_PTR_W = $clog2(SPLICE_DEPTH);
  localparam int unsigned SPLICE_COUNT_W = SPLICE_PTR_W + 1;
  localparam int unsigned DROP_COUNT_W = $clog2(DROP_DEPTH) + 1;
  // Cycles from the stage that sees tlast to the descriptor stage. It covers a full staging
  // buffer drained at one row per two cycles.
  localparam int unsigned FINISH_WAIT = 2 * (ROW_LIMIT + 2) + 4;
  // Cycles from the admission answer to the descriptor stage, so that the descriptor leaves no
  // earlier than 19 cycles after the decision slot. A slot on time never binds, because the slot
  // of a one-beat packet comes 7 cycles after its tlast.
  localparam int unsigned SLOT_WAIT = 14;
  localparam int unsigned COUNT_W = LEN_W + 1;
  localparam int unsigned INDEX_W = $clog2(KEEP_W) + 1;

  typedef struct packed {
    logic [ID_W-1:0]    id;
    logic [STAMP_W-1:0] stamp;
  } finish_entry_t;

  genvar g;

  // Accept beats
  logic                      tready_q;
  logic                      accept;
  logic                      in_packet_q;

  logic                      beat_valid_q;
  logic                      beat_first_q;
  logic                      beat_last_q;
  logic         [DATA_W-1:0] beat_data_q;
  logic         [KEEP_W-1:0] beat_keep_q;
  gk_tuser_in_t              beat_user_q;

  assign s_axis_tready_o = tready_q;
  assign accept = s_axis_tvalid_i && tready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_packet_q  <= 1'b0;
      beat_valid_q <= 1'b0;
      beat_first_q <= 1'b0;
      beat_last_q  <= 1'b0;
    end else begin
      beat_valid_q <= accept;
      if (accept) begin
        in_packet_q  <= !s_axis_tlast_i;
        beat_first_q <= !in_packet_q;
        beat_last_q  <= s_axis_tlast_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      beat_data_q <= s_axis_tdata_i;
      beat_keep_q <= s_axis_tkeep_i;
      beat_user_q <= s_axis_tuser_i;
    end
  end

  // Count bytes and check tkeep
  logic [   ID_W-1:0] next_id_q;
  logic [   ID_W-1:0] packet_id_q;
  logic [  LEN_W-1:0] length_q;
  logic [COUNT_W-1:0] count_q;
  logic [        1:0] index_q;
  logic               past_decision_q;
  logic               early_error_q;
  logic               bad_q;
  logic               dropped_q;

  logic [   ID_W-1:0] beat_id;
  logic [  LEN_W-1:0] beat_length;
  logic [        1:0] beat_index;
  logic               beat_past_decision;
  logic [INDEX_W-1:0] beat_bytes;
  logic [COUNT_W-1:0] beat_count;
  logic               keep_full;
  logic               keep_contiguous;
  logic               beat_error;
  logic               fate_drops_beat;
  logic               beat_dropped;
  logic               beat_skip;
  logic               late_error;
  logic               push_valid;
  logic               push_cell;
  logic               push_close;
  logic [ DATA_W-1:0] masked_data;

  always_comb begin
    beat_bytes = '0;
    for (int i = 0; i < KEEP_W; i++) begin
      if (beat_keep_q[i]) begin
        beat_bytes = INDEX_W'(i + 1);
      end
    end
  end

  for (g = 0; g < KEEP_W; g++) begin : gen_mask
    assign masked_data[8*g+:8] = beat_keep_q[g] ? beat_data_q[8*g+:8] : 8'h00;
  end

  assign beat_id = beat_first_q ? next_id_q : packet_id_q;
  assign beat_length = beat_first_q ? beat_user_q.length : length_q;
  assign beat_index = beat_first_q ? 2'd0 : index_q;
  assign beat_past_decision = !beat_first_q && past_decision_q;
  assign beat_count = (beat_first_q ? '0 : count_q) + COUNT_W'(beat_bytes);
  assign keep_full = &beat_keep_q;
  assign keep_contiguous = (beat_keep_q != '0) && ((beat_keep_q & (beat_keep_q + 1'b1)) == '0);
  assign beat_error = (beat_last_q ? !keep_contiguous : !keep_full) ||
      (beat_count > COUNT_W'(beat_length)) ||
      (beat_last_q && (beat_count != COUNT_W'(beat_length)));

  // Stop staging a packet once it is known to be dropped or has failed after its decision
  assign beat_dropped = dropped_q || fate_drops_beat;
  assign beat_skip = beat_past_decision && (bad_q || beat_dropped);
  assign late_error = beat_valid_q && beat_past_decision && !beat_skip && beat_error;
  assign push_valid = beat_valid_q && !beat_skip && !late_error;
  assign push_cell = push_valid && (beat_index == 2'd0);
  assign push_close = late_error ||
      (beat_valid_q && beat_past_decision && beat_last_q && beat_dropped && !bad_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_id_q <= '0;
      bad_q <= 1'b0;
      dropped_q <= 1'b0;
      past_decision_q <= 1'b0;
      index_q <= '0;
    end else begin
      if (beat_valid_q) begin
        if (beat_first_q) begin
          next_id_q <= next_id_q + 1'b1;
        end
        index_q <= beat_index + 1'b1;
        past_decision_q <= beat_past_decision || (beat_index == 2'd1);
        bad_q <= !beat_first_q && (bad_q || late_error);
      end
      if (beat_valid_q && beat_first_q) begin
        dropped_q <= 1'b0;
      end else if (fate_drops_beat) begin
        dropped_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q) begin
      packet_id_q <= beat_id;
      length_q <= beat_length;
      count_q <= beat_count;
      early_error_q <= (!beat_first_q && early_error_q) || beat_error;
    end
  end

  // Launch the parse at the decision beat. A one-beat packet launches a cycle late, because a
  // two-beat packet may have decided in the cycle before and requests must stay two apart.
  logic                            launch_valid_q;
  logic         [        ID_W-1:0] launch_id_q;
  logic                            launch_error_q;
  logic         [HDR1_BYTES*8-1:0] header1_q;
  logic         [      DATA_W-1:0] header0_q;
  gk_tuser_in_t                    tuser_q;
  logic                            single_pending_q;
  logic                            single_error_q;
  logic                            second_beat;

  assign second_beat = beat_valid_q && !beat_first_q && (index_q == 2'd1) && !past_decision_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launch_valid_q   <= 1'b0;
      single_pending_q <= 1'b0;
    end else begin
      launch_valid_q   <= second_beat || single_pending_q;
      single_pending_q <= beat_valid_q && beat_first_q && beat_last_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_first_q) begin
      header0_q <= masked_data;
      tuser_q <= beat_user_q;
      single_error_q <= beat_error;
    end
    if (second_beat) begin
      launch_id_q <= packet_id_q;
      launch_error_q <= early_error_q || beat_error;
      header1_q <= masked_data[HDR1_BYTES*8-1:0];
    end else if (single_pending_q) begin
      launch_id_q <= packet_id_q;
      launch_error_q <= single_error_q;
      header1_q <= '0;
    end
  end

  // Parse headers
  logic                 result_valid;
  logic     [ ID_W-1:0] result_id;
  gk_drop_e             result_reason;
  logic                 result_has_seq;
  logic     [SEQ_W-1:0] result_seq;

  gk_ingress_parse #(
      .ID_W(ID_W)
  ) u_parse (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .launch_valid_i  (launch_valid_q),
      .launch_id_i     (launch_id_q),
      .hdr0_i          (header0_q),
      .hdr1_i          (header1_q),
      .tuser_i         (tuser_q),
      .beat_error_i    (launch_error_q),
      .result_valid_o  (result_valid),
      .result_id_o     (result_id),
      .result_reason_o (result_reason),
      .result_has_seq_o(result_has_seq),
      .result_seq_o    (result_seq)
  );

  // Record packet state by id
  gk_tuser_in_t                    info_user_q    [NUM_IDS];
  logic          [    NUM_IDS-1:0] info_has_seq_q;
  logic          [      SEQ_W-1:0] info_seq_q     [NUM_IDS];
  logic          [    NUM_IDS-1:0] info_fated_q;
  logic          [    NUM_IDS-1:0] info_ripe_q;
  logic          [    NUM_IDS-1:0] info_admit_q;
  logic          [    NUM_IDS-1:0] info_bad_q;
  logic          [    NUM_IDS-1:0] info_done_q;
  gk_chain_t                       info_chain_q   [NUM_IDS];
  gk_ro_cfg_t                      info_ro_cfg_q  [NUM_IDS];

  logic                            fate_valid;
  logic          [       ID_W-1:0] fate_id;
  logic                            fate_admit;
  gk_drop_e                        fate_reason;
  logic          [    SLICE_W-1:0] fate_slice;
  logic          [PKT_CELLS_W-1:0] fate_ncells;
  gk_ro_cfg_t                      fate_ro_cfg;

  logic                            done_valid;
  logic          [       ID_W-1:0] done_id;
  gk_chain_t                       done_chain;

  logic                            finish_pop;
  finish_entry_t                   finish_head;

  assign fate_drops_beat = fate_valid && !fate_admit && (fate_id == packet_id_q) &&
      !(beat_valid_q && beat_first_q);

  // Delay each fate by the slot wait
  logic [SLOT_WAIT-2:0] ripe_valid_q;
  logic [     ID_W-1:0] ripe_id_q    [SLOT_WAIT-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ripe_valid_q <= '0;
    end else begin
      ripe_valid_q <= {ripe_valid_q[SLOT_WAIT-3:0], fate_valid};
    end
  end

  always_ff @(posedge clk_i) begin
    ripe_id_q[0] <= fate_id;
    for (int i = 1; i < SLOT_WAIT - 1; i++) begin
      ripe_id_q[i] <= ripe_id_q[i-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      info_fated_q <= '0;
      info_ripe_q  <= '0;
      info_bad_q   <= '0;
      info_done_q  <= '0;
    end else begin
      if (beat_valid_q && beat_first_q) begin
        info_fated_q[beat_id] <= 1'b0;
        info_ripe_q[beat_id]  <= 1'b0;
        info_bad_q[beat_id]   <= 1'b0;
        info_done_q[beat_id]  <= 1'b0;
      end
      if (fate_valid) begin
        info_fated_q[fate_id] <= 1'b1;
      end
      if (ripe_valid_q[SLOT_WAIT-2]) begin
        info_ripe_q[ripe_id_q[SLOT_WAIT-2]] <= 1'b1;
      end
      if (late_error) begin
        info_bad_q[beat_id] <= 1'b1;
      end
      if (done_valid) begin
        info_done_q[done_id] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_first_q) begin
      info_user_q[beat_id] <= beat_user_q;
    end
    if (result_valid) begin
      info_has_seq_q[result_id] <= result_has_seq;
      info_seq_q[result_id] <= result_seq;
    end
    if (fate_valid) begin
      info_admit_q[fate_id]  <= fate_admit;
      info_ro_cfg_q[fate_id] <= fate_ro_cfg;
    end
    if (done_valid) begin
      info_chain_q[done_id] <= done_chain;
    end
  end

  // Queue admission requests and wait for the answers
  gk_occ_t push_occ;

  assign push_occ = '{
          flow : info_user_q[result_id].flow[FLOW_W-1:0],
          slice: info_user_q[result_id].slice[SLICE_W-1:0],
          ncells: cells_for_len(info_user_q[result_id].length)
      };

  gk_ingress_adm #(
      .ID_W(ID_W)
  ) u_adm (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (result_valid),
      .push_id_i      (result_id),
      .push_reason_i  (result_reason),
      .push_occ_i     (push_occ),
      .adm_req_valid_o(adm_req_valid_o),
      .adm_req_ready_i(adm_req_ready_i),
      .adm_req_o      (adm_req_o),
      .adm_rsp_valid_i(adm_rsp_valid_i),
      .adm_rsp_i      (adm_rsp_i),
      .fate_valid_o   (fate_valid),
      .fate_id_o      (fate_id),
      .fate_admit_o   (fate_admit),
      .fate_reason_o  (fate_reason),
      .fate_slice_o   (fate_slice),
      .fate_ncells_o  (fate_ncells),
      .fate_ro_cfg_o  (fate_ro_cfg)
  );

  // Stage rows and write the buffer
  logic [ROW_COUNT_W-1:0]   rows_used;
  logic signed [SPARE_W-1:0]    cells_spare;
  logic [FATE_COUNT_W-1:0]  fates_used;

  gk_ingress_write #(
      .ID_W       (ID_W),
      .ROW_DEPTH  (ROW_DEPTH),
      .FATE_DEPTH (FATE_DEPTH),
      .CACHE_DEPTH(CACHE_DEPTH)
  ) u_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .push_valid_i   (push_valid),
      .push_high_i    (beat_index[0]),
      .push_end_i     (beat_last_q),
      .push_cell_i    (push_cell),
      .push_data_i    (beat_data_q),
      .close_i        (push_close),
      .rows_used_o    (rows_used),
      .cells_spare_o  (cells_spare),
      .fate_valid_i   (fate_valid),
      .fate_id_i      (fate_id),
      .fate_admit_i   (fate_admit),
      .fate_ncells_i  (fate_ncells),
      .fates_used_o   (fates_used),
      .done_valid_o   (done_valid),
      .done_id_o      (done_id),
      .done_chain_o   (done_chain),
      .wr_slot_i      (wr_slot_i),
      .alloc_valid_i  (alloc_valid_i),
      .alloc_cell_i   (alloc_cell_i),
      .alloc_pop_o    (alloc_pop_o),
      .link_wr_valid_o(link_wr_valid_o),
      .link_wr_cell_o (link_wr_cell_o),
      .link_wr_next_o (link_wr_next_o),
      .buf_wr_valid_o (buf_wr_valid_o),
      .buf_wr_row_o   (buf_wr_row_o),
      .buf_wr_data_o  (buf_wr_data_o)
  );

  // Queue packets at tlast until their outcome is due
  finish_entry_t               finish_mem_q      [NUM_IDS];
  logic          [     ID_W:0] finish_wr_q;
  logic          [     ID_W:0] finish_rd_q;
  logic          [STAMP_W-1:0] now_q;
  logic          [STAMP_W-1:0] finish_age;
  logic                        finish_head_valid;
  logic                        finish_due;
  logic                        finish_admit;
  logic                        finish_bad;
  logic                        finish_ready;
  logic                        splice_full;
  logic          [     ID_W:0] alive_q;
  gk_tuser_in_t                finish_user;
  gk_chain_t                   finish_chain;

  assign finish_head = finish_mem_q[finish_rd_q[ID_W-1:0]];
  assign finish_head_valid = finish_wr_q != finish_rd_q;
  assign finish_age = now_q - finish_head.stamp;
  assign finish_due = finish_head_valid && (finish_age >= STAMP_W'(FINISH_WAIT)) &&
      info_ripe_q[finish_head.id];
  assign finish_admit = info_admit_q[finish_head.id];
  assign finish_bad = info_bad_q[finish_head.id];
  assign finish_user = info_user_q[finish_head.id];
  assign finish_chain = info_chain_q[finish_head.id];
  assign finish_ready = info_fated_q[finish_head.id] &&
      (!finish_admit || info_done_q[finish_head.id]);
  assign finish_pop = finish_due && finish_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_q <= '0;
      finish_wr_q <= '0;
      finish_rd_q <= '0;
      alive_q <= '0;
    end else begin
      now_q <= now_q + 1'b1;
      if (beat_valid_q && beat_last_q) begin
        finish_wr_q <= finish_wr_q + 1'b1;
      end
      if (finish_pop) begin
        finish_rd_q <= finish_rd_q + 1'b1;
      end
      alive_q <= alive_q + (ID_W + 1)'(beat_valid_q && beat_first_q) - (ID_W + 1)'(finish_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_valid_q && beat_last_q) begin
      finish_mem_q[finish_wr_q[ID_W-1:0]] <= '{id: beat_id, stamp: now_q};
    end
  end

  // Send the descriptor and packet info, or release a failed packet
  logic finish_good;
  logic finish_fail;

  assign finish_good = finish_pop && finish_admit && !finish_bad;
  assign finish_fail = finish_pop && finish_admit && finish_bad;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      desc_valid_o <= 1'b0;
      pinfo_wr_valid_o <= 1'b0;
      rel_valid_o <= 1'b0;
    end else begin
      desc_valid_o <= finish_good;
      pinfo_wr_valid_o <= finish_good;
      rel_valid_o <= finish_fail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_pop) begin
      desc_o.head <= finish_chain.head;
      desc_o.tail <= finish_chain.tail;
      desc_o.ncells <= finish_chain.ncells;
      desc_o.len <= finish_user.length;
      desc_o.flow <= finish_user.flow[FLOW_W-1:0];
      desc_o.slice <= finish_user.slice[SLICE_W-1:0];
      desc_o.cls <= finish_user.cls;
      desc_o.ctx <= finish_user.ctx[CTX_W-1:0];
      desc_o.reorder_en <= finish_user.reorder_en;
      desc_o.has_seq <= info_has_seq_q[finish_head.id];
      desc_o.seq <= info_seq_q[finish_head.id];
      desc_o.ro_cfg <= info_ro_cfg_q[finish_head.id];
      pinfo_wr_head_o <= finish_chain.head;
      pinfo_wr_o.len <= finish_user.length;
      pinfo_wr_o.flow <= finish_user.flow[FLOW_W-1:0];
      pinfo_wr_o.slice <= finish_user.slice[SLICE_W-1:0];
      pinfo_wr_o.cls <= finish_user.cls;
      pinfo_wr_o.tail <= finish_chain.tail;
      pinfo_wr_o.ncells <= finish_chain.ncells;
      rel_o.flow <= finish_user.flow[FLOW_W-1:0];
      rel_o.slice <= finish_user.slice[SLICE_W-1:0];
      rel_o.ncells <= cells_for_len(finish_user.length);
    end
  end

  // Return written chains of failed packets
  gk_chain_t                      splice_mem_q[SPLICE_DEPTH];
  logic      [SPLICE_COUNT_W-1:0] splice_wr_q;
  logic      [SPLICE_COUNT_W-1:0] splice_rd_q;
  logic      [SPLICE_COUNT_W-1:0] splice_used;

  assign splice_used = splice_wr_q - splice_rd_q;
  assign splice_full = splice_used == SPLICE_COUNT_W'(SPLICE_DEPTH);
  assign splice_valid_o = splice_used != '0;
  assign splice_o = splice_mem_q[splice_rd_q[SPLICE_PTR_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      splice_wr_q <= '0;
      splice_rd_q <= '0;
    end else begin
      if (finish_fail) begin
        splice_wr_q <= splice_wr_q + 1'b1;
      end
      if (splice_valid_o && splice_ready_i) begin
        splice_rd_q <= splice_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (finish_fail) begin
      splice_mem_q[splice_wr_q[SPLICE_PTR_W-1:0]] <= finish_chain;
    end
  end

  // Queue drop events, two sources a cycle
  logic     [DROP_COUNT_W-1:0] drop_used;
  logic                        fate_drop;
  gk_drop_t                    fate_event;
  gk_drop_t                    fail_event;

  assign fate_drop  = fate_valid && !fate_admit;
  assign fate_event = '{slice: (fate_reason == DROP_TUSER) ? '0 : fate_slice, reason: fate_reason};
  assign fail_event = '{slice: finish_user.slice[SLICE_W-1:0], reason: DROP_LENGTH};

  gk_ingress_drop #(
      .DROP_DEPTH(DROP_DEPTH)
  ) u_drop (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .fate_drop_i (fate_drop),
      .fate_event_i(fate_event),
      .fail_drop_i (finish_fail),
      .fail_event_i(fail_event),
      .used_o      (drop_used),
      .drop_valid_o(drop_valid_o),
      .drop_o      (drop_o)
  );

  // Decide tready for the next cycle
  logic tready_d;
  logic single_start;
  logic room_inside;
  logic room_outside;

  assign single_start = accept && !in_packet_q && s_axis_tlast_i;
  assign room_inside = (rows_used < ROW_COUNT_W'(ROW_LIMIT)) && (cells_spare >= SPARE_MIN) &&
      (alive_q < (ID_W + 1)'(ALIVE_LIMIT)) && (fates_used < FATE_COUNT_W'(ALIVE_LIMIT)) &&
      (splice_used < SPLICE_COUNT_W'(2)) && (drop_used < DROP_COUNT_W'(DROP_DEPTH / 2));
  assign room_outside = !desc_afull_i && !adm_rel_afull_i && !drop_afull_i && adm_req_ready_i;
  assign tready_d = init_done_i && !single_start && room_inside && room_outside;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tready_q <= 1'b0;
    end else begin
      tready_q <= tready_d;
    end
  end

  // Open the stream at the first ready decision.
  // open_o rises with tready, from a flip-flop, and the hole timer counts the cycle before it as
  // the first of its first period, where the interface specification places it.
  logic open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= 1'b0;
    end else if (tready_d) begin
      open_q <= 1'b1;
    end
  end

  assign open_o = open_q;

  // Check the stream handshake
  `GK_ASSERT(TdataStable_A, s_axis_tvalid_i && !tready_q |=> s_axis_tvalid_i && $stable
                            ({s_axis_tdata_i, s_axis_tkeep_i, s_axis_tlast_i, s_axis_tuser_i}))
  `GK_ASSERT_NEVER(StartSpacing_A, beat_valid_q && beat_first_q && beat_last_q && accept)
  `GK_ASSERT_NEVER(ReadyBeforeInit_A, tready_q && !$past(init_done_i))
  `GK_ASSERT_NEVER(ReadyBeforeOpen_A, tready_q && !open_q)

  // Check that rows are always written by the time the outcome is due
  `GK_ASSERT_NEVER(FinishLate_A, finish_due && !finish_ready)

  // Check the outcome stage
  `GK_ASSERT_NEVER(
      FinishOverflow_A,
      beat_valid_q && beat_last_q && (finish_wr_q - finish_rd_q == (ID_W + 1)'(NUM_IDS)))
  `GK_ASSERT_NEVER(AliveOverflow_A, alive_q > (ID_W + 1)'(NUM_IDS))
  `GK_ASSERT(SpliceStable_A, splice_valid_o && !splice_ready_i |=> splice_valid_o && $stable
                             (splice_o))
  `GK_ASSERT_NEVER(SpliceOverflow_A, finish_fail && splice_full)
  `GK_ASSERT_NEVER(ChainMismatch_A, finish_good && (finish_chain.ncells != cells_for_len(
                   finish_user.length)))
  `GK_ASSERT_KNOWN(TreadyKnown_A, s_axis_tready_o)
  `GK_ASSERT_KNOWN(DescValidKnown_A, desc_valid_o)
  `GK_ASSERT_KNOWN(DropValidKnown_A, drop_valid_o)

endmodule
