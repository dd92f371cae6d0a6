// ============================================================================
// tb_slice_issue_tests.svh : issue cycle, hold writes and set-busy cases
// ============================================================================

  // ==========================================================================
  // Probes
  // ==========================================================================

  localparam int unsigned HOLD_ENTRIES = tsp_slice_pkg::NUM_HOLD;

  // The cases below are timed from the ports. These counters show that each
  // one reached the cycle it is written for.
  int unsigned probe_hold_release;  // MIG_RELEASE taken with a hold of its entry still to write
  int unsigned probe_hold_fence;    // last fence counted with a hold of its S entry still to write
  int unsigned probe_changes;       // most filter entries changed at one edge
  int unsigned probe_last_entry;    // a hold granted with one entry left and a write still to come
  int unsigned probe_last_held;     // such a grant that was held all the same
  int unsigned probe_hold_max;      // largest hold buffer count
  int unsigned probe_pop_in;        // new request head of the popped request's set
  int unsigned probe_pop_cmp;       // completion head of the popped completion's set
  int unsigned probe_pop_issued;    // such a head issued in its first cycle
  int unsigned probe_walk_end;      // a hold granted as its S entry's walk finds the list empty
  int unsigned probe_take_release;  // a hold granted as its D entry takes MIG_RELEASE
  int unsigned probe_pop_filtered;  // new request head of a filtered page after a pop
  int unsigned probe_dn_before_rename;  // DN messages between DN opening and the SnpRename

  logic probe_in_pop_q;
  logic probe_cmp_pop_q;

  always @(posedge clk) begin
    if (!rst_n) begin
      probe_in_pop_q  <= 1'b0;
      probe_cmp_pop_q <= 1'b0;
    end else begin
      probe_in_pop_q  <= dut.u_arb.in_ready_o;
      probe_cmp_pop_q <= dut.u_arb.cmp_ready;
      if (dut.u_page_filter.push_valid && dut.u_page_filter.mig_take &&
          dut.u_page_filter.mig_i.op == MIG_RELEASE &&
          dut.u_page_filter.mig_id == dut.u_page_filter.push_list) begin
        probe_hold_release++;
      end
      if (dut.u_page_filter.push_valid && dut.u_page_filter.take_fence &&
          dut.u_page_filter.push_list == {dut.u_page_filter.fence_ctx, 1'b0} &&
          &(dut.u_page_filter.fence_q[dut.u_page_filter.fence_ctx] |
            core_vec(dut.u_page_filter.cand_op_i.src))) begin
        probe_hold_fence++;
      end
      if ($countones(dut.u_page_filter.ent_change) > probe_changes) begin
        probe_changes = $countones(dut.u_page_filter.ent_change);
      end
      if (dut.u_page_filter.u_hold_buf.count_q > probe_hold_max) begin
        probe_hold_max = dut.u_page_filter.u_hold_buf.count_q;
      end
      if (dut.u_page_filter.push_valid && dut.u_page_filter.cand_take_i &&
          dut.u_page_filter.cand_op_i.kind == tsp_slice_pkg::OPK_CORE &&
          32'(dut.u_page_filter.u_hold_buf.count_q) + 2 > HOLD_ENTRIES) begin
        probe_last_entry++;
        if (dut.u_page_filter.take_hold) probe_last_held++;
      end
      if (dut.u_page_filter.take_hold &&
          dut.u_page_filter.ent_release_q[dut.u_page_filter.take_list] &&
          !dut.u_page_filter.list_open[dut.u_page_filter.take_list]) begin
        probe_walk_end++;
      end
      if (dut.u_page_filter.take_hold && dut.u_page_filter.mig_take &&
          dut.u_page_filter.mig_i.op == MIG_RELEASE &&
          dut.u_page_filter.mig_id == dut.u_page_filter.take_list) begin
        probe_take_release++;
      end
      if (probe_in_pop_q && dut.u_arb.in_valid_i && !dut.u_arb.rq_valid &&
          dut.u_page_filter.cand_hit_o) begin
        probe_pop_filtered++;
      end
      if (probe_in_pop_q && dut.u_arb.in_valid_i && !dut.u_arb.rq_valid &&
          dut.u_arb.last.valid && line_set(dut.u_arb.in_op_i.line) == dut.u_arb.last.set) begin
        probe_pop_in++;
        if (dut.u_arb.in_ready_o) probe_pop_issued++;
      end
      if (probe_cmp_pop_q && dut.u_arb.cmp_valid && dut.u_arb.last.valid &&
          line_set(dut.u_arb.cmp_op.line) == dut.u_arb.last.set) begin
        probe_pop_cmp++;
        if (dut.u_arb.cmp_ready) probe_pop_issued++;
      end
    end
  end

  function automatic void probe_report();
    $display("issue probes: hold at release %0d, hold at last fence %0d, most entries changed %0d, last entry %0d (held %0d), most held %0d, popped set %0d request and %0d completion heads (%0d issued), hold at walk end %0d, hold at D's release %0d, filtered head after a pop %0d",
             probe_hold_release, probe_hold_fence, probe_changes, probe_last_entry, probe_last_held,
             probe_hold_max, probe_pop_in, probe_pop_cmp, probe_pop_issued, probe_walk_end,
             probe_take_release, probe_pop_filtered);
  endfunction

  function automatic tsp_core_vec_t core_vec(tsp_core_id_t core);
    tsp_core_vec_t v = '0;
    v[core] = 1'b1;
    return v;
  endfunction

  // ==========================================================================
  // Helpers
  // ==========================================================================

  // The fence of one core is taken out of the REQ queue and kept back, as a
  // core sends it late.
  function automatic tsp_req_msg_t keep_fence(int core);
    tsp_req_msg_t msg = '0;
    for (int i = req_fifo.size() - 1; i >= 0; i--) begin
      if (req_fifo[i].op == REQ_RENAME_ACK && req_fifo[i].src == tsp_core_id_t'(core)) begin
        msg = req_fifo[i];
        req_fifo.delete(i);
        return msg;
      end
    end
    fail($sformatf("no fence of core %0d queued", core));
    return msg;
  endfunction

  // RENAME in S with every fence held in the REQ queue; then all but the
  // fence of one core go out, and that one is returned.
  task automatic rename_keep_fence(int ctx, tsp_page_t s_page, output tsp_req_msg_t kept,
                                   input int core = 15);
    tsp_mig_rsp_t rsp;
    req_gap_pct = 100;
    mig_do(mig_make(MIG_RENAME, ctx, 1'b0, s_page), rsp);
    check(rsp.done, "RENAME answered with done = 0");
    kept = keep_fence(core);
    req_gap_pct = 0;
    repeat (40) @(posedge clk);
  endtask

  // A read that the core sent under the old name before it renamed the
  // page: the message on REQ carries the old name, while the core's own
  // record already has the new one, which a Retry then resends.
  function automatic tsp_txn_id_t send_old_name(int core, tsp_line_t new_line,
                                                tsp_line_t old_line);
    tsp_txn_id_t id = send_req(core, REQ_RD_SHARED, new_line);
    req_fifo[req_fifo.size()-1].line = old_line;
    return id;
  endfunction

  // RELEASE in S with every forward sent on to D
  task automatic release_s(int ctx, tsp_page_t s_page, output int forwards);
    tsp_mig_rsp_t rsp;
    tsp_mig_fwd_t fwd;
    longint       start;
    forwards = 0;
    mig_send(mig_make(MIG_RELEASE, ctx, 1'b0, s_page));
    start = cyc;
    forever begin
      int found = -1;
      foreach (mig_rsp_q[i]) begin
        if (found < 0 && mig_rsp_q[i].ctx == MIG_CTX_W'(ctx) &&
            mig_rsp_q[i].op inside {MIG_FORWARD, MIG_RELEASE}) found = i;
      end
      if (found >= 0) begin
        rsp = mig_rsp_q[found];
        mig_rsp_q.delete(found);
        if (rsp.op == MIG_RELEASE) break;
        forwards++;
        fwd            = '0;
        fwd.ctx        = MIG_CTX_W'(ctx);
        fwd.line_index = rsp.line_index;
        fwd.req        = rsp.req;
        fwd.part       = rsp.state.part;
        fwd.data       = rsp.data;
        fwd.poison     = rsp.poison;
        mig_fwd_send(fwd);
      end else begin
        if (cyc - start > 20000) begin
          fail("RELEASE in S did not end");
          break;
        end
        @(posedge clk);
      end
    end
    check(rsp.done, "RELEASE in S answered with done = 0");
  endtask

  // the retiring S entry has ended once a poll after the release says done
  task automatic wait_retired(int ctx, tsp_page_t s_page);
    tsp_mig_rsp_t rsp;
    for (int n = 0; n < 200; n++) begin
      mig_do(mig_make(MIG_DRAIN_POLL, ctx, 1'b0, s_page), rsp);
      if (rsp.done) return;
      repeat (20) @(posedge clk);
    end
    fail($sformatf("retiring entry of context %0d did not end", ctx));
  endtask

  function automatic bit entry_valid(int ctx, bit dest);
    return dut.u_page_filter.ent_valid_q[{MIG_CTX_W'(ctx), dest}];
  endfunction

  // ==========================================================================
  // Directed: a hold still in the write register at MIG_RELEASE and at the
  // last fence
  // ==========================================================================

  task automatic test_issue_hold_release();
    int            ctx = 1;
    tsp_color_t    s_color = local_to_color(5);
    tsp_color_t    d_color = local_to_color(6);
    tsp_line_t     s_lines[LINES_PER_PAGE];
    tsp_line_t     d_lines[LINES_PER_PAGE];
    tsp_page_t     s_page;
    tsp_page_t     d_page;
    tsp_mig_rsp_t  rsp;
    tsp_mig_op_t   op;
    tsp_req_msg_t  fence;
    tsp_txn_id_t   ids[$];
    int            cores[$];
    tsp_dn_msg_t   r;
    int            forwards;

    mig_start_test();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      s_lines[i] = page_line_of(s_color, 710, s_color, i);
      d_lines[i] = page_line_of(s_color, 710, d_color, i);
    end
    s_page = line_page(s_lines[0]);
    d_page = line_page(d_lines[0]);

    op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
    op.new_color = d_color;
    mig_do(op, rsp);
    mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);

    // eight reads wait in S's list, so that S's walk takes a while
    for (int i = 0; i < 8; i++) begin
      ids.push_back(send_req(1 + i, REQ_RD_SHARED, s_lines[i]));
      cores.push_back(1 + i);
    end
    repeat (40) @(posedge clk);
    mig_drain(ctx, s_page);
    rename_keep_fence(ctx, s_page, fence);
    check(entry_valid(ctx, 1'b0), "S entry gone before its last fence");

    // S's walk stops with the answer queue full. An old-name read that a core
    // sent before it renamed is held by the releasing entry, and the last
    // fence is counted in the next cycle.
    mig_rsp_bp_pct = 100;
    mig_send(mig_make(MIG_RELEASE, ctx, 1'b0, s_page));
    repeat (20) @(posedge clk);
    ids.push_back(send_old_name(15, d_lines[20], s_lines[20]));
    cores.push_back(15);
    req_fifo.push_back(fence);
    repeat (20) @(posedge clk);
    check(probe_hold_fence != 0, "no hold was still to be written as the last fence was counted");
    mig_rsp_bp_pct = 0;
    forwards = 0;
    begin
      tsp_mig_fwd_t fwd;
      longint       start = cyc;
      forever begin
        int found = -1;
        foreach (mig_rsp_q[i]) begin
          if (found < 0 && mig_rsp_q[i].ctx == MIG_CTX_W'(ctx) &&
              mig_rsp_q[i].op inside {MIG_FORWARD, MIG_RELEASE}) found = i;
        end
        if (found >= 0) begin
          rsp = mig_rsp_q[found];
          mig_rsp_q.delete(found);
          if (rsp.op == MIG_RELEASE) break;
          forwards++;
          fwd            = '0;
          fwd.ctx        = MIG_CTX_W'(ctx);
          fwd.line_index = rsp.line_index;
          fwd.req        = rsp.req;
          fwd.part       = rsp.state.part;
          fwd.data       = rsp.data;
          fwd.poison     = rsp.poison;
          mig_fwd_send(fwd);
        end else begin
          if (cyc - start > 20000) begin
            fail("RELEASE in S did not end");
            break;
          end
          @(posedge clk);
        end
      end
    end
    check(rsp.done, "RELEASE in S answered with done = 0");
    check(forwards == 9, $sformatf("%0d requests forwarded, expected 9", forwards));
    check(!entry_valid(ctx, 1'b0), "S entry left after its release with every fence in");

    // New-name reads reach D in every cycle while it takes MIG_RELEASE. Those
    // held before it are issued by the release, later ones are retried.
    for (int i = 0; i < 24; i++) begin
      ids.push_back(send_req(i % 15, REQ_RD_SHARED, d_lines[30 + i]));
      cores.push_back(i % 15);
    end
    repeat (8) @(posedge clk);
    mig_do(mig_make(MIG_RELEASE, ctx, 1'b1, d_page), rsp);
    check(rsp.done, "RELEASE in D answered with done = 0");
    check(probe_hold_release != 0, "no hold was still to be written as D took MIG_RELEASE");

    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], r);
      check(r.op == DN_DATA, $sformatf("request %0d answered %s", i, r.op.name()));
    end
    wait_idle();
    check(dut.u_page_filter.u_hold_buf.count_q == 0,
          $sformatf("%0d hold buffer entries left", dut.u_page_filter.u_hold_buf.count_q));
    check(!entry_valid(ctx, 1'b1), "D entry left after its release");
    probe_report();
    check_no_faults("hold before release");
  endtask

  // ==========================================================================
  // Directed: filter entries set, made retiring and ended at one edge
  // ==========================================================================

  // Context a is free, b holds in S with its SnpRename sent and one fence
  // out, and c retires with one fence out. RELEASE of b and FILTER_SET of a
  // follow each other from the engine, and c's last fence is counted in the
  // cycle of b's RELEASE, so the three entries change at one edge. Reads of
  // each page reach the request class in the cycles around it; the arbiter's
  // direct check assertions compare every corrected match.
  task automatic same_edge_round(int a, int b, int c, tsp_page_t a_page, tsp_color_t a_new,
                                 tsp_line_t a_line[4], tsp_line_t b_line[4], tsp_line_t c_line[4],
                                 tsp_req_msg_t c_fence, int lead, ref tsp_txn_id_t ids[$],
                                 ref int cores[$]);
    tsp_mig_op_t set_a;
    tsp_mig_op_t rel_b;
    tsp_line_t   order[6];

    set_a           = mig_make(MIG_FILTER_SET, a, 1'b0, a_page);
    set_a.new_color = a_new;
    rel_b           = mig_make(MIG_RELEASE, b, 1'b0, line_page(b_line[0]));
    // the lead rotates which page's read meets the edge
    order[0] = c_line[0];
    order[1] = (lead == 0) ? a_line[0] : (lead == 1) ? b_line[0] : c_line[1];
    order[2] = (lead == 0) ? c_line[1] : (lead == 1) ? a_line[0] : b_line[0];
    order[3] = (lead == 0) ? b_line[0] : (lead == 1) ? c_line[1] : a_line[0];
    order[4] = a_line[1];
    order[5] = c_line[2];

    // fence in cycle n-2, engine ops in cycles n and n+1, a read per cycle after the fence
    @(negedge clk);
    req_fifo.push_back(c_fence);
    for (int i = 0; i < 6; i++) begin
      ids.push_back(send_req(3 + i, REQ_RD_SHARED, order[i]));
      cores.push_back(3 + i);
    end
    @(negedge clk);
    @(negedge clk);
    mig_valid = 1'b1;
    mig_op    = rel_b;
    #0.1ns;
    check(mig_ready, "RELEASE of b not taken at once");
    @(negedge clk);
    mig_op = set_a;
    #0.1ns;
    check(mig_ready, "FILTER_SET of a not taken at once");
    @(negedge clk);
    mig_valid = 1'b0;
    repeat (20) @(posedge clk);
  endtask

  task automatic test_issue_same_edge();
    tsp_line_t     lines[4][LINES_PER_PAGE];
    tsp_line_t     news[4][LINES_PER_PAGE];
    tsp_page_t     pages[4];
    tsp_page_t     new_pages[4];
    tsp_line_t     a_line[4];
    tsp_line_t     b_line[4];
    tsp_line_t     c_line[4];
    tsp_req_msg_t  fences[4];
    tsp_mig_rsp_t  rsp;
    tsp_mig_op_t   op;
    tsp_txn_id_t   ids[$];
    int            cores[$];
    tsp_dn_msg_t   r;
    int            forwards;

    mig_start_test();
    for (int p = 0; p < 4; p++) begin
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        lines[p][i] = page_line_of(local_to_color(1 + p), 720 + p, local_to_color(1 + p), i);
        news[p][i]  = page_line_of(local_to_color(1 + p), 720 + p, local_to_color(9 + p), i);
      end
      pages[p]     = line_page(lines[p][0]);
      new_pages[p] = line_page(news[p][0]);
    end

    // context 2 retires with one fence out, context 1 holds with one fence out
    for (int x = 2; x >= 1; x--) begin
      op = mig_make(MIG_FILTER_SET, x, 1'b0, pages[x]);
      op.new_color = local_to_color(9 + x);
      mig_do(op, rsp);
      mig_drain(x, pages[x]);
      rename_keep_fence(x, pages[x], fences[x]);
      if (x == 2) begin
        release_s(x, pages[x], forwards);
        check(entry_valid(x, 1'b0), "retiring entry ended before its last fence");
      end
    end

    // round 1: a = 0 sets, b = 1 retires, c = 2 ends
    for (int i = 0; i < 4; i++) begin
      a_line[i] = lines[0][8 + i];
      b_line[i] = lines[1][8 + i];
      c_line[i] = lines[2][8 + i];
    end
    same_edge_round(0, 1, 2, pages[0], local_to_color(9), a_line, b_line, c_line, fences[2], 0,
                    ids, cores);
    check(probe_changes >= 3, $sformatf("at most %0d filter entries changed at one edge",
                                        probe_changes));

    // round 2: a = 2 sets again, b = 3 retires, c = 1 ends
    op = mig_make(MIG_FILTER_SET, 3, 1'b0, pages[3]);
    op.new_color = local_to_color(12);
    mig_do(op, rsp);
    mig_drain(3, pages[3]);
    rename_keep_fence(3, pages[3], fences[3]);
    for (int i = 0; i < 4; i++) begin
      a_line[i] = lines[2][16 + i];
      b_line[i] = lines[3][8 + i];
      c_line[i] = lines[1][16 + i];
    end
    same_edge_round(2, 3, 1, pages[2], local_to_color(11), a_line, b_line, c_line, fences[1], 2,
                    ids, cores);

    // round 3 ends context 3 alone, with a read of its page at the edge
    req_fifo.push_back(fences[3]);
    ids.push_back(send_req(12, REQ_RD_SHARED, lines[3][30]));
    cores.push_back(12);
    repeat (40) @(posedge clk);
    check(!entry_valid(3, 1'b0), "retiring entry of context 3 left after its last fence");

    // contexts 0 and 2 finish their moves; their held reads go to D
    for (int x = 0; x <= 2; x += 2) begin
      mig_do(mig_make(MIG_FILTER_SET, x, 1'b1, new_pages[x]), rsp);
      mig_drain(x, pages[x]);
      mig_commit_release(x, pages[x], new_pages[x], forwards);
      wait_retired(x, pages[x]);
    end
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], r);
      check(r.op == DN_DATA, $sformatf("read %0d answered %s", i, r.op.name()));
    end
    wait_idle();
    for (int x = 0; x < NUM_MIG_CTX; x++) begin
      check(!entry_valid(x, 1'b0) && !entry_valid(x, 1'b1),
            $sformatf("filter entry of context %0d left", x));
    end
    check(dut.u_page_filter.u_hold_buf.count_q == 0, "hold buffer entries left");
    probe_report();
    check_no_faults("same edge");
  endtask

  // ==========================================================================
  // Directed: two holds at the last free entry in adjacent cycles
  // ==========================================================================

  task automatic test_issue_hold_last();
    int            ctx = 2;
    tsp_color_t    s_color = local_to_color(7);
    tsp_color_t    d_color = local_to_color(8);
    tsp_line_t     s_lines[LINES_PER_PAGE];
    tsp_line_t     d_lines[LINES_PER_PAGE];
    tsp_page_t     s_page;
    tsp_page_t     d_page;
    tsp_mig_rsp_t  rsp;
    tsp_mig_op_t   op;
    tsp_txn_id_t   ids[$];
    int            cores[$];
    tsp_dn_msg_t   r;
    int            forwards;
    int            retries;

    mig_start_test();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      s_lines[i] = page_line_of(s_color, 730, s_color, i);
      d_lines[i] = page_line_of(s_color, 730, d_color, i);
    end
    s_page = line_page(s_lines[0]);
    d_page = line_page(d_lines[0]);
    op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
    op.new_color = d_color;
    mig_do(op, rsp);
    mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);

    // 31 entries taken, then two reads in adjacent cycles
    for (int i = 0; i < HOLD_ENTRIES - 1; i++) begin
      ids.push_back(send_req(i % 15, REQ_RD_SHARED, s_lines[i]));
      cores.push_back(i % 15);
    end
    repeat (60) @(posedge clk);
    check(dut.u_page_filter.u_hold_buf.count_q == HOLD_ENTRIES - 1,
          $sformatf("%0d entries held, expected %0d", dut.u_page_filter.u_hold_buf.count_q,
                    HOLD_ENTRIES - 1));
    retries = retry_count;
    for (int i = 0; i < 2; i++) begin
      ids.push_back(send_req(15, REQ_RD_SHARED, s_lines[40 + i]));
      cores.push_back(15);
    end
    repeat (6) @(posedge clk);
    check(probe_last_entry != 0, "no hold met the last entry with a write still to come");
    check(probe_last_held == 0, "a second hold took the last entry");
    check(probe_hold_max == HOLD_ENTRIES, $sformatf("hold buffer reached %0d entries", probe_hold_max));
    check(retry_count > retries, "the second read was not retried");

    mig_drain(ctx, s_page);
    mig_commit_release(ctx, s_page, d_page, forwards);
    check(forwards >= HOLD_ENTRIES, $sformatf("%0d held requests forwarded", forwards));
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], r);
      check(r.op == DN_DATA, $sformatf("request %0d answered %s", i, r.op.name()));
    end
    wait_retired(ctx, s_page);
    wait_idle();
    check(probe_hold_max <= HOLD_ENTRIES, "hold buffer over its size");
    probe_report();
    check_no_faults("hold at the last entry");
  endtask

  // ==========================================================================
  // Directed: a set frees after an op that writes no tag row
  // ==========================================================================

  // A stale Evict and a read hit that finds the directory unchanged queue no
  // row write. A read of the same set follows each within 12 cycles and must
  // still issue. The reference model gives every response.
  task automatic test_issue_set_free();
    tsp_set_t    set = pick_set(6);
    tsp_line_t   c = make_line(set, 60);
    tsp_line_t   e = make_line(set, 61);
    tsp_txn_id_t first;
    tsp_txn_id_t second;
    tsp_txn_id_t after;
    tsp_dn_msg_t rsp;

    req_expect(6, REQ_RD_SHARED, c, DN_DATA, GRANT_E, 1, 1'b0, "RdShared miss");
    req_expect(2, REQ_RD_SHARED, e, DN_DATA, GRANT_E, 1, 1'b0, "RdShared miss");
    wait_idle();

    for (int gap = 0; gap <= 12; gap += 4) begin
      int reader = 8 + gap / 4;
      // stale Evict: the owner is gone by the time it issues
      first  = send_req(7, REQ_RD_SHARED, c);
      second = send_req(6, REQ_EVICT, c);
      repeat (gap) @(posedge clk);
      after = send_req(reader, REQ_RD_SHARED, e);
      wait_rsp(7, first, rsp);
      wait_rsp(6, second, rsp);
      expect_rsp(rsp, DN_ACK, GRANT_I, "stale Evict");
      wait_rsp(reader, after, rsp);
      check(rsp.op == DN_DATA, $sformatf("read after a stale Evict, gap %0d: %s", gap, rsp.op.name()));
      wait_idle();

      // a sharer that dropped the line silently reads it again, then the set
      core_drop_shared(7, c);
      first = send_req(7, REQ_RD_SHARED, c);
      repeat (gap) @(posedge clk);
      after = send_req(reader + 4, REQ_RD_SHARED, e);
      wait_rsp(7, first, rsp);
      check(rsp.op == DN_DATA, $sformatf("read hit of a sharer: %s", rsp.op.name()));
      wait_rsp(reader + 4, after, rsp);
      check(rsp.op == DN_DATA, $sformatf("read after an unchanged hit, gap %0d: %s", gap,
                                         rsp.op.name()));
      wait_idle();

      // core 6 owns c again for the next round
      req_expect(7, REQ_EVICT, c, DN_ACK, GRANT_I, 0, 1'b0, "Evict");
      core_drop_shared(reader, e);
      core_drop_shared(reader + 4, e);
      do_req(6, REQ_RD_SHARED, c, rsp);
      check(rsp.op == DN_DATA, $sformatf("read of c again: %s", rsp.op.name()));
    end
    wait_idle();
    probe_report();
    check_no_faults("set free");
  endtask

  // ==========================================================================
  // Directed: a check taken for the head that replaces a popped one
  // ==========================================================================

  // Requests and completions of one set follow each other, so that the head
  // that replaces a popped one was checked before the popped op issued.
  // The issue cycle must add that op's set.
  task automatic test_issue_pop_check();
    tsp_txn_id_t ids[$];
    int          cores[$];
    tsp_dn_msg_t rsp;

    for (int round = 0; round < 8; round++) begin
      tsp_set_t set = pick_set(8 + round);
      // two misses of one set, whose memory reads are let go together so that
      // their fills meet in the completion stage
      mem_lat_min   = 60;
      mem_lat_max   = 60;
      mem_rd_bp_pct = 100;
      for (int i = 0; i < 2; i++) begin
        ids.push_back(send_req(i, REQ_RD_SHARED, make_line(set, 100 + 4 * round + i)));
        cores.push_back(i);
      end
      repeat (30) @(posedge clk);
      mem_rd_bp_pct = 0;
      wait_idle();
      // then two hits of that set in adjacent cycles
      for (int i = 0; i < 2; i++) begin
        ids.push_back(send_req(2 + i, REQ_RD_SHARED, make_line(set, 100 + 4 * round + i)));
        cores.push_back(2 + i);
      end
      wait_idle();
    end
    mem_lat_min = 50;
    mem_lat_max = 66;
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], rsp);
      check(rsp.op == DN_DATA, $sformatf("read %0d answered %s", i, rsp.op.name()));
    end
    check(probe_pop_in != 0, "no request head followed a popped request of its set");
    check(probe_pop_cmp != 0, "no completion head followed a popped completion of its set");
    check(probe_pop_issued == 0,
          $sformatf("%0d heads issued beside the popped op of their set", probe_pop_issued));
    probe_report();
    check_no_faults("pop check");
  endtask

  // ==========================================================================
  // Directed: a hold granted in the cycle a list is read for the last time
  // ==========================================================================

  // Each round moves a fresh page. An old-name read meets S's walk at a
  // different cycle, and a new-name read meets D's take of MIG_RELEASE with
  // an empty list at a different cycle. Before the drain, a read of another
  // page and a read of the held page follow each other, so the second is
  // checked as the head that replaces a popped one.
  task automatic test_issue_hold_edge();
    tsp_mig_rsp_t rsp;
    tsp_mig_op_t  op;
    tsp_req_msg_t fence;
    tsp_txn_id_t  ids[$];
    int           cores[$];
    tsp_dn_msg_t  r;
    int           forwards;

    mig_start_test();
    for (int round = 0; round < 8; round++) begin
      int         ctx = round % NUM_MIG_CTX;
      tsp_color_t s_color = local_to_color(1 + round % 6);
      tsp_color_t d_color = local_to_color(9 + round % 6);
      tsp_line_t  s_lines[LINES_PER_PAGE];
      tsp_line_t  d_lines[LINES_PER_PAGE];
      tsp_page_t  s_page;
      tsp_page_t  d_page;

      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        s_lines[i] = page_line_of(s_color, 740 + round, s_color, i);
        d_lines[i] = page_line_of(s_color, 740 + round, d_color, i);
      end
      s_page = line_page(s_lines[0]);
      d_page = line_page(d_lines[0]);
      op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
      op.new_color = d_color;
      mig_do(op, rsp);
      mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);

      ids.push_back(send_req(1, REQ_RD_SHARED, s_lines[0]));
      cores.push_back(1);
      ids.push_back(send_req(2, REQ_RD_SHARED, make_line(pick_set(20 + round), 200 + round)));
      cores.push_back(2);
      ids.push_back(send_req(3, REQ_RD_SHARED, s_lines[1]));
      cores.push_back(3);
      repeat (30) @(posedge clk);
      check(!txns[txn_key(3, ids[ids.size()-1])].done, "read of the held page answered in HOLD");
      mig_drain(ctx, s_page);
      rename_keep_fence(ctx, s_page, fence, 4);

      // S: the walk forwards two requests; the old-name read comes round cycles later
      @(negedge clk);
      mig_valid = 1'b1;
      mig_op    = mig_make(MIG_RELEASE, ctx, 1'b0, s_page);
      #0.1ns;
      while (!mig_ready) begin
        @(negedge clk);
        #0.1ns;
      end
      @(negedge clk);
      mig_valid = 1'b0;
      repeat (round % 4) @(negedge clk);
      ids.push_back(send_old_name(4, d_lines[2], s_lines[2]));
      cores.push_back(4);
      req_fifo.push_back(fence);
      forwards = 0;
      begin
        tsp_mig_fwd_t fwd;
        longint       start = cyc;
        forever begin
          int found = -1;
          foreach (mig_rsp_q[i]) begin
            if (found < 0 && mig_rsp_q[i].ctx == MIG_CTX_W'(ctx) &&
                mig_rsp_q[i].op inside {MIG_FORWARD, MIG_RELEASE}) found = i;
          end
          if (found >= 0) begin
            rsp = mig_rsp_q[found];
            mig_rsp_q.delete(found);
            if (rsp.op == MIG_RELEASE) break;
            forwards++;
            fwd            = '0;
            fwd.ctx        = MIG_CTX_W'(ctx);
            fwd.line_index = rsp.line_index;
            fwd.req        = rsp.req;
            fwd.part       = rsp.state.part;
            fwd.data       = rsp.data;
            fwd.poison     = rsp.poison;
            mig_fwd_send(fwd);
          end else begin
            if (cyc - start > 20000) begin
              fail("RELEASE in S did not end");
              break;
            end
            @(posedge clk);
          end
        end
      end
      check(forwards >= 2, $sformatf("%0d requests forwarded, expected 2 or 3", forwards));
      repeat (20) @(posedge clk);

      // D: a new-name read reaches the grant about when D takes MIG_RELEASE
      @(negedge clk);
      ids.push_back(send_req(5, REQ_RD_SHARED, d_lines[8]));
      cores.push_back(5);
      repeat (round % 4) @(negedge clk);
      mig_do(mig_make(MIG_RELEASE, ctx, 1'b1, d_page), rsp);
      check(rsp.done, "RELEASE in D answered with done = 0");
      wait_retired(ctx, s_page);
      wait_idle();
      check(!entry_valid(ctx, 1'b0) && !entry_valid(ctx, 1'b1),
            $sformatf("filter entries of context %0d left", ctx));
    end
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], r);
      check(r.op == DN_DATA, $sformatf("read %0d answered %s", i, r.op.name()));
    end
    check(dut.u_page_filter.u_hold_buf.count_q == 0, "hold buffer entries left");
    check(probe_walk_end != 0, "no hold met the last cycle of S's walk");
    check(probe_take_release != 0, "no hold met D's take of MIG_RELEASE");
    check(probe_pop_filtered != 0, "no filtered head followed a popped request");
    probe_report();
    check_no_faults("hold at the edge");
  endtask

  // ==========================================================================
  // Directed: Retry answers while DN stalls
  // ==========================================================================

  // Reads of a retiring page are retried. DN stops for 200 cycles while a
  // second context sends its SnpRename; the Retry queue fills, and requests
  // wait at the filter check. When DN opens, the SnpRename leaves behind at
  // most the Retries already queued, and every read is answered in the end.
  int unsigned retry_takes;
  int unsigned dn_retries;
  int          retry_takes_at_rename;
  int          dn_retries_at_rename;
  int          dn_rename_at;

  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.u_page_filter.mig_take && dut.u_page_filter.mig_i.op == MIG_RENAME &&
          retry_takes_at_rename < 0) begin
        retry_takes_at_rename = retry_takes + dut.u_page_filter.take_retry;
      end
      if (dut.u_page_filter.take_retry) retry_takes++;
      if (dn_valid && dn_ready && dn_msg.op == DN_RETRY) dn_retries++;
      if (dn_valid && dn_ready && dn_msg.op == DN_SNP_RENAME && dn_rename_at < 0) begin
        dn_rename_at         = 1;
        dn_retries_at_rename = dn_retries;
      end
    end
  end

  task automatic test_issue_retry_dn();
    tsp_line_t     lines[2][LINES_PER_PAGE];
    tsp_line_t     news[2][LINES_PER_PAGE];
    tsp_page_t     pages[2];
    tsp_mig_rsp_t  rsp;
    tsp_mig_op_t   op;
    tsp_req_msg_t  fences[$];
    tsp_txn_id_t   ids[$];
    int            cores[$];
    tsp_dn_msg_t   r;
    int            forwards;
    int            retries;

    mig_start_test();
    for (int p = 0; p < 2; p++) begin
      for (int i = 0; i < LINES_PER_PAGE; i++) begin
        lines[p][i] = page_line_of(local_to_color(3 + p), 760, local_to_color(3 + p), i);
        news[p][i]  = page_line_of(local_to_color(3 + p), 760, local_to_color(11 + p), i);
      end
      pages[p] = line_page(lines[p][0]);
    end

    // context 0 renames with every fence held back, and its S entry retires
    op = mig_make(MIG_FILTER_SET, 0, 1'b0, pages[0]);
    op.new_color = local_to_color(11);
    mig_do(op, rsp);
    mig_drain(0, pages[0]);
    req_gap_pct = 100;
    mig_do(mig_make(MIG_RENAME, 0, 1'b0, pages[0]), rsp);
    for (int c = 0; c < NUM_CORES; c++) fences.push_back(keep_fence(c));
    release_s(0, pages[0], forwards);

    // context 1 holds and is about to rename
    op = mig_make(MIG_FILTER_SET, 1, 1'b0, pages[1]);
    op.new_color = local_to_color(12);
    mig_do(op, rsp);
    mig_drain(1, pages[1]);

    // Each core's old-name read goes ahead of its fence. DN stops, the reads
    // are retried until the Retry queue is full, and context 1 renames.
    retries = retry_count;
    for (int c = 0; c < NUM_CORES; c++) begin
      ids.push_back(send_old_name(c, news[0][c], lines[0][c]));
      cores.push_back(c);
    end
    foreach (fences[i]) req_fifo.push_back(fences[i]);
    dn_bp_pct   = 100;
    req_gap_pct = 0;
    repeat (20) @(posedge clk);
    retry_takes_at_rename = -1;
    mig_send(mig_make(MIG_RENAME, 1, 1'b0, pages[1]));
    repeat (200) @(posedge clk);
    dn_rename_at = -1;
    dn_bp_pct = 0;
    mig_wait(1, MIG_RENAME, rsp);
    check(rsp.done, "RENAME answered with done = 0");
    check(retry_takes_at_rename >= 0 && dn_retries_at_rename == retry_takes_at_rename,
          $sformatf("SnpRename left behind %0d Retries, %0d were granted before the RENAME",
                    dn_retries_at_rename, retry_takes_at_rename));
    check(retry_count - retries >= NUM_CORES, $sformatf("%0d Retry answers", retry_count - retries));

    // the fences end context 0, and the reads are served under the new name
    wait_retired(0, pages[0]);
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], r);
      check(r.op == DN_DATA, $sformatf("read %0d answered %s", i, r.op.name()));
    end
    mig_do(mig_make(MIG_FILTER_SET, 1, 1'b1, line_page(news[1][0])), rsp);
    mig_commit_release(1, pages[1], line_page(news[1][0]), forwards);
    wait_retired(1, pages[1]);
    wait_idle();
    probe_report();
    check_no_faults("Retry with DN stalled");
  endtask
