// ============================================================================
// tsp_advisor.sv : ADVISE placement cost scan
// ============================================================================

`include "tsp_assert.svh"

module tsp_advisor
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
  import tsp_ctrl_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // command, sampled when accepted
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  tsp_pa_page_t                     cmd_page_i,
    input  tsp_color_t                       cmd_color_i,
    input  logic                             cmd_core_query_i,
    input  tsp_core_id_t                     cmd_core_i,
    input  logic            [NUM_COLORS-1:0] cmd_mask_i,
    input  tsp_adv_weight_t                  cmd_alpha_a_i,
    input  tsp_adv_weight_t                  cmd_alpha_b_i,

    // tracker lookup, one outstanding
    output logic            trk_req_valid_o,
    input  logic            trk_req_ready_i,
    output tsp_slice_id_t   trk_req_slice_o,
    output tsp_page_t       trk_req_page_o,
    input  logic            trk_rsp_valid_i,
    input  logic            trk_rsp_found_i,
    input  tsp_trk_counts_t trk_rsp_counts_i,

    // snapshot usage, [s][i] is color 16s+i, saturated
    input tsp_slice_usage_t [NUM_SLICES-1:0] usage_i,

    // result, held until taken; cost is the full S(c), 0 unless OK
    output logic            res_valid_o,
    input  logic            res_ready_i,
    output tsp_cpl_status_e res_status_o,
    output tsp_color_t      res_color_o,
    output tsp_adv_cost_t   res_cost_o
);

endmodule
