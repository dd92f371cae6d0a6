// ============================================================================
// tsp_tt_pkg.sv : translation table entry and pipeline types
// ============================================================================

package tsp_tt_pkg;

  import tsp_pkg::*;

  // ==========================================================================
  // Geometry
  // ==========================================================================

  localparam int unsigned TT_WAYS = 8;
  localparam int unsigned TT_SETS = 1024;
  localparam int unsigned TT_WAY_W = $clog2(TT_WAYS);
  localparam int unsigned TT_SET_W = $clog2(TT_SETS);
  localparam int unsigned TT_TAG_W = PA_PAGE_W - TT_SET_W;

  typedef logic [TT_WAY_W-1:0] tsp_tt_way_t;
  typedef logic [TT_SET_W-1:0] tsp_tt_set_t;
  typedef logic [TT_TAG_W-1:0] tsp_tt_tag_t;

  // ==========================================================================
  // Entry
  // ==========================================================================

  typedef struct packed {
    logic        valid;
    logic        moving;
    logic        permitted;
    tsp_tt_tag_t tag;
    tsp_color_t  color;
  } tsp_tt_entry_t;

  typedef tsp_tt_entry_t [TT_WAYS-1:0] tsp_tt_row_t;

  localparam int unsigned TT_ROW_BITS = $bits(tsp_tt_row_t);

  // ==========================================================================
  // Pipeline op
  // ==========================================================================

  typedef struct packed {
    tsp_tt_src_e    src;
    tsp_pa_page_t   page;
    // core lookups
    tsp_slice_id_t  slice;
    tsp_core_id_t   core;
    tsp_txn_id_t    txn_id;
    // control commands
    logic           permit;
    logic           permitted;
    // engine updates
    tsp_tt_upd_op_e upd_op;
    tsp_color_t     color;
  } tsp_tt_op_t;

  // Each field function reads only its own bits of the argument.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic tsp_tt_set_t page_tt_set(tsp_pa_page_t page);
    return page[TT_SET_W-1:0];
  endfunction

  function automatic tsp_tt_tag_t page_tt_tag(tsp_pa_page_t page);
    return page[PA_PAGE_W-1:TT_SET_W];
  endfunction

  // original color, PA[19:12]
  function automatic tsp_color_t page_orig_color(tsp_pa_page_t page);
    return page[COLOR_W-1:0];
  endfunction

  // an op that may write its row back
  function automatic logic op_writes(tsp_tt_op_t op);
    return (op.src == TT_SRC_ENGINE) || (op.src == TT_SRC_CTRL && op.permit);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
