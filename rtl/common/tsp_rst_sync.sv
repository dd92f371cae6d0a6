// ============================================================================
// tsp_rst_sync.sv : reset synchronizer, asynchronous assert
// ============================================================================

`include "tsp_assert.svh"

module tsp_rst_sync (
    input  logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic rst_no
);

  logic meta_q;
  logic sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      meta_q <= 1'b0;
      sync_q <= 1'b0;
    end else begin
      meta_q <= 1'b1;
      sync_q <= meta_q;
    end
  end

  assign rst_no = sync_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Checked without a disable, because the input reset is what they watch. A flop can
  // start as one with the reset already low and no falling edge to clear it, so the
  // held-reset check looks one clock edge later.
  `TSP_ASSERT(HeldInReset_A, !rst_ni |=> !rst_no, clk_i, 1'b1)
  `TSP_ASSERT(TwoCycleRelease_A, $rose(rst_ni) |=> !rst_no, clk_i, 1'b1)

endmodule
