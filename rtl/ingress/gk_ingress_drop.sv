// Ingress drop event queue
module gk_ingress_drop
  import gk_pkg::*;
#(
    parameter  int unsigned DROP_DEPTH   = 8,
    localparam int unsigned DROP_PTR_W   = $clog2(DROP_DEPTH),
    localparam int unsigned DROP_COUNT_W = DROP_PTR_W + 1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */
    // Assertions sample the reset in their disable clause
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Two sources a cycle, the fate first
    input  logic                        fate_drop_i,
    input  gk_drop_t                    fate_event_i,
    input  logic                        fail_drop_i,
    input  gk_drop_t                    fail_event_i,
    output logic     [DROP_COUNT_W-1:0] used_o,

    // Events to the counters
    output logic     drop_valid_o,
    output gk_drop_t drop_o
);

  `include "gk_assert.svh"

  gk_drop_t                    drop_mem_q[DROP_DEPTH];
  logic     [DROP_COUNT_W-1:0] drop_wr_q;
  logic     [DROP_COUNT_W-1:0] drop_rd_q;

  assign used_o = drop_wr_q - drop_rd_q;
  assign drop_valid_o = used_o != '0;
  assign drop_o = drop_mem_q[drop_rd_q[DROP_PTR_W-1:0]];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_wr_q <= '0;
      drop_rd_q <= '0;
    end else begin
      drop_wr_q <= drop_wr_q + DROP_COUNT_W'(fate_drop_i) + DROP_COUNT_W'(fail_drop_i);
      if (drop_valid_o) begin
        drop_rd_q <= drop_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fate_drop_i) begin
      drop_mem_q[drop_wr_q[DROP_PTR_W-1:0]] <= fate_event_i;
    end
    if (fail_drop_i) begin
      drop_mem_q[drop_wr_q[DROP_PTR_W-1:0]+DROP_PTR_W'(fate_drop_i)] <= fail_event_i;
    end
  end

  `GK_ASSERT_NEVER(DropOverflow_A, used_o > DROP_COUNT_W'(DROP_DEPTH))
  `GK_ASSERT_NEVER(
      DropPushOverflow_A,
      (32'(used_o) + 32'(fate_drop_i) + 32'(fail_drop_i) - 32'(drop_valid_o)) > DROP_DEPTH)

endmodule
