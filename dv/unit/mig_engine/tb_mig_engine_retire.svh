// ============================================================================
// tb_mig_engine_retire.svh : retiring entry and forward rate tests
// ============================================================================

  // ==========================================================================
  // Test: MIGRATE of a page whose previous move still retires
  // ==========================================================================

  // The first move's retiring entry is refused by many polls. A second
  // MIGRATE of the page sent while it retires completes with BUSY_PAGE, the
  // first completes OK after the retire poll says done, and a third MIGRATE
  // after that completion moves the page back.
  task automatic test_busy_retire();
    logic [35:0] page;
    int          first;
    page = pick_page(50, 8'h2c);
    max_retire_polls = 0;
    fill_page(page, 8'h2c, 24, 6);
    dest_of[page] = 8'h9d;
    tag_page[8'h80] = page;
    cmd_q.push_back('{tag: 8'h80, page: page, color: 8'h9d});
    while (!(moves.exists(page) && moves[page].cleared)) @(posedge clk);
    moves[page].retire_polls = 6;
    repeat (4) @(posedge clk);
    check(moves.exists(page), "move ended before the retire polls");
    push(8'h81, page, 8'h44);
    wait_cpls(2);
    first = find_cpl(8'h81, CPL_BUSY_PAGE);
    check(first >= 0, "MIGRATE of a retiring page does not complete with BUSY_PAGE");
    check(first == 0, "BUSY_PAGE does not come before the retiring move's completion");
    expect_cpl(8'h80, CPL_OK, 32'h2c);
    check(!moves.exists(page), "retiring move still open after its completion");
    cpls.delete();
    single_move(8'h82, page, 8'h2c, 24, 6);
    wait_cpls(1);
    expect_cpl(8'h82, CPL_OK, 32'h9d);
    max_retire_polls = 2;
  endtask

  // ==========================================================================
  // Test: forwards cross the engine at one per cycle
  // ==========================================================================

  longint unsigned fwd_first;
  longint unsigned fwd_last;
  int              fwd_count = 0;

  always @(posedge clk) begin
    if (rst_n && (|(fwd_valid & fwd_ready))) begin
      if (fwd_count == 0) fwd_first = cycle;
      fwd_last = cycle;
      fwd_count++;
    end
  end

  // S answers RELEASE with 24 forwards that are all due in one cycle, and D
  // is always ready, so every forward reaches D in the cycle after the one
  // before it.
  task automatic test_fwd_rate();
    logic [35:0] page;
    max_forwards  = 24;
    fwd_ready_pct = 100;
    rsp_min_lat   = 3;
    rsp_max_lat   = 3;
    for (int k = 0; k < 3; k++) begin
      page = pick_page(60 + k, 8'($urandom));
      fill_page(page, page[7:0], 8, 2);
      force_forwards[page] = 24;
      cpls.delete();
      fwd_count = 0;
      push(8'h90 + 8'(k), page, page[7:0] ^ 8'h5a);
      wait_cpls(1);
      expect_cpl(8'h90 + 8'(k), CPL_OK, 32'(page[7:0]));
      $display("  %0d forwards to D in %0d cycles", fwd_count, fwd_last - fwd_first + 1);
      check(fwd_count == 24, $sformatf("%0d of 24 forwards reached D", fwd_count));
      check(fwd_last - fwd_first + 1 == 24,
            $sformatf("24 forwards took %0d cycles at D, one per cycle expected",
                      fwd_last - fwd_first + 1));
    end
    max_forwards  = 3;
    fwd_ready_pct = 60;
  endtask

  // ==========================================================================
  // Test: a victim whose own previous move still retires
  // ==========================================================================

  // Page P moves away from its original color and its S entry retires for
  // many polls. Its table entry is no longer moving, and is the only
  // return-permitted one of its full set, so a MIGRATE of another page of the
  // set picks P as its victim meanwhile. The victim move waits before HOLD
  // until P's first move has completed, which the slice models check, and
  // then moves P back.
  task automatic test_victim_retire();
    logic [35:0] p;
    logic [35:0] q;
    int          w;
    int          held_cycles;
    p = pick_page(70, 8'h3a);
    max_retire_polls = 0;
    fill_page(p, 8'h3a, 30, 8);
    dest_of[p] = 8'hb6;
    tag_page[8'ha0] = p;
    cmd_q.push_back('{tag: 8'ha0, page: p, color: 8'hb6});
    while (!(moves.exists(p) && moves[p].cleared)) @(posedge clk);
    moves[p].retire_polls = 30;
    // P's entry is return-permitted, every other way of its set is taken
    w = tt_hit(p);
    check(w >= 0, "no table entry for the moved page");
    if (w >= 0) tt[p[9:0]][w].permitted = 1;
    for (int k = 0; k < TT_WAYS_MODEL; k++) begin
      if (k != w) begin
        logic [35:0] other;
        other = {p[35:10] + 26'(k + 1), p[9:0]};
        tt[p[9:0]][k] = '{1, other, 8'h70 + 8'(k), 0, 0};
      end
    end
    q = {p[35:10] + 26'h200, p[9:0]};
    fill_page(q, q[7:0], 12, 3);
    push(8'ha1, q, 8'h21);
    // the victim move waits while P's first move retires
    held_cycles = 0;
    for (int n = 0; n < 2000 && victims_waited == 0 && moves.exists(p); n++) @(posedge clk);
    // The netlist has no context phases to read, so the hold is counted in the RTL only.
    while (victim_wait.exists(p)) begin
`ifndef TSP_GATE_LEVEL
      for (int k = 0; k < NUM_MIG_CTX; k++) begin
        if (u_dut.phase[k] == tsp_mig_pkg::MC_FILTER_S && u_dut.move_valid[k] && u_dut.move_page[k] == p) held_cycles++;
      end
`endif
      @(posedge clk);
    end
    check(victims_waited == 1, $sformatf("%0d victims picked while retiring", victims_waited));
`ifndef TSP_GATE_LEVEL
    $display("  victim move of a retiring page held for %0d cycles", held_cycles);
    check(held_cycles > 0, "the victim move never waited for the retiring move");
`endif
    wait_cpls(3, 200000);
    expect_cpl(8'ha0, CPL_OK, 32'h3a);
    expect_cpl(8'ha1, CPL_VICTIM_MOVED, p[31:0]);
    expect_cpl(8'ha1, CPL_OK, 32'(q[7:0]));
    check(find_cpl(8'ha0, CPL_OK) < find_cpl(8'ha1, CPL_VICTIM_MOVED),
          "the victim move completed before the move it waited for");
    check(tt_hit(p) < 0, "victim entry not freed");
    check(moves.size() == 0, $sformatf("%0d moves never ended", moves.size()));
    max_retire_polls = 2;
  endtask
