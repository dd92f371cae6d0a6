// ============================================================================
// tsp_rr_arb.sv : round-robin arbiter
// ============================================================================

`include "tsp_assert.svh"

module tsp_rr_arb #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic [    N-1:0] req_i,
    // the granted requester was taken this cycle
    input  logic             accept_i,
    output logic [    N-1:0] grant_o,
    output logic [IDX_W-1:0] grant_idx_o
);

  // ==========================================================================
  // Priority mask
  // ==========================================================================

  // mask_q marks the requesters after the last accepted one.
  logic [N-1:0] mask_q;
  logic [N-1:0] mask_d;
  logic [N-1:0] masked_req;
  logic [N-1:0] pick_req;
  logic [N-1:0] grant;
  logic [N-1:0] lower_granted;

  assign masked_req = req_i & mask_q;
  assign pick_req   = (|masked_req) ? masked_req : req_i;

  // lowest set bit of pick_req
  always_comb begin
    grant = '0;
    for (int i = N - 1; i >= 0; i--) begin
      if (pick_req[i]) begin
        grant = '0;
        grant[i] = 1'b1;
      end
    end
  end

  always_comb begin
    grant_idx_o = '0;
    for (int i = 0; i < N; i++) begin
      if (grant[i]) begin
        grant_idx_o = IDX_W'(i);
      end
    end
  end

  // every position above the grant
  always_comb begin
    lower_granted = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < i; j++) begin
        lower_granted[i] = lower_granted[i] | grant[j];
      end
    end
  end

  assign mask_d  = lower_granted;
  assign grant_o = grant;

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
