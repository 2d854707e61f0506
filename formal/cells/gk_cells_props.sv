// Cell conservation checks
module gk_cells_props
  import gk_pkg::*;
(
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  init_done_i,
    input logic [CELL_CNT_W-1:0]                 free_cells_i,
    input logic                                  alloc_pop_i,
    input logic                                  desc_valid_i,
    input gk_desc_t                              desc_i,
    input logic                                  ing_splice_i,
    input gk_chain_t                             ing_chain_i,
    input logic                                  ro_enq_i,
    input logic [CELL_W-1:0]                     ro_enq_head_i,
    input logic                                  ro_splice_i,
    input gk_chain_t                             ro_chain_i,
    input logic                                  eg_splice_i,
    input gk_chain_t                             eg_chain_i,
    input logic [NUM_SLICES-1:0][CELL_CNT_W-1:0] held_count_i
);

  `include "gk_assert.svh"

  // Sums are one bit wider than a cell count, so a count past NUM_CELLS shows
  localparam int unsigned SUM_W = CELL_CNT_W + 1;

  logic [     SUM_W-1:0] writing_q;
  logic [     SUM_W-1:0] reordering_q;
  logic [     SUM_W-1:0] queued_q;
  logic [PKT_CELLS_W-1:0] cells_q[NUM_CELLS];
  logic [PKT_CELLS_W-1:0] released_cells;
  logic [PKT_CELLS_W-1:0] dropped_cells;
  logic [PKT_CELLS_W-1:0] returned_cells;
  logic [     SUM_W-1:0] held;
  logic [     SUM_W-1:0] total;

  // Remember the size of each packet by its head cell
  always_ff @(posedge clk_i) begin
    if (desc_valid_i) begin
      cells_q[desc_i.head] <= desc_i.ncells;
    end
  end

  assign released_cells = cells_q[ro_enq_head_i];
  assign dropped_cells  = cells_q[ro_chain_i.head];
  assign returned_cells = cells_q[eg_chain_i.head];

  // Count cells being written, inside the reorder engine, and queued until egress returns them.
  // A described packet leaves with the size it was described with, so a chain returned with
  // another size shows in the sum.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writing_q    <= '0;
      reordering_q <= '0;
      queued_q     <= '0;
    end else begin
      writing_q <= writing_q + SUM_W'(alloc_pop_i)
          - (desc_valid_i ? SUM_W'(desc_i.ncells) : '0)
          - (ing_splice_i ? SUM_W'(ing_chain_i.ncells) : '0);
      reordering_q <= reordering_q + (desc_valid_i ? SUM_W'(desc_i.ncells) : '0)
          - (ro_enq_i ? SUM_W'(released_cells) : '0)
          - (ro_splice_i ? SUM_W'(dropped_cells) : '0);
      queued_q <= queued_q + (ro_enq_i ? SUM_W'(released_cells) : '0)
          - (eg_splice_i ? SUM_W'(returned_cells) : '0);
    end
  end

  // Add up the held cells of every slice
  always_comb begin
    held = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      held = held + SUM_W'(held_count_i[s]);
    end
  end

  assign total = SUM_W'(free_cells_i) + writing_q + reordering_q + queued_q;

  // Check free, held and queued cells add up to the buffer, and the held count stays inside
  // the reorder engine
  `GK_ASSERT(CellsConserved, !init_done_i || (total == SUM_W'(NUM_CELLS)))
  `GK_ASSERT(HeldWithinReorder, held <= reordering_q)

  // Check a dropped or sent packet returns the cells it was described with
  `GK_ASSERT(DropChainSize, !ro_splice_i || (ro_chain_i.ncells == dropped_cells))
  `GK_ASSERT(ReturnChainSize, !eg_splice_i || (eg_chain_i.ncells == returned_cells))

endmodule
