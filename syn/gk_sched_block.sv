// Scheduler and shaper timing block
module gk_sched_block
  import gk_pkg::*;
  import gk_sched_pkg::*;
(
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             init_done_i,
    input  logic                             commit_i,
    input  gk_slice_cfg_t  [ NUM_SLICES-1:0] slice_cfg_i,
    input  gk_global_cfg_t                   global_cfg_i,
    input  logic                             enq_note_valid_i,
    input  gk_queue_t                        enq_note_i,
    output logic                             deq_req_valid_o,
    input  logic                             deq_req_ready_i,
    output gk_queue_t                        deq_req_o,
    input  logic                             deq_rsp_valid_i,
    input  gk_pkt_t                          deq_rsp_i,
    output logic                             dec_valid_o,
    input  logic                             dec_ready_i,
    output gk_pkt_t                          dec_o,
    input  logic                             sent_valid_i,
    input  logic           [PKT_CELLS_W-1:0] sent_cells_i,
    output logic           [           31:0] commit_decisions_o
);

  `include "gk_assert.svh"

  gk_tier_t     [NUM_SLICES-1:0]               tier;
  logic         [NUM_SLICES-1:0][NUM_CAPS-1:0] cap_ok;
  logic                                        shp_deq_valid;
  logic                                        shp_deq_commit;
  logic         [   SLICE_W-1:0]               shp_deq_slice;
  logic         [     LEN_W-1:0]               shp_deq_len;
  logic                                        shp_cap_take_valid;
  gk_tag_t                                     shp_cap_take;
  logic                                        shp_cap_fix_valid;
  gk_tag_t                                     shp_cap_fix;
  logic         [     LEN_W-1:0]               shp_cap_fix_len;
  gk_tier_cfg_t [NUM_SLICES-1:0]               shp_tier_cfg;

  gk_sched u_sched (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .commit_i            (commit_i),
      .init_done_i         (init_done_i),
      .slice_cfg_i         (slice_cfg_i),
      .global_cfg_i        (global_cfg_i),
      .enq_note_valid_i    (enq_note_valid_i),
      .enq_note_i          (enq_note_i),
      .deq_req_valid_o     (deq_req_valid_o),
      .deq_req_ready_i     (deq_req_ready_i),
      .deq_req_o           (deq_req_o),
      .deq_rsp_valid_i     (deq_rsp_valid_i),
      .deq_rsp_i           (deq_rsp_i),
      .dec_valid_o         (dec_valid_o),
      .dec_ready_i         (dec_ready_i),
      .dec_o               (dec_o),
      .sent_valid_i        (sent_valid_i),
      .sent_cells_i        (sent_cells_i),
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
      .commit_decisions_o  (commit_decisions_o)
  );

  gk_shaper u_shaper (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .commit_i        (commit_i),
      .slice_cfg_i     (slice_cfg_i),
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

endmodule
