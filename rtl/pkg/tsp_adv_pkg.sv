// ============================================================================
// tsp_adv_pkg.sv : hot-page tracker and placement advisor types
// ============================================================================

package tsp_adv_pkg;

  import tsp_pkg::*;

  // ==========================================================================
  // Hot-page tracker
  // ==========================================================================

  localparam int unsigned TRK_ENTRIES = 32;
  localparam int unsigned TRK_ENTRY_W = $clog2(TRK_ENTRIES);
  localparam int unsigned TRK_COUNT_W = 8;
  localparam int unsigned TRK_TOTAL_W = TRK_COUNT_W + CORE_W;
  localparam int unsigned TRK_WORDS = 6;
  localparam int unsigned TRK_WORD_SEL_W = 3;

  typedef logic [TRK_ENTRY_W-1:0] tsp_trk_entry_id_t;
  typedef logic [TRK_COUNT_W-1:0] tsp_trk_count_t;
  typedef logic [TRK_TOTAL_W-1:0] tsp_trk_total_t;
  typedef tsp_trk_count_t [NUM_CORES-1:0] tsp_trk_counts_t;

  // TRK_SEL word select within one slice
  typedef struct packed {
    tsp_trk_entry_id_t         entry;
    logic [TRK_WORD_SEL_W-1:0] word;
  } tsp_trk_addr_t;

  // ==========================================================================
  // Placement advisor
  // ==========================================================================

  localparam int unsigned USAGE_W = 16;
  localparam int unsigned ADV_WEIGHT_W = 16;
  localparam int unsigned ADV_FRAC_W = 12;
  localparam int unsigned ADV_DIST_W = 15;
  localparam int unsigned ADV_COST_W = 33;

  typedef logic [USAGE_W-1:0] tsp_usage_t;
  typedef tsp_usage_t [COLORS_PER_SLICE-1:0] tsp_slice_usage_t;
  typedef logic [ADV_WEIGHT_W-1:0] tsp_adv_weight_t;
  typedef logic [ADV_DIST_W-1:0] tsp_adv_dist_t;
  typedef logic [ADV_COST_W-1:0] tsp_adv_cost_t;

endpackage
