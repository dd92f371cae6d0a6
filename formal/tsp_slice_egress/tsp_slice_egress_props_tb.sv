// ============================================================================
// tsp_slice_egress_props_tb.sv : random run of the egress properties
// ============================================================================

module tsp_slice_egress_props_tb;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_arb_pkg::*;

  localparam int unsigned DEPTH = EGRESS_DEPTH;
  localparam int unsigned PIPE_STAGES = NUM_STAGES;
  localparam int unsigned RSP_RESERVE = EGRESS_RSP_RESERVE;
  localparam int unsigned WAIT_BOUND = 2 * RSP_RESERVE + 4;
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned NUM_PROPS = 8;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = ~clk;

  // reset falls after time zero so that every flop sees its edge
  initial #1 rst_n = 1'b0;

  // ==========================================================================
  // Wrapper
  // ==========================================================================

  logic           issue;
  logic           respond;
  tsp_slice_rsp_t rsp;
  logic           snp_valid = 1'b0;
  tsp_dn_msg_t    snp;
  logic           tt_valid = 1'b0;
  tsp_tt_answer_t tt;
  logic           ing_valid = 1'b0;
  tsp_slice_rsp_t ing;
  logic           dn_ready;
  logic           track;
  logic           track_side;
  logic           snp_ready;
  logic           tt_ready;
  logic           ing_ready;
  logic           dn_valid;
  tsp_dn_msg_t    dn;
  logic           rsp_valid;
  logic           issued;

  tsp_slice_egress_props #(
      .DEPTH      (DEPTH),
      .PIPE_STAGES(PIPE_STAGES),
      .RSP_RESERVE(RSP_RESERVE),
      .WAIT_BOUND (WAIT_BOUND)
  ) u_props (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .issue_i     (issue),
      .respond_i   (respond),
      .rsp_i       (rsp),
      .snp_valid_i (snp_valid),
      .snp_i       (snp),
      .tt_valid_i  (tt_valid),
      .tt_i        (tt),
      .ing_valid_i (ing_valid),
      .ing_i       (ing),
      .dn_ready_i  (dn_ready),
      .track_i     (track),
      .track_side_i(track_side),
      .snp_ready_o (snp_ready),
      .tt_ready_o  (tt_ready),
      .ing_ready_o (ing_ready),
      .dn_valid_o  (dn_valid),
      .dn_o        (dn),
      .rsp_valid_o (rsp_valid),
      .issue_o     (issued)
  );

  // ==========================================================================
  // Random messages
  // ==========================================================================

  function automatic tsp_slice_rsp_t random_rsp(logic error_or_retry);
    tsp_slice_rsp_t r;
    r.op     = error_or_retry ? (($urandom % 2) ? DN_ERROR : DN_RETRY) : tsp_dn_op_e'($urandom % 4);
    r.core   = tsp_core_id_t'($urandom);
    r.txn_id = tsp_txn_id_t'($urandom);
    r.grant  = tsp_grant_e'($urandom);
    r.line   = {$urandom, $urandom};
    r.poison = tsp_poison_t'($urandom);
    for (int w = 0; w < LINE_BITS / 32; w++) begin
      r.data[w*32+:32] = $urandom;
    end
    return r;
  endfunction

  function automatic tsp_dn_msg_t random_snoop();
    tsp_dn_msg_t m;
    m        = '0;
    m.op     = tsp_dn_op_e'(5 + $urandom % 3);
    m.target = tsp_core_vec_t'($urandom) | 16'h1;
    m.snp_tag = tsp_snp_tag_t'($urandom);
    m.line   = {$urandom, $urandom};
    m.color  = tsp_color_t'($urandom);
    return m;
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // handshakes as sampled at the clock edge
  logic snp_ready_q;
  logic tt_ready_q;
  logic ing_ready_q;

  always @(posedge clk) begin
    snp_ready_q <= snp_ready;
    tt_ready_q  <= tt_ready;
    ing_ready_q <= ing_ready;
  end

  // Phases change the pressure: DN always ready, DN mostly stalled, mixed.
  int unsigned phase;
  int unsigned side_rate;

  always_comb begin
    unique case (phase)
      0: side_rate = 30;
      1: side_rate = 80;
      default: side_rate = 50;
    endcase
  end

  always @(negedge clk) begin
    cycle++;
    phase = (cycle / 1500) % 3;
    if (cycle < 3 || cycle == 12000 + ($urandom % 50) || cycle == 21000) begin
      rst_n = 1'b0;
    end else begin
      rst_n = 1'b1;
    end

    issue      = ($urandom % 100) < 70;
    respond    = ($urandom % 100) < 95;
    rsp        = random_rsp(1'b0);
    track      = ($urandom % 100) < 40;
    track_side = $urandom % 2;
    dn_ready   = (phase == 0) ? 1'b1 : (phase == 1) ? (($urandom % 100) < 20) :
        (($urandom % 100) < 60);

    // a valid stays with its payload until taken
    if (!rst_n || (snp_valid && snp_ready_q)) snp_valid = 1'b0;
    if (!rst_n || (tt_valid && tt_ready_q)) tt_valid = 1'b0;
    if (!rst_n || (ing_valid && ing_ready_q)) ing_valid = 1'b0;
    if (rst_n && !snp_valid && ($urandom % 100) < side_rate) begin
      snp_valid = 1'b1;
      snp       = random_snoop();
    end
    if (rst_n && !tt_valid && ($urandom % 100) < side_rate / 2) begin
      tt_valid = 1'b1;
      tt       = '{core: tsp_core_id_t'($urandom), txn_id: tsp_txn_id_t'($urandom),
                   retry: $urandom % 2, err: 1'b0, color: tsp_color_t'($urandom)};
    end
    if (rst_n && !ing_valid && ($urandom % 100) < side_rate / 3) begin
      ing_valid = 1'b1;
      ing       = random_rsp(1'b1);
    end
  end

  // ==========================================================================
  // Scoreboard
  // ==========================================================================

  // Every message is checked against a queue kept from the port handshakes.
  tsp_dn_msg_t expected[$];
  int unsigned compared = 0;
  int unsigned mismatched = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      expected.delete();
    end else begin
      if (dn_valid && dn_ready) begin
        if (expected.size() == 0) begin
          mismatched++;
          if (mismatched < 10) $display("cycle %0d: message with none expected", cycle);
        end else begin
          compared++;
          if (dn.op != expected[0].op || dn.target != expected[0].target ||
              (!dn_is_snoop(dn.op) && dn.txn_id != expected[0].txn_id) ||
              (dn.op == DN_DATA && dn.data != expected[0].data) ||
              (dn_is_snoop(dn.op) && dn != expected[0])) begin
            mismatched++;
            if (mismatched < 10) $display("cycle %0d: message out of order or changed", cycle);
          end
          void'(expected.pop_front());
        end
      end
      if (rsp_valid) begin
        expected.push_back(u_props.expect_rsp(rsp));
      end
      if (snp_valid && snp_ready) expected.push_back(snp);
      if (tt_valid && tt_ready) expected.push_back(u_props.expect_tt(tt));
      if (ing_valid && ing_ready) expected.push_back(u_props.expect_rsp(ing));
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  int unsigned hit_count[NUM_PROPS];
  string       prop_name[NUM_PROPS] = '{
      "NoOverflow",
      "CreditCovered",
      "ValidWhenHeld",
      "InOrder",
      "StillHeld",
      "SideProgress",
      "CreditHeld",
      "IssueInCredit"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (rsp_valid) hit_count[0]++;
      if (issued) hit_count[1]++;
      if (dn_valid && !dn_ready) hit_count[2]++;
      if (u_props.tracking_q && u_props.ahead_q == '0) hit_count[3]++;
      if (u_props.take_rsp || u_props.take_side) hit_count[4]++;
      if (snp_valid && !snp_ready && dn_ready) hit_count[5]++;
      if (u_props.held != '0) hit_count[6]++;
      if (issued) hit_count[7]++;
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
    if (mismatched == 0 && compared > 1000) begin
      passed++;
      $display("PASS scoreboard (%0d messages)", compared);
    end else begin
      failed++;
      $display("FAIL scoreboard (%0d messages, %0d wrong)", compared, mismatched);
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("egress properties failed");
    $finish;
  end

endmodule
