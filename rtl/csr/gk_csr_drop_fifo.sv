// Drop event FIFO with two write ports
module gk_csr_drop_fifo #(
    parameter int unsigned WIDTH = 10,
    parameter int unsigned DEPTH = 16,
    parameter int unsigned AFULL_LEVEL = 9,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    // Assertions use rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             push_a_i,
    input  logic [WIDTH-1:0] data_a_i,
    input  logic             push_b_i,
    input  logic [WIDTH-1:0] data_b_i,
    input  logic             pop_i,
    output logic             empty_o,
    output logic [WIDTH-1:0] data_o,
    output logic             afull_o
);

  `include "gk_assert.svh"

  `GK_ASSERT_STATIC(DepthIsPowerOfTwo, (1 << PTR_W) == DEPTH)

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr_q, rd_ptr_q;
  logic [CNT_W-1:0] count_q;

  logic [PTR_W-1:0] second_ptr;
  logic [      1:0] pushes;

  assign second_ptr = push_a_i ? wr_ptr_q + 1'b1 : wr_ptr_q;
  assign pushes     = 2'(push_a_i) + 2'(push_b_i);

  // Store both ports, port a first
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < DEPTH; i++) begin
        mem_q[i] <= '0;
      end
    end else begin
      if (push_a_i) begin
        mem_q[wr_ptr_q] <= data_a_i;
      end
      if (push_b_i) begin
        mem_q[second_ptr] <= data_b_i;
      end
    end
  end

  // Move pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_q + PTR_W'(pushes);
      if (pop_i) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_q + CNT_W'(pushes) - CNT_W'(pop_i);
    end
  end

  assign empty_o = (count_q == '0);
  assign data_o  = mem_q[rd_ptr_q];
  assign afull_o = (count_q >= CNT_W'(AFULL_LEVEL));

  `GK_ASSERT_NEVER(PopWhenEmpty, pop_i && empty_o)
  `GK_ASSERT(NoOverflow, int'(count_q) + int'(pushes) - int'(pop_i) <= DEPTH)

endmodule
