// Admission types
package gk_admit_pkg;

  import gk_pkg::*;

  // Release FIFO
  localparam int unsigned NUM_REL_PORTS = 3;
  localparam int unsigned REL_DEPTH = 32;
  localparam int unsigned REL_LATE = 24;
  localparam int unsigned REL_AFULL_LEVEL = REL_DEPTH - REL_LATE - NUM_REL_PORTS + 1;
  localparam int unsigned PEND_W = PKT_CELLS_W + $clog2(REL_DEPTH);

  // Reservation sum, padded to 64 slices for a three-level radix-4 tree
  localparam int unsigned TREE_LEAVES = 64;
  localparam int unsigned USED_W = CELL_CNT_W + 6;
  localparam int unsigned COMMIT_PAUSE = 4;

  // Decision arithmetic, wide enough for a shift by 3
  localparam int unsigned CMP_W = USED_W + 5;

  typedef enum logic [1:0] {
    OP_ADMIT     = 2'd0,
    OP_RELEASE   = 2'd1,
    OP_CAP_WRITE = 2'd2,
    OP_CAP_READ  = 2'd3
  } gk_flow_op_e;

  // Flow occupancy RAM word
  typedef struct packed {
    logic [CELL_CNT_W-1:0] cap;
    logic [CELL_CNT_W-1:0] occ;
  } gk_flow_word_t;

  // Operation on one flow
  typedef struct packed {
    gk_flow_op_e             op;
    logic [FLOW_W-1:0] flow;
    logic [PKT_CELLS_W-1:0]  ncells;
    logic [CELL_CNT_W-1:0]   value;
  } gk_flow_cmd_t;

  // Release waiting for a RAM slot
  typedef struct packed {
    logic [FLOW_W-1:0] flow;
    logic [PKT_CELLS_W-1:0]  ncells;
  } gk_rel_entry_t;

endpackage
