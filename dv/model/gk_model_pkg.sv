// Gakyid-TM reference model
package gk_model_pkg;

  import gk_pkg::*;
  import gk_txn_pkg::*;

  `include "gk_model_types.svh"
  `include "gk_ref_model.svh"
  `include "gk_sched_model.svh"
  `include "gk_checkers.svh"
  `include "gk_sched_trace.svh"
  `include "gk_scoreboard.svh"

endpackage
