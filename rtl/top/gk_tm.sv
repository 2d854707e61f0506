// Gakyid-TM top level
module gk_tm
  import gk_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // Ingress stream
    input  logic [    DATA_W-1:0] s_axis_tdata_i,
    input  logic [    KEEP_W-1:0] s_axis_tkeep_i,
    input  logic                  s_axis_tlast_i,
    input  logic [TUSER_IN_W-1:0] s_axis_tuser_i,
    input  logic                  s_axis_tvalid_i,
    output logic                  s_axis_tready_o,

    // Egress stream
    output logic [     DATA_W-1:0] m_axis_tdata_o,
    output logic [     KEEP_W-1:0] m_axis_tkeep_o,
    output logic                   m_axis_tlast_o,
    output logic [TUSER_OUT_W-1:0] m_axis_tuser_o,
    output logic                   m_axis_tvalid_o,
    input  logic                   m_axis_tready_i,

    // MAC credits
    input logic                      credit_valid_i,
    input logic [CREDIT_UNITS_W-1:0] credit_units_i,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pready_o,
    output logic                  pslverr_o,

    output logic irq_o
);

  `include "gk_assert.svh"

  // Configuration
  gk_slice_cfg_t [NUM_SLICES-1:0] slice_cfg;
  gk_global_cfg_t global_cfg;
  logic commit;
  logic commit_busy;
  logic init_done;
  logic stream_open;

  // Ingress to admission
  logic adm_req_valid;
  logic adm_req_ready;
  gk_occ_t adm_req;
  logic adm_rsp_valid;
  gk_adm_rsp_t adm_rsp;
  logic adm_rel_afull;

  // Occupancy releases
  logic ing_rel_valid;
  gk_occ_t ing_rel;
  logic ro_rel_valid;
  gk_occ_t ro_rel;
  logic eg_rel_valid;
  gk_occ_t eg_rel;
  logic eg_sent_cell;
  logic eg_start;

  // Buffer manager
  logic bufmgr_init_done;
  logic wr_slot;
  logic [CELL_CNT_W-1:0] free_cells;
  logic alloc_valid;
  logic [CELL_W-1:0] alloc_cell;
  logic alloc_pop;
  logic link_wr_valid;
  logic [CELL_W-1:0] link_wr_cell;
  logic [CELL_W-1:0] link_wr_next;
  logic buf_wr_valid;
  logic [ROW_W-1:0] buf_wr_row;
  logic [ROW_DATA_W-1:0] buf_wr_data;
  logic buf_rd_valid;
  logic [ROW_W-1:0] buf_rd_row;
  logic [ROW_DATA_W-1:0] buf_rd_data;
  logic link_rd_valid;
  logic [CELL_W-1:0] link_rd_cell;
  logic [CELL_W-1:0] link_rd_next;

  // Chain splices
  logic ing_splice_valid;
  logic ing_splice_ready;
  gk_chain_t ing_splice;
  logic ro_splice_valid;
  logic ro_splice_ready;
  gk_chain_t ro_splice;
  logic eg_splice_valid;
  logic eg_splice_ready;
  gk_chain_t eg_splice;

  // Descriptors and packet info
  logic desc_valid;
  gk_desc_t desc;
  logic desc_afull;
  logic pinfo_wr_valid;
  logic [CELL_W-1:0] pinfo_wr_head;
  gk_pinfo_t pinfo_wr;

  // Drop and status events
  logic ing_drop_valid;
  gk_drop_t ing_drop;
  logic ro_drop_valid;
  gk_drop_t ro_drop;
  logic drop_afull;
  logic timeout_skip;
  logic credit_overflow;
  logic tx_valid;
  gk_tx_t tx;

  // Hole timer
  logic [gk_reorder_pkg::TICK_W-1:0] now_tick;
  logic timer_insert_valid;
  logic [CTX_W-1:0] timer_insert_ctx;
  logic [gk_reorder_pkg::BUCKET_W-1:0] timer_insert_bucket;
  logic timer_due_valid;
  logic [CTX_W-1:0] timer_due_ctx;
  logic timer_due_pop;

  // Reorder release queue to queue manager
  logic enq_valid;
  logic enq_ready;
  logic [CELL_W-1:0] enq_head;

  // Queue manager and scheduler
  logic enq_note_valid;
  gk_queue_t enq_note;
  logic deq_req_valid;
  logic deq_req_ready;
  gk_queue_t deq_req;
  logic deq_rsp_valid;
  gk_pkt_t deq_rsp;
  logic dec_valid;
  logic dec_ready;
  gk_pkt_t dec;

  // Scheduler and shaper
  gk_sched_pkg::gk_tier_t [NUM_SLICES-1:0] tier;
  logic [NUM_SLICES-1:0][gk_sched_pkg::NUM_CAPS-1:0] cap_ok;
  logic shp_deq_valid;
  logic shp_deq_commit;
  logic [SLICE_W-1:0] shp_deq_slice;
  logic [LEN_W-1:0] shp_deq_len;
  logic shp_cap_take_valid;
  gk_sched_pkg::gk_tag_t shp_cap_take;
  logic shp_cap_fix_valid;
  gk_sched_pkg::gk_tag_t shp_cap_fix;
  logic [LEN_W-1:0] shp_cap_fix_len;
  gk_sched_pkg::gk_tier_cfg_t [NUM_SLICES-1:0] shp_tier_cfg;
  logic [31:0] commit_decisions;

  // Flow cap window
  logic cap_req_valid;
  logic cap_req_ready;
  logic cap_req_write;
  logic [FLOW_W-1:0] cap_req_flow;
  logic [CELL_CNT_W-1:0] cap_req_value;
  logic cap_rsp_valid;
  logic [CELL_CNT_W-1:0] cap_rsp_value;

  // Init sweeps
  logic admit_init_done;
  logic reorder_init_done;
  logic qmgr_init_done;

  gk_ingress u_ingress (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_axis_tdata_i  (s_axis_tdata_i),
      .s_axis_tkeep_i  (s_axis_tkeep_i),
      .s_axis_tlast_i  (s_axis_tlast_i),
      .s_axis_tuser_i  (s_axis_tuser_i),
      .s_axis_tvalid_i (s_axis_tvalid_i),
      .s_axis_tready_o (s_axis_tready_o),
      .init_done_i     (init_done),
      .open_o          (stream_open),
      .adm_req_valid_o (adm_req_valid),
      .adm_req_ready_i (adm_req_ready),
      .adm_req_o       (adm_req),
      .adm_rsp_valid_i (adm_rsp_valid),
      .adm_rsp_i       (adm_rsp),
      .adm_rel_afull_i (adm_rel_afull),
      .rel_valid_o     (ing_rel_valid),
      .rel_o           (ing_rel),
      .wr_slot_i       (wr_slot),
      .alloc_valid_i   (alloc_valid),
      .alloc_cell_i    (alloc_cell),
      .alloc_pop_o     (alloc_pop),
      .link_wr_valid_o (link_wr_valid),
      .link_wr_cell_o  (link_wr_cell),
      .link_wr_next_o  (link_wr_next),
      .buf_wr_valid_o  (buf_wr_valid),
      .buf_wr_row_o    (buf_wr_row),
      .buf_wr_data_o   (buf_wr_data),
      .splice_valid_o  (ing_splice_valid),
      .splice_ready_i  (ing_splice_ready),
      .splice_o        (ing_splice),
      .desc_valid_o    (desc_valid),
      .desc_o          (desc),
      .desc_afull_i    (desc_afull),
      .pinfo_wr_valid_o(pinfo_wr_valid),
      .pinfo_wr_head_o (pinfo_wr_head),
      .pinfo_wr_o      (pinfo_wr),
      .drop_valid_o    (ing_drop_valid),
      .drop_o          (ing_drop),
      .drop_afull_i    (drop_afull)
  );

  gk_admit u_admit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_o    (admit_init_done),
      .slice_cfg_i    (slice_cfg),
      .timeout_ticks_i(global_cfg.timeout_ticks),
      .commit_i       (commit),
      .commit_busy_o  (commit_busy),
      .adm_req_valid_i(adm_req_valid),
      .adm_req_ready_o(adm_req_ready),
      .adm_req_i      (adm_req),
      .adm_rsp_valid_o(adm_rsp_valid),
      .adm_rsp_o      (adm_rsp),
      .eg_rel_valid_i (eg_rel_valid),
      .eg_rel_i       (eg_rel),
      .ing_rel_valid_i(ing_rel_valid),
      .ing_rel_i      (ing_rel),
      .ro_rel_valid_i (ro_rel_valid),
      .ro_rel_i       (ro_rel),
      .rel_afull_o    (adm_rel_afull),
      .cap_req_valid_i(cap_req_valid),
      .cap_req_ready_o(cap_req_ready),
      .cap_req_write_i(cap_req_write),
      .cap_req_flow_i (cap_req_flow),
      .cap_req_value_i(cap_req_value),
      .cap_rsp_valid_o(cap_rsp_valid),
      .cap_rsp_value_o(cap_rsp_value)
  );

  gk_bufmgr u_bufmgr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .init_done_o       (bufmgr_init_done),
      .wr_slot_o         (wr_slot),
      .free_cells_o      (free_cells),
      .alloc_valid_o     (alloc_valid),
      .alloc_cell_o      (alloc_cell),
      .alloc_pop_i       (alloc_pop),
      .link_wr_valid_i   (link_wr_valid),
      .link_wr_cell_i    (link_wr_cell),
      .link_wr_next_i    (link_wr_next),
      .buf_wr_valid_i    (buf_wr_valid),
      .buf_wr_row_i      (buf_wr_row),
      .buf_wr_data_i     (buf_wr_data),
      .buf_rd_valid_i    (buf_rd_valid),
      .buf_rd_row_i      (buf_rd_row),
      .buf_rd_data_o     (buf_rd_data),
      .link_rd_valid_i   (link_rd_valid),
      .link_rd_cell_i    (link_rd_cell),
      .link_rd_next_o    (link_rd_next),
      .ing_splice_valid_i(ing_splice_valid),
      .ing_splice_ready_o(ing_splice_ready),
      .ing_splice_i      (ing_splice),
      .ro_splice_valid_i (ro_splice_valid),
      .ro_splice_ready_o (ro_splice_ready),
      .ro_splice_i       (ro_splice),
      .eg_splice_valid_i (eg_splice_valid),
      .eg_splice_ready_o (eg_splice_ready),
      .eg_splice_i       (eg_splice)
  );

  gk_reorder u_reorder (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_o          (reorder_init_done),
      .desc_valid_i         (desc_valid),
      .desc_i               (desc),
      .desc_afull_o         (desc_afull),
      .enq_valid_o          (enq_valid),
      .enq_ready_i          (enq_ready),
      .enq_head_o           (enq_head),
      .splice_valid_o       (ro_splice_valid),
      .splice_ready_i       (ro_splice_ready),
      .splice_o             (ro_splice),
      .rel_valid_o          (ro_rel_valid),
      .rel_o                (ro_rel),
      .drop_valid_o         (ro_drop_valid),
      .drop_o               (ro_drop),
      .timeout_skip_o       (timeout_skip),
      .now_tick_i           (now_tick),
      .timer_insert_valid_o (timer_insert_valid),
      .timer_insert_ctx_o   (timer_insert_ctx),
      .timer_insert_bucket_o(timer_insert_bucket),
      .timer_due_valid_i    (timer_due_valid),
      .timer_due_ctx_i      (timer_due_ctx),
      .timer_due_pop_o      (timer_due_pop)
  );

  gk_rtimer u_rtimer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .global_cfg_i   (global_cfg),
      .run_i          (stream_open),
      .now_tick_o     (now_tick),
      .insert_valid_i (timer_insert_valid),
      .insert_ctx_i   (timer_insert_ctx),
      .insert_bucket_i(timer_insert_bucket),
      .due_valid_o    (timer_due_valid),
      .due_ctx_o      (timer_due_ctx),
      .due_pop_i      (timer_due_pop)
  );

  gk_qmgr u_qmgr (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_o     (qmgr_init_done),
      .global_cfg_i    (global_cfg),
      .pinfo_wr_valid_i(pinfo_wr_valid),
      .pinfo_wr_head_i (pinfo_wr_head),
      .pinfo_wr_i      (pinfo_wr),
      .enq_valid_i     (enq_valid),
      .enq_ready_o     (enq_ready),
      .enq_head_i      (enq_head),
      .enq_note_valid_o(enq_note_valid),
      .enq_note_o      (enq_note),
      .deq_req_valid_i (deq_req_valid),
      .deq_req_ready_o (deq_req_ready),
      .deq_req_i       (deq_req),
      .deq_rsp_valid_o (deq_rsp_valid),
      .deq_rsp_o       (deq_rsp)
  );

  gk_sched u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .commit_i            (commit),
      .init_done_i         (init_done),
      .slice_cfg_i         (slice_cfg),
      .global_cfg_i        (global_cfg),
      .enq_note_valid_i    (enq_note_valid),
      .enq_note_i          (enq_note),
      .deq_req_valid_o     (deq_req_valid),
      .deq_req_ready_i     (deq_req_ready),
      .deq_req_o           (deq_req),
      .deq_rsp_valid_i     (deq_rsp_valid),
      .deq_rsp_i           (deq_rsp),
      .dec_valid_o         (dec_valid),
      .dec_ready_i         (dec_ready),
      .dec_o               (dec),
      .sent_valid_i        (eg_sent_cell),
      .sent_cells_i        (PKT_CELLS_W'(1)),
      .start_i             (eg_start),
      .tier_i              (tier),
      .cap_ok_i            (cap_ok),
      .shp_deq_valid_o     (shp_deq_valid),
      .shp_deq_commit_o    (shp_deq_commit),
      .shp_deq_slice_o     (shp_deq_slice),
      .shp_deq_len_o       (shp_deq_len),
      .shp_cap_take_valid_o(shp_cap_take_valid),
      .shp_cap_take_o      (shp_cap_take),
      .shp_cap_fix_valid_o (shp_cap_fix_valid),
      .shp_cap_fix_o       (shp_cap_fix),
      .shp_cap_fix_len_o   (shp_cap_fix_len),
      .shp_tier_cfg_o      (shp_tier_cfg),
      .commit_decisions_o  (commit_decisions)
  );

  gk_shaper u_shaper (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_i        (commit),
      .slice_cfg_i     (slice_cfg),
      .tier_cfg_i      (shp_tier_cfg),
      .deq_valid_i     (shp_deq_valid),
      .deq_commit_i    (shp_deq_commit),
      .deq_slice_i     (shp_deq_slice),
      .deq_len_i       (shp_deq_len),
      .cap_take_valid_i(shp_cap_take_valid),
      .cap_take_i      (shp_cap_take),
      .cap_fix_valid_i (shp_cap_fix_valid),
      .cap_fix_i       (shp_cap_fix),
      .cap_fix_len_i   (shp_cap_fix_len),
      .tier_o          (tier),
      .cap_ok_o        (cap_ok)
  );

  gk_egress u_egress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .dec_valid_i      (dec_valid),
      .dec_ready_o      (dec_ready),
      .dec_i            (dec),
      .wr_slot_i        (wr_slot),
      .buf_rd_valid_o   (buf_rd_valid),
      .buf_rd_row_o     (buf_rd_row),
      .buf_rd_data_i    (buf_rd_data),
      .link_rd_valid_o  (link_rd_valid),
      .link_rd_cell_o   (link_rd_cell),
      .link_rd_next_i   (link_rd_next),
      .splice_valid_o   (eg_splice_valid),
      .splice_ready_i   (eg_splice_ready),
      .splice_o         (eg_splice),
      .rel_valid_o      (eg_rel_valid),
      .rel_o            (eg_rel),
      .sent_cell_o      (eg_sent_cell),
      .start_o          (eg_start),
      .tx_valid_o       (tx_valid),
      .tx_o             (tx),
      .credit_overflow_o(credit_overflow),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tkeep_o   (m_axis_tkeep_o),
      .m_axis_tlast_o   (m_axis_tlast_o),
      .m_axis_tuser_o   (m_axis_tuser_o),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .credit_valid_i   (credit_valid_i),
      .credit_units_i   (credit_units_i)
  );

  gk_csr u_csr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .psel_i           (psel_i),
      .penable_i        (penable_i),
      .pwrite_i         (pwrite_i),
      .paddr_i          (paddr_i),
      .pwdata_i         (pwdata_i),
      .pstrb_i          (pstrb_i),
      .pprot_i          (pprot_i),
      .prdata_o         (prdata_o),
      .pready_o         (pready_o),
      .pslverr_o        (pslverr_o),
      .irq_o            (irq_o),
      .slice_cfg_o      (slice_cfg),
      .global_cfg_o     (global_cfg),
      .commit_o         (commit),
      .unit_init_done_i ({qmgr_init_done, reorder_init_done, admit_init_done, bufmgr_init_done}),
      .init_done_o      (init_done),
      .commit_busy_i    (commit_busy),
      .commit_decisions_i(commit_decisions),
      .ing_drop_valid_i (ing_drop_valid),
      .ing_drop_i       (ing_drop),
      .ro_drop_valid_i  (ro_drop_valid),
      .ro_drop_i        (ro_drop),
      .drop_afull_o     (drop_afull),
      .tx_valid_i       (tx_valid),
      .tx_i             (tx),
      .timeout_skip_i   (timeout_skip),
      .credit_overflow_i(credit_overflow),
      .free_cells_i     (free_cells),
      .cap_req_valid_o  (cap_req_valid),
      .cap_req_ready_i  (cap_req_ready),
      .cap_req_write_o  (cap_req_write),
      .cap_req_flow_o   (cap_req_flow),
      .cap_req_value_o  (cap_req_value),
      .cap_rsp_valid_i  (cap_rsp_valid),
      .cap_rsp_value_i  (cap_rsp_value)
  );

  // Check the ports that leave the block
  `GK_ASSERT_KNOWN(s_axis_tready_known_a, s_axis_tready_o)
  `GK_ASSERT_KNOWN(m_axis_tvalid_known_a, m_axis_tvalid_o)
  `GK_ASSERT_KNOWN(pready_known_a, pready_o)
  `GK_ASSERT_KNOWN(irq_known_a, irq_o)

endmodule
