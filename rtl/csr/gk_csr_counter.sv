// Counter RAM with read-modify-write pipeline
module gk_csr_counter
  import gk_pkg::*;
#(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned LANES  = 1,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned HALF_W = COUNTER_W / 2
) (
    input  logic                             clk_i,
    // Assertions use rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                             sweep_done_o,
    input  logic                             op_valid_i,
    input  logic                             op_read_i,
    input  logic [ADDR_W-1:0]                op_addr_i,
    input  logic [ LANES-1:0][   HALF_W-1:0] op_inc_i,
    output logic                             result_valid_o,
    output logic [ LANES-1:0][COUNTER_W-1:0] result_o
);

  `include "gk_assert.svh"

  localparam int unsigned WORD_W = LANES * COUNTER_W;

  typedef struct packed {
    logic              valid;
    logic              read;
    logic [ADDR_W-1:0] addr;
  } op_t;

  // Stage registers: A holds the RAM read, B the low sums, W the full result
  op_t a_q, b_q, w_q;
  logic                          w2_valid_q;
  logic [ADDR_W-1:0]             w2_addr_q;
  logic [ LANES-1:0][HALF_W-1:0] a_inc_q;
  logic [LANES-1:0][HALF_W-1:0] b_low_q, b_high_q;
  logic [LANES-1:0] b_carry_q;
  logic [LANES-1:0][COUNTER_W-1:0] w_value_q, w2_value_q;

  logic [ADDR_W-1:0] sweep_addr_q;
  logic              sweep_done_q;

  logic [WORD_W-1:0] ram_rdata;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [WORD_W-1:0] ram_wdata;

  gk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (op_valid_i),
      .rd_addr_i(op_addr_i),
      .rd_data_o(ram_rdata),
      .wr_en_i  (ram_we),
      .wr_addr_i(ram_waddr),
      .wr_data_i(ram_wdata)
  );

  // Pick the newest copy of each half
  logic [LANES-1:0][HALF_W-1:0] a_low, a_high;
  logic [LANES-1:0][HALF_W:0] a_sum;
  logic fwd_b, fwd_w, fwd_w2;

  assign fwd_b  = b_q.valid && (b_q.addr == a_q.addr);
  assign fwd_w  = w_q.valid && (w_q.addr == a_q.addr);
  assign fwd_w2 = w2_valid_q && (w2_addr_q == a_q.addr);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      a_low[l]  = ram_rdata[l*COUNTER_W+:HALF_W];
      a_high[l] = ram_rdata[l*COUNTER_W+HALF_W+:HALF_W];
      if (fwd_w2) begin
        a_low[l]  = w2_value_q[l][HALF_W-1:0];
        a_high[l] = w2_value_q[l][COUNTER_W-1:HALF_W];
      end
      if (fwd_w) begin
        a_low[l]  = w_value_q[l][HALF_W-1:0];
        a_high[l] = w_value_q[l][COUNTER_W-1:HALF_W];
      end
      // The high half of the stage just ahead is not ready yet, B takes it from W
      if (fwd_b) begin
        a_low[l] = b_low_q[l];
      end
      a_sum[l] = {1'b0, a_low[l]} + {1'b0, a_inc_q[l]};
    end
  end

  // Finish the high half
  logic [LANES-1:0][COUNTER_W-1:0] b_value;
  logic                            fwd_high;

  assign fwd_high = w_q.valid && (w_q.addr == b_q.addr);

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      logic [HALF_W-1:0] high;
      high = fwd_high ? w_value_q[l][COUNTER_W-1:HALF_W] : b_high_q[l];
      b_value[l] = {high + HALF_W'(b_carry_q[l]), b_low_q[l]};
    end
  end

  // Advance the pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      a_q        <= '0;
      b_q        <= '0;
      w_q        <= '0;
      w2_valid_q <= 1'b0;
      w2_addr_q  <= '0;
      a_inc_q    <= '0;
      b_low_q    <= '0;
      b_high_q   <= '0;
      b_carry_q  <= '0;
      w_value_q  <= '0;
      w2_value_q <= '0;
    end else begin
      a_q.valid <= op_valid_i;
      a_q.read <= op_read_i;
      a_q.addr <= op_addr_i;
      a_inc_q <= op_read_i ? '0 : op_inc_i;

      b_q <= a_q;
      for (int l = 0; l < LANES; l++) begin
        b_low_q[l]   <= a_sum[l][HALF_W-1:0];
        b_carry_q[l] <= a_sum[l][HALF_W];
        b_high_q[l]  <= a_high[l];
      end

      w_q        <= b_q;
      w_value_q  <= b_value;
      w2_valid_q <= w_q.valid;
      w2_addr_q  <= w_q.addr;
      w2_value_q <= w_value_q;
    end
  end

  // Clear the RAM after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sweep_addr_q <= '0;
      sweep_done_q <= 1'b0;
    end else if (!sweep_done_q) begin
      sweep_addr_q <= sweep_addr_q + 1'b1;
      if (int'(sweep_addr_q) == DEPTH - 1) begin
        sweep_done_q <= 1'b1;
      end
    end
  end

  // Write back updates, or zeros during the sweep
  assign ram_we         = !sweep_done_q || (w_q.valid && !w_q.read);
  assign ram_waddr      = sweep_done_q ? w_q.addr : sweep_addr_q;
  assign ram_wdata      = sweep_done_q ? WORD_W'(w_value_q) : '0;

  assign sweep_done_o   = sweep_done_q;
  assign result_valid_o = w_q.valid && w_q.read;
  assign result_o       = w_value_q;

  `GK_ASSERT_NEVER(NoOpDuringSweep, op_valid_i && !sweep_done_q)
  `GK_ASSERT_KNOWN(OpValidKnown, op_valid_i)
  `GK_ASSERT_KNOWN(ResultKnown, result_valid_o ? result_o : '0)

endmodule
