// ============================================================================
// tsp_adv_pkg.sv : control types shared with the slices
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

  typedef logic [APB_DATA_W-1:0] tsp_trk_word_t;

  // TRK_SEL word select within one slice
  typedef struct packed {
    tsp_trk_entry_id_t         entry;
    logic [TRK_WORD_SEL_W-1:0] word;
  } tsp_trk_addr_t;

  // ==========================================================================
  // Fault records dropped in a slice per cycle
  // ==========================================================================

  localparam int unsigned FAULT_LOST_W = $clog2(tsp_slice_pkg::NUM_FAULT_SRCS + 1);

  typedef logic [FAULT_LOST_W-1:0] tsp_fault_lost_t;

  // ==========================================================================
  // Placement advisor
  // ==========================================================================

  localparam int unsigned USAGE_W = 16;
  localparam int unsigned ADV_WEIGHT_W = 16;
  localparam int unsigned ADV_FRAC_W = 12;
  localparam int unsigned ADV_DIST_W = 15;
  localparam int unsigned ADV_COST_W = 33;

  typedef logic [USAGE_W-1:0] tsp_usage_t;
  typedef tsp_usage_t [COLORS_PER_SLICE-1:0] tsp_usage_row_t;
  typedef logic [ADV_WEIGHT_W-1:0] tsp_adv_weight_t;
  typedef logic [ADV_DIST_W-1:0] tsp_adv_dist_t;
  typedef logic [ADV_COST_W-1:0] tsp_adv_cost_t;

endpackage
