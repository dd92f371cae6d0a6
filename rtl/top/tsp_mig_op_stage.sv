// ============================================================================
// tsp_mig_op_stage.sv : migration engine operation choice and queue
// ============================================================================

`include "tsp_assert.svh"

module tsp_mig_op_stage
  import tsp_pkg::*;
  import tsp_mig_pkg::*;
(
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // context operations and takes
    input  logic                [NUM_MIG_CTX-1:0] ctl_want_i,
    input  tsp_mig_ctl_t        [NUM_MIG_CTX-1:0] ctl_i,
    output logic                [NUM_MIG_CTX-1:0] ctl_grant_o,
    input  logic                [NUM_MIG_CTX-1:0] take_want_i,
    input  tsp_line_index_t     [NUM_MIG_CTX-1:0] take_line_i,
    input  logic                                  take_ok_i,
    output logic                [NUM_MIG_CTX-1:0] take_grant_o,
    // take issued to the line buffer
    output logic                                  take_o,
    output tsp_mig_ctx_t                          take_ctx_o,
    output tsp_line_index_t                       take_line_o,
    // move of each context
    input  tsp_slice_id_t       [NUM_MIG_CTX-1:0] src_slice_i,
    input  tsp_slice_id_t       [NUM_MIG_CTX-1:0] dst_slice_i,
    input  tsp_page_t           [NUM_MIG_CTX-1:0] src_page_i,
    input  tsp_page_t           [NUM_MIG_CTX-1:0] dst_page_i,
    input  tsp_color_t          [NUM_MIG_CTX-1:0] new_color_i,
    // install from the line buffer
    input  logic                                  install_want_i,
    output logic                                  install_o,
    input  tsp_mig_ctx_t                          install_ctx_i,
    input  tsp_line_index_t                       install_line_i,
    input  tsp_mig_line_state_t                   install_state_i,
    input  tsp_poison_t                           install_poison_i,
    input  tsp_line_data_t                        install_data_i,
    // migration class of every slice
    output logic                [ NUM_SLICES-1:0] mig_valid_o,
    input  logic                [ NUM_SLICES-1:0] mig_ready_i,
    output tsp_mig_op_t         [ NUM_SLICES-1:0] mig_o
);

  // One operation leaves per cycle on a bus shared by the 16 ports. Installs
  // go first, because they free line buffer entries, then the contexts in
  // turn. The chosen op waits in a two-entry queue whose room comes from its
  // own count, so the choice never waits for the target slice's ready, which
  // depends on the op and arrives late.
  typedef struct packed {
    tsp_slice_id_t slice;
    tsp_mig_op_t   op;
  } op_entry_t;

  op_entry_t                       op_in;
  op_entry_t                       op_head_q;
  op_entry_t                       op_head_d;
  op_entry_t                       op_spare_q;
  op_entry_t                       op_spare_d;
  logic          [            1:0] op_count_q;
  logic          [            1:0] op_count_d;
  logic          [ NUM_SLICES-1:0] port_valid_q;
  logic          [ NUM_SLICES-1:0] port_valid_d;
  logic                            op_valid;
  logic                            op_free;
  logic                            op_load;
  logic                            op_pop;
  tsp_mig_op_t                     op_d;
  tsp_slice_id_t                   op_slice_d;
  logic          [NUM_MIG_CTX-1:0] ctx_req;
  logic          [NUM_MIG_CTX-1:0] ctx_grant;
  logic          [  MIG_CTX_W-1:0] ctx_grant_idx;
  logic                            ctx_fire;
  logic                            install_fire;

  // ==========================================================================
  // Choice
  // ==========================================================================

  assign ctx_req = ctl_want_i | (take_want_i & {NUM_MIG_CTX{take_ok_i}});

  tsp_rr_arb #(
      .N(NUM_MIG_CTX)
  ) u_ctx_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (ctx_req),
      .accept_i   (ctx_fire),
      .grant_o    (ctx_grant),
      .grant_idx_o(ctx_grant_idx)
  );

  assign install_fire = op_free && install_want_i;
  assign ctx_fire     = op_free && !install_want_i && (|ctx_req);
  assign ctl_grant_o  = ctx_fire ? (ctx_grant & ctl_want_i) : '0;
  assign take_grant_o = ctx_fire ? (ctx_grant & ~ctl_want_i) : '0;
  assign op_load      = install_fire || ctx_fire;

  assign install_o    = install_fire;
  assign take_o       = |take_grant_o;
  assign take_ctx_o   = ctx_grant_idx;
  assign take_line_o  = take_line_i[ctx_grant_idx];

  always_comb begin
    tsp_mig_ctl_t ctl;

    op_d       = '0;
    op_slice_d = '0;
    ctl        = ctl_i[ctx_grant_idx];

    if (install_want_i) begin
      op_d.op         = MIG_LINE_INSTALL;
      op_d.ctx        = install_ctx_i;
      op_d.role_dest  = 1'b1;
      op_d.page       = dst_page_i[install_ctx_i];
      op_d.new_color  = new_color_i[install_ctx_i];
      op_d.line_index = install_line_i;
      op_d.state      = install_state_i;
      op_d.poison     = install_poison_i;
      op_d.data       = install_data_i;
      op_slice_d      = dst_slice_i[install_ctx_i];
    end else if (ctl_want_i[ctx_grant_idx]) begin
      op_d.op        = ctl.op;
      op_d.ctx       = ctx_grant_idx;
      op_d.role_dest = ctl.role_dest;
      op_d.page      = ctl.page;
      op_d.new_color = ctl.new_color;
      op_slice_d     = ctl.slice;
    end else begin
      op_d.op         = MIG_LINE_TAKE;
      op_d.ctx        = ctx_grant_idx;
      op_d.page       = src_page_i[ctx_grant_idx];
      op_d.new_color  = new_color_i[ctx_grant_idx];
      op_d.line_index = take_line_i[ctx_grant_idx];
      op_slice_d      = src_slice_i[ctx_grant_idx];
    end
  end

  assign op_in.slice = op_slice_d;
  assign op_in.op    = op_d;

  // ==========================================================================
  // Queue and ports
  // ==========================================================================

  // The queue keeps its head in a register of its own and a decoded valid for
  // each slice, so the ports leave straight from flops and the ready of the
  // target slice is picked by the registered valids. The spare holds the
  // second entry and takes the old head when the head leaves, which keeps the
  // stale op shown while the queue is empty the one a two-entry ring shows.
  assign op_valid = (op_count_q != '0);
  assign op_free  = (op_count_q != 2'd2);
  assign op_pop   = |(port_valid_q & mig_ready_i);

  always_comb begin
    op_count_d = op_count_q;
    if (op_load && !op_pop) begin
      op_count_d = op_count_q + 1'b1;
    end else if (op_pop && !op_load) begin
      op_count_d = op_count_q - 1'b1;
    end
  end

  always_comb begin
    if (op_pop) begin
      op_head_d  = (op_load && op_count_q == 2'd1) ? op_in : op_spare_q;
      op_spare_d = op_head_q;
    end else begin
      op_head_d  = (op_load && op_count_q == '0) ? op_in : op_head_q;
      op_spare_d = (op_load && op_count_q == 2'd1) ? op_in : op_spare_q;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_port_valid
    assign port_valid_d[s] = (op_count_d != '0) && (op_head_d.slice == tsp_slice_id_t'(s));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_count_q   <= '0;
      port_valid_q <= '0;
    end else begin
      op_count_q   <= op_count_d;
      port_valid_q <= port_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    op_head_q  <= op_head_d;
    op_spare_q <= op_spare_d;
  end

  assign mig_valid_o = port_valid_q;
  // The kind, context and role of the head decide the target slice's ready,
  // which returns to the pop in the same cycle. Each port shows its own copy
  // of them, so that the head register does not drive all 16 slices on that
  // path, and the keep attribute stops synthesis from joining the copies.
  typedef struct packed {
    tsp_mig_op_e          op;
    logic [MIG_CTX_W-1:0] ctx;
    logic                 role_dest;
  } port_ctrl_t;

  port_ctrl_t [NUM_SLICES-1:0] port_ctrl_q;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_op_port
    (* keep *)
    always_ff @(posedge clk_i) begin
      port_ctrl_q[s].op        <= op_head_d.op.op;
      port_ctrl_q[s].ctx       <= op_head_d.op.ctx;
      port_ctrl_q[s].role_dest <= op_head_d.op.role_dest;
    end

    always_comb begin
      mig_o[s]           = op_head_q.op;
      mig_o[s].op        = port_ctrl_q[s].op;
      mig_o[s].ctx       = port_ctrl_q[s].ctx;
      mig_o[s].role_dest = port_ctrl_q[s].role_dest;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_port_assert
    `TSP_ASSERT_HANDSHAKE(OpHandshake_A, mig_valid_o[s], mig_ready_i[s], mig_o[s])
  end

  `TSP_ASSERT(OneOpSource_A, $onehot0({install_fire, ctx_fire}))
  `TSP_ASSERT(NoForwardOp_A, op_valid |-> (op_head_q.op.op != MIG_FORWARD))
  `TSP_ASSERT(TakeAllowed_A, take_o |-> take_ok_i)
  `TSP_ASSERT(OneGrant_A, $onehot0({ctl_grant_o, take_grant_o}))
  `TSP_ASSERT(OpKnown_A, op_valid |-> !$isunknown({op_head_q.slice, op_head_q.op.op,
                                                   op_head_q.op.ctx, op_head_q.op.page}))
  `TSP_ASSERT_KNOWN(ValidKnown_A, mig_valid_o)

  // queue registers
  `TSP_ASSERT(PortValid_A, port_valid_q == (op_valid ? (NUM_SLICES'(1) << op_head_q.slice) : '0))
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_ctrl_assert
    `TSP_ASSERT(PortCtrl_A,
                op_valid |-> port_ctrl_q[s] == {op_head_q.op.op, op_head_q.op.ctx, op_head_q.op.role_dest})
  end
  `TSP_ASSERT(NoLoadWhenFull_A, op_load |-> op_free)
  `TSP_ASSERT(CountInRange_A, op_count_q <= 2'd2)

`ifndef SYNTHESIS
  // Reference queue fed with the same loads and pops, whose head the head
  // register must show whenever an op waits.
  op_entry_t ref_head;
  logic      ref_valid;
  logic      ref_free;

  tsp_fifo #(
      .T    (op_entry_t),
      .DEPTH(2)
  ) u_ref_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (op_load),
      .in_ready_o (ref_free),
      .in_data_i  (op_in),
      .out_valid_o(ref_valid),
      .out_ready_i(op_pop),
      .out_data_o (ref_head),
      /* verilator lint_off PINCONNECTEMPTY */  // the count is checked through the flags
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `TSP_ASSERT(RefValid_A, op_valid == ref_valid)
  `TSP_ASSERT(RefFree_A, op_free == ref_free)
  `TSP_ASSERT(RefHead_A, op_valid |-> (op_head_q == ref_head))
`endif

endmodule
