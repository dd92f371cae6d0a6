// ============================================================================
// tsp_ctrl_pkg.sv : control block register map and queue records
// ============================================================================

package tsp_ctrl_pkg;

  import tsp_pkg::*;

  // ==========================================================================
  // Register offsets
  // ==========================================================================

  typedef logic [APB_ADDR_W-1:0] tsp_reg_addr_t;
  typedef logic [APB_DATA_W-1:0] tsp_reg_data_t;

  localparam tsp_reg_addr_t REG_ID = 16'h0000;
  localparam tsp_reg_addr_t REG_STATUS = 16'h0004;
  localparam tsp_reg_addr_t REG_IRQ_STATUS = 16'h0010;
  localparam tsp_reg_addr_t REG_IRQ_MASK = 16'h0014;
  localparam tsp_reg_addr_t REG_CE_COUNT = 16'h0018;
  localparam tsp_reg_addr_t REG_UE_COUNT = 16'h001C;
  localparam tsp_reg_addr_t REG_VIOL_COUNT = 16'h0020;
  localparam tsp_reg_addr_t REG_FAULT_LOST = 16'h0024;
  localparam tsp_reg_addr_t REG_EPOCH_LEN = 16'h0030;
  localparam tsp_reg_addr_t REG_TOKEN_RATE = 16'h0034;
  localparam tsp_reg_addr_t REG_TOKEN_DEPTH = 16'h0038;
  localparam tsp_reg_addr_t REG_ADV_WEIGHTS = 16'h003C;
  localparam tsp_reg_addr_t REG_FAULT_REC0 = 16'h0040;
  localparam tsp_reg_addr_t REG_FAULT_REC1 = 16'h0044;
  localparam tsp_reg_addr_t REG_FAULT_REC2 = 16'h0048;
  localparam tsp_reg_addr_t REG_FAULT_POP = 16'h004C;
  localparam tsp_reg_addr_t REG_FAULT_COUNT = 16'h0050;
  localparam tsp_reg_addr_t REG_CMD_ARG0 = 16'h0060;
  localparam tsp_reg_addr_t REG_CMD_ARG1 = 16'h0064;
  localparam tsp_reg_addr_t REG_CMD_ARG2 = 16'h0068;
  localparam tsp_reg_addr_t REG_CMD_PUSH = 16'h006C;
  localparam tsp_reg_addr_t REG_CPL0 = 16'h0070;
  localparam tsp_reg_addr_t REG_CPL1 = 16'h0074;
  localparam tsp_reg_addr_t REG_CPL_POP = 16'h0078;
  localparam tsp_reg_addr_t REG_CPL2 = 16'h007C;
  localparam tsp_reg_addr_t REG_MON_SEL = 16'h0080;
  localparam tsp_reg_addr_t REG_MON_DATA = 16'h0084;
  localparam tsp_reg_addr_t REG_TRK_SEL = 16'h0088;
  localparam tsp_reg_addr_t REG_TRK_DATA = 16'h008C;
  localparam tsp_reg_addr_t REG_ADV_MASK = 16'h0100;
  localparam tsp_reg_addr_t REG_ADV_MASK_END = 16'h011C;
  localparam tsp_reg_addr_t REG_PART_MASK = 16'h0200;
  localparam tsp_reg_addr_t REG_PART_MASK_END = 16'h03FC;

  localparam tsp_reg_data_t ID_VALUE = 32'h5453_5001;
  localparam tsp_reg_data_t TOKEN_RATE_RESET = 32'h0000_002d;
  localparam tsp_reg_data_t TOKEN_DEPTH_RESET = 32'h0000_0010;
  localparam tsp_reg_data_t ADV_WEIGHTS_RESET = 32'h1000_1000;
  localparam tsp_reg_data_t MON_SEL_MASK = 32'h000F_017F;
  localparam tsp_reg_data_t TRK_SEL_MASK = 32'h000F_1F07;

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================

  localparam int unsigned IRQ_W = 7;

  typedef struct packed {
    logic ce;
    logic lost;
    logic cpl;
    logic mem_err;
    logic viol;
    logic fatal;
    logic ue;
  } tsp_irq_t;

  // ==========================================================================
  // Commands and completions
  // ==========================================================================

  localparam int unsigned FAULT_LOG_DEPTH = 32;
  localparam int unsigned FAULT_CNT_W = $clog2(FAULT_LOG_DEPTH + 1);
  localparam int unsigned CMD_DEPTH = 8;
  localparam int unsigned CPL_DEPTH = 8;

  typedef enum logic [3:0] {
    CMD_MIGRATE   = 4'd1,
    CMD_TT_LOOKUP = 4'd2,
    CMD_ADVISE    = 4'd3,
    CMD_SNAPSHOT  = 4'd4,
    CMD_TT_PERMIT = 4'd5
  } tsp_cmd_op_e;

  typedef enum logic [3:0] {
    CPL_OK           = 4'd0,
    CPL_NO_ENTRY     = 4'd1,
    CPL_BUSY_PAGE    = 4'd2,
    CPL_BAD_CMD      = 4'd3,
    CPL_NO_VICTIM    = 4'd4,
    CPL_UNSUPPORTED  = 4'd5,
    CPL_VICTIM_MOVED = 4'd6,
    CPL_NO_CANDIDATE = 4'd7,
    CPL_BAD_ARG      = 4'd8,
    CPL_TT_ERROR     = 4'd9
  } tsp_cpl_status_e;

  typedef struct packed {
    logic [3:0]    opcode;
    logic [7:0]    tag;
    tsp_reg_data_t arg2;
    tsp_reg_data_t arg1;
    tsp_reg_data_t arg0;
  } tsp_cmd_t;

  typedef struct packed {
    tsp_cpl_status_e status;
    logic [3:0]      opcode;
    logic [7:0]      tag;
    tsp_reg_data_t   result2;
    tsp_reg_data_t   result;
  } tsp_cpl_t;

  // MIGRATE as handed to the migration engine
  typedef struct packed {
    logic [7:0]   tag;
    tsp_pa_page_t page;
    tsp_color_t   color;
  } tsp_mig_cmd_t;

  // The page number is 36 bits wide: ARG0 holds bits [31:0] and ARG2[3:0] bits [35:32].
  function automatic tsp_pa_page_t cmd_page(tsp_reg_data_t arg0,
                                            logic [PA_PAGE_W-APB_DATA_W-1:0] arg2_low);
    return {arg2_low, arg0};
  endfunction

endpackage
