// ============================================================================
// tb_slice_pkg.sv : shared reference model for the slice testbench
// ============================================================================

package tb_slice_pkg;
  import tsp_pkg::*;
  import tsp_ctrl_pkg::*;

  `include "tsp_tb_common.svh"
  `include "tsp_ref_model.svh"
endpackage
