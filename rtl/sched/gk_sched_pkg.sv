// Scheduler definitions
package gk_sched_pkg;

  import gk_pkg::*;

  // Costs and virtual time
  localparam int unsigned COST_W = LEN_W + INV_W;
  localparam int unsigned VT_W = VTIME_W;
  localparam int unsigned WEIGHT_SHIFT = 16;
  localparam logic [VT_W-1:0] MAX_COST = VT_W'(MAX_PKT_BYTES) << WEIGHT_SHIFT;
  localparam logic [VT_W-1:0] NOW_STEP = VT_W'(256);

  // Head FIFO and request tracking
  localparam int unsigned HEAD_DEPTH = 10;
  localparam int unsigned HEAD_PTR_W = $clog2(HEAD_DEPTH);
  localparam int unsigned HEAD_CNT_W = $clog2(HEAD_DEPTH + 1);
  localparam int unsigned TAG_DEPTH = 16;
  localparam int unsigned TAG_CNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned OUT_DEPTH = 2;

  // Selection tree
  localparam int unsigned GROUP_SIZE = (NUM_SLICES < 8) ? NUM_SLICES : 8;
  localparam int unsigned NUM_GROUPS = NUM_SLICES / GROUP_SIZE;

  // Class picker
  localparam int unsigned DEFICIT_W = QUANTUM_W + 2;
  localparam int unsigned DRR_PTR_W = $clog2(NUM_DRR_CLASSES);

  // Largest committed cost and the capped classes
  localparam logic [VT_W-1:0] MAX_COMMIT_COST = VT_W'(MAX_PKT_BYTES) * VT_W'((1 << INV_W) - 1);
  localparam int unsigned NUM_CAPS = 2;

  typedef struct packed {
    logic [COST_W-1:0] wcost;
    logic [COST_W-1:0] lcost;
    logic [COST_W-1:0] ccost;
  } gk_cost_t;

  typedef struct packed {
    gk_pkt_t  pkt;
    gk_cost_t cost;
  } gk_head_t;

  // Request in flight to the queue manager
  typedef struct packed {
    logic [SLICE_W-1:0] slice;
    logic [CLASS_W-1:0] cls;
  } gk_tag_t;

  // Slice state offered to the selection tree
  typedef struct packed {
    logic              key_valid;
    logic              key_tier;
    logic [VT_W-1:0]   key;
    logic              fb_valid;
    logic              fb_ready;
    logic [VT_W-1:0]   s;
    logic [VT_W-1:0]   f;
    logic [COST_W-1:0] lcost;
    logic [LEN_W-1:0]  len;
  } gk_cand_t;

  // Winner of one group or of the whole tree
  typedef struct packed {
    logic              valid;
    logic              ready;
    logic              tier;
    logic [VT_W-1:0]   key;
    logic [VT_W-1:0]   s;
    logic [VT_W-1:0]   f;
    logic [COST_W-1:0] lcost;
    logic [LEN_W-1:0]  len;
  } gk_best_t;

  // Shaper state seen by the scheduler
  typedef struct packed {
    logic commit_pos;
    logic commit_sure;
    logic peak_pos;
    logic peak_sure;
  } gk_tier_t;

  function automatic logic [VT_W-1:0] cost_ext(logic [COST_W-1:0] cost);
    return VT_W'(cost);
  endfunction

  // Modular order on 32-bit virtual times
  function automatic logic vt_le(logic [VT_W-1:0] a, logic [VT_W-1:0] b);
    logic [VT_W-1:0] diff;
    diff = a - b;
    return diff[VT_W-1] || (diff == '0);
  endfunction

  function automatic logic vt_lt(logic [VT_W-1:0] a, logic [VT_W-1:0] b);
    logic [VT_W-1:0] diff;
    diff = a - b;
    return diff[VT_W-1];
  endfunction

endpackage
