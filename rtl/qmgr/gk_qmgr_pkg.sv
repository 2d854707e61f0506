// Queue manager types
package gk_qmgr_pkg;

  import gk_pkg::*;

  localparam int unsigned NUM_LISTS = NUM_SLICES * NUM_CLASSES;
  localparam int unsigned LIST_W = SLICE_W + CLASS_W;
  localparam int unsigned DEFICIT_W = QUANTUM_W + 2;

  // Flow table row
  typedef struct packed {
    logic                 nonempty;
    logic [CELL_W-1:0]    head;
    logic [CELL_W-1:0]    tail;
    logic [LEN_W-1:0]     head_len;
    logic [DEFICIT_W-1:0] deficit;
    gk_queue_t            bound;
  } gk_flow_row_t;

  // Packet link entry, indexed by head cell
  typedef struct packed {
    logic [CELL_W-1:0] next;
    logic [LEN_W-1:0]  next_len;
  } gk_pkt_link_t;

  // Active list of flows
  typedef struct packed {
    logic              nonempty;
    logic [FLOW_W-1:0] head;
    logic [FLOW_W-1:0] tail;
  } gk_list_t;

  // Pipeline operation
  typedef enum logic {
    OP_ENQ = 1'b0,
    OP_DEQ = 1'b1
  } gk_qmgr_op_e;

endpackage
