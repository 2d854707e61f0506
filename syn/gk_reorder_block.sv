// Reorder engine and timer wheel timing block
module gk_reorder_block
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input  logic                        clk_i,
    input  logic                        rst_ni,
    output logic                        init_done_o,
    input  gk_global_cfg_t              global_cfg_i,
    input  logic                        desc_valid_i,
    input  gk_desc_t                    desc_i,
    output logic                        desc_afull_o,
    output logic                        enq_valid_o,
    input  logic                        enq_ready_i,
    output logic           [CELL_W-1:0] enq_head_o,
    output logic                        splice_valid_o,
    input  logic                        splice_ready_i,
    output gk_chain_t                   splice_o,
    output logic                        rel_valid_o,
    output gk_occ_t                     rel_o,
    output logic                        drop_valid_o,
    output gk_drop_t                    drop_o,
    output logic                        timeout_skip_o
);

  logic [  TICK_W-1:0] now_tick;
  logic                timer_insert_valid;
  logic [   CTX_W-1:0] timer_insert_ctx;
  logic [BUCKET_W-1:0] timer_insert_bucket;
  logic                timer_due_valid;
  logic [   CTX_W-1:0] timer_due_ctx;
  logic                timer_due_pop;

  gk_reorder u_reorder (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_o          (init_done_o),
      .desc_valid_i         (desc_valid_i),
      .desc_i               (desc_i),
      .desc_afull_o         (desc_afull_o),
      .enq_valid_o          (enq_valid_o),
      .enq_ready_i          (enq_ready_i),
      .enq_head_o           (enq_head_o),
      .splice_valid_o       (splice_valid_o),
      .splice_ready_i       (splice_ready_i),
      .splice_o             (splice_o),
      .rel_valid_o          (rel_valid_o),
      .rel_o                (rel_o),
      .drop_valid_o         (drop_valid_o),
      .drop_o               (drop_o),
      .timeout_skip_o       (timeout_skip_o),
      .now_tick_i           (now_tick),
      .timer_insert_valid_o (timer_insert_valid),
      .timer_insert_ctx_o   (timer_insert_ctx),
      .timer_insert_bucket_o(timer_insert_bucket),
      .timer_due_valid_i    (timer_due_valid),
      .timer_due_ctx_i      (timer_due_ctx),
      .timer_due_pop_o      (timer_due_pop)
  );

  // Run the wheel once the context sweep is done, as the top level does
  gk_rtimer u_rtimer (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .global_cfg_i   (global_cfg_i),
      .run_i          (init_done_o),
      .now_tick_o     (now_tick),
      .insert_valid_i (timer_insert_valid),
      .insert_ctx_i   (timer_insert_ctx),
      .insert_bucket_i(timer_insert_bucket),
      .due_valid_o    (timer_due_valid),
      .due_ctx_o      (timer_due_ctx),
      .due_pop_i      (timer_due_pop)
  );

endmodule
