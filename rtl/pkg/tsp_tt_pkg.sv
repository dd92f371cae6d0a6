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

  // ==========================================================================
  // Stored row
  // ==========================================================================

  localparam int unsigned TT_ENTRY_W = $bits(tsp_tt_entry_t);
  localparam int unsigned TT_CHECK_W = secded_check_bits(TT_ENTRY_W);
  localparam int unsigned TT_CODE_W = TT_ENTRY_W + TT_CHECK_W;
  localparam int unsigned TT_ROW_BITS = TT_WAYS * TT_CODE_W;

  // each entry with its own check bits above it
  typedef logic [TT_CODE_W-1:0] tsp_tt_code_t;
  typedef tsp_tt_code_t [TT_WAYS-1:0] tsp_tt_code_row_t;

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

  // A translation-table record names the page in line name bits [47:12].
  function automatic tsp_line_t page_fault_line(tsp_pa_page_t page);
    return {COLOR_W'(0), page, LINE_IN_PAGE_W'(0)};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
