// ============================================================================
// tsp_mig_line_buf.sv : migration engine line buffer
// ============================================================================

`include "tsp_assert.svh"

module tsp_mig_line_buf
  import tsp_pkg::*;
  import tsp_mig_pkg::*;
(
    input  logic                                  clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // takes issued, each claiming a free entry
    output logic                                  free_any_o,
    input  logic                                  take_i,
    input  tsp_mig_ctx_t                          take_ctx_i,
    input  tsp_line_index_t                       take_line_i,
    // installs, from the entry read in the last cycle
    output logic                                  install_want_o,
    input  logic                                  install_i,
    output tsp_mig_ctx_t                          install_ctx_o,
    output tsp_line_index_t                       install_line_o,
    output tsp_mig_line_state_t                   install_state_o,
    output tsp_poison_t                           install_poison_o,
    output tsp_line_data_t                        install_data_o,
    // slice response from the answer register
    input  logic                                  rsp_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // a forward's request never enters the buffer
    input  tsp_mig_rsp_t                          rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // contexts in MOVE
    /* verilator lint_off UNUSEDSIGNAL */  // read only by assertions
    input  logic                [NUM_MIG_CTX-1:0] ctx_moving_i
    /* verilator lint_on UNUSEDSIGNAL */
);

  // ==========================================================================
  // Entries
  // ==========================================================================

  // An entry is claimed when its take is issued, so a take response always
  // finds room, and is freed when D has installed the line.
  tsp_line_buf_e       [NUM_LINE_BUF-1:0] lb_state_q;
  tsp_mig_ctx_t        [NUM_LINE_BUF-1:0] lb_ctx_q;
  tsp_line_index_t     [NUM_LINE_BUF-1:0] lb_line_q;
  tsp_mig_line_state_t [NUM_LINE_BUF-1:0] lb_line_state_q;
  tsp_poison_t         [NUM_LINE_BUF-1:0] lb_poison_q;
  tsp_line_data_t                         lb_data;

  logic                                   lb_free_any;
  logic                [  LINE_BUF_W-1:0] lb_free_idx;
  logic                [NUM_LINE_BUF-1:0] lb_wait;
  logic                [NUM_LINE_BUF-1:0] lb_pick_req;
  /* verilator lint_off UNUSEDSIGNAL */  // the read choice is used by its index
  logic                [NUM_LINE_BUF-1:0] lb_pick_grant;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                [  LINE_BUF_W-1:0] lb_pick_idx;
  logic                                   lb_read;
  logic                                   lb_read_q;
  logic                [  LINE_BUF_W-1:0] lb_read_idx_q;
  logic                [NUM_LINE_BUF-1:0] lb_ready;
  logic                [  LINE_BUF_W-1:0] lb_install_idx;
  logic                [NUM_LINE_BUF-1:0] lb_rsp_hit;
  logic                [  LINE_BUF_W-1:0] lb_rsp_idx;
  logic                                   lb_data_we;

  logic                                   rsp_is_line;

  assign rsp_is_line = rsp_i.op inside {MIG_LINE_TAKE, MIG_LINE_INSTALL};

  always_comb begin
    lb_free_any = 1'b0;
    lb_free_idx = '0;
    for (int e = NUM_LINE_BUF - 1; e >= 0; e--) begin
      if (lb_state_q[e] == LB_FREE) begin
        lb_free_any = 1'b1;
        lb_free_idx = LINE_BUF_W'(e);
      end
    end
  end

  for (genvar e = 0; e < NUM_LINE_BUF; e++) begin : g_lb_match
    assign lb_wait[e] = (lb_state_q[e] == LB_READY);
    assign lb_ready[e] = lb_wait[e] && lb_read_q && (lb_read_idx_q == LINE_BUF_W'(e));
    assign lb_rsp_hit[e] = (lb_ctx_q[e] == rsp_i.ctx) && (lb_line_q[e] == rsp_i.line_index) &&
        (((rsp_i.op == MIG_LINE_TAKE) && (lb_state_q[e] == LB_TAKING)) ||
         ((rsp_i.op == MIG_LINE_INSTALL) && (lb_state_q[e] == LB_INSTALLING)));
  end

  always_comb begin
    lb_rsp_idx = '0;
    for (int e = 0; e < NUM_LINE_BUF; e++) begin
      if (lb_rsp_hit[e]) begin
        lb_rsp_idx = LINE_BUF_W'(e);
      end
    end
  end

  assign free_any_o  = lb_free_any;

  // ==========================================================================
  // Line data
  // ==========================================================================

  // The data of a taken line waits in a register-file RAM. A waiting entry is
  // read one cycle ahead of its install, and only the entry read in the last
  // cycle may install, so the op register loads the data from the RAM output.
  // That entry is not read again in the same cycle, which keeps the slice's
  // ready out of the read address at the cost of a cycle when it stalls.
  assign lb_pick_req = lb_wait & ~lb_ready;

  tsp_rr_arb #(
      .N(NUM_LINE_BUF)
  ) u_install_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lb_pick_req),
      .accept_i   (lb_read),
      .grant_o    (lb_pick_grant),
      .grant_idx_o(lb_pick_idx)
  );

  assign lb_read        = |lb_pick_req;
  assign lb_install_idx = lb_read_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_read_q     <= 1'b0;
      lb_read_idx_q <= '0;
    end else begin
      lb_read_q     <= lb_read;
      lb_read_idx_q <= lb_pick_idx;
    end
  end

  tsp_ram_2p #(
      .DEPTH(NUM_LINE_BUF),
      .WIDTH($bits(tsp_line_data_t))
  ) u_data_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (lb_data_we),
      .waddr_i(lb_rsp_idx),
      .wdata_i(rsp_i.data),
      .re_i   (lb_read),
      .raddr_i(lb_pick_idx),
      .rdata_o(lb_data)
  );

  assign install_want_o   = |lb_ready;
  assign install_ctx_o    = lb_ctx_q[lb_install_idx];
  assign install_line_o   = lb_line_q[lb_install_idx];
  assign install_state_o  = lb_line_state_q[lb_install_idx];
  assign install_poison_o = lb_poison_q[lb_install_idx];
  assign install_data_o   = lb_data;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  logic lb_rsp;

  assign lb_rsp = rsp_valid_i && rsp_is_line && (|lb_rsp_hit);
  assign lb_data_we = lb_rsp && (rsp_i.op == MIG_LINE_TAKE) && rsp_i.state.valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lb_state_q <= '{default: LB_FREE};
    end else begin
      if (take_i) begin
        lb_state_q[lb_free_idx] <= LB_TAKING;
      end
      if (install_i) begin
        lb_state_q[lb_install_idx] <= LB_INSTALLING;
      end
      if (lb_rsp) begin
        if (rsp_i.op == MIG_LINE_TAKE) begin
          lb_state_q[lb_rsp_idx] <= rsp_i.state.valid ? LB_READY : LB_FREE;
        end else begin
          lb_state_q[lb_rsp_idx] <= rsp_i.done ? LB_FREE : LB_READY;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_i) begin
      lb_ctx_q[lb_free_idx]  <= take_ctx_i;
      lb_line_q[lb_free_idx] <= take_line_i;
    end
    if (lb_data_we) begin
      lb_line_state_q[lb_rsp_idx] <= rsp_i.state;
      lb_poison_q[lb_rsp_idx]     <= rsp_i.poison;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // line buffer entries belong to contexts in MOVE
  for (genvar e = 0; e < NUM_LINE_BUF; e++) begin : g_lb_assert
    `TSP_ASSERT(LineInMove_A, (lb_state_q[e] != LB_FREE) |-> ctx_moving_i[lb_ctx_q[e]])
  end

  `TSP_ASSERT(TakeHasEntry_A, take_i |-> lb_free_any)
  `TSP_ASSERT(InstallDataRead_A, install_i |-> (lb_read_q && lb_wait[lb_install_idx]))
  `TSP_ASSERT(LineRspMatches_A, (rsp_valid_i && rsp_is_line) |-> $onehot(lb_rsp_hit))
  `TSP_ASSERT(OneInstallEntry_A, $onehot0(lb_ready))

endmodule
