// ============================================================================
// tsp_advisor.sv : ADVISE placement cost scan
// ============================================================================

`include "tsp_assert.svh"

module tsp_advisor
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
  import tsp_ctrl_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // command, sampled when accepted
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  tsp_pa_page_t                     cmd_page_i,
    input  tsp_color_t                       cmd_color_i,
    input  logic                             cmd_core_query_i,
    input  tsp_core_id_t                     cmd_core_i,
    input  logic            [NUM_COLORS-1:0] cmd_mask_i,
    input  tsp_adv_weight_t                  cmd_alpha_a_i,
    input  tsp_adv_weight_t                  cmd_alpha_b_i,

    // tracker lookup, one outstanding
    output logic            trk_req_valid_o,
    input  logic            trk_req_ready_i,
    output tsp_slice_id_t   trk_req_slice_o,
    output tsp_page_t       trk_req_page_o,
    input  logic            trk_rsp_valid_i,
    input  logic            trk_rsp_found_i,
    input  tsp_trk_counts_t trk_rsp_counts_i,

    // snapshot usage, [s][i] is color 16s+i, saturated
    input tsp_usage_row_t [NUM_SLICES-1:0] usage_i,

    // result, held until taken; cost is the full S(c), 0 unless OK
    output logic            res_valid_o,
    input  logic            res_ready_i,
    output tsp_cpl_status_e res_status_o,
    output tsp_color_t      res_color_o,
    output tsp_adv_cost_t   res_cost_o
);

  localparam int unsigned MESH_DIM = 4;
  localparam int unsigned MESH_W = $clog2(MESH_DIM);
  localparam int unsigned LINE_SUM_W = TRK_COUNT_W + MESH_W;
  localparam int unsigned AXIS_DIST_W = ADV_DIST_W - 1;
  localparam int unsigned HALF_W = 8;
  localparam int unsigned HALF_PROD_W = ADV_WEIGHT_W + HALF_W;
  localparam int unsigned QUARTER_W = HALF_W / 2;
  localparam int unsigned QUARTER_PROD_W = ADV_WEIGHT_W + QUARTER_W;
  localparam int unsigned QUARTERS = 4;
  localparam int unsigned SETUP_STEPS = 3;
  localparam int unsigned COST_CHUNKS = 4;
  localparam int unsigned COST_CHUNK_W = (ADV_COST_W + COST_CHUNKS - 1) / COST_CHUNKS;
  localparam int unsigned COST_WIDE_W = COST_CHUNKS * COST_CHUNK_W;

  // A cost adds in four chunks at once, each above the lowest for either
  // carry, so that no carry ripples through more than one chunk.
  function automatic tsp_adv_cost_t cost_add(tsp_adv_cost_t a, tsp_adv_cost_t b);
    logic [ COST_WIDE_W-1:0] wide_a;
    logic [ COST_WIDE_W-1:0] wide_b;
    /* verilator lint_off UNUSEDSIGNAL */  // the top chunk is wider than the cost
    logic [ COST_WIDE_W-1:0] sum;
    /* verilator lint_on UNUSEDSIGNAL */
    logic [COST_CHUNK_W:0]   carry0;
    logic [COST_CHUNK_W:0]   carry1;
    logic                    carry;
    wide_a = COST_WIDE_W'(a);
    wide_b = COST_WIDE_W'(b);
    carry  = 1'b0;
    for (int unsigned c = 0; c < COST_CHUNKS; c++) begin
      carry0 = {1'b0, wide_a[c*COST_CHUNK_W+:COST_CHUNK_W]} +
          {1'b0, wide_b[c*COST_CHUNK_W+:COST_CHUNK_W]};
      carry1 = {1'b0, wide_a[c*COST_CHUNK_W+:COST_CHUNK_W]} +
          {1'b0, wide_b[c*COST_CHUNK_W+:COST_CHUNK_W]} + 1'b1;
      sum[c*COST_CHUNK_W+:COST_CHUNK_W] = carry ? carry1[COST_CHUNK_W-1:0] :
          carry0[COST_CHUNK_W-1:0];
      carry = carry ? carry1[COST_CHUNK_W] : carry0[COST_CHUNK_W];
    end
    return sum[ADV_COST_W-1:0];
  endfunction

  typedef logic [LINE_SUM_W-1:0] line_sum_t;
  typedef logic [AXIS_DIST_W-1:0] axis_dist_t;
  typedef logic [LOCAL_COLOR_W-1:0] local_color_t;
  typedef logic [COLORS_PER_SLICE-1:0] slice_mask_t;
  typedef logic [QUARTERS-1:0][QUARTER_PROD_W-1:0] quarter_prods_t;

  // the four 16 x 4 products of a weight and a 16-bit factor
  function automatic quarter_prods_t quarter_prods(tsp_adv_weight_t weight,
                                                   logic [QUARTERS*QUARTER_W-1:0] factor);
    quarter_prods_t prods;
    for (int unsigned q = 0; q < QUARTERS; q++) begin
      prods[q] = QUARTER_PROD_W'(weight) * QUARTER_PROD_W'(factor[q*QUARTER_W+:QUARTER_W]);
    end
    return prods;
  endfunction

  // a 16 x 8 product from two adjacent quarters
  function automatic logic [HALF_PROD_W-1:0] half_prod(logic [QUARTER_PROD_W-1:0] low,
                                                       logic [QUARTER_PROD_W-1:0] high);
    return HALF_PROD_W'(low) + (HALF_PROD_W'(high) << QUARTER_W);
  endfunction

  typedef enum logic [2:0] {
    ADV_IDLE   = 3'd0,
    ADV_LOOKUP = 3'd1,
    ADV_WAIT   = 3'd2,
    ADV_SETUP  = 3'd3,
    ADV_SCAN   = 3'd4,
    ADV_DRAIN  = 3'd5,
    ADV_DONE   = 3'd6
  } adv_state_e;

  // ==========================================================================
  // Command registers
  // ==========================================================================

  adv_state_e                       state_q;
  logic            [NUM_COLORS-1:0] mask_q;
  tsp_adv_weight_t                  alpha_a_q;
  tsp_adv_weight_t                  alpha_b_q;
  tsp_slice_id_t                    home_q;
  tsp_page_t                        page_q;
  tsp_trk_counts_t                  counts_q;
  logic            [   SLICE_W-1:0] step_q;
  tsp_cpl_status_e                  status_q;
  logic                             accept;
  logic                             pipe_busy;
  logic                             best_valid_q;
  tsp_color_t                       best_color_q;
  tsp_adv_cost_t                    best_cost_q;

  assign cmd_ready_o = (state_q == ADV_IDLE);
  assign accept      = cmd_valid_i && cmd_ready_o;

  // A core query counts one access from the core and never reads the tracker.
  function automatic tsp_trk_counts_t core_counts(tsp_core_id_t core);
    tsp_trk_counts_t counts;
    counts       = '0;
    counts[core] = tsp_trk_count_t'(1);
    return counts;
  endfunction

  // Counts, step and status each take one enable and a chain of two-way
  // selects, not arms of the state case, so that synthesis builds no unknown
  // default for them.
  logic            rsp_take;
  logic            counts_load;
  tsp_trk_counts_t counts_next;
  logic            step_load;
  logic            step_clear;
  logic            status_load;
  tsp_cpl_status_e status_next;

  assign rsp_take    = (state_q == ADV_WAIT) && trk_rsp_valid_i;
  assign counts_load = accept || rsp_take;
  assign counts_next = (state_q == ADV_WAIT) ? trk_rsp_counts_i : core_counts(cmd_core_i);
  assign step_load   = accept || (state_q == ADV_SETUP) || (state_q == ADV_SCAN);
  assign step_clear  = (state_q == ADV_IDLE) ||
      ((state_q == ADV_SETUP) && (step_q == SLICE_W'(SETUP_STEPS - 1)));
  assign status_load = accept || (rsp_take && !trk_rsp_found_i);
  assign status_next = (state_q == ADV_WAIT) ? CPL_NO_ENTRY :
                       (cmd_mask_i == '0) ? CPL_NO_CANDIDATE : CPL_OK;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counts_q <= '0;
      step_q   <= '0;
      status_q <= CPL_OK;
    end else begin
      if (counts_load) begin
        counts_q <= counts_next;
      end
      if (step_load) begin
        step_q <= step_clear ? '0 : step_q + 1'b1;
      end
      if (status_load) begin
        status_q <= status_next;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q   <= ADV_IDLE;
      mask_q    <= '0;
      alpha_a_q <= '0;
      alpha_b_q <= '0;
      home_q    <= '0;
      page_q    <= '0;
    end else begin
      unique case (state_q)
        ADV_IDLE: begin
          if (accept) begin
            mask_q    <= cmd_mask_i;
            alpha_a_q <= cmd_alpha_a_i;
            alpha_b_q <= cmd_alpha_b_i;
            home_q    <= cmd_color_i[LOCAL_COLOR_W+:SLICE_W];
            page_q    <= {cmd_page_i[0+:COLOR_W], cmd_page_i[PA_PAGE_W-1:COLOR_W], cmd_color_i};
            if (cmd_mask_i == '0) begin
              state_q <= ADV_DONE;
            end else if (cmd_core_query_i) begin
              state_q <= ADV_SETUP;
            end else begin
              state_q <= ADV_LOOKUP;
            end
          end
        end
        ADV_LOOKUP: begin
          if (trk_req_ready_i) begin
            state_q <= ADV_WAIT;
          end
        end
        ADV_WAIT: begin
          if (trk_rsp_valid_i) begin
            state_q <= trk_rsp_found_i ? ADV_SETUP : ADV_DONE;
          end
        end
        ADV_SETUP: begin
          if (step_q == SLICE_W'(SETUP_STEPS - 1)) begin
            state_q <= ADV_SCAN;
          end
        end
        ADV_SCAN: begin
          if (step_q == SLICE_W'(NUM_SLICES - 1)) begin
            state_q <= ADV_DRAIN;
          end
        end
        ADV_DRAIN: begin
          if (!pipe_busy) begin
            state_q <= ADV_DONE;
          end
        end
        ADV_DONE: begin
          if (res_ready_i) begin
            state_q <= ADV_IDLE;
          end
        end
        default: state_q <= ADV_IDLE;
      endcase
    end
  end

  assign trk_req_valid_o = (state_q == ADV_LOOKUP);
  assign trk_req_slice_o = home_q;
  assign trk_req_page_o  = page_q;

  // ==========================================================================
  // Distance per slice
  // ==========================================================================

  // The hop distance splits into a column and a row part, so D(s) is the sum
  // of one column term and one row term built from the count sums of each
  // mesh column and row.
  line_sum_t [MESH_DIM-1:0] col_sum_q;
  line_sum_t [MESH_DIM-1:0] row_sum_q;
  axis_dist_t [MESH_DIM-1:0] col_dist_q;
  axis_dist_t [MESH_DIM-1:0] row_dist_q;
  tsp_adv_dist_t [NUM_SLICES-1:0] dist_q;

  function automatic axis_dist_t axis_dist(line_sum_t [MESH_DIM-1:0] sums, int unsigned pos);
    axis_dist_t sum;
    sum = '0;
    for (int unsigned lane = 0; lane < MESH_DIM; lane++) begin
      sum = sum + AXIS_DIST_W'(sums[lane]) * AXIS_DIST_W'((lane > pos) ? lane - pos : pos - lane);
    end
    return sum;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      col_sum_q  <= '0;
      row_sum_q  <= '0;
      col_dist_q <= '0;
      row_dist_q <= '0;
      dist_q     <= '0;
    end else if (state_q == ADV_SETUP) begin
      for (int unsigned x = 0; x < MESH_DIM; x++) begin
        col_sum_q[x] <= line_sum_t'(counts_q[x]) + line_sum_t'(counts_q[x+MESH_DIM]) +
            line_sum_t'(counts_q[x+2*MESH_DIM]) + line_sum_t'(counts_q[x+3*MESH_DIM]);
        row_sum_q[x] <= line_sum_t'(counts_q[MESH_DIM*x]) + line_sum_t'(counts_q[MESH_DIM*x+1]) +
            line_sum_t'(counts_q[MESH_DIM*x+2]) + line_sum_t'(counts_q[MESH_DIM*x+3]);
        col_dist_q[x] <= axis_dist(col_sum_q, x);
        row_dist_q[x] <= axis_dist(row_sum_q, x);
      end
      for (int unsigned s = 0; s < NUM_SLICES; s++) begin
        dist_q[s] <= tsp_adv_dist_t'(col_dist_q[s%MESH_DIM]) +
            tsp_adv_dist_t'(row_dist_q[s/MESH_DIM]);
      end
    end
  end

  // ==========================================================================
  // Color scan
  // ==========================================================================

  // One slice enters per cycle: select, quarter products, halves, terms, add,
  // least of the slice's 16 colors, then the running best. Slices enter in ascending order, so a
  // later slice replaces the best only with a strictly smaller cost.
  logic                                                   sel_valid_q;
  tsp_slice_id_t                                          sel_slice_q;
  slice_mask_t                                            sel_mask_q;
  tsp_adv_dist_t                                          sel_dist_q;
  tsp_usage_row_t                                         sel_usage_q;
  logic                                                   quarter_valid_q;
  tsp_slice_id_t                                          quarter_slice_q;
  slice_mask_t                                            quarter_mask_q;
  quarter_prods_t                                         quarter_a_q;
  quarter_prods_t [COLORS_PER_SLICE-1:0]                  quarter_b_q;
  logic                                                   mul_valid_q;
  tsp_slice_id_t                                          mul_slice_q;
  slice_mask_t                                            mul_mask_q;
  logic           [     HALF_PROD_W-1:0]                  prod_a_low_q;
  logic           [     HALF_PROD_W-1:0]                  prod_a_high_q;
  logic           [COLORS_PER_SLICE-1:0][HALF_PROD_W-1:0] prod_b_low_q;
  logic           [COLORS_PER_SLICE-1:0][HALF_PROD_W-1:0] prod_b_high_q;
  logic                                                   part_valid_q;
  tsp_slice_id_t                                          part_slice_q;
  slice_mask_t                                            part_mask_q;
  tsp_adv_cost_t                                          part_a_q;
  tsp_adv_cost_t  [COLORS_PER_SLICE-1:0]                  part_b_q;
  logic                                                   sum_valid_q;
  tsp_slice_id_t                                          sum_slice_q;
  slice_mask_t                                            sum_mask_q;
  tsp_adv_cost_t  [COLORS_PER_SLICE-1:0]                  cost_q;
  logic                                                   min_valid_q;
  logic                                                   min_any_q;
  tsp_color_t                                             min_color_q;
  tsp_adv_cost_t                                          min_cost_q;
  slice_mask_t                                            win;
  local_color_t                                           win_color;
  tsp_adv_cost_t                                          win_cost;

  always_comb begin
    for (int unsigned i = 0; i < COLORS_PER_SLICE; i++) begin
      win[i] = sum_mask_q[i];
      for (int unsigned j = 0; j < COLORS_PER_SLICE; j++) begin
        if (j < i) begin
          win[i] = win[i] && (!sum_mask_q[j] || (cost_q[i] < cost_q[j]));
        end else if (j > i) begin
          win[i] = win[i] && (!sum_mask_q[j] || (cost_q[i] <= cost_q[j]));
        end
      end
    end
  end

  always_comb begin
    win_color = '0;
    win_cost  = '0;
    for (int unsigned i = 0; i < COLORS_PER_SLICE; i++) begin
      win_color = win_color | (win[i] ? local_color_t'(i) : '0);
      win_cost  = win_cost | (win[i] ? cost_q[i] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_valid_q     <= 1'b0;
      sel_slice_q     <= '0;
      sel_mask_q      <= '0;
      sel_dist_q      <= '0;
      sel_usage_q     <= '0;
      quarter_valid_q <= 1'b0;
      quarter_slice_q <= '0;
      quarter_mask_q  <= '0;
      quarter_a_q     <= '0;
      quarter_b_q     <= '0;
      mul_valid_q     <= 1'b0;
      mul_slice_q     <= '0;
      mul_mask_q      <= '0;
      prod_a_low_q    <= '0;
      prod_a_high_q   <= '0;
      prod_b_low_q    <= '0;
      prod_b_high_q   <= '0;
      part_valid_q    <= 1'b0;
      part_slice_q    <= '0;
      part_mask_q     <= '0;
      part_a_q        <= '0;
      part_b_q        <= '0;
      sum_valid_q     <= 1'b0;
      sum_slice_q     <= '0;
      sum_mask_q      <= '0;
      cost_q          <= '0;
      min_valid_q     <= 1'b0;
      min_any_q       <= 1'b0;
      min_color_q     <= '0;
      min_cost_q      <= '0;
      best_valid_q    <= 1'b0;
      best_color_q    <= '0;
      best_cost_q     <= '0;
    end else begin
      // select
      sel_valid_q     <= (state_q == ADV_SCAN);
      sel_slice_q     <= step_q;
      sel_mask_q      <= mask_q[step_q*COLORS_PER_SLICE+:COLORS_PER_SLICE];
      sel_dist_q      <= dist_q[step_q];
      sel_usage_q     <= usage_i[step_q];

      // Each product is formed from four 16 x 4 quarters, added in pairs to
      // 16 x 8 halves in the next stage, because a 16 x 8 multiply in one
      // stage misses the clock at the slow corner. The halves of each
      // term are summed in the stage after, and the two terms in the next,
      // because a sum of all four halves in one stage misses the clock.
      quarter_valid_q <= sel_valid_q;
      quarter_slice_q <= sel_slice_q;
      quarter_mask_q  <= sel_mask_q;
      quarter_a_q     <= quarter_prods(alpha_a_q, (QUARTERS * QUARTER_W)'(sel_dist_q));
      for (int unsigned i = 0; i < COLORS_PER_SLICE; i++) begin
        quarter_b_q[i] <= quarter_prods(alpha_b_q, sel_usage_q[i]);
      end

      // halves
      mul_valid_q   <= quarter_valid_q;
      mul_slice_q   <= quarter_slice_q;
      mul_mask_q    <= quarter_mask_q;
      prod_a_low_q  <= half_prod(quarter_a_q[0], quarter_a_q[1]);
      prod_a_high_q <= half_prod(quarter_a_q[2], quarter_a_q[3]);
      for (int unsigned i = 0; i < COLORS_PER_SLICE; i++) begin
        prod_b_low_q[i]  <= half_prod(quarter_b_q[i][0], quarter_b_q[i][1]);
        prod_b_high_q[i] <= half_prod(quarter_b_q[i][2], quarter_b_q[i][3]);
      end

      // products
      part_valid_q <= mul_valid_q;
      part_slice_q <= mul_slice_q;
      part_mask_q  <= mul_mask_q;
      part_a_q     <= ADV_COST_W'(prod_a_low_q) + (ADV_COST_W'(prod_a_high_q) << HALF_W);
      for (int unsigned i = 0; i < COLORS_PER_SLICE; i++) begin
        part_b_q[i] <= ADV_COST_W'(prod_b_low_q[i]) + (ADV_COST_W'(prod_b_high_q[i]) << HALF_W);
      end

      // costs
      sum_valid_q <= part_valid_q;
      sum_slice_q <= part_slice_q;
      sum_mask_q  <= part_mask_q;
      for (int unsigned i = 0; i < COLORS_PER_SLICE; i++) begin
        cost_q[i] <= cost_add(part_a_q, part_b_q[i]);
      end

      // least of the slice
      min_valid_q <= sum_valid_q;
      min_any_q   <= |sum_mask_q;
      min_color_q <= {sum_slice_q, win_color};
      min_cost_q  <= win_cost;

      // running best
      if (accept) begin
        best_valid_q <= 1'b0;
        best_color_q <= '0;
        best_cost_q  <= '0;
      end else if (min_valid_q && min_any_q && (!best_valid_q || (min_cost_q < best_cost_q))) begin
        best_valid_q <= 1'b1;
        best_color_q <= min_color_q;
        best_cost_q  <= min_cost_q;
      end
    end
  end

  assign pipe_busy = sel_valid_q || quarter_valid_q || mul_valid_q || part_valid_q || sum_valid_q || min_valid_q;

  // ==========================================================================
  // Result
  // ==========================================================================

  assign res_valid_o = (state_q == ADV_DONE);
  assign res_status_o = status_q;
  assign res_color_o = (status_q == CPL_OK) ? best_color_q : '0;
  assign res_cost_o = (status_q == CPL_OK) ? best_cost_q : '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_HANDSHAKE(TrkReqHandshake_A, trk_req_valid_o, trk_req_ready_i, {trk_req_slice_o,
                                                                              trk_req_page_o})
  `TSP_ASSERT_HANDSHAKE(ResHandshake_A, res_valid_o, res_ready_i, {res_status_o, res_color_o,
                                                                   res_cost_o})
  `TSP_ASSERT(TrkRspExpected_A, trk_rsp_valid_i |-> (state_q == ADV_WAIT))
  `TSP_ASSERT(TrkRspKnown_A, trk_rsp_valid_i |-> !$isunknown({trk_rsp_found_i, trk_rsp_counts_i}))
  `TSP_ASSERT(CmdKnown_A, cmd_valid_i |-> !$isunknown({cmd_page_i, cmd_color_i, cmd_core_query_i,
                                                       cmd_core_i, cmd_mask_i, cmd_alpha_a_i,
                                                       cmd_alpha_b_i}))
  `TSP_ASSERT(OkHasCandidate_A,
              (res_valid_o && (status_q == CPL_OK)) |-> (best_valid_q && mask_q[best_color_q]))
  `TSP_ASSERT(DoneWithEmptyPipe_A, res_valid_o |-> !pipe_busy)
  `TSP_ASSERT_ONEHOT0(OneWinner_A, win)
  `TSP_ASSERT(WinnerWhenCandidate_A, (|sum_mask_q) |-> (|win))
  `TSP_ASSERT_KNOWN(StateKnown_A, state_q)
  `TSP_ASSERT_KNOWN(HandshakeKnown_A, {cmd_valid_i, trk_req_ready_i, trk_rsp_valid_i, res_ready_i})

endmodule
