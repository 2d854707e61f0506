// Egress reads, credits and stream output
module gk_egress
  import gk_pkg::*;
  import gk_egress_pkg::*;
(
    input  logic                           clk_i,
    // Assertions use rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                           dec_valid_i,
    output logic                           dec_ready_o,
    input  gk_pkt_t                        dec_i,
    input  logic                           wr_slot_i,
    output logic                           buf_rd_valid_o,
    output logic      [         ROW_W-1:0] buf_rd_row_o,
    input  logic      [    ROW_DATA_W-1:0] buf_rd_data_i,
    output logic                           link_rd_valid_o,
    output logic      [        CELL_W-1:0] link_rd_cell_o,
    input  logic      [        CELL_W-1:0] link_rd_next_i,
    output logic                           splice_valid_o,
    input  logic                           splice_ready_i,
    output gk_chain_t                      splice_o,
    output logic                           rel_valid_o,
    output gk_occ_t                        rel_o,
    output logic                           tx_valid_o,
    output gk_tx_t                         tx_o,
    output logic                           sent_cell_o,
    output logic                           start_o,
    output logic                           credit_overflow_o,
    output logic      [        DATA_W-1:0] m_axis_tdata_o,
    output logic      [        KEEP_W-1:0] m_axis_tkeep_o,
    output logic                           m_axis_tlast_o,
    output logic      [   TUSER_OUT_W-1:0] m_axis_tuser_o,
    output logic                           m_axis_tvalid_o,
    input  logic                           m_axis_tready_i,
    input  logic                           credit_valid_i,
    input  logic      [CREDIT_UNITS_W-1:0] credit_units_i
);

  `include "gk_assert.svh"

  localparam int unsigned INFO_CNT_W = $clog2(INFO_DEPTH + 1);

  logic                             row_room;
  logic                             reserve;
  logic            [           1:0] reserve_beats;
  logic                             row_valid;
  logic            [           1:0] row_beats;
  logic                             info_push;
  gk_egress_info_t                  info_in;
  gk_egress_info_t                  info_head;
  logic                             info_empty;
  logic                             info_full;
  logic            [INFO_CNT_W-1:0] info_count;
  logic                             info_pop;
  logic            [DATA_CNT_W-1:0] data_count;
  logic                             data_rd;
  logic            [    DATA_W-1:0] data_beat;

  // Read rows ahead of the credit check
  gk_egress_read u_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dec_valid_i    (dec_valid_i),
      .dec_ready_o    (dec_ready_o),
      .dec_i          (dec_i),
      .wr_slot_i      (wr_slot_i),
      .buf_rd_valid_o (buf_rd_valid_o),
      .buf_rd_row_o   (buf_rd_row_o),
      .link_rd_valid_o(link_rd_valid_o),
      .link_rd_cell_o (link_rd_cell_o),
      .link_rd_next_i (link_rd_next_i),
      .row_room_i     (row_room),
      .reserve_o      (reserve),
      .reserve_beats_o(reserve_beats),
      .row_valid_o    (row_valid),
      .row_beats_o    (row_beats),
      .info_room_i    (!info_full),
      .info_push_o    (info_push),
      .info_o         (info_in)
  );

  gk_egress_data u_data (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .reserve_i      (reserve),
      .reserve_beats_i(reserve_beats),
      .row_room_o     (row_room),
      .wr_valid_i     (row_valid),
      .wr_beats_i     (row_beats),
      .wr_data_i      (buf_rd_data_i),
      .rd_en_i        (data_rd),
      .rd_data_o      (data_beat),
      .count_o        (data_count)
  );

  // Keep packet info for the output side in RAM
  gk_egress_ram_fifo #(
      .WIDTH($bits(gk_egress_info_t)),
      .DEPTH(INFO_DEPTH)
  ) u_info (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (info_push),
      .data_i (info_in),
      .pop_i  (info_pop),
      .data_o (info_head),
      .empty_o(info_empty),
      .full_o (info_full),
      .count_o(info_count)
  );

  // Send beats as credits allow
  gk_egress_out u_out (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .info_valid_i     (!info_empty),
      .info_i           (info_head),
      .info_pop_o       (info_pop),
      .data_count_i     (data_count),
      .data_rd_o        (data_rd),
      .data_i           (data_beat),
      .splice_valid_o   (splice_valid_o),
      .splice_ready_i   (splice_ready_i),
      .splice_o         (splice_o),
      .rel_valid_o      (rel_valid_o),
      .rel_o            (rel_o),
      .tx_valid_o       (tx_valid_o),
      .tx_o             (tx_o),
      .sent_cell_o      (sent_cell_o),
      .start_o          (start_o),
      .credit_overflow_o(credit_overflow_o),
      .m_axis_tdata_o   (m_axis_tdata_o),
      .m_axis_tkeep_o   (m_axis_tkeep_o),
      .m_axis_tlast_o   (m_axis_tlast_o),
      .m_axis_tuser_o   (m_axis_tuser_o),
      .m_axis_tvalid_o  (m_axis_tvalid_o),
      .m_axis_tready_i  (m_axis_tready_i),
      .credit_valid_i   (credit_valid_i),
      .credit_units_i   (credit_units_i)
  );

  `GK_ASSERT(InfoWithinDepth, 32'(info_count) <= INFO_DEPTH)
  `GK_ASSERT_KNOWN(SpliceValidKnown, splice_valid_o)
  `GK_ASSERT_KNOWN(ReleaseValidKnown, rel_valid_o)

endmodule
