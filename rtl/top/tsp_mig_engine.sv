// ============================================================================
// tsp_mig_engine.sv : page migration engine with four contexts
// ============================================================================

`include "tsp_assert.svh"

module tsp_mig_engine
  import tsp_pkg::*;
  import tsp_ctrl_pkg::*;
  import tsp_mig_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // MIGRATE commands and their completions
    input  logic         cmd_valid_i,
    output logic         cmd_ready_o,
    input  tsp_mig_cmd_t cmd_i,
    output logic         cpl_valid_o,
    input  logic         cpl_ready_i,
    output tsp_cpl_t     cpl_o,

    // token bucket settings
    /* verilator lint_off UNUSEDSIGNAL */  // register bits above the field widths read as zero
    input logic [APB_DATA_W-1:0] token_rate_i,
    input logic [APB_DATA_W-1:0] token_depth_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // migration class of every slice
    output logic         [NUM_SLICES-1:0] mig_valid_o,
    input  logic         [NUM_SLICES-1:0] mig_ready_i,
    output tsp_mig_op_t  [NUM_SLICES-1:0] mig_o,
    input  logic         [NUM_SLICES-1:0] mig_rsp_valid_i,
    output logic         [NUM_SLICES-1:0] mig_rsp_ready_o,
    input  tsp_mig_rsp_t [NUM_SLICES-1:0] mig_rsp_i,

    // released requests forwarded to D
    output logic         [NUM_SLICES-1:0] mig_fwd_valid_o,
    input  logic         [NUM_SLICES-1:0] mig_fwd_ready_i,
    output tsp_mig_fwd_t                  mig_fwd_o,

    // translation table updates, answered in order
    output logic               tt_upd_valid_o,
    input  logic               tt_upd_ready_i,
    output tsp_tt_update_t     tt_upd_o,
    input  logic               tt_upd_rsp_valid_i,
    input  tsp_tt_update_rsp_t tt_upd_rsp_i,

    // rename notice to the I/O port
    output logic                            rename_valid_o,
    input  logic                            rename_ready_i,
    output tsp_slice_id_t                   rename_slice_o,
    output tsp_mig_ctx_t                    rename_ctx_o,
    input  logic          [NUM_MIG_CTX-1:0] rename_ack_i
);

  localparam int unsigned RATE_W = 9;
  localparam int unsigned DEPTH_W = 7;

  // ==========================================================================
  // Contexts
  // ==========================================================================

  logic            [NUM_MIG_CTX-1:0] ctx_free;
  logic            [NUM_MIG_CTX-1:0] ctx_start;
  logic                              cmd_busy;
  logic            [NUM_MIG_CTX-1:0] tt_want;
  tsp_tt_update_t  [NUM_MIG_CTX-1:0] tt_req;
  logic            [NUM_MIG_CTX-1:0] tt_grant;
  logic            [NUM_MIG_CTX-1:0] tt_answer;
  logic            [NUM_MIG_CTX-1:0] ctl_want;
  tsp_mig_ctl_t    [NUM_MIG_CTX-1:0] ctl_req;
  logic            [NUM_MIG_CTX-1:0] ctl_grant;
  logic            [NUM_MIG_CTX-1:0] ctl_answer;
  logic            [NUM_MIG_CTX-1:0] take_want;
  tsp_line_index_t [NUM_MIG_CTX-1:0] take_line;
  logic            [NUM_MIG_CTX-1:0] take_grant;
  logic            [NUM_MIG_CTX-1:0] line_done;
  logic            [NUM_MIG_CTX-1:0] notice_want;
  logic            [NUM_MIG_CTX-1:0] notice_grant;
  logic            [NUM_MIG_CTX-1:0] fwd_busy;
  logic            [NUM_MIG_CTX-1:0] page_held;
  logic            [NUM_MIG_CTX-1:0] cpl_want;
  tsp_cpl_t        [NUM_MIG_CTX-1:0] cpl_req;
  logic            [NUM_MIG_CTX-1:0] cpl_grant;
  tsp_mig_phase_e  [NUM_MIG_CTX-1:0] phase;
  tsp_pa_page_t    [NUM_MIG_CTX-1:0] ctx_page;
  logic            [NUM_MIG_CTX-1:0] move_valid;
  tsp_pa_page_t    [NUM_MIG_CTX-1:0] move_page;
  tsp_slice_id_t   [NUM_MIG_CTX-1:0] src_slice;
  tsp_slice_id_t   [NUM_MIG_CTX-1:0] dst_slice;
  tsp_page_t       [NUM_MIG_CTX-1:0] src_page;
  tsp_page_t       [NUM_MIG_CTX-1:0] dst_page;
  tsp_color_t      [NUM_MIG_CTX-1:0] new_color;

  logic                              rsp_take;
  tsp_mig_rsp_t                      rsp;
  tsp_mig_ctx_t                      rsp_ctx;

  for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_ctx
    tsp_mig_ctx u_ctx (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .start_i        (ctx_start[k]),
        .cmd_i          (cmd_i),
        .busy_i         (cmd_busy),
        .free_o         (ctx_free[k]),
        .tt_want_o      (tt_want[k]),
        .tt_upd_o       (tt_req[k]),
        .tt_grant_i     (tt_grant[k]),
        .tt_rsp_valid_i (tt_answer[k]),
        .tt_rsp_i       (tt_upd_rsp_i),
        .ctl_want_o     (ctl_want[k]),
        .ctl_o          (ctl_req[k]),
        .ctl_grant_i    (ctl_grant[k]),
        .ctl_rsp_valid_i(ctl_answer[k]),
        .ctl_rsp_op_i   (rsp.op),
        .ctl_rsp_done_i (rsp.done),
        .take_want_o    (take_want[k]),
        .take_line_o    (take_line[k]),
        .take_grant_i   (take_grant[k]),
        .line_done_i    (line_done[k]),
        .notice_want_o  (notice_want[k]),
        .notice_grant_i (notice_grant[k]),
        .notice_ack_i   (rename_ack_i[k]),
        .fwd_busy_i     (fwd_busy[k]),
        .page_held_i    (page_held[k]),
        .cpl_want_o     (cpl_want[k]),
        .cpl_o          (cpl_req[k]),
        .cpl_grant_i    (cpl_grant[k]),
        .phase_o        (phase[k]),
        .cmd_page_o     (ctx_page[k]),
        .move_valid_o   (move_valid[k]),
        .move_page_o    (move_page[k]),
        .src_slice_o    (src_slice[k]),
        .dst_slice_o    (dst_slice[k]),
        .src_page_o     (src_page[k]),
        .dst_page_o     (dst_page[k]),
        .new_color_o    (new_color[k])
    );
  end

  // ==========================================================================
  // Command acceptance
  // ==========================================================================

  // A page that another context holds, as its command or as a victim being
  // moved, completes at once with BUSY_PAGE. A context that only waits to
  // hand over a completion is left out, and the table's busy answer covers
  // the rest.
  always_comb begin
    cmd_busy = 1'b0;
    for (int k = 0; k < NUM_MIG_CTX; k++) begin
      if (!(phase[k] inside {MC_IDLE, MC_CPL}) &&
          ((ctx_page[k] == cmd_i.page) || (move_valid[k] && (move_page[k] == cmd_i.page)))) begin
        cmd_busy = 1'b1;
      end
    end
  end

  // The table clears a page's moving mark at the end of RELEASE, while the
  // context still holds S's retiring entry, so the page can be picked as a
  // victim then. The victim move sets no filter entry until that context has
  // left, as two entries of one page in a slice would both match.
  always_comb begin
    page_held = '0;
    for (int k = 0; k < NUM_MIG_CTX; k++) begin
      for (int j = 0; j < NUM_MIG_CTX; j++) begin
        if ((j != k) && (phase[j] inside {[MC_FILTER_D : MC_RETIRE_GAP]}) &&
            (move_page[j] == move_page[k])) begin
          page_held[k] = 1'b1;
        end
      end
    end
  end

  // lowest free context
  always_comb begin
    ctx_start = '0;
    for (int k = NUM_MIG_CTX - 1; k >= 0; k--) begin
      if (ctx_free[k]) begin
        ctx_start    = '0;
        ctx_start[k] = cmd_valid_i;
      end
    end
  end

  assign cmd_ready_o = |ctx_free;

  // ==========================================================================
  // Token bucket
  // ==========================================================================

  logic token;
  logic take_fire;

  tsp_token_bucket #(
      .RATE_W (RATE_W),
      .DEPTH_W(DEPTH_W)
  ) u_bucket (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .rate_i (token_rate_i[RATE_W-1:0]),
      .depth_i(token_depth_i[DEPTH_W-1:0]),
      .token_o(token),
      .take_i (take_fire)
  );

  // ==========================================================================
  // Line buffer
  // ==========================================================================

  logic                                  lb_free_any;
  tsp_mig_ctx_t                          take_ctx;
  tsp_line_index_t                       take_pick_line;
  logic                                  install_want;
  logic                                  install_fire;
  tsp_mig_ctx_t                          install_ctx;
  tsp_line_index_t                       install_line;
  tsp_mig_line_state_t                   install_state;
  tsp_poison_t                           install_poison;
  tsp_line_data_t                        install_data;
  logic                [NUM_MIG_CTX-1:0] ctx_moving;

  for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_ctx_moving
    assign ctx_moving[k] = (phase[k] == MC_MOVE);
  end

  tsp_mig_line_buf u_line_buf (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .free_any_o      (lb_free_any),
      .take_i          (take_fire),
      .take_ctx_i      (take_ctx),
      .take_line_i     (take_pick_line),
      .install_want_o  (install_want),
      .install_i       (install_fire),
      .install_ctx_o   (install_ctx),
      .install_line_o  (install_line),
      .install_state_o (install_state),
      .install_poison_o(install_poison),
      .install_data_o  (install_data),
      .rsp_valid_i     (rsp_take),
      .rsp_i           (rsp),
      .ctx_moving_i    (ctx_moving)
  );

  // ==========================================================================
  // Forward path
  // ==========================================================================

  // Forwards have their own channel to the slices, so a forward to D waits
  // only for room in D's forward queue and never for the operation stage. A
  // shared register would let an op to a slice with a full answer queue hold
  // up the forward that frees that queue.
  logic         fwd_load;
  logic         fwd_full;
  tsp_mig_fwd_t fwd_in;

  always_comb begin
    fwd_in            = '0;
    fwd_in.ctx        = rsp_ctx;
    fwd_in.line_index = rsp.line_index;
    fwd_in.req        = rsp.req;
    fwd_in.part       = rsp.state.part;
    fwd_in.poison     = rsp.poison;
    fwd_in.data       = rsp.data;
  end

  tsp_mig_fwd u_fwd (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (fwd_load),
      .load_fwd_i (fwd_in),
      .full_o     (fwd_full),
      .dst_slice_i(dst_slice),
      .busy_o     (fwd_busy),
      .fwd_valid_o(mig_fwd_valid_o),
      .fwd_ready_i(mig_fwd_ready_i),
      .fwd_o      (mig_fwd_o)
  );

  // ==========================================================================
  // Operation stage
  // ==========================================================================

  tsp_mig_op_stage u_op_stage (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .ctl_want_i      (ctl_want),
      .ctl_i           (ctl_req),
      .ctl_grant_o     (ctl_grant),
      .take_want_i     (take_want),
      .take_line_i     (take_line),
      .take_ok_i       (token && lb_free_any),
      .take_grant_o    (take_grant),
      .take_o          (take_fire),
      .take_ctx_o      (take_ctx),
      .take_line_o     (take_pick_line),
      .src_slice_i     (src_slice),
      .dst_slice_i     (dst_slice),
      .src_page_i      (src_page),
      .dst_page_i      (dst_page),
      .new_color_i     (new_color),
      .install_want_i  (install_want),
      .install_o       (install_fire),
      .install_ctx_i   (install_ctx),
      .install_line_i  (install_line),
      .install_state_i (install_state),
      .install_poison_i(install_poison),
      .install_data_i  (install_data),
      .mig_valid_o     (mig_valid_o),
      .mig_ready_i     (mig_ready_i),
      .mig_o           (mig_o)
  );

  // ==========================================================================
  // Slice responses
  // ==========================================================================

  // A forward is taken while the forward buffer has room for it beside the
  // forward the answer register may hold, so forwards cross at one per cycle.
  // Every other response is always taken, so a waiting forward never blocks
  // D's answers.
  logic         [NUM_SLICES-1:0] rsp_req;
  logic         [NUM_SLICES-1:0] rsp_grant;
  logic                          rsp_is_line;
  logic                          rsp_valid_q;
  tsp_mig_rsp_t                  rsp_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_rsp_req
    assign rsp_req[s] = mig_rsp_valid_i[s] && !((mig_rsp_i[s].op == MIG_FORWARD) && fwd_full);
  end

  tsp_rr_arb #(
      .N(NUM_SLICES)
  ) u_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rsp_req),
      .accept_i   (|rsp_req),
      .grant_o    (rsp_grant),
      /* verilator lint_off PINCONNECTEMPTY */  // the select uses the one-hot grant
      .grant_idx_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign mig_rsp_ready_o = rsp_grant;

  // answer register
  // The chosen response is acted on in the next cycle. The arbiter and the
  // 16-way select leave no time for the line buffer match in the same cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= |rsp_req;
    end
  end

  // The select is an AND-OR of the one-hot grant, which keeps the grant's
  // encoding off the path from the response ports.
  tsp_mig_rsp_t rsp_pick;

  always_comb begin
    rsp_pick = '0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      rsp_pick |= rsp_grant[s] ? mig_rsp_i[s] : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|rsp_req) begin
      rsp_q <= rsp_pick;
    end
  end

  assign rsp_take    = rsp_valid_q;
  assign rsp         = rsp_q;
  assign rsp_ctx     = rsp.ctx;
  assign rsp_is_line = rsp.op inside {MIG_LINE_TAKE, MIG_LINE_INSTALL};
  assign fwd_load    = rsp_take && (rsp.op == MIG_FORWARD);

  for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_rsp_route
    assign ctl_answer[k] = rsp_take && !rsp_is_line && (rsp.op != MIG_FORWARD) &&
        (rsp_ctx == tsp_mig_ctx_t'(k));
    assign line_done[k] = rsp_take && (rsp_ctx == tsp_mig_ctx_t'(k)) &&
        (((rsp.op == MIG_LINE_TAKE) && !rsp.state.valid) ||
         ((rsp.op == MIG_LINE_INSTALL) && rsp.done));
  end

  // ==========================================================================
  // Translation table port
  // ==========================================================================

  tsp_mig_tt_port u_tt_port (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .want_i            (tt_want),
      .upd_i             (tt_req),
      .grant_o           (tt_grant),
      .answer_o          (tt_answer),
      .tt_upd_valid_o    (tt_upd_valid_o),
      .tt_upd_ready_i    (tt_upd_ready_i),
      .tt_upd_o          (tt_upd_o),
      .tt_upd_rsp_valid_i(tt_upd_rsp_valid_i)
  );

  // ==========================================================================
  // Rename notice and completions
  // ==========================================================================

  tsp_mig_notice_t [NUM_MIG_CTX-1:0] notice_req;
  tsp_mig_notice_t                   notice;

  for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_notice
    assign notice_req[k].slice = src_slice[k];
    assign notice_req[k].ctx   = tsp_mig_ctx_t'(k);
  end

  tsp_mig_out_reg #(
      .T(tsp_mig_notice_t),
      .N(NUM_MIG_CTX)
  ) u_notice_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .want_i     (notice_want),
      .data_i     (notice_req),
      .grant_o    (notice_grant),
      /* verilator lint_off PINCONNECTEMPTY */  // the one-hot grant answers the context
      .grant_idx_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .valid_o    (rename_valid_o),
      .ready_i    (rename_ready_i),
      .data_o     (notice)
  );

  assign rename_slice_o = notice.slice;
  assign rename_ctx_o   = notice.ctx;

  tsp_mig_out_reg #(
      .T(tsp_cpl_t),
      .N(NUM_MIG_CTX)
  ) u_cpl_reg (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .want_i     (cpl_want),
      .data_i     (cpl_req),
      .grant_o    (cpl_grant),
      /* verilator lint_off PINCONNECTEMPTY */  // the one-hot grant answers the context
      .grant_idx_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .valid_o    (cpl_valid_o),
      .ready_i    (cpl_ready_i),
      .data_o     (cpl_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_port_assert
    `TSP_ASSERT_HANDSHAKE(RspHandshake_A, mig_rsp_valid_i[s], mig_rsp_ready_o[s], mig_rsp_i[s])
  end

  // One context per moving page. The exceptions are a victim move that waits
  // before HOLD while the context whose S entry of the page still retires
  // ends, and a context that only hands over its completion.
  for (genvar j = 0; j < NUM_MIG_CTX; j++) begin : g_page_assert
    for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_other
      if (j != k) begin : g_pair
        logic same;
        assign same = move_valid[j] && move_valid[k] && (move_page[j] == move_page[k]);
        `TSP_ASSERT(OnePagePerContext_A, same |-> (phase[j] inside {MC_FILTER_S, MC_CPL}) ||
                                                  (phase[k] inside {MC_FILTER_S, MC_CPL}))
        `TSP_ASSERT(HeldByRetiring_A, (same && (phase[k] == MC_FILTER_S)) |->
                                      (phase[j] inside {[MC_CLEAR : MC_RETIRE_GAP], MC_CPL}))
      end
    end
  end

  `TSP_ASSERT_HANDSHAKE(CplHandshake_A, cpl_valid_o, cpl_ready_i, cpl_o)
  `TSP_ASSERT_HANDSHAKE(RenameHandshake_A, rename_valid_o, rename_ready_i, {rename_slice_o,
                                                                            rename_ctx_o})
  `TSP_ASSUME(CmdHandshake_M, (cmd_valid_i && !cmd_ready_o) |=> (cmd_valid_i && $stable(cmd_i)))
  `TSP_ASSERT(StartOne_A, $onehot0(ctx_start))
  `TSP_ASSERT(StartAccepted_A, (|ctx_start) |-> (cmd_valid_i && cmd_ready_o))
  // a forward in the engine belongs to a context between its releases in S and D
  for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_fwd_assert
    `TSP_ASSERT(FwdForMoving_A, fwd_busy[k] |-> (phase[k] inside {MC_RELEASE_S_WAIT, MC_RELEASE_D}))
  end
  `TSP_ASSERT_KNOWN(ValidKnown_A, {mig_valid_o, mig_fwd_valid_o, mig_rsp_ready_o, tt_upd_valid_o,
                                   cpl_valid_o, rename_valid_o, cmd_ready_o})

endmodule
