// ============================================================================
// tsp_cmd_queue.sv : command queue, executor and completion queue
// ============================================================================

`include "tsp_assert.svh"

module tsp_cmd_queue
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
  import tsp_ctrl_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // software side
    input  logic     push_i,
    input  tsp_cmd_t push_cmd_i,
    output logic     full_o,
    output logic     cpl_valid_o,
    output tsp_cpl_t cpl_o,
    input  logic     cpl_pop_i,
    output logic     cpl_event_o,
    output logic     snapshot_o,

    // translation table commands
    output logic         tt_cmd_valid_o,
    input  logic         tt_cmd_ready_i,
    output logic         tt_cmd_permit_o,
    output tsp_pa_page_t tt_cmd_page_o,
    output logic         tt_cmd_permitted_o,
    input  logic         tt_cmd_rsp_valid_i,
    input  logic         tt_cmd_rsp_present_i,
    input  logic         tt_cmd_rsp_moving_i,
    input  logic         tt_cmd_rsp_err_i,
    input  tsp_color_t   tt_cmd_rsp_color_i,

    // migration engine
    output logic         mig_cmd_valid_o,
    input  logic         mig_cmd_ready_i,
    output tsp_mig_cmd_t mig_cmd_o,
    input  logic         mig_cpl_valid_i,
    output logic         mig_cpl_ready_o,
    input  tsp_cpl_t     mig_cpl_i,

    // placement advisor
    output logic            adv_valid_o,
    input  logic            adv_ready_i,
    output tsp_pa_page_t    adv_page_o,
    output tsp_color_t      adv_color_o,
    output logic            adv_core_query_o,
    output tsp_core_id_t    adv_core_o,
    input  logic            adv_res_valid_i,
    output logic            adv_res_ready_o,
    input  tsp_cpl_status_e adv_res_status_i,
    input  tsp_color_t      adv_res_color_i,
    input  tsp_adv_cost_t   adv_res_cost_i
);

  localparam int unsigned CPL_CNT_W = $clog2(CPL_DEPTH + 1);
  localparam int unsigned ADV_QUERY_BIT = 8;
  localparam int unsigned ADV_CORE_LSB = 12;

  typedef enum logic [2:0] {
    EXEC_IDLE     = 3'd0,
    EXEC_TT_REQ   = 3'd1,
    EXEC_TT_WAIT  = 3'd2,
    EXEC_ADV_REQ  = 3'd3,
    EXEC_ADV_WAIT = 3'd4
  } exec_state_e;

  // ==========================================================================
  // Queues
  // ==========================================================================

  logic                     cmd_push_ready;
  logic                     head_valid;
  tsp_cmd_t                 head;
  logic                     head_pop;
  logic                     cpl_push;
  logic                     cpl_push_ready;
  tsp_cpl_t                 cpl_d;
  logic                     own_push;
  tsp_cpl_t                 own_cpl;
  logic     [CPL_CNT_W-1:0] cpl_count;

  tsp_fifo #(
      .T    (tsp_cmd_t),
      .DEPTH(CMD_DEPTH)
  ) u_cmd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (push_i),
      .in_ready_o (cmd_push_ready),
      .in_data_i  (push_cmd_i),
      .out_valid_o(head_valid),
      .out_ready_i(head_pop),
      .out_data_o (head),
      /* verilator lint_off PINCONNECTEMPTY */  // fullness comes from in_ready_o
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  tsp_fifo #(
      .T    (tsp_cpl_t),
      .DEPTH(CPL_DEPTH)
  ) u_cpl (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cpl_push),
      .in_ready_o (cpl_push_ready),
      .in_data_i  (cpl_d),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_pop_i),
      .out_data_o (cpl_o),
      .count_o    (cpl_count)
  );

  assign full_o = !cmd_push_ready;

  // ==========================================================================
  // Executor
  // ==========================================================================

  // One command other than MIGRATE runs at a time, and it starts only while
  // the completion queue has a free entry, which stays reserved for it until
  // it completes. MIGRATE leaves the head once the engine takes it.
  exec_state_e                 state_q;
  exec_state_e                 state_d;
  logic                        start;
  logic                        is_migrate;
  logic                        is_tt;
  logic                        snapshot_q;
  logic        [CPL_CNT_W-1:0] cpl_free;

  assign cpl_free   = CPL_CNT_W'(CPL_DEPTH) - cpl_count;
  assign is_migrate = (head.opcode == CMD_MIGRATE);
  assign is_tt      = (head.opcode == CMD_TT_LOOKUP) || (head.opcode == CMD_TT_PERMIT);
  assign start      = (state_q == EXEC_IDLE) && head_valid && !is_migrate && (cpl_free != '0);

  always_comb begin
    state_d         = state_q;
    own_push        = 1'b0;
    head_pop        = 1'b0;
    own_cpl.opcode  = head.opcode;
    own_cpl.tag     = head.tag;
    own_cpl.status  = CPL_OK;
    own_cpl.result  = '0;
    own_cpl.result2 = '0;
    unique case (state_q)
      EXEC_IDLE: begin
        if (mig_cmd_valid_o && mig_cmd_ready_i) begin
          head_pop = 1'b1;
        end else if (start) begin
          if (is_tt) begin
            state_d = EXEC_TT_REQ;
          end else if (head.opcode == CMD_ADVISE) begin
            state_d = EXEC_ADV_REQ;
          end else begin
            own_push = 1'b1;
            head_pop = 1'b1;
            own_cpl.status = (head.opcode == CMD_SNAPSHOT) ? CPL_OK : CPL_BAD_CMD;
          end
        end
      end
      EXEC_TT_REQ: begin
        if (tt_cmd_ready_i) begin
          state_d = EXEC_TT_WAIT;
        end
      end
      EXEC_TT_WAIT: begin
        if (tt_cmd_rsp_valid_i) begin
          state_d  = EXEC_IDLE;
          own_push = 1'b1;
          head_pop = 1'b1;
          if (tt_cmd_rsp_err_i) begin
            own_cpl.status = CPL_TT_ERROR;
          end else if (head.opcode == CMD_TT_LOOKUP) begin
            own_cpl.result = APB_DATA_W'({
              tt_cmd_rsp_moving_i, tt_cmd_rsp_present_i, tt_cmd_rsp_color_i
            });
          end else if (!tt_cmd_rsp_present_i) begin
            own_cpl.status = CPL_NO_ENTRY;
          end
        end
      end
      EXEC_ADV_REQ: begin
        if (adv_ready_i) begin
          state_d = EXEC_ADV_WAIT;
        end
      end
      EXEC_ADV_WAIT: begin
        if (adv_res_valid_i) begin
          state_d = EXEC_IDLE;
          own_push = 1'b1;
          head_pop = 1'b1;
          own_cpl.status = adv_res_status_i;
          own_cpl.result[COLOR_W-1:0] = adv_res_color_i;
          own_cpl.result[APB_DATA_W-1:COLOR_W] = (APB_DATA_W - COLOR_W)'(adv_res_cost_i >>
                                                                          ADV_FRAC_W);
        end
      end
      default: state_d = EXEC_IDLE;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= EXEC_IDLE;
      snapshot_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      snapshot_q <= start && (head.opcode == CMD_SNAPSHOT);
    end
  end

  // ==========================================================================
  // Completion intake
  // ==========================================================================

  // The running command's completion goes first. An engine completion waits
  // while the only free entry is reserved for the running command.
  logic reserved;

  assign reserved           = (state_q != EXEC_IDLE) || start;
  assign mig_cpl_ready_o    = !own_push && (cpl_free > CPL_CNT_W'(reserved));
  assign cpl_push           = own_push || (mig_cpl_valid_i && mig_cpl_ready_o);
  assign cpl_d              = own_push ? own_cpl : mig_cpl_i;

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign snapshot_o         = snapshot_q;
  assign cpl_event_o        = cpl_push;
  assign tt_cmd_valid_o     = (state_q == EXEC_TT_REQ);
  assign tt_cmd_permit_o    = (head.opcode == CMD_TT_PERMIT);
  assign tt_cmd_page_o      = cmd_page(head.arg0, head.arg2[PA_PAGE_W-APB_DATA_W-1:0]);
  assign tt_cmd_permitted_o = head.arg1[0];

  assign mig_cmd_valid_o    = (state_q == EXEC_IDLE) && head_valid && is_migrate;
  assign mig_cmd_o.tag      = head.tag;
  assign mig_cmd_o.page     = cmd_page(head.arg0, head.arg2[PA_PAGE_W-APB_DATA_W-1:0]);
  assign mig_cmd_o.color    = head.arg1[COLOR_W-1:0];

  assign adv_valid_o        = (state_q == EXEC_ADV_REQ);
  assign adv_page_o         = cmd_page(head.arg0, head.arg2[PA_PAGE_W-APB_DATA_W-1:0]);
  assign adv_color_o        = head.arg1[COLOR_W-1:0];
  assign adv_core_query_o   = head.arg1[ADV_QUERY_BIT];
  assign adv_core_o         = head.arg1[ADV_CORE_LSB+:CORE_W];
  assign adv_res_ready_o    = (state_q == EXEC_ADV_WAIT);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(CplHasRoom_A, cpl_push |-> cpl_push_ready)
  `TSP_ASSERT(PushHasRoom_A, push_i |-> cmd_push_ready)
  `TSP_ASSERT(TtAnswerExpected_A, tt_cmd_rsp_valid_i |-> (state_q == EXEC_TT_WAIT))
  `TSP_ASSERT(AdvAnswerExpected_A, adv_res_valid_i |-> (state_q == EXEC_ADV_WAIT))
  `TSP_ASSERT(RunningHasRoom_A, (state_q != EXEC_IDLE) |-> (cpl_free != '0))
  `TSP_ASSERT(MigCplKnown_A, mig_cpl_valid_i |-> !$isunknown(mig_cpl_i))
  `TSP_ASSERT_HANDSHAKE(TtCmdHandshake_A, tt_cmd_valid_o, tt_cmd_ready_i, {
                        tt_cmd_permit_o, tt_cmd_page_o, tt_cmd_permitted_o})
  `TSP_ASSERT_HANDSHAKE(MigCmdHandshake_A, mig_cmd_valid_o, mig_cmd_ready_i, mig_cmd_o)
  `TSP_ASSERT_HANDSHAKE(AdvCmdHandshake_A, adv_valid_o, adv_ready_i, {
                        adv_page_o, adv_color_o, adv_core_query_o, adv_core_o})
  `TSP_ASSERT_HANDSHAKE(AdvResHandshake_A, adv_res_valid_i, adv_res_ready_o, {
                        adv_res_status_i, adv_res_color_i, adv_res_cost_i})
  `TSP_ASSERT_KNOWN(StateKnown_A, state_q)
  `TSP_ASSERT_KNOWN(HandshakeKnown_A, {mig_cmd_ready_i, mig_cpl_valid_i, adv_ready_i,
                                       adv_res_valid_i})

endmodule
