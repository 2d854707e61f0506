// Flow occupancy and cap pipeline
module gk_admit_flow
  import gk_pkg::*;
  import gk_admit_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    output logic                          init_done_o,
    input  logic                          cmd_valid_i,
    input  gk_flow_cmd_t                  cmd_i,
    input  logic                          admit_i,
    output logic         [CELL_CNT_W-1:0] check_occ_o,
    output logic         [CELL_CNT_W-1:0] check_cap_o,
    output logic                          cap_rsp_valid_o,
    output logic         [CELL_CNT_W-1:0] cap_rsp_value_o
);

  `include "gk_assert.svh"

  localparam int unsigned WORD_W = $bits(gk_flow_word_t);
  localparam int unsigned DELTA_W = PKT_CELLS_W + 1;

  // Stage registers
  logic                           init_done_q;
  logic          [    FLOW_W-1:0] init_flow_q;

  logic                           s1_valid_q;
  gk_flow_cmd_t                   s1_cmd_q;
  logic                           s2_valid_q;
  gk_flow_cmd_t                   s2_cmd_q;
  logic          [CELL_CNT_W-1:0] s2_occ_q;
  logic          [CELL_CNT_W-1:0] s2_cap_q;
  logic                           s2_fix_q;
  logic                           s3_valid_q;
  gk_flow_cmd_t                   s3_cmd_q;
  logic          [CELL_CNT_W-1:0] s3_occ_q;
  logic          [CELL_CNT_W-1:0] s3_cap_q;
  logic                           last_valid_q;
  logic          [    FLOW_W-1:0] last_flow_q;
  gk_flow_word_t                  last_word_q;

  logic          [    WORD_W-1:0] ram_rdata;
  gk_flow_word_t                  ram_word;
  logic                           ram_we;
  logic          [    FLOW_W-1:0] ram_waddr;
  gk_flow_word_t                  ram_wdata;

  gk_flow_word_t                  base;
  logic                           hit_last;
  logic                           hit_s2;
  logic                           hit_s3;
  logic signed   [   DELTA_W-1:0] s2_delta;
  logic signed   [   DELTA_W-1:0] s3_delta;
  logic          [CELL_CNT_W-1:0] s1_occ;
  logic          [CELL_CNT_W-1:0] s1_cap;
  logic          [CELL_CNT_W-1:0] s2_occ;
  gk_flow_word_t                  s3_word;
  logic                           s3_writes;

  // Sweep every flow to zero occupancy and a full cap
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_flow_q <= '0;
    end else if (!init_done_q) begin
      init_flow_q <= init_flow_q + 1'b1;
      if (init_flow_q == FLOW_W'(NUM_FLOWS - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // Flow RAM, read at issue and written from the last stage
  assign ram_we = init_done_q ? s3_writes : 1'b1;
  assign ram_waddr = init_done_q ? s3_cmd_q.flow : init_flow_q;
  assign ram_wdata = init_done_q ? s3_word : '{cap: CELL_CNT_W'(NUM_CELLS), occ: '0};

  gk_ram_1r1w #(
      .DEPTH(NUM_FLOWS),
      .WIDTH(WORD_W)
  ) u_flow_ram (
      .clk_i    (clk_i),
      .rd_en_i  (cmd_valid_i),
      .rd_addr_i(cmd_i.flow),
      .rd_data_o(ram_rdata),
      .wr_en_i  (ram_we),
      .wr_addr_i(ram_waddr),
      .wr_data_i(ram_wdata)
  );

  assign ram_word = gk_flow_word_t'(ram_rdata);

  // Occupancy change of the two operations ahead
  always_comb begin
    s2_delta = '0;
    if (s2_cmd_q.op == OP_RELEASE) begin
      s2_delta = -$signed({1'b0, s2_cmd_q.ncells});
    end
    s3_delta = '0;
    if (s3_cmd_q.op == OP_RELEASE) begin
      s3_delta = -$signed({1'b0, s3_cmd_q.ncells});
    end else if ((s3_cmd_q.op == OP_ADMIT) && admit_i) begin
      s3_delta = $signed({1'b0, s3_cmd_q.ncells});
    end
  end

  // Merge the writes that the RAM read missed. The write of the issue
  // cycle collides with the read and replaces the word, and the two
  // operations still ahead add their change. An admission just ahead is
  // not decided yet, so it is added one stage later.
  assign hit_last = last_valid_q && (last_flow_q == s1_cmd_q.flow);
  assign hit_s3 = s3_valid_q && (s3_cmd_q.op != OP_CAP_READ) && (s3_cmd_q.flow == s1_cmd_q.flow);
  assign hit_s2 = s2_valid_q && (s2_cmd_q.op != OP_CAP_READ) && (s2_cmd_q.flow == s1_cmd_q.flow);
  assign base = hit_last ? last_word_q : ram_word;

  always_comb begin
    s1_occ = base.occ;
    if (hit_s3) begin
      s1_occ = s1_occ + CELL_CNT_W'(s3_delta);
    end
    if (hit_s2 && (s2_cmd_q.op != OP_ADMIT)) begin
      s1_occ = s1_occ + CELL_CNT_W'(s2_delta);
    end
    if (hit_s2 && (s2_cmd_q.op == OP_CAP_WRITE)) begin
      s1_cap = s2_cmd_q.value;
    end else if (hit_s3 && (s3_cmd_q.op == OP_CAP_WRITE)) begin
      s1_cap = s3_cmd_q.value;
    end else begin
      s1_cap = base.cap;
    end
  end

  // Add the admission that was ahead, now decided
  assign s2_occ = s2_fix_q ? s2_occ_q + CELL_CNT_W'(s3_delta) : s2_occ_q;

  // Write back the new word
  assign s3_writes = s3_valid_q && (s3_cmd_q.op != OP_CAP_READ);
  assign s3_word.occ = s3_occ_q + CELL_CNT_W'(s3_delta);
  assign s3_word.cap = (s3_cmd_q.op == OP_CAP_WRITE) ? s3_cmd_q.value : s3_cap_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q   <= 1'b0;
      s1_cmd_q     <= '0;
      s2_valid_q   <= 1'b0;
      s2_cmd_q     <= '0;
      s2_occ_q     <= '0;
      s2_cap_q     <= '0;
      s2_fix_q     <= 1'b0;
      s3_valid_q   <= 1'b0;
      s3_cmd_q     <= '0;
      s3_occ_q     <= '0;
      s3_cap_q     <= '0;
      last_valid_q <= 1'b0;
      last_flow_q  <= '0;
      last_word_q  <= '0;
    end else begin
      s1_valid_q   <= cmd_valid_i;
      s1_cmd_q     <= cmd_i;
      s2_valid_q   <= s1_valid_q;
      s2_cmd_q     <= s1_cmd_q;
      s2_occ_q     <= s1_occ;
      s2_cap_q     <= s1_cap;
      s2_fix_q     <= hit_s2 && (s2_cmd_q.op == OP_ADMIT);
      s3_valid_q   <= s2_valid_q;
      s3_cmd_q     <= s2_cmd_q;
      s3_occ_q     <= s2_occ;
      s3_cap_q     <= s2_cap_q;
      last_valid_q <= s3_writes;
      last_flow_q  <= s3_cmd_q.flow;
      last_word_q  <= s3_word;
    end
  end

  // Occupancy and cap seen by an admission in its check stage
  assign check_occ_o = s2_occ_q;
  assign check_cap_o = s2_cap_q;

  // Answer every cap command two cycles after issue
  assign cap_rsp_valid_o = s2_valid_q && ((s2_cmd_q.op == OP_CAP_READ)
                                          || (s2_cmd_q.op == OP_CAP_WRITE));
  assign cap_rsp_value_o = (s2_cmd_q.op == OP_CAP_WRITE) ? s2_cmd_q.value : s2_cap_q;

  // Check the occupancy never underflows
  `GK_ASSERT(
      FlowOccNoUnderflow,
      !(s3_valid_q && (s3_cmd_q.op == OP_RELEASE)) || (s3_occ_q >= CELL_CNT_W'(s3_cmd_q.ncells)))
  `GK_ASSERT(
      FlowOccNoOverflow,
      !(s3_valid_q && (s3_cmd_q.op == OP_ADMIT) && admit_i) || ({1'b0, s3_occ_q} + (CELL_CNT_W + 1)'(s3_cmd_q.ncells) < (CELL_CNT_W + 1)'(1 << CELL_CNT_W)))
  `GK_ASSERT(AdmitNeverFixed, !(s2_valid_q && (s2_cmd_q.op == OP_ADMIT) && s2_fix_q))
  `GK_ASSERT(NoCommandDuringInit, !cmd_valid_i || init_done_q)
  `GK_ASSERT_KNOWN(MergedWordKnown, s2_valid_q ? {s2_occ_q, s2_cap_q} : '0)

endmodule
