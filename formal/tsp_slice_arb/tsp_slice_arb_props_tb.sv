// ============================================================================
// tsp_slice_arb_props_tb.sv : random run of the set busy properties
// ============================================================================

module tsp_slice_arb_props_tb;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned NUM_PROPS = 2;
  // few sets, so that ops meet on one
  localparam int unsigned NUM_TEST_SETS = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = ~clk;

  // reset falls after time zero so that every flop sees its edge
  initial #1 rst_n = 1'b0;

  logic                                           valid[4];
  tsp_slice_op_t                                  op[4];
  logic          [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_valid;
  tsp_set_t      [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_set;
  logic                                           issue_valid;
  tsp_slice_op_t                                  issue_op;
  logic                                           ready_q[4];

  tsp_slice_arb_props u_props (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cmp_valid_i    (valid[0]),
      .cmp_op_i       (op[0]),
      .rq_valid_i     (valid[1]),
      .rq_op_i        (op[1]),
      .in_valid_i     (valid[2]),
      .in_op_i        (op[2]),
      .mig_valid_i    (valid[3]),
      .mig_op_i       (op[3]),
      .data_wq_valid_i(data_wq_valid),
      .data_wq_set_i  (data_wq_set),
      .issue_valid_o  (issue_valid),
      .issue_op_o     (issue_op)
  );

  always @(posedge clk) begin
    ready_q[0] <= u_props.cmp_ready;
    ready_q[1] <= u_props.rq_ready;
    ready_q[2] <= u_props.in_ready;
    ready_q[3] <= u_props.mig_ready;
  end

  function automatic tsp_slice_op_t random_op(int unsigned source);
    tsp_slice_op_t o;
    o        = '0;
    o.kind   = (source == 0) ? OPK_FILL : (source == 3) ? OPK_MIG : tsp_op_kind_e'($urandom % 3);
    o.dest   = tsp_rsp_dest_e'($urandom % 3);
    o.replay = (source == 1);
    o.txn_id = tsp_txn_id_t'($urandom);
    o.line   = {$urandom, $urandom};
    o.line[SET_W-1:0] = tsp_set_t'($urandom % NUM_TEST_SETS);
    return o;
  endfunction

  always @(negedge clk) begin
    cycle++;
    rst_n = !(cycle < 3 || cycle == 11000 || cycle == 20000 + ($urandom % 30));
    for (int s = 0; s < 4; s++) begin
      if (!rst_n || (valid[s] && ready_q[s])) valid[s] = 1'b0;
      if (rst_n && !valid[s] && ($urandom % 100) < 50) begin
        valid[s] = 1'b1;
        op[s]    = random_op(s);
      end
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < DATA_WQ_DEPTH; e++) begin
        data_wq_valid[b][e] = ($urandom % 100) < 15;
        data_wq_set[b][e]   = tsp_set_t'($urandom % NUM_TEST_SETS);
      end
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  int unsigned hit_count[NUM_PROPS];
  string       prop_name[NUM_PROPS] = '{"NoIssueInFlight", "NoIssueQueued"};

  always @(posedge clk) begin
    if (rst_n && issue_valid) begin
      if (u_props.stage_valid_q != '0) hit_count[0]++;
      if (data_wq_valid != '0) hit_count[1]++;
    end
  end

  initial begin
    int passed;
    int failed;
    passed = 0;
    failed = 0;
    for (int s = 0; s < 4; s++) valid[s] = 1'b0;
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
    if (failed != 0) $error("arbiter set properties failed");
    $finish;
  end

endmodule
