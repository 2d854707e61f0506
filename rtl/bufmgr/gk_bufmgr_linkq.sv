// Cell-link write queue
module gk_bufmgr_linkq
  import gk_pkg::*;
  import gk_bufmgr_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic                     ing_valid_i,
    input  gk_link_wr_t              ing_i,
    input  logic                     splice_valid_i,
    input  gk_link_wr_t              splice_i,
    output logic                     wr_valid_o,
    output gk_link_wr_t              wr_o,
    output logic                     room_o,
    input  logic        [CELL_W-1:0] lookup_cell_i,
    output logic                     lookup_hit_o,
    output logic        [CELL_W-1:0] lookup_next_o
);

  `include "gk_assert.svh"

  localparam int unsigned PTR_W = $clog2(LINKQ_DEPTH);
  localparam int unsigned COUNT_W = $clog2(LINKQ_DEPTH + 1);

  gk_link_wr_t entry_q[LINKQ_DEPTH];
  logic [PTR_W-1:0] rd_ptr_q;
  logic [PTR_W-1:0] wr_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] num_push;
  logic pop;

  // Drain one entry per cycle
  assign pop = (count_q != '0);
  assign wr_valid_o = pop;
  assign wr_o = entry_q[rd_ptr_q];

  // Keep room for a splice and an ingress write in one cycle
  assign room_o = (int'(count_q) <= int'(LINKQ_DEPTH) - 2);

  assign num_push = COUNT_W'(ing_valid_i) + COUNT_W'(splice_valid_i);

  // Store pushes, ingress first
  always_ff @(posedge clk_i) begin
    if (ing_valid_i) begin
      entry_q[wr_ptr_q] <= ing_i;
    end
    if (splice_valid_i) begin
      entry_q[wr_ptr_q+PTR_W'(ing_valid_i)] <= splice_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_q + PTR_W'(pop);
      wr_ptr_q <= wr_ptr_q + PTR_W'(num_push);
      count_q  <= count_q + num_push - COUNT_W'(pop);
    end
  end

  // Find the youngest queued write to a cell
  always_comb begin
    logic [PTR_W-1:0] index;
    lookup_hit_o  = 1'b0;
    lookup_next_o = '0;
    for (int k = 0; k < LINKQ_DEPTH; k++) begin
      index = rd_ptr_q + PTR_W'(k);
      if ((k < int'(count_q)) && (entry_q[index].addr == lookup_cell_i)) begin
        lookup_hit_o  = 1'b1;
        lookup_next_o = entry_q[index].next;
      end
    end
  end

  // Check the queue never overflows
  `GK_ASSERT(LinkqNoOverflow, int'(count_q) + int'(num_push) - int'(pop) <= int'(LINKQ_DEPTH))
  `GK_ASSERT(LinkqSpliceRoom, !splice_valid_i || room_o)

  `GK_ASSERT_STATIC(LinkqDepthPow2, (1 << PTR_W) == LINKQ_DEPTH)

endmodule
