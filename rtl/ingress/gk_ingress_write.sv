// Ingress row staging and buffer writes
module gk_ingress_write
  import gk_pkg::*;
#(
    parameter int unsigned ID_W = 5,
    parameter int unsigned ROW_DEPTH = 16,
    parameter int unsigned FATE_DEPTH = 16,
    parameter int unsigned CACHE_DEPTH = 16,
    localparam int unsigned ROW_PTR_W = $clog2(ROW_DEPTH),
    localparam int unsigned FATE_PTR_W = $clog2(FATE_DEPTH),
    localparam int unsigned CACHE_PTR_W = $clog2(CACHE_DEPTH),
    localparam int unsigned SPARE_W = CACHE_PTR_W + 3
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset in their disable clause
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Beats from the input stage
    input  logic                      push_valid_i,
    input  logic                      push_high_i,
    input  logic                      push_end_i,
    input  logic                      push_cell_i,
    input  logic        [ DATA_W-1:0] push_data_i,
    input  logic                      close_i,
    output logic        [ROW_PTR_W:0] rows_used_o,
    output logic signed [SPARE_W-1:0] cells_spare_o,

    // Packet fates in packet order
    input  logic                   fate_valid_i,
    input  logic [       ID_W-1:0] fate_id_i,
    input  logic                   fate_admit_i,
    input  logic [PKT_CELLS_W-1:0] fate_ncells_i,
    output logic [   FATE_PTR_W:0] fates_used_o,

    // Written chains of admitted packets
    output logic                 done_valid_o,
    output logic      [ID_W-1:0] done_id_o,
    output gk_chain_t            done_chain_o,

    // Buffer manager
    input  logic                  wr_slot_i,
    input  logic                  alloc_valid_i,
    input  logic [    CELL_W-1:0] alloc_cell_i,
    output logic                  alloc_pop_o,
    output logic                  link_wr_valid_o,
    output logic [    CELL_W-1:0] link_wr_cell_o,
    output logic [    CELL_W-1:0] link_wr_next_o,
    output logic                  buf_wr_valid_o,
    output logic [     ROW_W-1:0] buf_wr_row_o,
    output logic [ROW_DATA_W-1:0] buf_wr_data_o
);

  `include "gk_assert.svh"

  typedef struct packed {
    logic [ID_W-1:0]        id;
    logic                   admit;
    logic [PKT_CELLS_W-1:0] ncells;
  } fate_t;

  // Row staging state
  logic        [    ROW_PTR_W:0] row_wr_q;
  logic        [    ROW_PTR_W:0] row_rd_q;
  logic                          row_open_q;
  logic        [  ROW_DEPTH-1:0] row_end_q;
  logic        [  ROW_DEPTH-1:0] row_half_q;
  logic        [  ROW_DEPTH-1:0] row_empty_q;
  logic        [  ROW_PTR_W-1:0] row_wr_index;
  logic        [  ROW_PTR_W-1:0] row_rd_index;
  logic                          row_close;
  logic                          row_head_valid;
  logic                          row_take;
  logic                          row_read;

  // Fate queue state
  fate_t                         fate_mem_q      [ FATE_DEPTH];
  logic        [   FATE_PTR_W:0] fate_wr_q;
  logic        [   FATE_PTR_W:0] fate_rd_q;
  fate_t                         fate_head;
  logic                          fate_head_valid;
  logic                          fate_pop;

  // Cell cache state
  logic        [     CELL_W-1:0] cache_mem_q     [CACHE_DEPTH];
  logic        [  CACHE_PTR_W:0] cache_wr_q;
  logic        [  CACHE_PTR_W:0] cache_rd_q;
  logic        [  CACHE_PTR_W:0] cache_count;
  logic        [     CELL_W-1:0] cache_head;
  logic                          cache_take;
  logic signed [    SPARE_W-1:0] commit_q;
  logic                          commit_release;

  // Packet being written
  logic        [PKT_CELLS_W+1:0] row_count_q;
  logic        [PKT_CELLS_W-1:0] cell_count_q;
  logic        [     CELL_W-1:0] head_cell_q;
  logic        [     CELL_W-1:0] last_cell_q;
  logic                          new_cell;
  logic        [     CELL_W-1:0] row_cell;
  logic                          write_pending_q;
  logic                          write_half_q;
  logic        [      ROW_W-1:0] write_row_q;
  logic        [     DATA_W-1:0] low_data;
  logic        [     DATA_W-1:0] high_data;

  assign row_wr_index = row_wr_q[ROW_PTR_W-1:0];
  assign row_rd_index = row_rd_q[ROW_PTR_W-1:0];
  assign rows_used_o = row_wr_q - row_rd_q + (ROW_PTR_W + 1)'(row_open_q);

  // Close a row on its high beat, on its end, or on an end marker
  assign row_close = (push_valid_i && (push_high_i || push_end_i)) || close_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_wr_q   <= '0;
      row_open_q <= 1'b0;
    end else begin
      if (row_close) begin
        row_wr_q   <= row_wr_q + 1'b1;
        row_open_q <= 1'b0;
      end else if (push_valid_i) begin
        row_open_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (row_close) begin
      row_end_q[row_wr_index]   <= close_i || push_end_i;
      row_half_q[row_wr_index]  <= !(push_valid_i && push_high_i);
      row_empty_q[row_wr_index] <= close_i && !row_open_q;
    end
  end

  gk_ram_1r1w #(
      .DEPTH            (ROW_DEPTH),
      .WIDTH            (DATA_W),
      .FALLING_EDGE_DATA(1'b1)
  ) u_low_ram (
      .clk_i    (clk_i),
      .rd_en_i  (row_read),
      .rd_addr_i(row_rd_index),
      .rd_data_o(low_data),
      .wr_en_i  (push_valid_i && !push_high_i),
      .wr_addr_i(row_wr_index),
      .wr_data_i(push_data_i)
  );

  gk_ram_1r1w #(
      .DEPTH            (ROW_DEPTH),
      .WIDTH            (DATA_W),
      .FALLING_EDGE_DATA(1'b1)
  ) u_high_ram (
      .clk_i    (clk_i),
      .rd_en_i  (row_read),
      .rd_addr_i(row_rd_index),
      .rd_data_o(high_data),
      .wr_en_i  (push_valid_i && push_high_i),
      .wr_addr_i(row_wr_index),
      .wr_data_i(push_data_i)
  );

  // Queue fates
  assign fates_used_o = fate_wr_q - fate_rd_q;
  assign fate_head_valid = fate_wr_q != fate_rd_q;
  assign fate_head = fate_mem_q[fate_rd_q[FATE_PTR_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fate_wr_q <= '0;
      fate_rd_q <= '0;
    end else begin
      if (fate_valid_i) begin
        fate_wr_q <= fate_wr_q + 1'b1;
      end
      if (fate_pop) begin
        fate_rd_q <= fate_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fate_valid_i) begin
      fate_mem_q[fate_wr_q[FATE_PTR_W-1:0]] <= '{
          id: fate_id_i,
          admit: fate_admit_i,
          ncells: fate_ncells_i
      };
    end
  end

  // Keep a few free cells ahead of need
  assign cache_count = cache_wr_q - cache_rd_q;
  assign cache_head  = cache_mem_q[cache_rd_q[CACHE_PTR_W-1:0]];
  assign alloc_pop_o = alloc_valid_i && (cache_count < (CACHE_PTR_W + 1)'(CACHE_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cache_wr_q <= '0;
      cache_rd_q <= '0;
    end else begin
      if (alloc_pop_o) begin
        cache_wr_q <= cache_wr_q + 1'b1;
      end
      if (cache_take) begin
        cache_rd_q <= cache_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_pop_o) begin
      cache_mem_q[cache_wr_q[CACHE_PTR_W-1:0]] <= alloc_cell_i;
    end
  end

  // Count cells promised to staged rows
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_q <= '0;
    end else begin
      commit_q <= commit_q + SPARE_W'(push_cell_i) - SPARE_W'(commit_release);
    end
  end

  assign cells_spare_o = SPARE_W'(cache_count) - commit_q;

  // Drain the head row. A row is read no earlier than the cycle after it closed, so the RAM
  // never sees a read and a write of one address together.
  assign row_head_valid = row_rd_q != row_wr_q;
  assign row_take = row_head_valid && fate_head_valid &&
      (!fate_head.admit || row_empty_q[row_rd_index] || !wr_slot_i);
  assign row_read = row_take && fate_head.admit && !row_empty_q[row_rd_index];
  assign fate_pop = row_take && row_end_q[row_rd_index];
  assign new_cell = !row_count_q[0];
  assign commit_release = row_take && new_cell && !row_empty_q[row_rd_index];
  assign cache_take = row_read && new_cell;
  assign row_cell = new_cell ? cache_head : last_cell_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_rd_q <= '0;
      row_count_q <= '0;
      cell_count_q <= '0;
      write_pending_q <= 1'b0;
      link_wr_valid_o <= 1'b0;
      done_valid_o <= 1'b0;
    end else begin
      write_pending_q <= row_read;
      link_wr_valid_o <= cache_take && (row_count_q != '0);
      done_valid_o <= fate_pop && fate_head.admit;
      if (row_take) begin
        row_rd_q <= row_rd_q + 1'b1;
        row_count_q <= fate_pop ? '0 : row_count_q + 1'b1;
      end
      if (cache_take) begin
        cell_count_q <= (row_count_q == '0) ? PKT_CELLS_W'(1) : cell_count_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cache_take) begin
      last_cell_q <= cache_head;
      link_wr_cell_o <= last_cell_q;
      link_wr_next_o <= cache_head;
      if (row_count_q == '0) begin
        head_cell_q <= cache_head;
      end
    end
    if (row_read) begin
      write_row_q  <= {row_cell, row_count_q[0]};
      write_half_q <= row_half_q[row_rd_index];
    end
    if (fate_pop) begin
      done_id_o <= fate_head.id;
      done_chain_o.head <= (row_count_q == '0) ? cache_head : head_cell_q;
      done_chain_o.tail <= cache_take ? cache_head : last_cell_q;
      done_chain_o.ncells <= (row_count_q == '0) ? PKT_CELLS_W'(1)
          : cell_count_q + PKT_CELLS_W'(cache_take);
    end
  end

  assign buf_wr_valid_o = write_pending_q;
  assign buf_wr_row_o   = write_row_q;
  assign buf_wr_data_o  = {write_half_q ? '0 : high_data, low_data};

  // Check handshakes and limits
  `GK_ASSERT_NEVER(PopWithoutCell_A, alloc_pop_o && !alloc_valid_i)
  `GK_ASSERT_NEVER(WriteOutsideSlot_A, buf_wr_valid_o && !wr_slot_i)
  `GK_ASSERT_NEVER(CacheEmptyTake_A, cache_take && (cache_count == '0))
  `GK_ASSERT_NEVER(RowOverflow_A,
                   push_valid_i && !push_high_i && (rows_used_o >= (ROW_PTR_W + 1)'(ROW_DEPTH)))
  `GK_ASSERT_NEVER(FateOverflow_A, fate_valid_i && (fates_used_o >= (FATE_PTR_W + 1)'(FATE_DEPTH)))
  `GK_ASSERT_NEVER(HighWithoutLow_A, push_valid_i && push_high_i && !row_open_q)
  `GK_ASSERT_NEVER(CellsBeyondAdmit_A,
                   cache_take && (row_count_q != '0) && (cell_count_q >= fate_head.ncells))
  `GK_ASSERT_NEVER(CommitNegative_A, commit_q < 0)
  `GK_ASSERT_NEVER(PushAndClose_A, push_valid_i && close_i)

endmodule
