// Buffer manager types
package gk_bufmgr_pkg;

  import gk_pkg::*;

  // Queue and FIFO sizes
  localparam int unsigned LINKQ_DEPTH = 8;
  localparam int unsigned PREFETCH_DEPTH = 4;
  localparam int unsigned NUM_SPLICE_PORTS = 3;

  // Pending write to the cell-link RAM
  typedef struct packed {
    logic [CELL_W-1:0] addr;
    logic [CELL_W-1:0] next;
  } gk_link_wr_t;

endpackage
