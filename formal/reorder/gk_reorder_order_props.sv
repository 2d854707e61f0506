// Reorder release order checks
module gk_reorder_order_props
  import gk_pkg::*;
(
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic                    arrive_i,
    input logic       [CELL_W-1:0] arrive_head_i,
    input logic                    issue_i,
    input gk_desc_t                issue_desc_i,
    input logic                    issue_slice_en_i,
    input logic                    enq_i,
    input logic       [CELL_W-1:0] enq_head_i,
    input logic                    splice_i,
    input logic       [CELL_W-1:0] splice_head_i
);

  `include "gk_assert.svh"

  localparam int unsigned PROGRESS_W = SEQ_W + 1;
  localparam logic [SEQ_W-1:0] HALF = SEQ_W'(1 << (SEQ_W - 1));

  typedef enum logic [1:0] {
    KIND_PASS,
    KIND_FLUSH,
    KIND_SEQ
  } kind_e;

  // Packets between arrival and their release or drop splice
  logic [NUM_CELLS-1:0] flight_q;
  logic [NUM_CELLS-1:0] issued_q;
  kind_e                kind_q          [NUM_CELLS];
  logic [   CTX_W-1:0]  ctx_q           [NUM_CELLS];
  logic [   SEQ_W-1:0]  seq_q           [NUM_CELLS];

  // Release history of each context since it synced
  logic [NUM_CONTEXTS-1:0] synced_q;
  logic [SEQ_W-1:0] sync_seq_q[NUM_CONTEXTS];
  logic [SEQ_W-1:0] last_q[NUM_CONTEXTS];
  logic [PROGRESS_W-1:0] progress_q[NUM_CONTEXTS];
  logic [WINDOW-1:0] forwarded_q[NUM_CONTEXTS];

  kind_e issue_kind;
  kind_e rel_kind;
  logic [CTX_W-1:0] rel_ctx;
  logic [SEQ_W-1:0] rel_seq;
  logic rel_synced;
  logic [SEQ_W-1:0] step;
  logic [SEQ_W-1:0] back;
  logic [PROGRESS_W-1:0] progress_next;
  logic in_order;
  logic forward_ok;
  logic release_ok;
  logic rel_numbered;

  // Classify the packet as the unit issues it
  always_comb begin
    if (!issue_desc_i.reorder_en) begin
      issue_kind = KIND_PASS;
    end else if (!issue_desc_i.has_seq || !issue_slice_en_i) begin
      issue_kind = KIND_FLUSH;
    end else begin
      issue_kind = KIND_SEQ;
    end
  end

  // Look up the released packet
  assign rel_kind = kind_q[enq_head_i];
  assign rel_ctx = ctx_q[enq_head_i];
  assign rel_seq = seq_q[enq_head_i];
  assign rel_synced = synced_q[rel_ctx];
  assign rel_numbered = rel_kind == KIND_SEQ;

  // Serial advance over the last in-order release, or a first forward behind the sync number
  assign step = rel_seq - last_q[rel_ctx];
  assign back = sync_seq_q[rel_ctx] - rel_seq;
  assign in_order = (step != '0) && (step <= HALF);
  assign forward_ok = (back != '0) && (back < SEQ_W'(WINDOW)) &&
                      ((progress_q[rel_ctx] + PROGRESS_W'(back)) < PROGRESS_W'(WINDOW)) &&
                      !forwarded_q[rel_ctx][rel_seq[WIN_W-1:0]];
  assign release_ok = (rel_kind != KIND_SEQ) || !rel_synced || in_order || forward_ok;
  assign progress_next = progress_q[rel_ctx][PROGRESS_W-1] ? progress_q[rel_ctx] :
                         progress_q[rel_ctx] + PROGRESS_W'(step);

  // Record packets from arrival to release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
      issued_q <= '0;
    end else begin
      flight_q <= (flight_q & ~(enq_i ? (NUM_CELLS'(1) << enq_head_i) : '0)
                            & ~(splice_i ? (NUM_CELLS'(1) << splice_head_i) : '0))
                  | (arrive_i ? (NUM_CELLS'(1) << arrive_head_i) : '0);
      issued_q <= (issued_q & ~(enq_i ? (NUM_CELLS'(1) << enq_head_i) : '0)
                            & ~(splice_i ? (NUM_CELLS'(1) << splice_head_i) : '0))
                  | (issue_i ? (NUM_CELLS'(1) << issue_desc_i.head) : '0);
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_i) begin
      kind_q[issue_desc_i.head] <= issue_kind;
      ctx_q[issue_desc_i.head]  <= issue_desc_i.ctx;
      seq_q[issue_desc_i.head]  <= issue_desc_i.seq;
    end
  end

  // Follow each context through its releases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      synced_q <= '0;
    end else if (enq_i && (rel_kind == KIND_FLUSH)) begin
      synced_q[rel_ctx] <= 1'b0;
    end else if (enq_i && (rel_kind == KIND_SEQ)) begin
      synced_q[rel_ctx] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_i && (rel_kind == KIND_SEQ)) begin
      if (!rel_synced) begin
        sync_seq_q[rel_ctx]  <= rel_seq;
        last_q[rel_ctx]      <= rel_seq;
        progress_q[rel_ctx]  <= '0;
        forwarded_q[rel_ctx] <= '0;
      end else if (in_order) begin
        last_q[rel_ctx]     <= rel_seq;
        progress_q[rel_ctx] <= progress_next;
      end else begin
        forwarded_q[rel_ctx][rel_seq[WIN_W-1:0]] <= 1'b1;
      end
    end
  end

  // Check every packet is released once, in serial order or as a first forward
  `GK_ASSERT_NEVER(ArriveHeadInFlight, arrive_i && flight_q[arrive_head_i])
  `GK_ASSERT_NEVER(IssueNotInFlight, issue_i && !flight_q[issue_desc_i.head])
  `GK_ASSERT_NEVER(ReleaseNotIssued, enq_i && !issued_q[enq_head_i])
  `GK_ASSERT_NEVER(SpliceNotIssued, splice_i && !issued_q[splice_head_i])
  `GK_ASSERT(ReleaseSerialOrder, !enq_i || release_ok)

endmodule
