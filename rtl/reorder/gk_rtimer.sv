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

  // Due list
  logic due_valid_q;
  logic [CTX_W-1:0] due_head_q;
  logic [CTX_W-1:0] due_tail_q;
  logic due_wait_q;
  logic pop_next;

  assign pop_next = due_pop_i && (due_head_q != due_tail_q);

  // Queue of due buckets, in tick order, each holding contexts when its tick started
  logic [NUM_BUCKETS-1:0][BUCKET_W-1:0] queue_bucket_q;
  logic [BUCKET_W-1:0] queue_wr_q;
  logic [BUCKET_W-1:0] queue_rd_q;
  logic [BUCKET_W:0] queue_count_q;
  logic [BUCKET_W-1:0] new_bucket;
  logic [BUCKET_W-1:0] now_bucket;
  logic edge_push;
  logic late_push;
  logic now_waiting_q;
  logic queue_push;
  logic [BUCKET_W-1:0] push_bucket;
  logic [BUCKET_W-1:0] join_bucket;
  logic join_hit;
  logic join_now;
  logic [CTX_W-1:0] join_head;
  logic [CTX_W-1:0] join_tail;

  assign new_bucket = BUCKET_W'(tick_q + TICK_W'(1));
  assign now_bucket = BUCKET_W'(tick_q);
  assign edge_push  = tick_end && (bucket_valid_q[new_bucket] ||
                                   (insert_valid_i && (insert_bucket_i == new_bucket)));

  // Queue the bucket of the running tick again when an insert reaches it after its edge. The
  // insert of a context armed in the last cycle of a tick lands one cycle after the edge that
  // checked its bucket, and without this push it would wait for the wheel to come round.
  assign late_push = !tick_end && insert_valid_i && (insert_bucket_i == now_bucket) &&
      !now_waiting_q;
  assign queue_push = edge_push || late_push;
  assign push_bucket = tick_end ? new_bucket : now_bucket;

  // A bucket joins by its registers alone, so no pop or insert of the link RAM holds it back.
  // It becomes the due list once the list is empty, and an insert into it in that cycle goes
  // along.
  assign join_bucket = queue_bucket_q[queue_rd_q];
  assign join_hit = insert_valid_i && (insert_bucket_i == join_bucket);
  assign join_now = (queue_count_q != '0) && !due_valid_q;
  assign join_head = bucket_valid_q[join_bucket] ? bucket_head_q[join_bucket] : insert_ctx_i;
  assign join_tail = join_hit ? insert_ctx_i : bucket_tail_q[join_bucket];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_bucket_q <= '0;
      queue_wr_q <= '0;
      queue_rd_q <= '0;
      queue_count_q <= '0;
    end else begin
      if (queue_push) begin
        queue_bucket_q[queue_wr_q] <= push_bucket;
        queue_wr_q <= queue_wr_q + BUCKET_W'(1);
      end
      if (join_now) begin
        queue_rd_q <= queue_rd_q + BUCKET_W'(1);
      end
      queue_count_q <= queue_count_q + (BUCKET_W + 1)'(queue_push) - (BUCKET_W + 1)'(join_now);
    end
  end

  // Track whether the bucket of the running tick waits in the queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      now_waiting_q <= 1'b0;
    end else if (tick_end) begin
      now_waiting_q <= edge_push;
    end else if (late_push) begin
      now_waiting_q <= 1'b1;
    end else if (join_now && (join_bucket == now_bucket)) begin
      now_waiting_q <= 1'b0;
    end
  end

  // Link RAM
  logic link_wr_en;
  logic [CTX_W-1:0] link_rd_data;

  assign link_wr_en = insert_valid_i && bucket_valid_q[insert_bucket_i];

  gk_ram_1r1w #(
      .DEPTH(NUM_CONTEXTS),
      .WIDTH(CTX_W)
  ) u_link (
      .clk_i    (clk_i),
      .rd_en_i  (pop_next),
      .rd_addr_i(due_head_q),
      .rd_data_o(link_rd_data),
      .wr_en_i  (link_wr_en),
      .wr_addr_i(bucket_tail_q[insert_bucket_i]),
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
      if (insert_valid_i) begin
        bucket_tail_q[insert_bucket_i] <= insert_ctx_i;
        if (!bucket_valid_q[insert_bucket_i]) begin
          bucket_valid_q[insert_bucket_i] <= 1'b1;
          bucket_head_q[insert_bucket_i]  <= insert_ctx_i;
        end
      end

      // Take the oldest due bucket off the wheel
      if (join_now) begin
        bucket_valid_q[join_bucket] <= 1'b0;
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
  `GK_ASSERT_NEVER(rtimer_edge_insert_old,
                   tick_end && insert_valid_i && (insert_bucket_i == now_bucket) && !now_waiting_q)
  `GK_ASSERT(rtimer_join_filled, join_now |-> bucket_valid_q[join_bucket] || join_hit)
  `GK_ASSERT_NEVER(rtimer_link_collide,
                   pop_next && link_wr_en && (bucket_tail_q[insert_bucket_i] == due_head_q))
  `GK_ASSERT_KNOWN(rtimer_due_known, due_valid_o ? due_ctx_o : '0)

endmodule
