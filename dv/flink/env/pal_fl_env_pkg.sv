// Flit link top-level environment

package pal_fl_env_pkg;

  import pal_fl_ref_pkg::*;

  `include "pal_fl_regs.vh"

  `include "pal_fl_txn.svh"
  `include "pal_fl_cov.svh"
  `include "pal_fl_agents.svh"
  `include "pal_fl_phy.svh"
  `include "pal_fl_side.svh"
  `include "pal_fl_model.svh"
  `include "pal_fl_model_rx.svh"
  `include "pal_fl_model_tx.svh"
  `include "pal_fl_env.svh"

endpackage
