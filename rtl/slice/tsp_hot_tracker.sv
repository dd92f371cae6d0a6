// ============================================================================
// tsp_hot_tracker.sv : per-slice hot-page access counts
// ============================================================================

`include "tsp_assert.svh"

module tsp_hot_tracker
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = TRK_ENTRIES
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // counted first lookup of a core request
    input logic         upd_valid_i,
    input tsp_page_t    upd_page_i,
    input tsp_core_id_t upd_core_i,

    // epoch end, same cycle in every slice
    input logic snapshot_i,

    // S-role filter entry set by a move
    input logic      free_valid_i,
    input tsp_page_t free_page_i,

    // advisor lookup, answered two cycles later
    input  logic            lookup_valid_i,
    input  tsp_page_t       lookup_page_i,
    output logic            lookup_rsp_valid_o,
    output logic            lookup_found_o,
    output tsp_trk_counts_t lookup_counts_o,

    // TRK_SEL / TRK_DATA window
    input  logic                           rd_valid_i,
    input  tsp_trk_addr_t                  rd_addr_i,
    output logic          [APB_DATA_W-1:0] rd_data_o
);

endmodule
