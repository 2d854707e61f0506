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

  // Wheel of bucket lists for the next 64 ticks
  logic [NUM_BUCKETS-1:0] bucket_valid_q;
  logic [NUM_BUCKETS-1:0][CTX_W-1:0] bucket_head_q;
  logic [NUM_BUCKETS-1:0][CTX_W-1:0] bucket_tail_q;

  // Due list
  logic due_valid_q;
  logic [CTX_W-1:0] due_head_q;
  logic [CTX_W-1:0] due_tail_q;
  logic due_wait_q;
  logic pop_next;

  assign pop_next = due_pop_i && (due_head_q != due_tail_q);

  // Size the queue for the ticks that pass while its oldest list waits. That list waits for at
  // most NUM_CONTEXTS - 1 timer events of at most 8 cycles each, which is NUM_CONTEXTS / 32 ticks.
  localparam int unsigned QUEUE_NEED = NUM_CONTEXTS / 32 + 2;
  localparam int unsigned QUEUE_DEPTH = (QUEUE_NEED >= NUM_BUCKETS) ? NUM_BUCKETS :
      (1 << $clog2(QUEUE_NEED));
  localparam int unsigned QUEUE_W = $clog2(QUEUE_DEPTH);

  // Queue of due lists in tick order. A bucket leaves the wheel when it is queued, so an insert
  // into its index afterwards starts a new list for 64 ticks later.
  logic [QUEUE_DEPTH-1:0][BUCKET_W-1:0] queue_bucket_q;
  logic [QUEUE_DEPTH-1:0][CTX_W-1:0] queue_head_q;
  logic [QUEUE_DEPTH-1:0][CTX_W-1:0] queue_tail_q;
  logic [QUEUE_W-1:0] queue_wr_q;
  logic [QUEUE_W-1:0] queue_rd_q;
  logic [QUEUE_W-1:0] queue_last;
  logic [QUEUE_W:0] queue_count_q;
  logic [BUCKET_W-1:0] new_bucket;
  logic [BUCKET_W-1:0] now_bucket;
  logic first_q;
  logic edge_pushed_q;
  logic [CTX_W-1:0] edge_tail_q;
  logic late_insert;
  logic wheel_insert;
  logic edge_hit;
  logic edge_push;
  logic late_push;
  logic late_append;
  logic queue_push;
  logic [BUCKET_W-1:0] push_bucket;
  logic [CTX_W-1:0] push_head;
  logic [CTX_W-1:0] push_tail;
  logic join_now;
  logic join_hit;
  logic [BUCKET_W-1:0] join_bucket;
  logic [CTX_W-1:0] join_head;
  logic [CTX_W-1:0] join_tail;

  assign new_bucket = BUCKET_W'(tick_q + TICK_W'(1));
  assign now_bucket = BUCKET_W'(tick_q);

  // gk_reorder reads the tick one cycle before its insert lands. An insert into the running
  // tick's bucket in the first cycle of that tick is therefore due now and goes to the queue, and
  // any later insert into that index is due 64 ticks ahead.
  assign late_insert  = insert_valid_i && first_q && (insert_bucket_i == now_bucket);
  assign wheel_insert = insert_valid_i && !late_insert;

  // Take the new tick's bucket off the wheel, with an insert of that cycle
  assign edge_hit  = wheel_insert && (insert_bucket_i == new_bucket);
  assign edge_push = tick_end && (bucket_valid_q[new_bucket] || edge_hit);

  // Append a late insert to the list queued at the edge, or queue it alone
  assign late_append = late_insert && edge_pushed_q;
  assign late_push   = late_insert && !edge_pushed_q;

  assign queue_push  = edge_push || late_push;
  assign push_bucket = tick_end ? new_bucket : now_bucket;
  assign push_head   = (tick_end && bucket_valid_q[new_bucket]) ? bucket_head_q[new_bucket] :
                       insert_ctx_i;
  assign push_tail   = (tick_end && !edge_hit) ? bucket_tail_q[new_bucket] : insert_ctx_i;
  assign queue_last  = queue_wr_q - QUEUE_W'(1);

  // Join the oldest list once the due list is empty, with a late insert into it
  assign join_now    = (queue_count_q != '0) && !due_valid_q;
  assign join_hit    = late_append && (queue_rd_q == queue_last);
  assign join_bucket = queue_bucket_q[queue_rd_q];
  assign join_head   = queue_head_q[queue_rd_q];
  assign join_tail   = join_hit ? insert_ctx_i : queue_tail_q[queue_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= 1'b0;
      edge_pushed_q <= 1'b0;
      edge_tail_q <= '0;
      queue_bucket_q <= '0;
      queue_head_q <= '0;
      queue_tail_q <= '0;
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
    end else begin
      first_q <= tick_end;
      edge_pushed_q <= edge_push;
      if (edge_push) begin
        edge_tail_q <= push_tail;
      end
      if (queue_push) begin
        queue_bucket_q[queue_wr_q] <= push_bucket;
        queue_head_q[queue_wr_q] <= push_head;
        queue_tail_q[queue_wr_q] <= push_tail;
        queue_wr_q <= queue_wr_q + QUEUE_W'(1);
      end
      if (late_append) begin
        queue_tail_q[queue_last] <= insert_ctx_i;
      end
      if (join_now) begin
        queue_rd_q <= queue_rd_q + QUEUE_W'(1);
      end
      queue_count_q <= queue_count_q + (QUEUE_W + 1)'(queue_push) - (QUEUE_W + 1)'(join_now);
    end
  end

  // Link RAM
  logic link_wr_en;
  logic [CTX_W-1:0] link_wr_addr;

  assign link_wr_en   = late_append || (wheel_insert && bucket_valid_q[insert_bucket_i]);
  assign link_wr_addr = late_append ? edge_tail_q : bucket_tail_q[insert_bucket_i];

  logic [CTX_W-1:0] link_rd_data;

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
      .wr_data_i(insert_ctx_i)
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
    end else begin
      // Insert at a bucket tail
      if (wheel_insert) begin
        bucket_tail_q[insert_bucket_i] <= insert_ctx_i;
        if (!bucket_valid_q[insert_bucket_i]) begin
          bucket_valid_q[insert_bucket_i] <= 1'b1;
          bucket_head_q[insert_bucket_i]  <= insert_ctx_i;
        end
      end

      // Take the bucket of the new tick off the wheel
      if (tick_end) begin
        bucket_valid_q[new_bucket] <= 1'b0;
      end

      // Take the oldest queued list as the due list
      if (join_now) begin
        due_valid_q <= 1'b1;
        due_head_q <= join_head;
        due_tail_q <= join_tail;
      end

      // Pop the head, the next one arrives from the link RAM
      due_wait_q <= pop_next;
      if (due_pop_i && !pop_next) begin
        due_valid_q <= 1'b0;
      end
      if (due_wait_q) begin
        due_head_q <= link_rd_data;
      end
    end
  end

  assign due_valid_o = due_valid_q && !due_wait_q;
  assign due_ctx_o   = due_head_q;

  `GK_ASSERT(rtimer_pop_valid, due_pop_i |-> due_valid_o)

  // A bucket still queued when its tick comes round again would read its deadlines as 64 ticks
  // ahead and lose a turn
  `GK_ASSERT_NEVER(rtimer_join_missed,
                   tick_end && (queue_count_q != '0) && (join_bucket == new_bucket))
  `GK_ASSERT_NEVER(rtimer_queue_overflow,
                   queue_push && (queue_count_q == (QUEUE_W + 1)'(QUEUE_DEPTH)) && !join_now)
  `GK_ASSERT(rtimer_edge_taken, first_q |-> !bucket_valid_q[now_bucket])
  `GK_ASSERT(rtimer_append_last, late_append |-> (queue_count_q != '0) &&
                                 (queue_bucket_q[queue_last] == now_bucket))
  `GK_ASSERT_NEVER(rtimer_link_collide, pop_next && link_wr_en && (link_wr_addr == due_head_q))
  `GK_ASSERT_KNOWN(rtimer_due_known, due_valid_o ? due_ctx_o : '0)

endmodule
