// ============================================================================
// tb_egress.sv : slice egress unit test
// ============================================================================

module tb_egress;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  // T1 to E, from the pipeline's stage table
  localparam int unsigned PIPE_STAGES = 8;
  // the ops in A..E and the next issue, whose credit was taken a cycle ahead
  localparam int unsigned RSP_RESERVE = PIPE_STAGES + 2;
  localparam int unsigned RATE_CYCLES = 4000;
  localparam int unsigned MIXED_CYCLES = 20000;
  localparam int unsigned STARVE_LIMIT = 200;
  localparam int unsigned WATCHDOG_CYCLES = 100000;
  localparam int unsigned CREDIT_W = $clog2(EGRESS_DEPTH + 1);
  localparam int unsigned EDGE_CYCLES = 2 * EGRESS_DEPTH;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Device
  // ==========================================================================

  logic                          rsp_valid;
  tsp_slice_rsp_t                rsp;
  logic           [CREDIT_W-1:0] credit;
  logic                          snp_valid;
  logic                          snp_ready;
  tsp_dn_msg_t                   snp;
  logic                          tt_valid;
  logic                          tt_ready;
  tsp_tt_answer_t                tt;
  logic                          ing_valid;
  logic                          ing_ready;
  tsp_slice_rsp_t                ing;
  logic                          mig_valid;
  logic                          mig_ready;
  tsp_dn_msg_t                   mig;
  logic                          dn_valid;
  logic                          dn_ready;
  tsp_dn_msg_t                   dn;

  tsp_slice_egress u_egress (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .rsp_valid_i (rsp_valid),
      .rsp_i       (rsp),
      .rsp_credit_o(credit),
      .snp_valid_i (snp_valid),
      .snp_ready_o (snp_ready),
      .snp_i       (snp),
      .tt_valid_i  (tt_valid),
      .tt_ready_o  (tt_ready),
      .tt_i        (tt),
      .ing_valid_i (ing_valid),
      .ing_ready_o (ing_ready),
      .ing_i       (ing),
      .mig_valid_i (mig_valid),
      .mig_ready_o (mig_ready),
      .mig_i       (mig),
      .dn_valid_o  (dn_valid),
      .dn_ready_i  (dn_ready),
      .dn_o        (dn)
  );

  // ==========================================================================
  // Expected messages, written from the DN field rules
  // ==========================================================================

  function automatic tsp_dn_msg_t expect_rsp(tsp_slice_rsp_t r);
    tsp_dn_msg_t m;
    m        = '0;
    m.op     = r.op;
    m.target = tsp_core_vec_t'(1) << r.core;
    m.txn_id = r.txn_id;
    m.grant  = r.grant;
    m.line   = r.line;
    m.poison = r.poison;
    m.data   = r.data;
    return m;
  endfunction

  function automatic tsp_dn_msg_t expect_tt(tsp_tt_answer_t a);
    tsp_dn_msg_t m;
    m        = '0;
    m.op     = a.err ? DN_ERROR : a.retry ? DN_RETRY : DN_TT_RESP;
    m.target = tsp_core_vec_t'(1) << a.core;
    m.txn_id = a.txn_id;
    m.color  = (a.err || a.retry) ? '0 : a.color;
    return m;
  endfunction

  function automatic tsp_slice_rsp_t random_rsp(bit error_only);
    tsp_slice_rsp_t r;
    r = '0;
    r.op = error_only ? (($urandom_range(0, 1) == 1) ? DN_ERROR : DN_RETRY) :
        tsp_dn_op_e'($urandom_range(0, 2));
    r.core = tsp_core_id_t'($urandom);
    r.txn_id = tsp_txn_id_t'($urandom);
    r.grant = tsp_grant_e'($urandom);
    r.line = {18'($urandom), 32'($urandom)};
    r.poison = tsp_poison_t'($urandom);
    for (int w = 0; w < LINE_BITS / 32; w++) r.data[w*32+:32] = $urandom;
    return r;
  endfunction

  function automatic tsp_dn_msg_t random_snoop();
    tsp_dn_msg_t m;
    m = '0;
    m.op = ($urandom_range(0, 1) == 1) ? DN_SNP_INV : DN_SNP_SHR;
    m.target = tsp_core_vec_t'($urandom);
    if (m.target == '0) m.target = 16'h0001;
    m.snp_tag.owner = tsp_snp_owner_e'($urandom_range(0, 1));
    m.snp_tag.entry = MSHR_ID_W'($urandom);
    m.line = {18'($urandom), 32'($urandom)};
    return m;
  endfunction

  // page filter: a Retry to one core or a SnpRename to every core
  function automatic tsp_dn_msg_t random_mig();
    tsp_dn_msg_t m;
    m = '0;
    m.line = {18'($urandom), 32'($urandom)};
    if ($urandom_range(0, 1) == 1) begin
      m.op     = DN_RETRY;
      m.target = tsp_core_vec_t'(1) << $urandom_range(0, NUM_CORES - 1);
      m.txn_id = tsp_txn_id_t'($urandom);
    end else begin
      m.op            = DN_SNP_RENAME;
      m.target        = '1;
      m.snp_tag.owner = SNP_OWNER_RENAME;
      m.snp_tag.entry = MSHR_ID_W'($urandom);
      m.color         = tsp_color_t'($urandom);
    end
    return m;
  endfunction

  // ==========================================================================
  // Pipeline and writer models
  // ==========================================================================

  // in-flight responses: the cycle at which each reaches E
  int          flight      [$];
  tsp_dn_msg_t expected    [$];
  int          issue_pct;
  int          side_pct;
  int          ready_pct;
  int          snp_wait;
  int          tt_wait;
  int          ing_wait;
  int          mig_wait;
  int          rsp_count;
  int          dn_count;
  bit          room_q;
  bit          room_next;
  bit          issued;
  int          in_flight;
  bit          edge_side;
  bit          edge_side_q;
  int          edge_sides;
  int          edge_exact;
  bit          dn_wait;
  bit          dn_wait_q;
  tsp_dn_msg_t dn_wait_msg;

  bit          take_snp;
  bit          take_tt;
  bit          take_ing;
  bit          take_mig;
  bit          take_dn;
  tsp_dn_msg_t dn_seen;

  // other writers hold their message until taken
  task automatic raise_snoop();
    if (!snp_valid) begin
      snp_valid = 1'b1;
      snp       = random_snoop();
      snp_wait  = 0;
    end
  endtask

  task automatic raise_tt();
    if (!tt_valid) begin
      tt_valid  = 1'b1;
      tt        = '0;
      tt.core   = tsp_core_id_t'($urandom);
      tt.txn_id = tsp_txn_id_t'($urandom);
      tt.retry  = ($urandom_range(0, 2) == 0);
      tt.err    = !tt.retry && ($urandom_range(0, 3) == 0);
      tt.color  = tsp_color_t'($urandom);
      tt_wait   = 0;
    end
  endtask

  task automatic raise_ing();
    if (!ing_valid) begin
      ing_valid = 1'b1;
      ing       = random_rsp(1'b1);
      ing_wait  = 0;
    end
  endtask

  task automatic raise_mig();
    if (!mig_valid) begin
      mig_valid = 1'b1;
      mig       = random_mig();
      mig_wait  = 0;
    end
  endtask

  task automatic drive_cycle();
    // response at E for the oldest op that reaches it
    rsp_valid = 1'b0;
    rsp       = '0;
    if (flight.size() != 0 && flight[0] == cycle) begin
      void'(flight.pop_front());
      rsp_valid = 1'b1;
      rsp       = random_rsp(1'b0);
      rsp_count++;
    end

    // The room of an issue at A is taken in the cycle before from the credit,
    // the ops in T1..E and the op issued then, as the arbiter takes it.
    in_flight = flight.size() + (rsp_valid ? 1 : 0);
    check(in_flight <= int'(credit), $sformatf(
          "credit %0d below %0d responses in flight", credit, in_flight));
    issued = room_q && ($urandom_range(0, 99) < issue_pct);
    if (issued) begin
      check(in_flight + 1 <= int'(credit), $sformatf(
            "issue past the credit of %0d with %0d in flight", credit, in_flight));
      if (edge_side_q && in_flight + 1 == EGRESS_DEPTH - expected.size()) edge_exact++;
      flight.push_back(cycle + PIPE_STAGES);
    end
    room_next = (in_flight + int'(issued) + 1 <= int'(credit));

    if ($urandom_range(0, 99) < side_pct) raise_snoop();
    if ($urandom_range(0, 99) < side_pct) raise_tt();
    if ($urandom_range(0, 99) < side_pct) raise_ing();
    if ($urandom_range(0, 99) < side_pct) raise_mig();

    dn_ready = ($urandom_range(0, 99) < ready_pct);
  endtask

  // Entry order: the response of a cycle first, then the writer taken.
  task automatic sample_cycle();
    take_snp = snp_valid && snp_ready;
    take_tt  = tt_valid && tt_ready;
    take_ing = ing_valid && ing_ready;
    take_mig = mig_valid && mig_ready;
    take_dn  = dn_valid && dn_ready;
    dn_seen  = dn;
    check(int'(take_snp) + int'(take_tt) + int'(take_ing) + int'(take_mig) <= 1,
          "one other writer per cycle");
    if (dn_wait_q) check(dn_valid && dn == dn_wait_msg, "DN message changed while waiting");
    dn_wait = dn_valid && !dn_ready;

    // A side write at the last slot above the reserve, with A..E full and DN
    // stopped, leaves exactly one slot for the issue of the next cycle.
    edge_side = (take_snp || take_tt || take_ing || take_mig) && !take_dn &&
        (EGRESS_DEPTH - expected.size() == RSP_RESERVE + 1) &&
        (in_flight + int'(issued) == PIPE_STAGES + 1);
    if (edge_side) edge_sides++;
    if (rsp_valid) expected.push_back(expect_rsp(rsp));
    if (take_snp) expected.push_back(snp);
    if (take_tt) expected.push_back(expect_tt(tt));
    if (take_ing) expected.push_back(expect_rsp(ing));
    if (take_mig) expected.push_back(mig);
  endtask

  task automatic book_cycle();
    room_q      = room_next;
    edge_side_q = edge_side;
    dn_wait_q   = dn_wait;
    dn_wait_msg = dn_seen;
    if (take_dn) begin
      check(expected.size() != 0, "DN message with nothing expected");
      if (expected.size() != 0) begin
        tsp_dn_msg_t e;
        e = expected.pop_front();
        check(dn_seen == e, $sformatf(
              "DN message %0d out of order or wrong (op %0d, expected %0d)",
              dn_count,
              dn_seen.op,
              e.op
              ));
      end
      dn_count++;
    end
    if (take_snp) snp_valid = 1'b0;
    else if (snp_valid) snp_wait++;
    if (take_tt) tt_valid = 1'b0;
    else if (tt_valid) tt_wait++;
    if (take_ing) ing_valid = 1'b0;
    else if (ing_valid) ing_wait++;
    if (take_mig) mig_valid = 1'b0;
    else if (mig_valid) mig_wait++;
    check(snp_wait < STARVE_LIMIT && tt_wait < STARVE_LIMIT && ing_wait < STARVE_LIMIT &&
          mig_wait < STARVE_LIMIT, "a writer waited too long");
  endtask

  task automatic run(input int cycles);
    repeat (cycles) begin
      drive_cycle();
      #1;
      sample_cycle();
      @(posedge clk);
      #1;
      cycle++;
      book_cycle();
    end
  endtask

  // Reset with messages queued and ops in flight: everything is forgotten, and
  // the first cycle after reset already carries traffic.
  task automatic mid_traffic_reset();
    check(expected.size() != 0 || flight.size() != 0, "reset came with traffic queued");
    rsp_valid = 1'b0;
    snp_valid = 1'b0;
    tt_valid  = 1'b0;
    ing_valid = 1'b0;
    mig_valid = 1'b0;
    rst_n     = 1'b0;
    #1;
    check(!dn_valid, "DN idle in reset");
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    expected.delete();
    flight.delete();
    room_q      = 1'b0;
    edge_side_q = 1'b0;
    dn_wait_q   = 1'b0;
    snp_wait = 0;
    tt_wait  = 0;
    ing_wait = 0;
    mig_wait = 0;
    check(32'(credit) == EGRESS_DEPTH, "full credit after a reset in traffic");
  endtask

  // DN stops while responding ops issue in every cycle, and side writers come
  // up at each cycle of the fill in turn, each kind alone and then all four.
  task automatic edge_sweep();
    for (int kind = 0; kind < 5; kind++) begin
      for (int offset = 0; offset < EDGE_CYCLES; offset++) begin
        issue_pct = 100;
        side_pct  = 0;
        ready_pct = 100;
        run(2 * PIPE_STAGES);
        ready_pct = 0;
        run(offset);
        if (kind == 0 || kind == 4) raise_snoop();
        if (kind == 1 || kind == 4) raise_tt();
        if (kind == 2 || kind == 4) raise_ing();
        if (kind == 3 || kind == 4) raise_mig();
        run(EDGE_CYCLES);
        issue_pct = 0;
        ready_pct = 100;
        run(4 * EGRESS_DEPTH);
        check(expected.size() == 0 && flight.size() == 0 && !snp_valid && !tt_valid && !ing_valid &&
              !mig_valid, "every message of the round left on DN");
      end
    end
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int start_count;

    passed = 0;
    failed = 0;
    cycle = 0;
    rsp_count = 0;
    dn_count = 0;
    room_q = 0;
    room_next = 0;
    edge_side = 0;
    edge_side_q = 0;
    edge_sides = 0;
    edge_exact = 0;
    dn_wait = 0;
    dn_wait_q = 0;
    snp_wait = 0;
    tt_wait = 0;
    ing_wait = 0;
    mig_wait = 0;
    rsp_valid = 0;
    rsp = '0;
    snp_valid = 0;
    snp = '0;
    tt_valid = 0;
    tt = '0;
    ing_valid = 0;
    ing = '0;
    mig_valid = 0;
    mig = '0;
    dn_ready = 0;
    rst_n = 0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1;
    @(posedge clk);
    #1;
    check(32'(credit) == EGRESS_DEPTH, "full credit after reset");

    // response rate with DN never backpressured and a pipeline that always
    // has a responding op to issue
    issue_pct = 100;
    side_pct  = 0;
    ready_pct = 100;
    run(100);
    start_count = dn_count;
    run(RATE_CYCLES);
    $display("responses per cycle without backpressure: %0d / %0d", dn_count - start_count,
             RATE_CYCLES);
    check((dn_count - start_count) * 10 >= RATE_CYCLES * 9, "at least 0.9 responses per cycle");

    // the same with snoops and answers mixed in
    side_pct = 3;
    run(RATE_CYCLES);

    // random mix with backpressure
    for (int phase = 0; phase < 8; phase++) begin
      issue_pct = $urandom_range(10, 100);
      side_pct  = $urandom_range(5, 60);
      ready_pct = $urandom_range(20, 100);
      run(MIXED_CYCLES / 8);
      if (phase == 3) mid_traffic_reset();
    end

    // side writes at the edge of a credit taken a cycle ahead
    start_count = edge_exact;
    edge_sweep();
    $display("side writes at the last slot above the reserve: %0d, next issue on the last slot: %0d",
             edge_sides, edge_exact);
    check(edge_exact > start_count, "a side write of the sweep left exactly one slot for the next issue");

    // drain
    issue_pct = 0;
    side_pct  = 0;
    ready_pct = 100;
    run(200);
    check(expected.size() == 0 && !dn_valid, "every message left on DN");
    check(!snp_valid && !tt_valid && !ing_valid && !mig_valid, "every writer was served");
    check(32'(credit) == EGRESS_DEPTH, "full credit after the drain");
    $display("responses %0d, DN messages %0d", rsp_count, dn_count);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_egress failed");
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_egress watchdog");
  end

endmodule
