// Egress descriptor FIFO and row reads
module gk_egress_read
  import gk_pkg::*;
  import gk_egress_pkg::*;
(
    input  logic                         clk_i,
    // Assertions use rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                         dec_valid_i,
    output logic                         dec_ready_o,
    input  gk_pkt_t                      dec_i,
    input  logic                         wr_slot_i,
    output logic                         buf_rd_valid_o,
    output logic            [ ROW_W-1:0] buf_rd_row_o,
    output logic                         link_rd_valid_o,
    output logic            [CELL_W-1:0] link_rd_cell_o,
    input  logic            [CELL_W-1:0] link_rd_next_i,
    input  logic                         row_room_i,
    output logic                         reserve_o,
    output logic            [       1:0] reserve_beats_o,
    output logic                         row_valid_o,
    output logic            [       1:0] row_beats_o,
    input  logic                         info_room_i,
    output logic                         info_push_o,
    output gk_egress_info_t              info_o
);

  `include "gk_assert.svh"

  localparam int unsigned DESC_CNT_W = $clog2(DESC_DEPTH + 1);

  // Hold decisions
  gk_egress_pkt_t                  desc;
  logic                            desc_empty;
  logic                            desc_full;
  logic           [DESC_CNT_W-1:0] desc_count;
  logic                            desc_push;
  logic                            desc_pop;
  logic                            ready_q;

  assign desc_push = dec_valid_i && ready_q;

  gk_egress_fifo #(
      .WIDTH($bits(gk_egress_pkt_t)),
      .DEPTH(DESC_DEPTH)
  ) u_desc_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .push_i (desc_push),
      .data_i (egress_pkt(dec_i)),
      .pop_i  (desc_pop),
      .data_o (desc),
      .empty_o(desc_empty),
      .full_o (desc_full),
      .count_o(desc_count)
  );

  // Offer room for at least four more decisions
  logic [DESC_CNT_W-1:0] desc_count_next;

  assign desc_count_next = desc_count + DESC_CNT_W'(desc_push) - DESC_CNT_W'(desc_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b1;
    end else begin
      ready_q <= (desc_count_next <= DESC_CNT_W'(DESC_DEPTH - DESC_READY_ROOM));
    end
  end

  assign dec_ready_o = ready_q;

  // Walk the rows of the head packet in read slots
  logic [ROW_IDX_W-1:0] row_q;
  logic [   CELL_W-1:0] cell_q;
  logic [   CELL_W-1:0] next_cell_q;
  logic                 link_pending_q;
  logic [   CELL_W-1:0] row_cell;
  logic                 last_row;
  logic                 issue;

  assign last_row = (row_q == desc.last_row);
  assign issue    = !wr_slot_i && !desc_empty && row_room_i && ((row_q != '0) || info_room_i);
  assign desc_pop = issue && last_row;

  always_comb begin
    if (row_q == '0) begin
      row_cell = desc.pkt.head;
    end else if (row_q[0]) begin
      row_cell = cell_q;
    end else begin
      row_cell = next_cell_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_q          <= '0;
      cell_q         <= '0;
      next_cell_q    <= '0;
      link_pending_q <= 1'b0;
    end else begin
      if (issue) begin
        row_q  <= last_row ? '0 : row_q + 1'b1;
        cell_q <= row_cell;
      end
      link_pending_q <= link_rd_valid_o;
      if (link_pending_q) begin
        next_cell_q <= link_rd_next_i;
      end
    end
  end

  // Read the next-cell pointer with row 0 of every cell but the last
  assign link_rd_valid_o = issue && !row_q[0] &&
      (row_q[ROW_IDX_W-1:1] != desc.last_row[ROW_IDX_W-1:1]);
  assign link_rd_cell_o = row_cell;

  assign buf_rd_valid_o = issue;
  assign buf_rd_row_o = {row_cell, row_q[0]};

  // Reserve data FIFO space and announce the packet
  logic [                 1:0] row_beats;
  logic [                 1:0] row_beats_q [BUF_READ_LATENCY];
  logic [BUF_READ_LATENCY-1:0] row_valid_q;

  assign row_beats       = (last_row && desc.odd_beats) ? 2'd1 : 2'd2;
  assign reserve_o       = issue;
  assign reserve_beats_o = row_beats;
  assign info_push_o     = issue && (row_q == '0);
  assign info_o          = '{pkt: desc.pkt, beats: desc.beats};

  // Follow each read until its row arrives
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= '0;
      for (int unsigned k = 0; k < BUF_READ_LATENCY; k++) begin
        row_beats_q[k] <= '0;
      end
    end else begin
      row_valid_q[0] <= issue;
      row_beats_q[0] <= row_beats;
      for (int unsigned k = 1; k < BUF_READ_LATENCY; k++) begin
        row_valid_q[k] <= row_valid_q[k-1];
        row_beats_q[k] <= row_beats_q[k-1];
      end
    end
  end

  assign row_valid_o = row_valid_q[BUF_READ_LATENCY-1];
  assign row_beats_o = row_beats_q[BUF_READ_LATENCY-1];

  `GK_ASSERT_NEVER(DescOverflow, desc_push && desc_full)
  `GK_ASSERT_NEVER(ReadInWriteSlot, buf_rd_valid_o && wr_slot_i)
  `GK_ASSERT_NEVER(LinkInWriteSlot, link_rd_valid_o && wr_slot_i)
  `GK_ASSUME(DecisionStable, dec_valid_i && !dec_ready_o |=> dec_valid_i && $stable(dec_i))
  `GK_ASSERT(DecisionLength,
             dec_valid_i |-> (dec_i.info.len != '0) && (dec_i.info.len <= LEN_W'(MAX_PKT_BYTES)))
  `GK_ASSERT_KNOWN(ReadKnown, buf_rd_valid_o)

endmodule
