// Flow release FIFO
module gk_admit_relq
  import gk_pkg::*;
  import gk_admit_pkg::*;
(
    input  logic                              clk_i,
    input  logic                              rst_ni,
    input  logic          [NUM_REL_PORTS-1:0] push_valid_i,
    input  gk_rel_entry_t                     push_i       [NUM_REL_PORTS],
    input  logic                              pop_i,
    output logic                              head_valid_o,
    output gk_rel_entry_t                     head_o,
    input  logic          [       FLOW_W-1:0] lookup_flow_i,
    output logic          [       PEND_W-1:0] pend_cells_o,
    output logic                              afull_o
);

  `include "gk_assert.svh"

  localparam int unsigned PTR_W = $clog2(REL_DEPTH);
  localparam int unsigned COUNT_W = $clog2(REL_DEPTH + 1);

  gk_rel_entry_t                   entry_q  [REL_DEPTH];
  logic          [      PTR_W-1:0] rd_ptr_q;
  logic          [      PTR_W-1:0] wr_ptr_q;
  logic          [    COUNT_W-1:0] count_q;
  logic          [    COUNT_W-1:0] num_push;
  logic          [PKT_CELLS_W-1:0] match_q  [REL_DEPTH];

  // Store pushes in port order
  always_comb begin
    num_push = '0;
    for (int p = 0; p < NUM_REL_PORTS; p++) begin
      num_push = num_push + COUNT_W'(push_valid_i[p]);
    end
  end

  always_ff @(posedge clk_i) begin
    logic [PTR_W-1:0] slot;
    slot = wr_ptr_q;
    for (int p = 0; p < NUM_REL_PORTS; p++) begin
      if (push_valid_i[p]) begin
        entry_q[slot] <= push_i[p];
        slot = slot + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_ptr_q <= '0;
      wr_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      rd_ptr_q <= rd_ptr_q + PTR_W'(pop_i);
      wr_ptr_q <= wr_ptr_q + PTR_W'(num_push);
      count_q  <= count_q + num_push - COUNT_W'(pop_i);
    end
  end

  assign head_valid_o = (count_q != '0);
  assign head_o = entry_q[rd_ptr_q];
  assign afull_o = (count_q >= COUNT_W'(REL_AFULL_LEVEL));

  // Match the looked-up flow against every waiting release
  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [PTR_W-1:0] age;
    if (!rst_ni) begin
      for (int i = 0; i < REL_DEPTH; i++) begin
        match_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < REL_DEPTH; i++) begin
        age = PTR_W'(i) - rd_ptr_q;
        if ((COUNT_W'(age) < count_q) && (entry_q[i].flow == lookup_flow_i)) begin
          match_q[i] <= entry_q[i].ncells;
        end else begin
          match_q[i] <= '0;
        end
      end
    end
  end

  // Add up the matches in the next cycle
  always_comb begin
    pend_cells_o = '0;
    for (int i = 0; i < REL_DEPTH; i++) begin
      pend_cells_o = pend_cells_o + PEND_W'(match_q[i]);
    end
  end

  `GK_ASSERT(RelqNoOverflow, int'(count_q) + int'(num_push) - int'(pop_i) <= int'(REL_DEPTH))
  `GK_ASSERT(RelqPopNotEmpty, !pop_i || head_valid_o)

  `GK_ASSERT_STATIC(RelqDepthPow2, (1 << PTR_W) == REL_DEPTH)

endmodule
