// ============================================================================
// tsp_rr_arb_props_tb.sv : random run of the round-robin properties
// ============================================================================

module tsp_rr_arb_props_tb;

  localparam int unsigned N = 4;
  localparam int unsigned IDX_W = $clog2(N);
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned NUM_PROPS = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = ~clk;

  // reset falls after time zero so that every flop sees its edge
  initial #1 rst_n = 1'b0;

  logic [    N-1:0] req = '0;
  logic             accept;
  logic             accept_coin;
  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic [    N-1:0] taken_q;

  tsp_rr_arb_props #(
      .N(N)
  ) u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (req),
      .accept_i   (accept),
      .grant_o    (grant),
      .grant_idx_o(grant_idx)
  );

  always @(posedge clk) taken_q <= u_props.taken;

  assign accept = accept_coin && (|grant);

  // requests stay until taken, then may drop or come back
  always @(negedge clk) begin
    cycle++;
    rst_n = !(cycle < 3 || cycle == 9000 || cycle == 17000 + ($urandom % 20));
    for (int i = 0; i < N; i++) begin
      if (!rst_n || taken_q[i]) req[i] = ($urandom % 100) < 30;
      else if (!req[i]) req[i] = ($urandom % 100) < 40;
    end
    if (!rst_n) req = '0;
    accept_coin = ($urandom % 100) < 70;
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  int unsigned hit_count[NUM_PROPS];
  string       prop_name[NUM_PROPS] = '{
      "GrantOneHot",
      "GrantRequested",
      "GrantWhenRequested",
      "GrantIndex",
      "Fair"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if ($countones(req) > 1) hit_count[0]++;
      if ($countones(req) > 1 && accept) hit_count[1]++;
      if (req == '0) hit_count[2]++;
      if (|grant) hit_count[3]++;
      for (int i = 0; i < N; i++) begin
        if (u_props.passed_q[i] == N - 1) hit_count[4]++;
      end
    end
  end

  initial begin
    int passed;
    int failed;
    passed = 0;
    failed = 0;
    wait (cycle == CYCLES);
    for (int p = 0; p < NUM_PROPS; p++) begin
      if (u_props.fail_count[p] == 0 && hit_count[p] != 0) begin
        passed++;
        $display("PASS %s (%0d triggers)", prop_name[p], hit_count[p]);
      end else begin
        failed++;
        $display("FAIL %s (%0d failures, %0d triggers)", prop_name[p], u_props.fail_count[p],
                 hit_count[p]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("arbiter properties failed");
    $finish;
  end

endmodule
