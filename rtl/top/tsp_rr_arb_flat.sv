// ============================================================================
// tsp_rr_arb_flat.sv : round-robin arbiter with a flat grant
// ============================================================================

`include "tsp_assert.svh"

module tsp_rr_arb_flat #(
    parameter int unsigned N = 4
) (
    input  logic         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [N-1:0] req_i,
    // the granted requester was taken this cycle
    input  logic         accept_i,
    output logic [N-1:0] grant_o
);

  // ==========================================================================
  // Priority order
  // ==========================================================================

  // mask_q marks the requesters after the last accepted one, as in tsp_rr_arb.
  // Marked requesters go first, and within each group the lowest index. The
  // order is decoded from the register alone, so a request reaches every
  // grant through one AND-OR level and never through a chain of requesters.
  logic [N-1:0]        mask_q;
  logic [N-1:0]        mask_d;
  logic [N-1:0][N-1:0] ahead;
  logic [N-1:0]        blocked;
  logic [N-1:0]        grant;

  always_comb begin
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        ahead[i][j] = (mask_q[j] && !mask_q[i]) || ((mask_q[j] == mask_q[i]) && (j < i));
      end
    end
  end

  for (genvar i = 0; i < N; i++) begin : g_grant
    assign blocked[i] = |(req_i & ahead[i]);
    assign grant[i]   = req_i[i] && !blocked[i];
  end

  assign grant_o = grant;

  // ==========================================================================
  // Priority mask
  // ==========================================================================

  // every position above the grant
  always_comb begin
    mask_d = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < i; j++) begin
        mask_d[i] = mask_d[i] | grant[j];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (accept_i && (|req_i)) begin
      mask_q <= mask_d;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_ONEHOT0(GrantOnehot_A, grant_o)
  `TSP_ASSERT(GrantRequested_A, (grant_o & ~req_i) == '0)
  `TSP_ASSERT(GrantWhenRequested_A, (|req_i) |-> (|grant_o))
  `TSP_ASSERT(AcceptWithGrant_A, accept_i |-> (|grant_o))
  `TSP_ASSERT_KNOWN(ReqKnown_A, req_i)

endmodule
