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
