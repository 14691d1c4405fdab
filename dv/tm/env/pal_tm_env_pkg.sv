// Traffic manager top-level environment

package pal_tm_env_pkg;

  `include "pal_tm_regs.vh"

  `include "pal_tm_txn.svh"
  `include "pal_tm_cov.svh"
  `include "pal_tm_agents.svh"
  `include "pal_tm_model.svh"
  `include "pal_tm_env.svh"

endpackage
