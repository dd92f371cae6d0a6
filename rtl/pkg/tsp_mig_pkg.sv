// ============================================================================
// tsp_mig_pkg.sv : migration engine phases and records
// ============================================================================

package tsp_mig_pkg;

  import tsp_pkg::*;
  import tsp_ctrl_pkg::*;

  // ==========================================================================
  // Sizes
  // ==========================================================================

  // The line buffer keeps its data in a register-file RAM, its state in flops.
  localparam int unsigned NUM_LINE_BUF = 16;
  localparam int unsigned LINE_BUF_W = $clog2(NUM_LINE_BUF);
  localparam int unsigned LINE_CNT_W = LINE_IN_PAGE_W + 1;
  localparam int unsigned DRAIN_GAP = 8;
  localparam int unsigned DRAIN_GAP_W = $clog2(DRAIN_GAP + 1);
  // Three entries beside the answer register keep one forward per cycle.
  localparam int unsigned FWD_BUF_DEPTH = 3;
  localparam int unsigned FWD_CNT_W = $clog2(FWD_BUF_DEPTH + 3);

  typedef logic [MIG_CTX_W-1:0] tsp_mig_ctx_t;
  typedef logic [LINE_CNT_W-1:0] tsp_line_cnt_t;

  localparam tsp_line_cnt_t ALL_LINES = LINE_CNT_W'(LINES_PER_PAGE);

  // ==========================================================================
  // Context phases
  // ==========================================================================

  // Listed in the order a move passes through them, which the phase order
  // assertion relies on.
  typedef enum logic [4:0] {
    MC_IDLE           = 5'd0,
    MC_SET            = 5'd1,
    MC_SET_WAIT       = 5'd2,
    MC_PICK           = 5'd3,
    MC_PICK_WAIT      = 5'd4,
    MC_FILTER_S       = 5'd5,
    MC_FILTER_D       = 5'd6,
    MC_FILTER_WAIT    = 5'd7,
    MC_DRAIN          = 5'd8,
    MC_DRAIN_WAIT     = 5'd9,
    MC_DRAIN_GAP      = 5'd10,
    MC_MOVE           = 5'd11,
    MC_COMMIT         = 5'd12,
    MC_RENAME         = 5'd13,
    MC_NOTICE         = 5'd14,
    MC_RENAME_WAIT    = 5'd15,
    MC_RELEASE_S      = 5'd16,
    MC_RELEASE_S_WAIT = 5'd17,
    MC_RELEASE_D      = 5'd18,
    MC_RELEASE_D_WAIT = 5'd19,
    MC_CLEAR          = 5'd20,
    MC_CLEAR_WAIT     = 5'd21,
    MC_RETIRE         = 5'd22,
    MC_RETIRE_WAIT    = 5'd23,
    MC_RETIRE_GAP     = 5'd24,
    MC_CPL            = 5'd25
  } tsp_mig_phase_e;

  // forward steps, the drain and retire poll loops, a retried mark after a
  // victim check, the mark after a victim move, and the return to idle
  function automatic logic mig_phase_step_ok(tsp_mig_phase_e from, tsp_mig_phase_e to);
    return (to > from) || ((from == MC_DRAIN_GAP) && (to == MC_DRAIN)) ||
        ((from == MC_RETIRE_GAP) && (to == MC_RETIRE)) ||
        ((to == MC_SET) && (from inside {MC_PICK_WAIT, MC_CPL})) ||
        ((from == MC_CPL) && (to == MC_IDLE));
  endfunction

  // ==========================================================================
  // Records
  // ==========================================================================

  // a context's request for a control operation
  typedef struct packed {
    tsp_mig_op_e   op;
    logic          role_dest;
    tsp_slice_id_t slice;
    tsp_page_t     page;
    tsp_color_t    new_color;
  } tsp_mig_ctl_t;

  // rename notice to the I/O port
  typedef struct packed {
    tsp_slice_id_t slice;
    tsp_mig_ctx_t  ctx;
  } tsp_mig_notice_t;

  typedef enum logic [1:0] {
    LB_FREE       = 2'd0,
    LB_TAKING     = 2'd1,
    LB_READY      = 2'd2,
    LB_INSTALLING = 2'd3
  } tsp_line_buf_e;

  // ==========================================================================
  // Names
  // ==========================================================================

  function automatic tsp_line_t mig_first_line(tsp_pa_page_t page, tsp_color_t color);
    return pa_to_line({page, LINE_IN_PAGE_W'(0)}, color);
  endfunction

  function automatic tsp_page_t mig_page_name(tsp_pa_page_t page, tsp_color_t color);
    return line_page(mig_first_line(page, color));
  endfunction

  function automatic tsp_slice_id_t mig_page_slice(tsp_pa_page_t page, tsp_color_t color);
    return line_slice(mig_first_line(page, color));
  endfunction

  // ==========================================================================
  // Completions
  // ==========================================================================

  function automatic tsp_cpl_t mig_cpl(logic [7:0] tag, tsp_cpl_status_e status,
                                       tsp_reg_data_t result, tsp_reg_data_t result2);
    tsp_cpl_t cpl;
    cpl.status  = status;
    cpl.opcode  = CMD_MIGRATE;
    cpl.tag     = tag;
    cpl.result  = result;
    cpl.result2 = result2;
    return cpl;
  endfunction

endpackage
