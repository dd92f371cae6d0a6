// ============================================================================
// tsp_cmd_queue.sv : command queue, executor and completion queue
// ============================================================================

`include "tsp_assert.svh"

module tsp_cmd_queue
  import tsp_pkg::*;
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
    input  tsp_color_t   tt_cmd_rsp_color_i,

    // migration engine
    output logic         mig_cmd_valid_o,
    input  logic         mig_cmd_ready_i,
    output tsp_mig_cmd_t mig_cmd_o,
    input  logic         mig_cpl_valid_i,
    output logic         mig_cpl_ready_o,
    input  tsp_cpl_t     mig_cpl_i
);

  typedef enum logic [1:0] {
    EXEC_IDLE    = 2'd0,
    EXEC_TT_REQ  = 2'd1,
    EXEC_TT_WAIT = 2'd2
  } exec_state_e;

  // ==========================================================================
  // Queues
  // ==========================================================================

  logic     cmd_push_ready;
  logic     head_valid;
  tsp_cmd_t head;
  logic     head_pop;
  logic     cpl_push;
  logic     cpl_push_ready;
  tsp_cpl_t cpl_d;
  logic     mig_cpl_push;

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
      .in_valid_i (cpl_push || mig_cpl_push),
      .in_ready_o (cpl_push_ready),
      .in_data_i  (cpl_push ? cpl_d : mig_cpl_i),
      .out_valid_o(cpl_valid_o),
      .out_ready_i(cpl_pop_i),
      .out_data_o (cpl_o),
      /* verilator lint_off PINCONNECTEMPTY */  // fullness comes from in_ready_o
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign full_o = !cmd_push_ready;

  // ==========================================================================
  // Executor
  // ==========================================================================

  // One command runs at a time and starts only while the completion queue has
  // room, so its completion is never refused. A MIGRATE is handed to the
  // engine instead, which holds its completion until the queue takes it.
  exec_state_e state_q;
  exec_state_e state_d;
  logic        start;
  logic        is_tt;
  logic        is_mig;
  logic        snapshot_q;

  assign is_tt = (head.opcode == CMD_TT_LOOKUP) || (head.opcode == CMD_TT_PERMIT);
  assign is_mig = (head.opcode == CMD_MIGRATE);
  assign start  = (state_q == EXEC_IDLE) && head_valid &&
                  (is_mig ? mig_cmd_ready_i : cpl_push_ready);

  always_comb begin
    state_d       = state_q;
    cpl_push      = 1'b0;
    head_pop      = 1'b0;
    cpl_d.opcode  = head.opcode;
    cpl_d.tag     = head.tag;
    cpl_d.status  = CPL_OK;
    cpl_d.result  = '0;
    cpl_d.result2 = '0;
    unique case (state_q)
      EXEC_IDLE: begin
        if (start) begin
          if (is_tt) begin
            state_d = EXEC_TT_REQ;
          end else if (is_mig) begin
            head_pop = 1'b1;
          end else begin
            cpl_push = 1'b1;
            head_pop = 1'b1;
            unique case (head.opcode)
              CMD_SNAPSHOT: cpl_d.status = CPL_OK;
              CMD_ADVISE:   cpl_d.status = CPL_UNSUPPORTED;
              default:      cpl_d.status = CPL_BAD_CMD;
            endcase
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
          cpl_push = 1'b1;
          head_pop = 1'b1;
          if (head.opcode == CMD_TT_LOOKUP) begin
            cpl_d.result = APB_DATA_W'({tt_cmd_rsp_present_i, tt_cmd_rsp_color_i});
          end else if (!tt_cmd_rsp_present_i) begin
            cpl_d.status = CPL_NO_ENTRY;
          end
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

  // Engine completions enter only while no other command runs or starts, so
  // the room checked at a command's start stays its own.
  assign mig_cmd_valid_o    = (state_q == EXEC_IDLE) && head_valid && is_mig;
  assign mig_cmd_o.tag      = head.tag;
  assign mig_cmd_o.page     = cmd_page(head.arg0, head.arg2[PA_PAGE_W-APB_DATA_W-1:0]);
  assign mig_cmd_o.color    = head.arg1[COLOR_W-1:0];
  assign mig_cpl_ready_o    = cpl_push_ready && (state_q == EXEC_IDLE) && !(start && !is_mig);
  assign mig_cpl_push       = mig_cpl_valid_i && mig_cpl_ready_o;

  assign snapshot_o         = snapshot_q;
  assign cpl_event_o        = cpl_push || mig_cpl_push;
  assign tt_cmd_valid_o     = (state_q == EXEC_TT_REQ);
  assign tt_cmd_permit_o    = (head.opcode == CMD_TT_PERMIT);
  assign tt_cmd_page_o      = cmd_page(head.arg0, head.arg2[PA_PAGE_W-APB_DATA_W-1:0]);
  assign tt_cmd_permitted_o = head.arg1[0];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(CplHasRoom_A, cpl_push |-> cpl_push_ready)
  `TSP_ASSERT(OneCplPush_A, !(cpl_push && mig_cpl_push))
  `TSP_ASSERT_HANDSHAKE(MigCmdHandshake_A, mig_cmd_valid_o, mig_cmd_ready_i, mig_cmd_o)
  `TSP_ASSERT(PushHasRoom_A, push_i |-> cmd_push_ready)
  `TSP_ASSERT(TtAnswerExpected_A, tt_cmd_rsp_valid_i |-> (state_q == EXEC_TT_WAIT))
  `TSP_ASSERT_HANDSHAKE(TtCmdHandshake_A, tt_cmd_valid_o, tt_cmd_ready_i, {
                        tt_cmd_permit_o, tt_cmd_page_o, tt_cmd_permitted_o})
  `TSP_ASSERT_KNOWN(StateKnown_A, state_q)

endmodule
