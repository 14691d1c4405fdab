// Top-level bench components

package pal_env_pkg;

  import pal_link_pkg::*;
  import pal_top_pkg::*;

  `include "pal_regs.vh"
  `include "pal_env_types.svh"
  `include "pal_txn.svh"
  `include "pal_cfg.svh"
  `include "pal_coverage.svh"
  `include "pal_reset_agent.svh"
  `include "pal_apb_agent.svh"
  `include "pal_die_driver.svh"
  `include "pal_die_monitor.svh"
  `include "pal_phy_channel.svh"
  `include "pal_env.svh"

endpackage
