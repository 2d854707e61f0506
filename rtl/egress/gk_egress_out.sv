// Egress credit check and stream output
module gk_egress_out
  import gk_pkg::*;
  import gk_egress_pkg::*;
(
    input  logic                                 clk_i,
    // Assertions use rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                 info_valid_i,
    input  gk_egress_info_t                      info_i,
    output logic                                 info_pop_o,
    input  logic            [    DATA_CNT_W-1:0] data_count_i,
    output logic                                 data_rd_o,
    input  logic            [        DATA_W-1:0] data_i,
    output logic                                 splice_valid_o,
    input  logic                                 splice_ready_i,
    output gk_chain_t                            splice_o,
    output logic                                 rel_valid_o,
    output gk_occ_t                              rel_o,
    output logic                                 tx_valid_o,
    output gk_tx_t                               tx_o,
    output logic                                 sent_cell_o,
    output logic                                 start_o,
    output logic                                 credit_overflow_o,
    output logic            [        DATA_W-1:0] m_axis_tdata_o,
    output logic            [        KEEP_W-1:0] m_axis_tkeep_o,
    output logic                                 m_axis_tlast_o,
    output logic            [   TUSER_OUT_W-1:0] m_axis_tuser_o,
    output logic                                 m_axis_tvalid_o,
    input  logic                                 m_axis_tready_i,
    input  logic                                 credit_valid_i,
    input  logic            [CREDIT_UNITS_W-1:0] credit_units_i
);

  `include "gk_assert.svh"

  localparam int unsigned SKID_CNT_W = $clog2(SKID_DEPTH + 1);
  localparam int unsigned SPLICE_CNT_W = $clog2(SPLICE_DEPTH + 1);
  localparam int unsigned BYTE_IDX_W = $clog2(BEAT_BYTES);

  // Credit counter
  logic    [CREDIT_CNT_W-1:0] credit_q;

  // Packet being taken from the data FIFO
  logic                       active_q;
  gk_pkt_t                    current_q;
  logic    [  BEAT_CNT_W-1:0] current_beats_q;
  logic    [  BEAT_CNT_W-1:0] beat_q;

  // Beat read last cycle, its data arrives now
  logic                       inflight_q;
  logic                       inflight_first_q;
  logic                       inflight_last_q;
  logic                       inflight_cell_end_q;
  gk_pkt_t                    inflight_pkt_q;

  // Packets started and not yet queued for splicing
  logic    [SPLICE_CNT_W-1:0] open_q;

  logic                       skid_empty;
  logic                       skid_full;
  logic    [  SKID_CNT_W-1:0] skid_count;
  logic    [SPLICE_CNT_W-1:0] splice_count;
  logic                       splice_empty;
  logic                       splice_full;

  // Decide the next beat
  logic                       data_ready;
  logic                       skid_room;
  logic                       splice_room;
  logic                       start;
  logic                       issue;
  gk_pkt_t                    issue_pkt;
  logic    [  BEAT_CNT_W-1:0] issue_beats;
  logic    [  BEAT_CNT_W-1:0] issue_beat;
  logic                       issue_last;

  assign data_ready = (data_count_i != '0);
  assign skid_room = (32'(skid_count) + 32'(inflight_q)) < SKID_DEPTH;
  assign splice_room = (32'(splice_count) + 32'(open_q)) < SPLICE_DEPTH;
  assign start = !active_q && info_valid_i && (credit_q >= CREDIT_CNT_W'(info_i.beats)) &&
      data_ready && skid_room && splice_room;
  assign issue = start || (active_q && data_ready && skid_room);
  assign issue_pkt = active_q ? current_q : info_i.pkt;
  assign issue_beats = active_q ? current_beats_q : info_i.beats;
  assign issue_beat = active_q ? beat_q : '0;
  assign issue_last = (issue_beat == issue_beats - 1'b1);
  assign info_pop_o = start;
  assign data_rd_o = issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q            <= 1'b0;
      current_q           <= '0;
      current_beats_q     <= '0;
      beat_q              <= '0;
      inflight_q          <= 1'b0;
      inflight_first_q    <= 1'b0;
      inflight_last_q     <= 1'b0;
      inflight_cell_end_q <= 1'b0;
      inflight_pkt_q      <= '0;
    end else begin
      if (start) begin
        current_q       <= info_i.pkt;
        current_beats_q <= info_i.beats;
      end
      if (issue) begin
        active_q <= !issue_last;
        beat_q   <= issue_beat + 1'b1;
      end
      inflight_q          <= issue;
      inflight_first_q    <= (issue_beat == '0);
      inflight_last_q     <= issue_last;
      inflight_cell_end_q <= issue_last || (issue_beat[CELL_BEAT_W-1:0] == '1);
      inflight_pkt_q      <= issue_pkt;
    end
  end

  // Debit the whole packet at its first beat, saturate on overflow
  logic [CREDIT_CNT_W:0] credit_sum;
  logic [CREDIT_CNT_W:0] credit_left;

  assign credit_sum  = {1'b0, credit_q} + (credit_valid_i ? (CREDIT_CNT_W + 1)'(credit_units_i) : '0);
  assign credit_left = credit_sum - (start ? (CREDIT_CNT_W + 1)'(info_i.beats) : '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= '0;
    end else begin
      credit_q <= credit_left[CREDIT_CNT_W] ? '1 : credit_left[CREDIT_CNT_W-1:0];
    end
  end

  // The overflow leaves in the cycle of the return, because its interrupt bit must read 1 from
  // the next cycle on. gk_csr registers it.
  assign credit_overflow_o = credit_left[CREDIT_CNT_W];

  // Build the beat sidebands
  gk_egress_beat_t  beat;
  gk_tuser_out_t    user;
  logic [BYTE_IDX_W-1:0] last_byte;

  assign last_byte = BYTE_IDX_W'(inflight_pkt_q.info.len - 1'b1);

  always_comb begin
    user          = '0;
    user.flow     = TU_FLOW_W'(inflight_pkt_q.info.flow);
    user.slice    = TU_SLICE_W'(inflight_pkt_q.info.slice);
    user.cls      = inflight_pkt_q.info.cls;
    user.length   = inflight_pkt_q.info.len;
    beat.data     = data_i;
    beat.keep     = inflight_last_q ? ({KEEP_W{1'b1}} >> (KEEP_W - 1 - int'(last_byte))) : '1;
    beat.first    = inflight_first_q;
    beat.last     = inflight_last_q;
    beat.cell_end = inflight_cell_end_q;
    beat.user     = inflight_first_q ? user : '0;
    beat.pkt      = inflight_pkt_q;
  end

  // Hold beats for the stream
  gk_egress_beat_t skid_head;
  logic            accept;

  assign accept = m_axis_tvalid_o && m_axis_tready_i;

  gk_egress_fifo #(
      .WIDTH($bits(gk_egress_beat_t)),
      .DEPTH(SKID_DEPTH)
  ) u_skid (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (inflight_q),
      .data_i (beat),
      .pop_i  (accept),
      .data_o (skid_head),
      .empty_o(skid_empty),
      .full_o (skid_full),
      .count_o(skid_count)
  );

  assign m_axis_tvalid_o = !skid_empty;
  assign m_axis_tdata_o  = skid_head.data;
  assign m_axis_tkeep_o  = skid_head.keep;
  assign m_axis_tlast_o  = skid_head.last;
  assign m_axis_tuser_o  = skid_head.user;

  // Mark a packet start once, in the first cycle its first beat is valid
  logic start_shown_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_shown_q <= 1'b0;
    end else begin
      start_shown_q <= m_axis_tvalid_o && skid_head.first && !m_axis_tready_i;
    end
  end

  assign start_o = m_axis_tvalid_o && skid_head.first && !start_shown_q;

  // Report the packet after its last beat
  logic    done_q;
  gk_pkt_t done_pkt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= 1'b0;
      done_pkt_q <= '0;
      open_q     <= '0;
    end else begin
      done_q     <= accept && skid_head.last;
      done_pkt_q <= skid_head.pkt;
      open_q     <= open_q + SPLICE_CNT_W'(start) - SPLICE_CNT_W'(done_q);
    end
  end

  // Report each cell after its last beat
  logic                   sent_cell_q;
  logic [PKT_CELLS_W-1:0] sent_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_cell_q  <= 1'b0;
      sent_count_q <= '0;
    end else begin
      sent_cell_q <= accept && skid_head.cell_end;
      if (accept && skid_head.last) begin
        sent_count_q <= '0;
      end else if (accept && skid_head.cell_end) begin
        sent_count_q <= sent_count_q + 1'b1;
      end
    end
  end

  assign sent_cell_o  = sent_cell_q;

  assign rel_valid_o  = done_q;
  assign rel_o.flow   = done_pkt_q.info.flow;
  assign rel_o.slice  = done_pkt_q.info.slice;
  assign rel_o.ncells = done_pkt_q.info.ncells;
  assign tx_valid_o   = done_q;
  assign tx_o.slice   = done_pkt_q.info.slice;
  assign tx_o.len     = done_pkt_q.info.len;

  // Queue chains for the free list
  gk_chain_t chain;

  assign chain.head   = done_pkt_q.head;
  assign chain.tail   = done_pkt_q.info.tail;
  assign chain.ncells = done_pkt_q.info.ncells;

  gk_egress_fifo #(
      .WIDTH($bits(gk_chain_t)),
      .DEPTH(SPLICE_DEPTH)
  ) u_splice (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (done_q),
      .data_i (chain),
      .pop_i  (splice_valid_o && splice_ready_i),
      .data_o (splice_o),
      .empty_o(splice_empty),
      .full_o (splice_full),
      .count_o(splice_count)
  );

  assign splice_valid_o = !splice_empty;

  `GK_ASSERT(StreamStable, m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o && $stable
                           (m_axis_tdata_o) && $stable(m_axis_tkeep_o) && $stable(m_axis_tlast_o)
                           && $stable(m_axis_tuser_o))
  `GK_ASSERT(CreditCoversPacket, start |-> credit_q >= CREDIT_CNT_W'(info_i.beats))
  `GK_ASSERT_NEVER(NoIdleBeat, active_q && data_ready && skid_room && !issue)
  `GK_ASSERT(CellsPerPacket,
             accept && skid_head.last |-> (32'(sent_count_q) + 1) == 32'(skid_head.pkt.info.ncells))
  `GK_ASSERT_NEVER(SkidOverflow, inflight_q && skid_full)
  `GK_ASSERT_NEVER(SpliceOverflow, done_q && splice_full)
  `GK_ASSERT(OpenBound, 32'(open_q) + 32'(splice_count) <= SPLICE_DEPTH)
  `GK_ASSERT_KNOWN(ValidKnown, m_axis_tvalid_o)
  `GK_ASSERT_KNOWN(DataKnown, m_axis_tvalid_o ? m_axis_tdata_o : '0)

endmodule
