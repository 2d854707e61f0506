// Reorder cover points

// Skip the file in the loopback bench, which holds no design to bind into
`ifndef GK_LOOPBACK
module gk_cover_reorder
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     desc_valid_i,
    input gk_desc_t                 desc_i,
    input logic                     timer_due_valid_i,
    input logic        [CTX_W-1:0]  timer_due_ctx_i,
    input logic                     drop_valid_o,
    input gk_drop_t                 drop_o,
    input gk_ro_op_t                scan_op_q,
    input gk_ctx_row_t              scan_row_q,
    input gk_ro_scan_t              scan_q,
    input logic                     decide_write_q,
    input logic                     decide_old_synced_q,
    input logic        [SEQ_W-1:0]  decide_old_expected_q,
    input gk_ctx_row_t              decide_row_q
);

  // Count both reorder drop reasons
  covergroup drop_reasons_cg @(posedge clk_i iff (rst_ni && drop_valid_o));
    reason: coverpoint drop_o.reason {
      bins duplicate = {DROP_DUPLICATE};
      bins late = {DROP_LATE};
    }
  endgroup

  drop_reasons_cg drop_reasons = new();

  // Mark an arrival in the first cycle its context is due on the timer wheel
  logic due_q;
  logic [CTX_W-1:0] due_ctx_q;
  logic due_rise;
  logic collide_q;
  logic [CTX_W-1:0] collide_ctx_q;
  logic [SEQ_W-1:0] collide_seq_q;
  logic packet_op;

  assign due_rise = timer_due_valid_i && (!due_q || (due_ctx_q != timer_due_ctx_i));
  assign packet_op = scan_op_q.valid && !scan_op_q.timer && scan_op_q.touch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_q <= 1'b0;
      due_ctx_q <= '0;
      collide_q <= 1'b0;
      collide_ctx_q <= '0;
      collide_seq_q <= '0;
    end else begin
      due_q <= timer_due_valid_i;
      due_ctx_q <= timer_due_ctx_i;
      if (desc_valid_i && desc_i.reorder_en && due_rise && (desc_i.ctx == timer_due_ctx_i)) begin
        collide_q <= 1'b1;
        collide_ctx_q <= desc_i.ctx;
        collide_seq_q <= desc_i.seq;
      end else if (packet_op && (scan_op_q.desc.ctx == collide_ctx_q)) begin
        collide_q <= 1'b0;
      end
    end
  end

  // A packet exactly one window ahead arrives in the cycle its context times out
  ahead_64_at_timeout_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      packet_op && collide_q && (scan_op_q.desc.ctx == collide_ctx_q)
      && (scan_op_q.desc.seq == collide_seq_q) && scan_row_q.synced
      && (scan_q.offset == SEQ_W'(WINDOW)));

  // A packet lands in a window that spans the wrap from 65,535 to 0
  seq_wrap_in_window_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      packet_op && scan_op_q.desc.has_seq && scan_row_q.synced && scan_q.in_window
      && (scan_op_q.desc.seq < scan_row_q.expected));

  // The expected sequence number passes from 65,535 to 0
  seq_wrap_expected_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      decide_write_q && decide_old_synced_q && decide_row_q.synced
      && (decide_row_q.expected < decide_old_expected_q)
      && (SEQ_W'(decide_row_q.expected - decide_old_expected_q) <= SEQ_W'(WINDOW)));

endmodule

bind gk_reorder gk_cover_reorder u_cover_reorder (
    .scan_row_q(scan_row),
    .*
);

`endif
