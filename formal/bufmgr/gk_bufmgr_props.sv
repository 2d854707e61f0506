// Buffer manager cell checks
module gk_bufmgr_props
  import gk_pkg::*;
  import gk_bufmgr_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             init_done_i,
    input logic      [      CELL_CNT_W-1:0] free_cells_i,
    input logic                             alloc_valid_i,
    input logic      [          CELL_W-1:0] alloc_cell_i,
    input logic                             alloc_pop_i,
    input logic                             link_rd_valid_i,
    input logic      [          CELL_W-1:0] link_rd_cell_i,
    input logic      [          CELL_W-1:0] link_rd_next_i,
    input logic                             link_wr_valid_i,
    input logic      [          CELL_W-1:0] link_wr_cell_i,
    input logic      [          CELL_W-1:0] link_wr_next_i,
    input logic      [NUM_SPLICE_PORTS-1:0] splice_valid_i,
    input logic      [NUM_SPLICE_PORTS-1:0] splice_ready_i,
    input gk_chain_t [NUM_SPLICE_PORTS-1:0] splice_i,
    input logic                             watch_pick_i
);

  `include "gk_assert.svh"

  // A chain field can count at most 2^PKT_CELLS_W - 1 cells
  localparam int unsigned CHAIN_MAX = (NUM_CELLS < (1 << PKT_CELLS_W)) ? NUM_CELLS
      : (1 << PKT_CELLS_W) - 1;

  logic [       NUM_CELLS-1:0]                held_q;
  logic [       NUM_CELLS-1:0]                held_now;
  logic [       NUM_CELLS-1:0]                pop_mask;
  logic [       NUM_CELLS-1:0]                linked_q;
  logic [          CELL_W-1:0]                link_q         [NUM_CELLS];
  logic [       NUM_CELLS-1:0]                linked_now;
  logic [          CELL_W-1:0]                link_now       [NUM_CELLS];
  logic [NUM_SPLICE_PORTS-1:0][NUM_CELLS-1:0] chain_cells;
  logic [NUM_SPLICE_PORTS-1:0]                chain_ok;
  logic [NUM_SPLICE_PORTS-1:0]                splice_take;
  logic [       NUM_CELLS-1:0]                splice_mask;
  logic [       NUM_CELLS-1:0]                returned;
  logic [      CELL_CNT_W-1:0]                owned_count;
  logic [      CELL_CNT_W-1:0]                splicing_count;
  logic [      CELL_CNT_W-1:0]                held_count;
  logic                                       pop;
  logic [          CELL_W-1:0]                taken_head;
  logic                                       watch_q;
  logic                                       read_check_q;
  logic [          CELL_W-1:0]                read_expect_q;
  logic [          CELL_W-1:0]                watch_cell_q;
  logic [      CELL_CNT_W-1:0]                watch_left_q;

  assign pop = alloc_pop_i && alloc_valid_i;
  assign pop_mask = pop ? (NUM_CELLS'(1) << alloc_cell_i) : '0;
  assign splice_take = splice_valid_i & splice_ready_i;

  // Count a cell popped now as held, with no link yet
  assign held_now = held_q | pop_mask;

  // Apply this cycle's link write to the recorded links
  always_comb begin
    linked_now = linked_q & ~pop_mask;
    for (int c = 0; c < NUM_CELLS; c++) begin
      link_now[c] = link_q[c];
    end
    if (link_wr_valid_i) begin
      linked_now[link_wr_cell_i] = 1'b1;
      link_now[link_wr_cell_i]   = link_wr_next_i;
    end
  end

  // Walk each presented chain from head to tail
  always_comb begin
    logic [CELL_W-1:0] walk;
    for (int port = 0; port < NUM_SPLICE_PORTS; port++) begin
      chain_cells[port] = '0;
      chain_ok[port] = (splice_i[port].ncells != '0)
          && (int'(splice_i[port].ncells) <= int'(CHAIN_MAX));
      walk = splice_i[port].head;
      for (int k = 0; k < CHAIN_MAX; k++) begin
        if (k < int'(splice_i[port].ncells)) begin
          if (!held_now[walk] || chain_cells[port][walk]) begin
            chain_ok[port] = 1'b0;
          end
          chain_cells[port][walk] = 1'b1;
          if (k == int'(splice_i[port].ncells) - 1) begin
            if (walk != splice_i[port].tail) begin
              chain_ok[port] = 1'b0;
            end
          end else begin
            if (!linked_now[walk]) begin
              chain_ok[port] = 1'b0;
            end
            walk = link_now[walk];
          end
        end
      end
    end
  end

  // Gather the cells of presented and accepted chains
  always_comb begin
    splice_mask = '0;
    returned = '0;
    taken_head = '0;
    for (int port = 0; port < NUM_SPLICE_PORTS; port++) begin
      if (splice_valid_i[port]) begin
        splice_mask = splice_mask | chain_cells[port];
      end
      if (splice_take[port]) begin
        returned   = returned | chain_cells[port];
        taken_head = splice_i[port].head;
      end
    end
  end

  // Count held cells, split by whether a splice port shows them
  always_comb begin
    owned_count = '0;
    splicing_count = '0;
    held_count = '0;
    for (int c = 0; c < NUM_CELLS; c++) begin
      owned_count = owned_count + CELL_CNT_W'(held_q[c] && !splice_mask[c]);
      splicing_count = splicing_count + CELL_CNT_W'(held_q[c] && splice_mask[c]);
      held_count = held_count + CELL_CNT_W'(held_q[c]);
    end
  end

  // Track cells popped, linked and returned
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      linked_q <= '0;
    end else begin
      held_q   <= held_now & ~returned;
      linked_q <= linked_now & ~returned;
    end
  end

  always_ff @(posedge clk_i) begin
    if (link_wr_valid_i) begin
      link_q[link_wr_cell_i] <= link_wr_next_i;
    end
  end

  // Follow one spliced chain until its head is handed out.
  // Every cell free at acceptance goes first, the one popped now included.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= 1'b0;
      watch_cell_q <= '0;
      watch_left_q <= '0;
    end else if (watch_q) begin
      if (pop) begin
        watch_q      <= (watch_left_q != '0);
        watch_left_q <= watch_left_q - 1'b1;
      end
    end else if ((splice_take != '0) && watch_pick_i) begin
      watch_q      <= 1'b1;
      watch_cell_q <= taken_head;
      watch_left_q <= free_cells_i - CELL_CNT_W'(pop);
    end
  end

  // Expect a link read of a linked held cell to return the recorded link
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_check_q  <= 1'b0;
      read_expect_q <= '0;
    end else begin
      read_check_q  <= link_rd_valid_i && held_q[link_rd_cell_i] && linked_q[link_rd_cell_i];
      read_expect_q <= link_q[link_rd_cell_i];
    end
  end

  `GK_ASSERT(LinkReadData, !read_check_q || (link_rd_next_i == read_expect_q))

  // Check that every presented chain is linked and held
  for (genvar port = 0; port < NUM_SPLICE_PORTS; port++) begin : gen_chain_check
    `GK_ASSERT(SpliceChainLegal, !splice_valid_i[port] || chain_ok[port])
  end

  // Check the cell count
  `GK_ASSERT(CellCount, free_cells_i + owned_count + splicing_count == CELL_CNT_W'(NUM_CELLS))

  // Check exclusive hand-out
  `GK_ASSERT_NEVER(NoDoubleAlloc, pop && held_q[alloc_cell_i])
  `GK_ASSERT_NEVER(OfferedCellHeld, alloc_valid_i && held_q[alloc_cell_i])

  // Check the empty list
  `GK_ASSERT_NEVER(OfferWhenEmpty, alloc_valid_i && (free_cells_i == '0))
  `GK_ASSERT_NEVER(OfferWhenAllHeld, alloc_valid_i && (held_count == CELL_CNT_W'(NUM_CELLS)))
  `GK_ASSERT_NEVER(OfferDuringInit, alloc_valid_i && !init_done_i)

  // Check that a spliced head follows the cells free before it
  `GK_ASSERT(SpliceHeadNext,
             !(watch_q && pop && (watch_left_q == '0)) || (alloc_cell_i == watch_cell_q))

endmodule
