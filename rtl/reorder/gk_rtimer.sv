// Reorder hole timer wheel
module gk_rtimer
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    /* verilator lint_off UNUSEDSIGNAL */
    // The wheel uses the tick factor only
    input  gk_global_cfg_t                global_cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                          run_i,
    output logic           [  TICK_W-1:0] now_tick_o,
    input  logic                          insert_valid_i,
    input  logic           [   CTX_W-1:0] insert_ctx_i,
    input  logic           [BUCKET_W-1:0] insert_bucket_i,
    output logic                          due_valid_o,
    output logic           [   CTX_W-1:0] due_ctx_o,
    input  logic                          due_pop_i
);

  `include "gk_assert.svh"

  localparam int unsigned SUB_W = 8;

  // Tick counter: 256 cycles times the factor, a factor of 0 counts as 1
  logic [SUB_W-1:0] sub_q;
  logic [TICK_FACTOR_W-1:0] factor_q;
  logic [TICK_W-1:0] tick_q;
  logic tick_end;
  logic factor_end;

  assign factor_end = (factor_q + TICK_FACTOR_W'(1) >= global_cfg_i.tick_factor);
  assign tick_end   = run_i && (sub_q == '1) && factor_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sub_q <= '0;
      factor_q <= '0;
      tick_q <= '0;
    end else if (run_i) begin
      sub_q <= sub_q + SUB_W'(1);
      if (sub_q == '1) begin
        factor_q <= factor_end ? '0 : factor_q + TICK_FACTOR_W'(1);
      end
      if (tick_end) begin
        tick_q <= tick_q + TICK_W'(1);
      end
    end
  end

  assign now_tick_o = tick_q;

  // Bucket lists
  logic [NUM_BUCKETS-1:0] bucket_valid_q;
  logic [NUM_BUCKETS-1:0][CTX_W-1:0] bucket_head_q;
  logic [NUM_BUCKETS-1:0][CTX_W-1:0] bucket_tail_q;

  // Due list and the bucket waiting to join it
  logic due_valid_q;
  logic [CTX_W-1:0] due_head_q;
  logic [CTX_W-1:0] due_tail_q;
  logic due_wait_q;
  logic join_pending_q;
  logic [BUCKET_W-1:0] join_bucket_q;
  logic join_now;
  logic join_link;
  logic pop_next;

  // Link RAM
  logic link_wr_en;
  logic [CTX_W-1:0] link_wr_addr;
  logic [CTX_W-1:0] link_wr_data;
  logic [CTX_W-1:0] link_rd_data;
  logic insert_link;

  assign insert_link = insert_valid_i && bucket_valid_q[insert_bucket_i];

  // Join a due bucket in a cycle free of insertions and pops, as both use the link RAM
  assign join_now = join_pending_q && !insert_valid_i && !due_pop_i && !due_wait_q;
  assign join_link = join_now && due_valid_q && bucket_valid_q[join_bucket_q];

  assign pop_next = due_pop_i && (due_head_q != due_tail_q);

  always_comb begin
    link_wr_en   = 1'b0;
    link_wr_addr = '0;
    link_wr_data = '0;
    if (insert_link) begin
      link_wr_en   = 1'b1;
      link_wr_addr = bucket_tail_q[insert_bucket_i];
      link_wr_data = insert_ctx_i;
    end else if (join_link) begin
      link_wr_en   = 1'b1;
      link_wr_addr = due_tail_q;
      link_wr_data = bucket_head_q[join_bucket_q];
    end
  end

  gk_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(CTX_W)
  ) u_link (
      .clk_i    (clk_i),
      .rd_en_i  (pop_next),
      .rd_addr_i(due_head_q),
      .rd_data_o(link_rd_data),
      .wr_en_i  (link_wr_en),
      .wr_addr_i(link_wr_addr),
      .wr_data_i(link_wr_data)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bucket_valid_q <= '0;
      bucket_head_q <= '0;
      bucket_tail_q <= '0;
      due_valid_q <= 1'b0;
      due_head_q <= '0;
      due_tail_q <= '0;
      due_wait_q <= 1'b0;
      join_pending_q <= 1'b0;
      join_bucket_q <= '0;
    end else begin
      // Insert at a bucket tail
      if (insert_valid_i) begin
        bucket_tail_q[insert_bucket_i] <= insert_ctx_i;
        if (!bucket_valid_q[insert_bucket_i]) begin
          bucket_valid_q[insert_bucket_i] <= 1'b1;
          bucket_head_q[insert_bucket_i]  <= insert_ctx_i;
        end
      end

      // Mark the bucket of the new tick due
      if (tick_end) begin
        join_pending_q <= 1'b1;
        join_bucket_q  <= BUCKET_W'(tick_q + TICK_W'(1));
      end

      // Move a due bucket onto the due list
      if (join_now) begin
        join_pending_q <= tick_end;
        if (bucket_valid_q[join_bucket_q]) begin
          bucket_valid_q[join_bucket_q] <= 1'b0;
          due_tail_q <= bucket_tail_q[join_bucket_q];
          if (!due_valid_q) begin
            due_valid_q <= 1'b1;
            due_head_q  <= bucket_head_q[join_bucket_q];
          end
        end
      end

      // Pop the head, the next one arrives from the link RAM
      due_wait_q <= pop_next;
      if (due_pop_i) begin
        if (!pop_next) begin
          due_valid_q <= 1'b0;
        end
      end
      if (due_wait_q) begin
        due_head_q <= link_rd_data;
      end
    end
  end

  assign due_valid_o = due_valid_q && !due_wait_q;
  assign due_ctx_o   = due_head_q;

  `GK_ASSERT(rtimer_pop_valid, due_pop_i |-> due_valid_o)
  `GK_ASSERT_NEVER(rtimer_join_missed, tick_end && join_pending_q && !join_now)
  `GK_ASSERT_KNOWN(rtimer_due_known, due_valid_o ? due_ctx_o : '0)

endmodule
