// Top-level testbench classes

package sam_tb_pkg;
  import sam_pkg::*;
  import sam_model_pkg::*;

  `include "sam_tb_defs.svh"
  `include "sam_tb_rand.svh"
  `include "sam_tb_cfg.svh"
  `include "sam_tb_aim.svh"
  `include "sam_tb_items.svh"
  `include "sam_tb_retain.svh"
  `include "sam_tb_hub.svh"
  `include "sam_tb_stimulus.svh"
  `include "sam_tb_rd_driver.svh"
  `include "sam_tb_ingest.svh"
  `include "sam_tb_rd_monitor.svh"
  `include "sam_tb_apb.svh"
  `include "sam_tb_host.svh"
  `include "sam_tb_scoreboard.svh"
  `include "sam_tb_wr_cfg.svh"
  `include "sam_tb_wr_agents.svh"
  `include "sam_tb_wr_env.svh"
  `include "sam_tb_env.svh"
endpackage
