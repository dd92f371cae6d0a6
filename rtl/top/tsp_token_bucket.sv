// ============================================================================
// tsp_token_bucket.sv : migration line move pacing
// ============================================================================

`include "tsp_assert.svh"

module tsp_token_bucket #(
    parameter  int unsigned RATE_W  = 9,
    parameter  int unsigned DEPTH_W = 7,
    parameter  int unsigned FRAC_W  = 8,
    localparam int unsigned LEVEL_W = DEPTH_W + FRAC_W + 1
) (
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [ RATE_W-1:0] rate_i,
    input  logic [DEPTH_W-1:0] depth_i,
    output logic               token_o,
    input  logic               take_i
);

  localparam logic [LEVEL_W-1:0] ONE_MOVE = LEVEL_W'(1) << FRAC_W;

  // ==========================================================================
  // Settings
  // ==========================================================================

  // Rate and depth are registered here, so that the register block's wires do
  // not lead into the level update. They reset to the registers' reset
  // values, which keeps the bucket full after reset.
  logic [ RATE_W-1:0] rate_q;
  logic [DEPTH_W-1:0] depth_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rate_q  <= RATE_W'(tsp_ctrl_pkg::TOKEN_RATE_RESET);
      depth_q <= DEPTH_W'(tsp_ctrl_pkg::TOKEN_DEPTH_RESET);
    end else begin
      rate_q  <= rate_i;
      depth_q <= depth_i;
    end
  end

  // ==========================================================================
  // Level
  // ==========================================================================

  // The level resets to all ones and is clipped to the depth before use, so
  // the bucket is full after reset whatever depth the register holds.
  logic [LEVEL_W-1:0] level_q;
  logic [LEVEL_W-1:0] level_cap;
  logic [LEVEL_W-1:0] level_now;
  logic [  LEVEL_W:0] level_sum;
  logic [LEVEL_W-1:0] level_d;

  assign level_cap = LEVEL_W'(depth_q) << FRAC_W;
  assign level_now = (level_q > level_cap) ? level_cap : level_q;
  assign token_o   = (rate_q != '0) && (depth_q != '0) && (level_now >= ONE_MOVE);

  always_comb begin
    level_sum = (LEVEL_W + 1)'(level_now) + (LEVEL_W + 1)'(rate_q);
    if (take_i) begin
      level_sum = level_sum - (LEVEL_W + 1)'(ONE_MOVE);
    end
    level_d = (level_sum > (LEVEL_W + 1)'(level_cap)) ? level_cap : level_sum[LEVEL_W-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      level_q <= '1;
    end else begin
      level_q <= level_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(TakeWithToken_A, take_i |-> token_o)
  `TSP_ASSERT_KNOWN(TakeKnown_A, take_i)

endmodule
