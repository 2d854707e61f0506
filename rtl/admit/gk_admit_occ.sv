// Slice occupancy and reservation sum
module gk_admit_occ
  import gk_pkg::*;
  import gk_admit_pkg::*;
(
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    input  logic                                        start_i,
    input  logic    [   NUM_SLICES-1:0][CELL_CNT_W-1:0] reserved_i,
    input  logic    [NUM_REL_PORTS-1:0]                 rel_valid_i,
    input  gk_occ_t                                     rel_i          [NUM_REL_PORTS],
    input  logic                                        charge_valid_i,
    input  logic    [      SLICE_W-1:0]                 charge_slice_i,
    input  logic    [  PKT_CELLS_W-1:0]                 charge_ncells_i,
    input  logic    [      SLICE_W-1:0]                 query_slice_i,
    output logic    [   CELL_CNT_W-1:0]                 view_occ_o,
    output logic    [   CELL_CNT_W-1:0]                 view_total_o,
    output logic    [  PKT_CELLS_W-1:0]                 view_extra_o,
    output logic    [       USED_W-1:0]                 used_o
);

  `include "gk_assert.svh"

  localparam int unsigned NUM_SOURCES = NUM_REL_PORTS + 1;
  localparam int unsigned WIDE_W = CELL_CNT_W + 2;
  localparam int unsigned DIFF_W = USED_W + 1;
  localparam int unsigned LEVEL1 = TREE_LEAVES / 4;
  localparam int unsigned LEVEL2 = LEVEL1 / 4;

  typedef enum logic [2:0] {
    PHASE_IDLE     = 3'd0,
    PHASE_SNAPSHOT = 3'd1,
    PHASE_LEVEL1   = 3'd2,
    PHASE_LEVEL2   = 3'd3,
    PHASE_LEVEL3   = 3'd4,
    PHASE_INSTALL  = 3'd5
  } gk_phase_e;

  logic        [   CELL_CNT_W-1:0] occ_q          [   NUM_SLICES];
  logic        [   CELL_CNT_W-1:0] occ_d          [   NUM_SLICES];
  logic        [   CELL_CNT_W-1:0] reserved_q     [   NUM_SLICES];
  logic        [   CELL_CNT_W-1:0] total_q;
  logic        [   CELL_CNT_W-1:0] total_d;
  logic        [       USED_W-1:0] used_q;
  logic        [       USED_W-1:0] used_d;

  logic        [NUM_REL_PORTS-1:0] rel_valid_q;
  gk_occ_t                         rel_q          [NUM_REL_PORTS];

  logic        [  NUM_SOURCES-1:0] src_valid;
  logic        [      SLICE_W-1:0] src_slice      [  NUM_SOURCES];
  logic signed [       WIDE_W-1:0] src_delta      [  NUM_SOURCES];
  logic        [  NUM_SOURCES-1:0] src_first;
  logic signed [       WIDE_W-1:0] src_change     [  NUM_SOURCES];
  logic signed [       WIDE_W-1:0] src_diff       [  NUM_SOURCES];
  logic signed [       WIDE_W-1:0] src_diff_q     [  NUM_SOURCES];
  logic signed [       DIFF_W-1:0] used_change;

  gk_phase_e                       phase_q;
  gk_phase_e                       phase_d;
  logic        [       USED_W-1:0] leaf_q         [  TREE_LEAVES];
  logic        [       USED_W-1:0] level1_q       [       LEVEL1];
  logic        [       USED_W-1:0] level2_q       [       LEVEL2];
  logic        [       USED_W-1:0] level3_q;
  logic signed [       DIFF_W-1:0] pending_q;
  logic        [   CELL_CNT_W-1:0] charged_before;

  function automatic logic [CELL_CNT_W-1:0] max_cells(logic [CELL_CNT_W-1:0] a,
                                                      logic [CELL_CNT_W-1:0] b);
    return (a > b) ? a : b;
  endfunction

  // Register releases so they count from the next cycle on
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= '0;
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        rel_q[p] <= '0;
      end
    end else begin
      rel_valid_q <= rel_valid_i;
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        rel_q[p] <= rel_i[p];
      end
    end
  end

  // Apply the charge and all releases to each slice
  always_comb begin
    logic [WIDE_W-1:0] sum;
    logic [WIDE_W-1:0] all;
    all = WIDE_W'(total_q) + (charge_valid_i ? WIDE_W'(charge_ncells_i) : '0);
    for (int p = 0; p < NUM_REL_PORTS; p++) begin
      if (rel_valid_q[p]) begin
        all = all - WIDE_W'(rel_q[p].ncells);
      end
    end
    total_d = CELL_CNT_W'(all);
    for (int s = 0; s < NUM_SLICES; s++) begin
      sum = WIDE_W'(occ_q[s]);
      if (charge_valid_i && (charge_slice_i == SLICE_W'(s))) begin
        sum = sum + WIDE_W'(charge_ncells_i);
      end
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        if (rel_valid_q[p] && (rel_q[p].slice == SLICE_W'(s))) begin
          sum = sum - WIDE_W'(rel_q[p].ncells);
        end
      end
      occ_d[s] = CELL_CNT_W'(sum);
    end
  end

  // List the slices changed this cycle, each once, with their net change
  always_comb begin
    src_valid[0] = charge_valid_i;
    src_slice[0] = charge_slice_i;
    src_delta[0] = WIDE_W'(charge_ncells_i);
    for (int p = 0; p < NUM_REL_PORTS; p++) begin
      src_valid[p+1] = rel_valid_q[p];
      src_slice[p+1] = rel_q[p].slice;
      src_delta[p+1] = -$signed(WIDE_W'(rel_q[p].ncells));
    end
    for (int i = 0; i < NUM_SOURCES; i++) begin
      src_first[i]  = src_valid[i];
      src_change[i] = '0;
      for (int j = 0; j < NUM_SOURCES; j++) begin
        if (src_valid[j] && (src_slice[j] == src_slice[i])) begin
          src_change[i] = src_change[i] + src_delta[j];
          if (j < i) begin
            src_first[i] = 1'b0;
          end
        end
      end
    end
  end

  // Work out the change of max(occ, reserved) of each slice in the cycle of its update
  // With x = occ - reserved before and y = x + change after, the change is
  // max(y, 0) - max(x, 0), which the signs of x and y select without a compare after the add.
  always_comb begin
    logic signed [WIDE_W-1:0] x;
    logic signed [WIDE_W-1:0] y;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      x = $signed(WIDE_W'(occ_q[src_slice[i]])) - $signed(WIDE_W'(reserved_q[src_slice[i]]));
      y = x + src_change[i];
      if (!src_first[i]) begin
        src_diff[i] = '0;
      end else if (!x[WIDE_W-1]) begin
        src_diff[i] = y[WIDE_W-1] ? -x : src_change[i];
      end else begin
        src_diff[i] = y[WIDE_W-1] ? '0 : y;
      end
    end
  end

  // Add the registered changes one cycle after the update
  always_comb begin
    used_change = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      used_change = used_change + DIFF_W'(src_diff_q[i]);
    end
  end

  // Step the recompute after a commit
  always_comb begin
    used_d  = USED_W'(DIFF_W'(used_q) + used_change);
    phase_d = phase_q;
    case (phase_q)
      PHASE_SNAPSHOT: phase_d = PHASE_LEVEL1;
      PHASE_LEVEL1:   phase_d = PHASE_LEVEL2;
      PHASE_LEVEL2:   phase_d = PHASE_LEVEL3;
      PHASE_LEVEL3:   phase_d = PHASE_INSTALL;
      PHASE_INSTALL: begin
        phase_d = PHASE_IDLE;
        used_d  = USED_W'(DIFF_W'(level3_q) + pending_q + used_change);
      end
      default:        phase_d = PHASE_IDLE;
    endcase
    if (start_i) begin
      phase_d = PHASE_SNAPSHOT;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        occ_q[s] <= '0;
        reserved_q[s] <= '0;
      end
      for (int i = 0; i < NUM_SOURCES; i++) begin
        src_diff_q[i] <= '0;
      end
      total_q <= '0;
      used_q <= '0;
      phase_q <= PHASE_IDLE;
      pending_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        occ_q[s] <= occ_d[s];
        if (start_i) begin
          reserved_q[s] <= reserved_i[s];
        end
      end
      for (int i = 0; i < NUM_SOURCES; i++) begin
        src_diff_q[i] <= src_diff[i];
      end
      total_q <= total_d;
      used_q <= used_d;
      phase_q <= phase_d;
      pending_q <= (phase_q == PHASE_SNAPSHOT) ? '0 : pending_q + used_change;
    end
  end

  // Sum max(occ, reserved) over all slices in three radix-4 levels
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < TREE_LEAVES; i++) begin
        leaf_q[i] <= '0;
      end
      for (int i = 0; i < LEVEL1; i++) begin
        level1_q[i] <= '0;
      end
      for (int i = 0; i < LEVEL2; i++) begin
        level2_q[i] <= '0;
      end
      level3_q <= '0;
    end else begin
      for (int i = 0; i < TREE_LEAVES; i++) begin
        if (i < NUM_SLICES) begin
          leaf_q[i] <= USED_W'(max_cells(occ_q[i], reserved_q[i]));
        end else begin
          leaf_q[i] <= '0;
        end
      end
      for (int i = 0; i < LEVEL1; i++) begin
        level1_q[i] <= leaf_q[4*i] + leaf_q[4*i+1] + leaf_q[4*i+2] + leaf_q[4*i+3];
      end
      for (int i = 0; i < LEVEL2; i++) begin
        level2_q[i] <= level1_q[4*i] + level1_q[4*i+1] + level1_q[4*i+2] + level1_q[4*i+3];
      end
      level3_q <= level2_q[0] + level2_q[1] + level2_q[2] + level2_q[3];
    end
  end

  // Show the state a new request sees, including the charge in flight
  assign charged_before = occ_q[charge_slice_i];
  assign view_occ_o = occ_q[query_slice_i]
      + ((charge_valid_i && (charge_slice_i == query_slice_i)) ? CELL_CNT_W'(charge_ncells_i) : '0);
  assign view_total_o = total_q + (charge_valid_i ? CELL_CNT_W'(charge_ncells_i) : '0);
  assign view_extra_o = charge_valid_i ? PKT_CELLS_W'(max_cells(
      charged_before + CELL_CNT_W'(charge_ncells_i), reserved_q[charge_slice_i]
  ) - max_cells(
      charged_before, reserved_q[charge_slice_i]
  )) : '0;
  assign used_o = used_q;

  // Check occupancy bounds
  `GK_ASSERT(TotalWithinCells, total_q <= CELL_CNT_W'(NUM_CELLS))

  `GK_ASSERT_STATIC(TreeCoversSlices, NUM_SLICES <= TREE_LEAVES)
  `GK_ASSERT_STATIC(TreeLevels, LEVEL2 == 4)

`ifndef SYNTHESIS
  // Compare the running sums with a full recount
  logic [USED_W-1:0] exact_used_q;
  logic [USED_W-1:0] exact_total;
  logic              slice_underflow;

  always_comb begin
    logic [WIDE_W-1:0] sum;
    exact_total = '0;
    slice_underflow = 1'b0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      exact_total = exact_total + USED_W'(occ_q[s]);
      sum = WIDE_W'(occ_q[s]);
      for (int p = 0; p < NUM_REL_PORTS; p++) begin
        if (rel_valid_q[p] && (rel_q[p].slice == SLICE_W'(s))) begin
          sum = sum - WIDE_W'(rel_q[p].ncells);
        end
      end
      if (sum[WIDE_W-1]) begin
        slice_underflow = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    logic [USED_W-1:0] sum;
    if (!rst_ni) begin
      exact_used_q <= '0;
    end else begin
      sum = '0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        sum = sum + USED_W'(max_cells(occ_q[s], reserved_q[s]));
      end
      exact_used_q <= sum;
    end
  end

  `GK_ASSERT(TotalMatchesSlices, USED_W'(total_q) == exact_total)
  `GK_ASSERT(UsedMatchesSlices, (phase_q != PHASE_IDLE) || (used_q == exact_used_q))
  `GK_ASSERT_NEVER(SliceOccNoUnderflow, slice_underflow)
`endif

endmodule
