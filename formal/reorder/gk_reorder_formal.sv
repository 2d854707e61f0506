// Reorder engine proof harness
module gk_reorder_formal
  import gk_pkg::*;
  import gk_reorder_pkg::*;
(
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic                                 desc_valid_i,
    input gk_desc_t                             desc_i,
    input logic            [    TICK_W-1:0]     now_tick_i,
    input logic                                 timer_due_valid_i,
    input logic            [     CTX_W-1:0]     timer_due_ctx_i,
    input logic                                 enq_ready_i,
    input logic                                 splice_ready_i
);

  `include "gk_assert.svh"

  logic                            init_done;
  logic                            desc_afull;
  logic                            enq_valid;
  logic           [    CELL_W-1:0] enq_head;
  logic                            splice_valid;
  gk_chain_t                       splice;
  // Admission releases, drop events and timer requests leave the harness unchecked
  /* verilator lint_off UNUSEDSIGNAL */
  logic                            rel_valid;
  gk_occ_t                         rel;
  logic                            drop_valid;
  gk_drop_t                        drop;
  logic                            timeout_skip;
  logic                            timer_insert_valid;
  logic           [     CTX_W-1:0] timer_insert_ctx;
  logic           [  BUCKET_W-1:0] timer_insert_bucket;
  logic                            timer_due_pop;
  /* verilator lint_on UNUSEDSIGNAL */
  // The proof starts from this value to hold reset in its first cycle
  /* verilator lint_off PROCASSINIT */
  logic                            first_q = 1'b1;
  /* verilator lint_on PROCASSINIT */

  gk_reorder u_dut (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .init_done_o          (init_done),
      .desc_valid_i         (desc_valid_i),
      .desc_i               (desc_i),
      .desc_afull_o         (desc_afull),
      .enq_valid_o          (enq_valid),
      .enq_ready_i          (enq_ready_i),
      .enq_head_o           (enq_head),
      .splice_valid_o       (splice_valid),
      .splice_ready_i       (splice_ready_i),
      .splice_o             (splice),
      .rel_valid_o          (rel_valid),
      .rel_o                (rel),
      .drop_valid_o         (drop_valid),
      .drop_o               (drop),
      .timeout_skip_o       (timeout_skip),
      .now_tick_i           (now_tick_i),
      .timer_insert_valid_o (timer_insert_valid),
      .timer_insert_ctx_o   (timer_insert_ctx),
      .timer_insert_bucket_o(timer_insert_bucket),
      .timer_due_valid_i    (timer_due_valid_i),
      .timer_due_ctx_i      (timer_due_ctx_i),
      .timer_due_pop_o      (timer_due_pop)
  );

  gk_reorder_order_props u_props (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .arrive_i        (desc_valid_i),
      .arrive_head_i   (desc_i.head),
      .issue_i         (u_dut.in_pop),
      .issue_desc_i    (u_dut.in_head.desc),
      .issue_slice_en_i(u_dut.issue_op.slice_en),
      .enq_i           (enq_valid && enq_ready_i),
      .enq_head_i      (enq_head),
      .splice_i        (splice_valid && splice_ready_i),
      .splice_head_i   (splice.head)
  );

  // Hold reset in the first cycle only
  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !first_q);
  end

  // Send descriptors as the ingress does: after init, not past afull, each with a cell not in
  // flight and a legal context, slice and size. Fields the unit only carries are tied to zero.
  always_comb begin
    if (rst_ni && desc_valid_i) begin
      assume (init_done);
      assume (!desc_afull);
      assume (!u_props.flight_q[desc_i.head]);
      assume (int'(desc_i.ctx) < NUM_CONTEXTS);
      assume (int'(desc_i.slice) < NUM_SLICES);
      assume (desc_i.ncells != '0);
      assume (int'(desc_i.ncells) <= NUM_CELLS);
      assume (desc_i.flow == '0);
      assume (desc_i.len == '0);
      assume (desc_i.cls == '0);
      assume (desc_i.tail == '0);
    end
  end

  // Name only existing contexts in timer events, which may come at any time
  always_comb begin
    if (rst_ni && timer_due_valid_i) begin
      assume (int'(timer_due_ctx_i) < NUM_CONTEXTS);
    end
  end

  // Check the row RAM and the release queue banks never read and write one word at once.
  // The proof reads the RAM model built for synthesis, which returns the old word there, while
  // the macro returns unknown data.
  `GK_ASSERT_NEVER(RowReadMeetsWrite,
                   u_dut.u_rows.rd_en_i && u_dut.u_rows.wr_en_i
                   && (u_dut.u_rows.rd_addr_i == u_dut.u_rows.wr_addr_i))

  for (genvar b = 0; b < RELQ_BANKS; b++) begin : gen_bank_check
    `GK_ASSERT_NEVER(BankReadMeetsWrite,
                     u_dut.u_relq.g_bank[b].u_bank.rd_en_i && u_dut.u_relq.g_bank[b].u_bank.wr_en_i
                     && (u_dut.u_relq.g_bank[b].u_bank.rd_addr_i
                         == u_dut.u_relq.g_bank[b].u_bank.wr_addr_i))
  end

  // Reach a full set of packets in flight, a sequence wrap and a window advance
  logic wrap_release;
  logic jump_release;

  assign wrap_release = enq_valid && enq_ready_i && u_props.rel_numbered
      && u_props.rel_synced && u_props.in_order && (u_props.rel_seq < u_props.last_q[u_props.rel_ctx]);
  assign jump_release = enq_valid && enq_ready_i && u_props.rel_numbered
      && u_props.rel_synced && u_props.in_order && (u_props.step > SEQ_W'(WINDOW));

  AllCellsInFlight :
  cover property (@(posedge clk_i) rst_ni && (u_props.flight_q == '1));
  SequenceWrap :
  cover property (@(posedge clk_i) rst_ni && wrap_release);
  WindowAdvance :
  cover property (@(posedge clk_i) rst_ni && jump_release);
  HeldReleasedByJump :
  cover property (@(posedge clk_i) rst_ni && u_dut.decide_op_q.valid
      && ((u_dut.decide_act_q == ACT_JUMP_RELEASE) || (u_dut.decide_act_q == ACT_JUMP_HOLD)
          || (u_dut.decide_act_q == ACT_JUMP_CAP)) && (u_dut.decide_released_q != '0));
  ForwardReleased :
  cover property (@(posedge clk_i) rst_ni && enq_valid && enq_ready_i && u_props.rel_synced
      && u_props.rel_numbered && !u_props.in_order);
  TimeoutRelease :
  cover property (@(posedge clk_i) rst_ni && u_dut.decide_op_q.valid
      && (u_dut.decide_act_q == ACT_TIMEOUT) && (u_dut.decide_released_q != '0));

endmodule
