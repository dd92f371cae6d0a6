// ============================================================================
// tsp_rr_arb_props.sv : round-robin grant and fairness properties
// ============================================================================

module tsp_rr_arb_props #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             accept_i,
    // seen by the testbench
    output logic [    N-1:0] grant_o,
    output logic [IDX_W-1:0] grant_idx_o
);

  localparam int unsigned WAIT_W = $clog2(N + 1) + 1;

  tsp_rr_arb #(
      .N(N)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_i),
      .accept_i   (accept_i),
      .grant_o    (grant_o),
      .grant_idx_o(grant_idx_o)
  );

  // ==========================================================================
  // Waiting requesters
  // ==========================================================================

  // passed_q[i] counts the grants taken by others while requester i waits
  logic                          take;
  logic [N-1:0]                  waiting_q;
  logic [N-1:0][     WAIT_W-1:0] passed_q;
  logic [N-1:0]                  taken;

  assign take  = accept_i && (|grant_o);
  assign taken = take ? grant_o : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      waiting_q <= '0;
      passed_q  <= '0;
    end else begin
      for (int i = 0; i < N; i++) begin
        if (!req_i[i] || taken[i]) begin
          waiting_q[i] <= 1'b0;
          passed_q[i]  <= '0;
        end else begin
          waiting_q[i] <= 1'b1;
          if (take && passed_q[i] != '1) begin
            passed_q[i] <= passed_q[i] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Reset and requester rules
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  AsmResetFirst: assume property (@(posedge clk_i) started_q || !rst_ni);
  // a requester keeps its request until it is taken
  AsmHold: assume property (@(posedge clk_i) !rst_ni || ((waiting_q & ~req_i) == '0));
  AsmAcceptWithGrant: assume property (@(posedge clk_i) !rst_ni || !accept_i || (grant_o != '0));

  // ==========================================================================
  // Properties, one-expression form for the proofs
  // ==========================================================================

  GrantOneHot: assert property (@(posedge clk_i) !rst_ni || (grant_o & (grant_o - 1'b1)) == '0);
  GrantRequested: assert property (@(posedge clk_i) !rst_ni || (grant_o & ~req_i) == '0);
  GrantWhenRequested: assert property (@(posedge clk_i) !rst_ni || (req_i == '0) || (grant_o != '0));
  GrantIndex:
  assert property (@(posedge clk_i) !rst_ni || grant_o == '0 || grant_o[grant_idx_o]);

  // a waiting requester is passed by at most N - 1 others
  for (genvar i = 0; i < N; i++) begin : g_fair
    Fair: assert property (@(posedge clk_i) !rst_ni || passed_q[i] < WAIT_W'(N));
  end

  // ==========================================================================
  // Properties, concurrent form for simulation
  // ==========================================================================

`ifndef FORMAL
  int unsigned fail_count[5];

  GrantOneHot_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|req_i) |-> $onehot(grant_o))
  else fail_count[0]++;
  GrantRequested_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|grant_o) |-> (grant_o & ~req_i) == '0)
  else fail_count[1]++;
  GrantWhenRequested_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (req_i == '0) |-> grant_o == '0)
  else fail_count[2]++;
  GrantIndex_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|grant_o) |-> grant_o[grant_idx_o])
  else fail_count[3]++;

  for (genvar i = 0; i < N; i++) begin : g_fair_sva
    Fair_A:
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (req_i[i] && !taken[i] && take) |-> passed_q[i] < WAIT_W'(N - 1))
    else fail_count[4]++;
  end
`endif

endmodule
