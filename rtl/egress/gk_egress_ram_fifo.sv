// RAM FIFO with a flop head
module gk_egress_ram_fifo #(
    parameter  int unsigned WIDTH = 8,
    parameter  int unsigned DEPTH = 64,
    localparam int unsigned PTR_W = $clog2(DEPTH),
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic             clk_i,
    // Assertions use rst_ni in disable iff, which Verilator counts as a synchronous use
    /* verilator lint_off SYNCASYNCNET */
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic             push_i,
    input  logic [WIDTH-1:0] data_i,
    input  logic             pop_i,
    output logic [WIDTH-1:0] data_o,
    output logic             empty_o,
    output logic             full_o,
    output logic [CNT_W-1:0] count_o
);

  `include "gk_assert.svh"

  `GK_ASSERT_STATIC(DepthIsPowerOfTwo, (1 << PTR_W) == DEPTH)

  localparam int unsigned HEAD_DEPTH = 2;

  // Body in RAM, head in two flop entries
  logic [PTR_W-1:0] wr_ptr_q, rd_ptr_q;
  logic [CNT_W-1:0] body_count_q;
  logic [CNT_W-1:0] count_q;
  logic             inflight_q;
  logic [WIDTH-1:0] head_q       [HEAD_DEPTH];
  logic [      1:0] head_count_q;
  logic [WIDTH-1:0] ram_rdata;

  // Route a push around the RAM while nothing older waits there
  logic             head_room;
  logic             bypass;
  logic             body_push;
  logic             body_read;
  logic [      1:0] head_left;
  logic [      1:0] head_filled;

  assign head_left   = head_count_q - 2'(pop_i);
  assign head_filled = head_left + 2'(inflight_q);
  assign head_room   = 32'(head_filled) < HEAD_DEPTH;
  assign bypass      = push_i && (body_count_q == '0) && head_room;
  assign body_push   = push_i && !bypass;
  assign body_read   = (body_count_q != '0) && head_room;

  gk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i    (clk_i),
      .rd_en_i  (body_read),
      .rd_addr_i(rd_ptr_q),
      .rd_data_o(ram_rdata),
      .wr_en_i  (body_push),
      .wr_addr_i(wr_ptr_q),
      .wr_data_i(data_i)
  );

  // Move pointers and counts
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      body_count_q <= '0;
      count_q      <= '0;
      inflight_q   <= 1'b0;
    end else begin
      if (body_push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (body_read) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      body_count_q <= body_count_q + CNT_W'(body_push) - CNT_W'(body_read);
      count_q      <= count_q + CNT_W'(push_i) - CNT_W'(pop_i);
      inflight_q   <= body_read;
    end
  end

  // Shift the head on a pop and place arriving entries behind it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_count_q <= '0;
      for (int i = 0; i < HEAD_DEPTH; i++) begin
        head_q[i] <= '0;
      end
    end else begin
      head_count_q <= head_filled + 2'(bypass);
      if (pop_i) begin
        head_q[0] <= head_q[1];
      end

      // Keep a push behind the read that lands in the same cycle
      if (inflight_q) begin
        head_q[head_left[0]] <= ram_rdata;
      end
      if (bypass) begin
        head_q[head_filled[0]] <= data_i;
      end
    end
  end

  assign data_o  = head_q[0];
  assign empty_o = (head_count_q == '0);
  assign full_o  = (count_q == CNT_W'(DEPTH));
  assign count_o = count_q;

  `GK_ASSERT_NEVER(PushWhenFull, push_i && full_o)
  `GK_ASSERT_NEVER(PopWhenEmpty, pop_i && empty_o)
  `GK_ASSERT(HeadOverflow, 32'(head_filled) + 32'(bypass) <= HEAD_DEPTH)
  `GK_ASSERT(CountsAgree, 32'(count_q) == 32'(body_count_q) + 32'(inflight_q) + 32'(head_count_q))
  // The head must hold the oldest entry whenever the FIFO is not empty, so no pop waits on a read
  `GK_ASSERT(HeadFilled, (count_q != '0) |-> (head_count_q != '0))

endmodule
