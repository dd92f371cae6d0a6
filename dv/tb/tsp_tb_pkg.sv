// ============================================================================
// tsp_tb_pkg.sv : top-level testbench classes
// ============================================================================

package tsp_tb_pkg;
  import tsp_pkg::*;
  import tsp_ctrl_pkg::*;

  `include "tsp_tb_common.svh"
  `include "tsp_data_checker.svh"
  `include "tsp_ref_model.svh"
  `include "tsp_l1_agent.svh"
  `include "tsp_mesh.svh"
  `include "tsp_axi_mem.svh"
  `include "tsp_dma_agent.svh"
  `include "tsp_apb_driver.svh"
  `include "tsp_backdoor.svh"
  `include "tsp_scoreboard.svh"
  `include "tsp_victim_watch.svh"
  `include "tsp_adv_model.svh"
  `include "tsp_trk_outcomes.svh"
  `include "tsp_env.svh"
endpackage
