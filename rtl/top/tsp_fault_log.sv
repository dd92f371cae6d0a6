// ============================================================================
// tsp_fault_log.sv : fault record intake, log FIFO and error counters
// ============================================================================

`include "tsp_assert.svh"

module tsp_fault_log
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
  import tsp_ctrl_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = NUM_SLICES + 2,
    localparam int unsigned SRC_W       = $clog2(NUM_SOURCES)
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // records
    input  logic            [NUM_SOURCES-1:0] src_valid_i,
    output logic            [NUM_SOURCES-1:0] src_ready_o,
    input  tsp_fault_t      [NUM_SOURCES-1:0] src_i,
    input  tsp_fault_lost_t [ NUM_SLICES-1:0] lost_i,

    // log head
    output logic                         head_valid_o,
    output tsp_fault_t                   head_o,
    output logic       [FAULT_CNT_W-1:0] count_o,
    input  logic                         pop_i,

    // counters and interrupt causes
    output tsp_reg_data_t ce_count_o,
    output tsp_reg_data_t ue_count_o,
    output tsp_reg_data_t viol_count_o,
    output tsp_reg_data_t lost_count_o,
    output tsp_irq_t      irq_set_o
);

  localparam int unsigned LOST_W = $clog2(NUM_SLICES * ((1 << FAULT_LOST_W) - 1) + 2);
  localparam logic [FAULT_CNT_W-1:0] FULL_COUNT = FAULT_CNT_W'(FAULT_LOG_DEPTH);
  localparam logic [FAULT_CNT_W-1:0] HALF_COUNT = FAULT_CNT_W'(FAULT_LOG_DEPTH / 2);

  function automatic tsp_reg_data_t sat_add(tsp_reg_data_t count, logic [LOST_W-1:0] step);
    logic [APB_DATA_W:0] sum;
    sum = {1'b0, count} + (APB_DATA_W + 1)'(step);
    return sum[APB_DATA_W] ? '1 : sum[APB_DATA_W-1:0];
  endfunction

  // ==========================================================================
  // Intake
  // ==========================================================================

  logic       [NUM_SOURCES-1:0] grant;
  logic       [NUM_SOURCES-1:0] select;
  logic       [      SRC_W-1:0] select_idx;
  logic                         rec_valid_q;
  tsp_fault_t                   rec_q;
  logic                         rec_ce_q;
  logic       [     LOST_W-1:0] lost_pulses_q;

  tsp_rr_arb_flat #(
      .N(NUM_SOURCES)
  ) u_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (src_valid_i),
      .accept_i(|src_valid_i),
      .grant_o (grant)
  );

  // A second arbiter of the same order selects the record, so the ready
  // outputs do not drive the wide select.
  tsp_rr_arb #(
      .N(NUM_SOURCES)
  ) u_select_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_valid_i),
      .accept_i   (|src_valid_i),
      .grant_o    (select),
      .grant_idx_o(select_idx)
  );

  `TSP_ASSERT(GrantInRange_A, |src_valid_i |-> select_idx < SRC_W'(NUM_SOURCES))
  `TSP_ASSERT(SelectMatches_A, select == grant)

  // every record is taken, logged or counted as lost
  logic [LOST_W-1:0] lost_sum;

  always_comb begin
    lost_sum = '0;
    for (int i = 0; i < NUM_SLICES; i++) begin
      lost_sum = lost_sum + LOST_W'(lost_i[i]);
    end
  end

  assign src_ready_o = grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rec_valid_q   <= 1'b0;
      lost_pulses_q <= '0;
    end else begin
      rec_valid_q   <= |src_valid_i;
      lost_pulses_q <= lost_sum;
    end
  end

  // AND-OR select on the one-hot grant, so no index can reach past the last source
  always_ff @(posedge clk_i) begin
    if (|src_valid_i) begin
      rec_q    <= '0;
      rec_ce_q <= 1'b0;
      for (int i = 0; i < NUM_SOURCES; i++) begin
        if (select[i]) begin
          rec_q    <= src_i[i];
          rec_ce_q <= fault_is_correctable(src_i[i].kind);
        end
      end
    end
  end

  // ==========================================================================
  // Log admission
  // ==========================================================================

  logic correctable;
  logic admit;
  logic drop;
  logic push_ready;

  // A correctable record stops at half full, so a stuck bit cannot hide a later
  // uncorrectable error. A pop in the same cycle does not make room.
  assign correctable = rec_ce_q;
  assign admit = rec_valid_q && (count_o < FULL_COUNT) && !(correctable && (count_o >= HALF_COUNT));
  assign drop = rec_valid_q && !admit;

  tsp_fifo #(
      .T    (tsp_fault_t),
      .DEPTH(FAULT_LOG_DEPTH)
  ) u_log (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (admit),
      .in_ready_o (push_ready),
      .in_data_i  (rec_q),
      .out_valid_o(head_valid_o),
      .out_ready_i(pop_i),
      .out_data_o (head_o),
      .count_o    (count_o)
  );

  // ==========================================================================
  // Counters
  // ==========================================================================

  tsp_reg_data_t ce_count_q;
  tsp_reg_data_t ue_count_q;
  tsp_reg_data_t viol_count_q;
  tsp_reg_data_t lost_count_q;
  tsp_reg_data_t lost_keep_sum;
  tsp_reg_data_t lost_drop_sum;
  logic          is_ce;
  logic          is_ue;
  logic          is_viol;
  logic          is_mem;

  assign is_ce = rec_valid_q && correctable;
  assign is_ue = rec_valid_q && (rec_q.kind inside {FAULT_TAG_UE, FAULT_DATA_UE, FAULT_TT_UE});
  assign is_viol = rec_valid_q && (rec_q.kind == FAULT_PART_VIOL);
  assign is_mem = rec_valid_q && (rec_q.kind inside {FAULT_MEM_RD_ERR, FAULT_MEM_WR_ERR});

  // Both lost sums are taken from registers, and the late drop only selects.
  assign lost_keep_sum = sat_add(lost_count_q, lost_pulses_q);
  assign lost_drop_sum = sat_add(lost_count_q, lost_pulses_q + 1'b1);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ce_count_q   <= '0;
      ue_count_q   <= '0;
      viol_count_q <= '0;
      lost_count_q <= '0;
    end else begin
      if (is_ce) begin
        ce_count_q <= sat_add(ce_count_q, LOST_W'(1));
      end
      if (is_ue) begin
        ue_count_q <= sat_add(ue_count_q, LOST_W'(1));
      end
      if (is_viol) begin
        viol_count_q <= sat_add(viol_count_q, LOST_W'(1));
      end
      lost_count_q <= drop ? lost_drop_sum : lost_keep_sum;
    end
  end

  assign ce_count_o   = ce_count_q;
  assign ue_count_o   = ue_count_q;
  assign viol_count_o = viol_count_q;
  assign lost_count_o = lost_count_q;

  always_comb begin
    irq_set_o         = '0;
    irq_set_o.ue      = rec_valid_q && (rec_q.kind == FAULT_DATA_UE);
    irq_set_o.fatal   = rec_valid_q && fault_is_fatal(rec_q.kind);
    irq_set_o.viol    = is_viol;
    irq_set_o.mem_err = is_mem;
    irq_set_o.lost    = drop || (lost_pulses_q != '0);
    irq_set_o.ce      = is_ce;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(AdmitHasRoom_A, admit |-> push_ready)
  `TSP_ASSERT(RecCeMatches_A, rec_valid_q |-> (rec_ce_q == fault_is_correctable(rec_q.kind)))
  `TSP_ASSERT(CountInRange_A, count_o <= FULL_COUNT)
  `TSP_ASSERT(CeBelowHalf_A, (admit && correctable) |-> (count_o < HALF_COUNT))
  `TSP_ASSERT(PopNonEmpty_A, pop_i |-> head_valid_o)
  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_src_assert
    `TSP_ASSERT_HANDSHAKE(SrcHandshake_A, src_valid_i[i], src_ready_o[i], src_i[i])
  end
  `TSP_ASSERT_KNOWN(SrcValidKnown_A, src_valid_i)
  `TSP_ASSERT_KNOWN(LostKnown_A, lost_i)

endmodule
