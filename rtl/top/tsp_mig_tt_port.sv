// ============================================================================
// tsp_mig_tt_port.sv : migration engine translation table update port
// ============================================================================

`include "tsp_assert.svh"

module tsp_mig_tt_port
  import tsp_pkg::*;
  import tsp_mig_pkg::*;
(
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // updates of the contexts
    input  logic           [NUM_MIG_CTX-1:0] want_i,
    input  tsp_tt_update_t [NUM_MIG_CTX-1:0] upd_i,
    output logic           [NUM_MIG_CTX-1:0] grant_o,
    output logic           [NUM_MIG_CTX-1:0] answer_o,
    // translation table updates, answered in order
    output logic                             tt_upd_valid_o,
    input  logic                             tt_upd_ready_i,
    output tsp_tt_update_t                   tt_upd_o,
    input  logic                             tt_upd_rsp_valid_i
);

  localparam int unsigned TT_CNT_W = $clog2(NUM_MIG_CTX + 1);

  logic         [MIG_CTX_W-1:0] tt_grant_idx;
  logic         [MIG_CTX_W-1:0] tt_issue_ctx_q;
  logic                         tt_order_ready;
  logic                         tt_order_valid;
  tsp_mig_ctx_t                 tt_answer_ctx;
  logic         [ TT_CNT_W-1:0] tt_order_count;

  // ==========================================================================
  // Update register
  // ==========================================================================

  tsp_mig_out_reg #(
      .T         (tsp_tt_update_t),
      .N         (NUM_MIG_CTX),
      .RESET_DATA(1'b0)
  ) u_upd_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .want_i     (want_i),
      .data_i     (upd_i),
      .grant_o    (grant_o),
      .grant_idx_o(tt_grant_idx),
      .valid_o    (tt_upd_valid_o),
      .ready_i    (tt_upd_ready_i),
      .data_o     (tt_upd_o)
  );

  // context of the update in the register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tt_issue_ctx_q <= '0;
    end else if (|grant_o) begin
      tt_issue_ctx_q <= tt_grant_idx;
    end
  end

  // ==========================================================================
  // Answer routing
  // ==========================================================================

  tsp_fifo #(
      .T    (tsp_mig_ctx_t),
      .DEPTH(NUM_MIG_CTX)
  ) u_tt_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (tt_upd_valid_o && tt_upd_ready_i),
      .in_ready_o (tt_order_ready),
      .in_data_i  (tt_issue_ctx_q),
      .out_valid_o(tt_order_valid),
      .out_ready_i(tt_upd_rsp_valid_i),
      .out_data_o (tt_answer_ctx),
      .count_o    (tt_order_count)
  );

  for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_tt_route
    assign answer_o[k] = tt_upd_rsp_valid_i && (tt_answer_ctx == tsp_mig_ctx_t'(k));
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(TtOrderRoom_A, (tt_upd_valid_o && tt_upd_ready_i) |-> tt_order_ready)
  `TSP_ASSERT(TtAnswerExpected_A, tt_upd_rsp_valid_i |-> tt_order_valid)
  `TSP_ASSERT(TtOneEach_A, 32'(tt_order_count) + 32'(tt_upd_valid_o) <= NUM_MIG_CTX)
  `TSP_ASSERT_KNOWN(TtUpdValidKnown_A, tt_upd_valid_o)

endmodule
