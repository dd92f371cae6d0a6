// ============================================================================
// tb_slice_pop_tests.svh : credit, replay and migration pops, DN order margin
// ============================================================================

  // ==========================================================================
  // Credit watch
  // ==========================================================================

  // The bench counts the core responses issued into T1 and not yet out on
  // DN. An op that leaves E without a response (a miss, whose fill answers
  // later) is taken off the count. The egress FIFO holds EGRESS_SLOTS
  // messages, so this count bounds every issue, and while no other message
  // enters egress it equals the arbiter's held count plus the slots that the
  // egress credit gives away.
  // A head may issue once the count at the edge before, with the op issued
  // at that edge, leaves a slot; a credit that returns at that edge is seen
  // a cycle later.
  localparam int unsigned EGRESS_SLOTS = tsp_slice_pkg::EGRESS_DEPTH;

  bit          credit_watch;
  bit          credit_sole;         // only the request class offers core responses
  int          credit_owed;
  int          credit_owed_prev;
  int unsigned credit_issues;
  int unsigned credit_side;         // other DN messages while watched
  int unsigned credit_late;         // cycles a sole head waited with a slot free by the rule
  int unsigned credit_blocked;      // cycles a head waited for a slot
  int unsigned probe_credit_pop;    // credit back at an edge where another class issued, a head waiting
  int unsigned probe_credit_first;  // a waiting head issued in the first cycle the rule allowed
  logic [tsp_slice_pkg::EGRESS_CREDIT_W-1:0] credit_prev;
  bit          credit_rule_prev;

  function automatic bit core_dest(tsp_slice_pkg::tsp_slice_op_t op);
    return tsp_arb_pkg::op_flight(op).dest == tsp_slice_pkg::DEST_CORE;
  endfunction

  always @(posedge clk) begin
    if (rst_n && credit_watch) begin
      automatic bit issued    = dut.u_arb.issue_valid_o && core_dest(dut.u_arb.issue_op_o);
      automatic bit popped    = dn_valid && dn_ready && !dn_is_snoop(dn_msg.op);
      automatic bit last_core = dut.u_arb.last.valid && dut.u_arb.last.dest == tsp_slice_pkg::DEST_CORE;
      automatic bit left_bare = dut.u_arb.flight_q[tsp_arb_pkg::NUM_STAGES-1].valid &&
                                dut.u_arb.flight_q[tsp_arb_pkg::NUM_STAGES-1].dest == tsp_slice_pkg::DEST_CORE &&
                                !dut.u_egress.rsp_valid_i;
      automatic bit rule_ok   = credit_owed_prev + int'(last_core) + 1 <= EGRESS_SLOTS;
      automatic bit cmp_wait  = dut.u_arb.cmp_valid && dut.u_arb.cmp_checked_q &&
                                core_dest(dut.u_arb.cmp_op);
      automatic bit req_wait  = dut.u_arb.req_cand_valid_o && dut.u_arb.req_checked &&
                                !dut.u_arb.hold_hit_i && core_dest(dut.u_arb.req_op);

      if (dn_valid && dn_ready && dn_is_snoop(dn_msg.op)) credit_side++;
      if (dut.u_egress.snp_valid_i || dut.u_egress.tt_valid_i || dut.u_egress.ing_valid_i ||
          dut.u_egress.mig_valid_i) begin
        credit_side++;
      end
      check(int'(dut.u_arb.core_held) + EGRESS_SLOTS - int'(dut.u_arb.egress_credit_i) == credit_owed,
            $sformatf("arbiter holds %0d core responses and egress gives %0d credits, the bench counts %0d owed",
                      dut.u_arb.core_held, dut.u_arb.egress_credit_i, credit_owed));
      check(credit_owed >= 0 && credit_owed <= EGRESS_SLOTS,
            $sformatf("%0d core responses owed, %0d slots", credit_owed, EGRESS_SLOTS));
      if (issued) begin
        credit_issues++;
        check(credit_owed + 1 <= EGRESS_SLOTS,
              $sformatf("core response issued with %0d owed", credit_owed));
        check(rule_ok, $sformatf("core response issued with %0d owed at the edge before and %0d issued at it",
                                 credit_owed_prev, last_core));
      end

      if ((cmp_wait || req_wait) && !dut.u_arb.issue_valid_o && !rule_ok) credit_blocked++;
      if (credit_sole && req_wait && rule_ok && !dut.u_arb.issue_valid_o) begin
        credit_late++;
        if (credit_late <= 5) begin
          fail($sformatf("request head waits with %0d owed at the edge before and %0d issued at it",
                         credit_owed_prev, last_core));
        end
      end
      if (rule_ok && !credit_rule_prev && issued) probe_credit_first++;
      if (dut.u_arb.egress_credit_i > credit_prev && dut.u_arb.last.valid &&
          ((!dut.u_arb.last.req_class && req_wait) || (dut.u_arb.last.req_class && cmp_wait))) begin
        probe_credit_pop++;
      end

      credit_rule_prev = rule_ok || !(cmp_wait || req_wait);
      credit_prev      = dut.u_arb.egress_credit_i;
      credit_owed_prev = credit_owed;
      credit_owed      = credit_owed + int'(issued) - int'(popped) - int'(left_bare);
    end
  end

  task automatic credit_start();
    repeat (20) @(posedge clk);
    check(dut.u_arb.core_held == 0 && dut.u_arb.egress_credit_i == EGRESS_SLOTS,
          "core responses still held as the credit watch starts");
    credit_owed      = 0;
    credit_owed_prev = 0;
    credit_prev      = EGRESS_SLOTS;
    credit_rule_prev = 1'b1;
    credit_watch     = 1'b1;
  endtask

  // resident lines that no core holds
  task automatic credit_warm(tsp_line_t lines[$]);
    tsp_dn_msg_t rsp;
    foreach (lines[i]) begin
      do_req(0, REQ_RD_SHARED, lines[i], rsp);
      do_req(0, REQ_EVICT, lines[i], rsp);
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: a full credit that returns as another class issues
  // ==========================================================================

  // DN stops, so read hits take every egress slot and the rest wait. Misses
  // whose fills are let go meanwhile wait in the completion class. DN then
  // opens at random, so credits come back at edges where one class issued
  // and the other waits. A second phase offers only read hits and opens DN
  // in about one cycle of four, so the request head must issue in the cycle
  // the rule allows.
  task automatic test_issue_credit_pop();
    tsp_line_t   hits[$];
    tsp_line_t   sole[$];
    tsp_line_t   misses[$];
    tsp_txn_id_t ids[$];
    int          cores[$];
    tsp_dn_msg_t rsp;

    for (int i = 0; i < 24; i++) hits.push_back(make_line(tsp_set_t'(40 + i), 400 + i));
    for (int i = 0; i < 24; i++) sole.push_back(make_line(tsp_set_t'(70 + i), 430 + i));
    for (int i = 0; i < 4; i++) misses.push_back(make_line(tsp_set_t'(100 + i), 460 + i));
    credit_warm(hits);
    credit_warm(sole);

    for (int round = 0; round < 4; round++) begin
      credit_start();

      // misses first, with their memory reads held
      mem_lat_min   = 30;
      mem_lat_max   = 30;
      mem_rd_bp_pct = 100;
      foreach (misses[i]) begin
        ids.push_back(send_req(1 + i, REQ_RD_SHARED, misses[i]));
        cores.push_back(1 + i);
      end
      repeat (20) @(posedge clk);

      // hits fill egress while DN is stopped
      dn_bp_pct = 100;
      foreach (hits[i]) begin
        ids.push_back(send_req(5 + i % 10, REQ_RD_SHARED, hits[i]));
        cores.push_back(5 + i % 10);
      end
      repeat (40) @(posedge clk);
      mem_rd_bp_pct = 0;
      repeat (60 + 7 * round) @(posedge clk);
      check(credit_owed == EGRESS_SLOTS, $sformatf("%0d core responses owed with DN stopped",
                                                   credit_owed));
      dn_bp_pct = 40 + 10 * round;
      foreach (ids[i]) begin
        wait_rsp(cores[i], ids[i], rsp);
        check(rsp.op == DN_DATA, $sformatf("read %0d answered %s", i, rsp.op.name()));
      end
      ids.delete();
      cores.delete();
      dn_bp_pct = 0;
      wait_idle();
      credit_watch = 1'b0;

      // the same lines again, from no holder
      foreach (misses[i]) req_expect(1 + i, REQ_EVICT, misses[i], DN_ACK, GRANT_I, 0, 1'b0, "Evict");
      foreach (hits[i]) req_expect(5 + i % 10, REQ_EVICT, hits[i], DN_ACK, GRANT_I, 0, 1'b0, "Evict");
      foreach (misses[i]) misses[i] = make_line(tsp_set_t'(100 + i), 470 + 4 * round + i);
    end

    // only the request class waits
    credit_start();
    credit_sole = 1'b1;
    dn_bp_pct   = 100;
    foreach (sole[i]) begin
      ids.push_back(send_req(1 + i % 15, REQ_RD_SHARED, sole[i]));
      cores.push_back(1 + i % 15);
    end
    repeat (60) @(posedge clk);
    check(credit_owed == EGRESS_SLOTS, $sformatf("%0d core responses owed with DN stopped",
                                                 credit_owed));
    dn_bp_pct = 75;
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], rsp);
      check(rsp.op == DN_DATA, $sformatf("read %0d answered %s", i, rsp.op.name()));
    end
    dn_bp_pct = 0;
    wait_idle();
    credit_watch = 1'b0;
    credit_sole  = 1'b0;

    $display("credit probes: %0d core responses issued, %0d cycles waiting for a slot, credit back as another class issued %0d, first allowed cycle taken %0d, late %0d, other DN messages %0d",
             credit_issues, credit_blocked, probe_credit_pop, probe_credit_first, credit_late,
             credit_side);
    check(credit_side == 0, $sformatf("%0d other DN messages while the credit was watched", credit_side));
    check(probe_credit_pop != 0, "no credit came back at an edge where another class issued");
    check(probe_credit_first != 0, "no waiting head issued in the first cycle the rule allowed");
    check(credit_late == 0, $sformatf("request head waited %0d cycles with a slot free", credit_late));
    mem_lat_min = 50;
    mem_lat_max = 66;
    check_no_faults("credit pop");
  endtask

  // ==========================================================================
  // Replay and migration class pops
  // ==========================================================================

  int unsigned probe_rq_pop;          // replay head replaced at the last edge
  int unsigned probe_rq_pop_issued;   // the replacing head issued in its first cycle
  int unsigned probe_rq_pop_filter;   // the replacing head's page had an entry changed at that edge
  int unsigned probe_rq_filter;       // a replay head's page had an entry changed at the last edge
  int unsigned probe_mig_pop;         // migration head replaced at the last edge
  int unsigned probe_mig_pop_same;    // by an op of the popped op's set
  int unsigned probe_mig_pop_issued;  // by an op of another set that issued in its first cycle
  int unsigned pop_same_set_issued;   // a replacing head issued beside the popped op of its set
  logic        probe_rq_ready_q;
  logic        probe_mig_ready_q;

  function automatic bit changed_entry_of(tsp_line_t line);
    for (int e = 0; e < tsp_slice_pkg::NUM_FILTER; e++) begin
      if (dut.u_arb.ent_change_i[e] && dut.u_arb.ent_valid_i[e] &&
          dut.u_arb.ent_page_i[e] == line_page(line)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_rq_ready_q  <= 1'b0;
      probe_mig_ready_q <= 1'b0;
    end else begin
      probe_rq_ready_q  <= dut.u_arb.rq_ready;
      probe_mig_ready_q <= dut.u_arb.mig_ready_o;
      if (dut.u_arb.rq_valid && changed_entry_of(dut.u_arb.rq_op.line)) probe_rq_filter++;
      if (probe_rq_ready_q && dut.u_arb.rq_valid) begin
        probe_rq_pop++;
        if (dut.u_arb.rq_ready) probe_rq_pop_issued++;
        if (changed_entry_of(dut.u_arb.rq_op.line)) probe_rq_pop_filter++;
        if (dut.u_arb.rq_ready && dut.u_arb.last.valid && !dut.u_arb.hold_hit_i &&
            line_set(dut.u_arb.rq_op.line) == dut.u_arb.last.set) begin
          pop_same_set_issued++;
        end
      end
      if (probe_mig_ready_q && dut.u_arb.mig_valid_i) begin
        probe_mig_pop++;
        if (dut.u_arb.last.valid && line_set(dut.u_arb.mig_op_i.line) == dut.u_arb.last.set) begin
          probe_mig_pop_same++;
          if (dut.u_arb.mig_ready_o) pop_same_set_issued++;
        end else if (dut.u_arb.mig_ready_o) begin
          probe_mig_pop_issued++;
        end
      end
    end
  end

  // Pages whose S entry the slice has answered as set on the MIG port, until
  // a poll finds the entry retired. No core or I/O request of such a page may
  // reach T1 after the edge that took that answer. A context's answers come
  // in the order of its operations, so each answer is paired with the oldest
  // operation of its context. The cases that turn this on send no old-name
  // request after a move, which the end of an entry at its last fence would
  // let through.
  bit          s_filter_watch;
  bit          s_filtered [tsp_page_t];
  tsp_mig_op_t s_mig_ops  [NUM_MIG_CTX][$];
  int unsigned s_filtered_checks;

  always @(posedge clk) begin
    if (rst_n) begin
      if (s_filter_watch && dut.u_arb.issue_valid_o &&
          dut.u_arb.issue_op_o.kind inside {tsp_slice_pkg::OPK_CORE, tsp_slice_pkg::OPK_IO_RD,
                                             tsp_slice_pkg::OPK_IO_WR}) begin
        automatic tsp_page_t page = line_page(dut.u_arb.issue_op_o.line);
        if (s_filtered.exists(page)) begin
          s_filtered_checks++;
          check(1'b0, $sformatf("request for line %h issued after its page's S entry was answered as set",
                                dut.u_arb.issue_op_o.line));
        end else if (s_filtered.size() != 0) begin
          s_filtered_checks++;
        end
      end
      if (mig_valid && mig_ready) s_mig_ops[mig_op.ctx].push_back(mig_op);
      if (mig_rsp_valid && mig_rsp_ready && mig_rsp.op != MIG_FORWARD &&
          s_mig_ops[mig_rsp.ctx].size() != 0) begin
        automatic tsp_mig_op_t op = s_mig_ops[mig_rsp.ctx].pop_front();
        if (op.op == MIG_FILTER_SET && !op.role_dest && mig_rsp.done) s_filtered[op.page] = 1'b1;
      end
    end
  end

  function automatic void pop_report();
    $display("pop probes: replay head replaced %0d (issued at once %0d, entry changed %0d), replay head with an entry changed %0d, migration head replaced %0d (same set %0d, other set issued at once %0d), same-set head issued beside its popped op %0d",
             probe_rq_pop, probe_rq_pop_issued, probe_rq_pop_filter, probe_rq_filter, probe_mig_pop,
             probe_mig_pop_same, probe_mig_pop_issued, pop_same_set_issued);
  endfunction

  // ==========================================================================
  // Directed: pops of the replay class
  // ==========================================================================

  // Four sets each hold a miss X, a second read of X that waits on its MSHR
  // and a read P of another line that waits behind it in set order. The four
  // fills meet, so the replays follow each other through the replay stage.
  // The first rounds check every response against the reference model. In
  // the later rounds the four P lines lie in one page, whose S entry is set
  // at an offset that moves its change across the P replays' pops. A P that
  // has not issued by then waits in S's list and is served after the move.
  task automatic replay_round(tsp_line_t x[4], tsp_line_t p[4], ref tsp_txn_id_t ids[$],
                              ref int cores[$], output tsp_txn_id_t p_ids[4]);
    mem_rd_bp_pct = 100;
    for (int i = 0; i < 4; i++) begin
      ids.push_back(send_req(i, REQ_RD_SHARED, x[i]));
      cores.push_back(i);
    end
    repeat (20) @(posedge clk);
    for (int i = 0; i < 4; i++) begin
      ids.push_back(send_req(4 + i, REQ_RD_SHARED, x[i]));
      cores.push_back(4 + i);
      p_ids[i] = send_req(8 + i, REQ_RD_SHARED, p[i]);
    end
    repeat (30) @(posedge clk);
    mem_rd_bp_pct = 0;
  endtask

  task automatic test_issue_replay_pop();
    tsp_txn_id_t  ids[$];
    int           cores[$];
    tsp_dn_msg_t  rsp;
    tsp_mig_rsp_t mrsp;
    tsp_mig_op_t  op;
    int           moved;
    int           forwards;
    int           held_late = 0;

    mem_lat_min = 40;
    mem_lat_max = 40;
    for (int round = 0; round < 8; round++) begin
      tsp_line_t   x[4];
      tsp_line_t   p[4];
      tsp_txn_id_t p_ids[4];
      for (int i = 0; i < 4; i++) begin
        tsp_set_t set = tsp_set_t'(130 + 4 * (round % 4) + i);
        x[i] = make_line(set, 500 + 8 * round + 2 * i);
        p[i] = make_line(set, 501 + 8 * round + 2 * i);
      end
      replay_round(x, p, ids, cores, p_ids);
      for (int i = 0; i < 4; i++) begin
        wait_rsp(8 + i, p_ids[i], rsp);
        check(rsp.op == DN_DATA, $sformatf("round %0d: P%0d answered %s", round, i, rsp.op.name()));
      end
      wait_idle();
    end

    // the moves rename lines that the model does not follow
    mig_start_test();
    s_filter_watch = 1'b1;
    for (int round = 0; round < 24; round++) begin
      int          ctx = round % NUM_MIG_CTX;
      tsp_color_t  s_color = local_to_color(1 + round % 6);
      tsp_color_t  d_color = local_to_color(9 + round % 6);
      tsp_line_t   s_lines[LINES_PER_PAGE];
      tsp_line_t   x[4];
      tsp_line_t   p[4];
      tsp_txn_id_t p_ids[4];
      tsp_page_t   s_page;
      tsp_page_t   d_page;

      for (int i = 0; i < LINES_PER_PAGE; i++) s_lines[i] = page_line_of(s_color, 820 + round, s_color, i);
      for (int i = 0; i < 4; i++) begin
        p[i] = s_lines[i];
        x[i] = page_line_of(s_color, 860 + round, s_color, i);
      end
      s_page = line_page(s_lines[0]);
      d_page = line_page(page_line_of(s_color, 820 + round, d_color, 0));

      replay_round(x, p, ids, cores, p_ids);
      repeat (70 + round) @(posedge clk);
      op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
      op.new_color = d_color;
      mig_do(op, mrsp);
      mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), mrsp);
      mig_drain(ctx, s_page);
      for (int i = 0; i < 4; i++) if (!txns[txn_key(8 + i, p_ids[i])].done) held_late++;
      mig_move_lines(ctx, s_page, d_page, s_lines, moved);
      mig_commit_release(ctx, s_page, d_page, forwards);
      for (int i = 0; i < 4; i++) begin
        wait_rsp(8 + i, p_ids[i], rsp);
        check(rsp.op == DN_DATA, $sformatf("round %0d: P%0d answered %s", round, i, rsp.op.name()));
      end
      wait_retired(ctx, s_page);
      s_filtered.delete(s_page);
      wait_idle();
      check(!entry_valid(ctx, 1'b0) && !entry_valid(ctx, 1'b1),
            $sformatf("filter entries of context %0d left", ctx));
    end
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], rsp);
      check(rsp.op == DN_DATA, $sformatf("read %0d answered %s", i, rsp.op.name()));
    end
    mem_lat_min = 50;
    mem_lat_max = 66;
    pop_report();
    $display("replay pop: %0d P reads held across a move, %0d issues checked against the S entries",
             held_late, s_filtered_checks);
    check(held_late != 0, "no P read was held by its page's entry");
    check(probe_rq_pop != 0, "no replay head was replaced at a pop");
    check(probe_rq_pop_issued != 0, "no replacing replay head issued in its first cycle");
    check(probe_rq_pop_filter != 0, "no replacing replay head met a filter entry changed at the pop");
    check(pop_same_set_issued == 0,
          $sformatf("%0d heads issued beside the popped op of their set", pop_same_set_issued));
    check_no_faults("replay pop");
  endtask

  // ==========================================================================
  // Directed: pops of the migration class
  // ==========================================================================

  // Each round moves a page within the slice. Old-name reads, two cores for
  // each of three lines, wait in S's list. DN stops and read hits of other
  // lines take every egress slot before RELEASE in S, so the forwards queue
  // behind the first one in the migration class. When DN opens, the second
  // read of a line replaces the first at its pop and must wait for its set.
  // New-name reads then wait in D's list until RELEASE in D.
  task automatic test_issue_mig_pop();
    tsp_mig_rsp_t rsp;
    tsp_mig_op_t  op;
    tsp_txn_id_t  ids[$];
    int           cores[$];
    tsp_dn_msg_t  r;
    int           forwards;

    mig_start_test();
    s_filter_watch = 1'b1;
    for (int round = 0; round < 6; round++) begin
      int         ctx = round % NUM_MIG_CTX;
      tsp_color_t s_color = local_to_color(1 + round % 6);
      tsp_color_t d_color = local_to_color(9 + round % 6);
      tsp_line_t  s_lines[LINES_PER_PAGE];
      tsp_line_t  d_lines[LINES_PER_PAGE];
      tsp_line_t  hits[$];
      tsp_page_t  s_page;
      tsp_page_t  d_page;

      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        s_lines[i] = page_line_of(s_color, 780 + round, s_color, i);
        d_lines[i] = page_line_of(s_color, 780 + round, d_color, i);
      end
      s_page = line_page(s_lines[0]);
      d_page = line_page(d_lines[0]);
      for (int i = 0; i < 20; i++) hits.push_back(make_line(tsp_set_t'(200 + i), 900 + 20 * round + i));
      credit_warm(hits);

      op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
      op.new_color = d_color;
      mig_do(op, rsp);
      mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);

      // old-name reads, held in S
      for (int i = 0; i < 3; i++) begin
        ids.push_back(send_req(1 + i, REQ_RD_SHARED, s_lines[2 * i]));
        cores.push_back(1 + i);
        ids.push_back(send_req(4 + i, REQ_RD_SHARED, s_lines[2 * i]));
        cores.push_back(4 + i);
      end
      repeat (30) @(posedge clk);
      mig_drain(ctx, s_page);
      mig_do(mig_make(MIG_RENAME, ctx, 1'b0, s_page), rsp);
      check(rsp.done, "RENAME answered with done = 0");
      repeat (40) @(posedge clk);

      // egress full, then the forwards
      dn_bp_pct = 100;
      foreach (hits[i]) begin
        ids.push_back(send_req(i % 15, REQ_RD_SHARED, hits[i]));
        cores.push_back(i % 15);
      end
      repeat (40) @(posedge clk);
      fork
        release_s(ctx, s_page, forwards);
        begin
          repeat (40 + 3 * round) @(posedge clk);
          dn_bp_pct = 0;
        end
      join
      check(forwards == 6, $sformatf("round %0d: %0d requests forwarded, expected 6", round, forwards));

      // new-name reads, held in D
      for (int i = 0; i < 4; i++) begin
        ids.push_back(send_req(7 + i, REQ_RD_SHARED, d_lines[10 + i / 2]));
        cores.push_back(7 + i);
      end
      repeat (30) @(posedge clk);
      mig_do(mig_make(MIG_RELEASE, ctx, 1'b1, d_page), rsp);
      check(rsp.done, "RELEASE in D answered with done = 0");
      wait_retired(ctx, s_page);
      s_filtered.delete(s_page);
      wait_idle();
      check(!entry_valid(ctx, 1'b0) && !entry_valid(ctx, 1'b1),
            $sformatf("filter entries of context %0d left", ctx));
      foreach (hits[i]) req_expect(i % 15, REQ_EVICT, hits[i], DN_ACK, GRANT_I, 0, 1'b0, "Evict");
    end
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], r);
      check(r.op == DN_DATA, $sformatf("read %0d answered %s", i, r.op.name()));
    end
    pop_report();
    check(probe_mig_pop_same != 0, "no migration head of the popped op's set replaced it");
    check(probe_mig_pop_issued != 0, "no replacing migration head of another set issued at once");
    check(pop_same_set_issued == 0,
          $sformatf("%0d heads issued beside the popped op of their set", pop_same_set_issued));
    check_no_faults("migration pop");
  endtask

  // ==========================================================================
  // Directed: a snoop at the margin behind an older response of its line
  // ==========================================================================

  // An older read hit of a line and a younger request that snoops the
  // reader are accepted 0 to 5 cycles apart. At a gap of one cycle the
  // younger op issues two cycles after the older, reaches T3 two cycles
  // before the older response enters egress, and its snoop reaches egress in
  // the cycle of that response. The order checker fails any snoop that leaves
  // ahead, and the case needs at least one pair that entered egress together.
  task automatic test_order_margin();
    tsp_dn_msg_t rsp;

    for (int round = 0; round < 24; round++) begin
      int          gap = round % 6;
      int          kind = round / 6;
      tsp_set_t    set = tsp_set_t'(160 + round);
      tsp_line_t   line = make_line(set, 600 + round);
      tsp_txn_id_t older;
      tsp_txn_id_t younger;
      int          reader = 1 + round % 4;
      int          writer = 6 + round % 4;

      dn_bp_pct = (kind == 3) ? 30 : 0;
      case (kind)
        // the reader becomes owner, a RdUnique snoops it
        0: begin
          credit_warm('{line});
          older = send_req(reader, REQ_RD_SHARED, line);
          repeat (gap) @(posedge clk);
          younger = send_req(writer, REQ_RD_UNIQUE, line);
        end
        // the reader joins two sharers, one of them upgrades
        1: begin
          credit_warm('{line});
          do_req(11, REQ_RD_SHARED, line, rsp);
          do_req(12, REQ_RD_SHARED, line, rsp);
          wait_idle();
          older = send_req(reader, REQ_RD_SHARED, line);
          repeat (gap) @(posedge clk);
          writer = 11;
          younger = send_req(writer, REQ_UPGRADE, line);
        end
        // the reader joins a sharer, a RdUnique snoops both
        2: begin
          credit_warm('{line});
          do_req(13, REQ_RD_SHARED, line, rsp);
          do_req(14, REQ_RD_SHARED, line, rsp);
          wait_idle();
          older = send_req(reader, REQ_RD_SHARED, line);
          repeat (gap) @(posedge clk);
          younger = send_req(writer, REQ_RD_UNIQUE, line);
        end
        // as kind 0, with DN stopping at random
        default: begin
          credit_warm('{line});
          older = send_req(reader, REQ_RD_SHARED, line);
          repeat (gap) @(posedge clk);
          younger = send_req(writer, REQ_RD_UNIQUE, line);
        end
      endcase
      wait_rsp(reader, older, rsp);
      check(rsp.op == DN_DATA, $sformatf("round %0d: older read answered %s", round, rsp.op.name()));
      wait_rsp(writer, younger, rsp);
      check(rsp.op inside {DN_DATA, DN_ACK},
            $sformatf("round %0d: younger request answered %s", round, rsp.op.name()));
      dn_bp_pct = 0;
      wait_idle();
    end
    check(order_pairs != 0, "no snoop followed a response of an older request of its line");
    check(order_pairs_tight != 0, "no snoop entered egress in the cycle of the older response");
    check_no_faults("order margin");
  endtask
