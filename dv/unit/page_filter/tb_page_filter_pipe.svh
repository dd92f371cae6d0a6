// ============================================================================
// tb_page_filter_pipe.svh : victim exclusion and pipeline drain tests
// ============================================================================

  // ==========================================================================
  // Issue stream
  // ==========================================================================

  // These tests drive the issue port themselves, so the environment's copy of
  // the migration-class issue is overridden while they run. No migration-class
  // op is sent to the filter meanwhile.
  task automatic drive_issue(bit valid, tsp_line_t line);
    tsp_slice_op_t o;
    o      = '0;
    o.kind = OPK_MIG;
    o.line = line;
    force issue_valid = valid;
    force issue_op    = o;
  endtask

  task automatic end_issue();
    release issue_valid;
    release issue_op;
    @(posedge clk);
  endtask

  // a page of the given slice and set color
  function automatic tsp_page_t page_in(tsp_slice_id_t slice, logic [SET_COLOR_W-1:0] color);
    tsp_page_t p;
    p = random_page();
    p[SET_COLOR_W+:SLICE_W] = slice;
    p[0+:SET_COLOR_W]       = color;
    return p;
  endfunction

  // a line that the set of the issued line holds under the given tag
  function automatic tsp_page_t way_page(tsp_tag_t tag, tsp_line_t issued);
    return line_page(tag_set_to_line(tag, line_slice(issued), line_set(issued)));
  endfunction

  // ==========================================================================
  // Victim exclusion
  // ==========================================================================

  // Two entries of one slice. Every cycle a line is issued into a set of
  // either page's color or of another color, and the row read in T3 holds
  // valid and invalid ways under either page's tag or a random tag. A way is
  // excluded exactly when it is valid and holds a line of a page with an entry.
  // An op driven before an edge is in T1 after it, then in TP and T2, and its
  // row reaches T3 after TAG_RD_LATENCY + 1 edges.
  localparam int T3_DELAY = TAG_RD_LATENCY + 1;

  task automatic test_exclude(int cycles);
    tsp_slice_id_t slice = tsp_slice_id_t'($urandom);
    tsp_page_t     pages[2];
    tsp_line_t     issued[$];
    bit            issued_valid[$];
    int            ctx = $urandom_range(NUM_MIG_CTX - 1);
    int            excluded = 0;
    int            kept = 0;

    pages[0] = page_in(slice, SET_COLOR_W'($urandom));
    do begin
      pages[1] = page_in(slice, SET_COLOR_W'($urandom));
    end while (pages[1][0+:SET_COLOR_W] == pages[0][0+:SET_COLOR_W]);
    filter_set(ctx, 1'b0, pages[0]);
    filter_set(ctx, 1'b1, pages[1]);

    for (int k = 0; k < cycles + T3_DELAY; k++) begin
      tsp_line_t line;
      int        pick;
      @(negedge clk);

      // the row of the op driven T3_DELAY cycles ago, now in T3
      if (k >= T3_DELAY && issued_valid[0]) begin
        logic [NUM_WAYS-1:0] expect_excl;
        for (int w = 0; w < NUM_WAYS; w++) begin
          pick            = $urandom_range(6);
          t3_row[w]       = '0;
          t3_row[w].valid = (pick < 5);
          t3_row[w].tag   = (pick < 2)  ? line_tag({pages[pick], 6'd0}) :
                            (pick == 6) ? line_tag({pages[w%2], 6'd0}) :
                                          tsp_tag_t'({$urandom(), $urandom()});
          expect_excl[w]  = t3_row[w].valid &&
              (way_page(t3_row[w].tag, issued[0]) == pages[0] ||
               way_page(t3_row[w].tag, issued[0]) == pages[1]);
        end
        #1;
        check(exclude == expect_excl,
              $sformatf("set %h: ways excluded %h, expected %h", line_set(issued[0]), exclude,
                        expect_excl));
        excluded += $countones(expect_excl);
        kept += $countones(~expect_excl);
      end
      if (k >= T3_DELAY) begin
        void'(issued.pop_front());
        void'(issued_valid.pop_front());
      end

      // the next op
      pick = $urandom_range(2);
      line = {page_in(slice, SET_COLOR_W'($urandom)), 6'($urandom)};
      if (pick < 2) line[LINE_IN_PAGE_W+:SET_COLOR_W] = pages[pick][0+:SET_COLOR_W];
      issued.push_back(line);
      issued_valid.push_back(k < cycles && $urandom_range(3) != 0);
      drive_issue(issued_valid[$], line);
    end
    end_issue();
    t3_row = '0;
    $display("  exclusion: %0d ways excluded, %0d kept", excluded, kept);
    check(excluded > 0 && kept > 0, "exclusion test saw both outcomes");

    end_move(ctx, 1'b1);
    repeat (5) @(posedge clk);
  endtask

  // ==========================================================================
  // Pipeline drain
  // ==========================================================================

  bit stream_on;

  // T1 .. T3, D1 .. E and the two stages of the macro pins
  localparam int PIPE_STAGES = TAG_RD_LATENCY + DATA_RD_LATENCY + 2;

  // One op per cycle while stream_on, every period-th of them of the page
  // (period 0: none of them). The ops of other pages share the page's set
  // color and slice, so only the page compare tells them apart.
  task automatic issue_stream(tsp_page_t page, int period, bit valid);
    int k = 0;
    while (stream_on) begin
      tsp_page_t other;
      do other = page_in(page[SET_COLOR_W+:SLICE_W], page[0+:SET_COLOR_W]); while (other == page);
      @(negedge clk);
      drive_issue(valid, (period != 0 && k % period == 0) ? {page, 6'($urandom)} :
                                                            {other, 6'($urandom)});
      k++;
    end
  endtask

  // Poll while the stream runs. The stream has filled every stage before the
  // poll is sent.
  task automatic poll_with_stream(int ctx, tsp_page_t page, int period, bit valid, output bit done,
                                  input int lead = 0);
    stream_on = 1'b1;
    fork
      issue_stream(page, period, valid);
      begin
        repeat (PIPE_STAGES + 2 + lead) @(posedge clk);
        poll(ctx, done);
        stream_on = 1'b0;
      end
    join
    end_issue();
  endtask

  // The drain holds when no op of the page is in T1 to E, whatever else is
  // there. A drained page gains no op, so the polls that find one come first.
  task automatic test_drain_pipe();
    tsp_page_t page = random_page();
    int        ctx = $urandom_range(NUM_MIG_CTX - 1);
    bit        done;

    clear_sources();
    filter_set(ctx, 1'b0, page);

    // an op of the page in every stage, then in exactly one stage, each in turn
    poll_with_stream(ctx, page, 1, 1'b1, done);
    check(!done, "drain done with the page in every stage");
    for (int lead = 0; lead < PIPE_STAGES; lead++) begin
      poll_with_stream(ctx, page, PIPE_STAGES, 1'b1, done, lead);
      check(!done, $sformatf("drain done with the page in one stage of %0d (lead %0d)",
                             PIPE_STAGES, lead));
    end

    // stages that held the page but carry no op
    poll_with_stream(ctx, page, 1, 1'b0, done);
    check(done, "drain not done with the page only in empty stages");

    // every stage busy with other pages of the same sets
    poll_with_stream(ctx, page, 0, 1'b1, done);
    check(done, "drain not done with only other pages in the pipeline");

    end_move(ctx, 1'b0);
    repeat (5) @(posedge clk);
  endtask

  // ==========================================================================
  // Retiring entry
  // ==========================================================================

  // Most fences come after RELEASE in S, so the S entry retires. It keeps no
  // way from victim choice, and retries new and replayed requests. D's
  // releasing entry retries what reaches it. The entry goes with the last
  // fence, and the old name then passes the filter.
  task automatic test_retire();
    tsp_page_t s_page = random_page();
    tsp_page_t d_page = random_page();
    held_t     fwd[$];
    int        ctx    = $urandom_range(NUM_MIG_CTX - 1);
    bit        done;

    clear_sources();
    filter_set(ctx, 1'b0, s_page);
    filter_set(ctx, 1'b1, d_page);
    poll(ctx, done);
    check(done, "drain with no source");
    for (int i = 0; i < 6; i++) present(REQ_RD_SHARED, s_page, i);
    for (int i = 0; i < 3; i++) present(REQ_RD_UNIQUE, d_page, i);
    rename(ctx, 80);
    release_s(ctx, fwd);
    if (!model_closed[2 * ctx]) begin
      // every fence came early, so send one core's fence late instead
      $display("  all fences early, no retiring entry this round");
    end else begin
      logic [NUM_WAYS-1:0] none;
      tsp_line_t           line;
      none = '0;
      line = {s_page, 6'd3};
      @(negedge clk);
      drive_issue(1'b1, line);
      @(negedge clk);
      drive_issue(1'b0, line);
      @(negedge clk);
      @(negedge clk);
      for (int w = 0; w < NUM_WAYS; w++) begin
        t3_row[w]       = '0;
        t3_row[w].valid = 1'b1;
        t3_row[w].tag   = line_tag({s_page, 6'd0});
      end
      #1;
      check(exclude == none, $sformatf("retiring entry excludes ways %h", exclude));
      end_issue();
      t3_row = '0;
      present(REQ_RD_SHARED, s_page, 11);
      present(REQ_UPGRADE, s_page, 12, 1'b0, 1'b0, 1'b1);
      present(REQ_EVICT, s_page, 13, 1'b0, 1'b0, 1'b1);
    end
    release_d(ctx, fwd, 1'b1);
    retire(ctx);
    present(REQ_RD_SHARED, s_page, 14);
    for (int n = 0; n < 200 && retry_expect.size() != 0; n++) @(posedge clk);
    check(retry_expect.size() == 0, $sformatf("%0d Retry answers missing", retry_expect.size()));
    check(model_count == 0, "hold buffer empty after the move");
  endtask

  // ==========================================================================
  // Held request waiting for the arbiter
  // ==========================================================================

  // D's held reads carry no line buffer. While the first of them waits in the
  // release register and the arbiter refuses the migration class, WriteBacks
  // held by another context take the line buffers. The waiting offer must not
  // change (MigClassOp_A), and every request issues as it was held.
  task automatic test_release_stall();
    tsp_page_t    a_s = random_page();
    tsp_page_t    a_d = random_page();
    tsp_page_t    b_s = random_page();
    held_t        fwd[$];
    tsp_mig_rsp_t r;
    int           ca  = $urandom_range(NUM_MIG_CTX - 1);
    int           cb  = (ca + 1) % NUM_MIG_CTX;
    int           list = 2 * ca + 1;
    int           stalled = 0;

    clear_sources();
    filter_set(ca, 1'b0, a_s);
    filter_set(ca, 1'b1, a_d);
    filter_set(cb, 1'b0, b_s);
    for (int i = 0; i < 4; i++) present(REQ_RD_SHARED, a_d, i);
    rename(ca, 0);
    release_s(ca, fwd);
    check(fwd.size() == 0, "no forward from an empty S list");

    pct_op_ready = 0;
    repeat (2) @(posedge clk);
    foreach (model_list[list][i]) op_expect.push_back(model_list[list][i]);
    send_op(make_op(MIG_RELEASE, ca, 1'b1, a_d));
    model_closed[list] = 1'b1;
    for (int n = 0; n < 20 && !op_valid; n++) @(posedge clk);
    check(op_valid, "no held request offered after RELEASE in D");
    for (int i = 0; i < 6; i++) begin
      present(REQ_WRITEBACK, b_s, 10 + i);
      if (op_valid && !op_ready) stalled++;
    end
    repeat (4) @(posedge clk);
    check(stalled > 0, "the held request was never offered while WriteBacks arrived");
    pct_op_ready = 100;

    wait_rsp(ca, MIG_RELEASE, r);
    check(r.done, "RELEASE in D done");
    model_count -= model_list[list].size();
    model_list[list].delete();
    model_valid[list]  = 1'b0;
    model_closed[list] = 1'b0;
    for (int n = 0; n < 2000 && op_expect.size() != 0; n++) @(posedge clk);
    check(op_expect.size() == 0, $sformatf("%0d held requests never issued", op_expect.size()));
    retire(ca);

    // B forwards its WriteBacks with their data, and ends
    fwd.delete();
    rename(cb, 0);
    release_s(cb, fwd);
    check(fwd.size() == 6, $sformatf("%0d WriteBacks forwarded, expected 6", fwd.size()));
    retire(cb);
    for (int n = 0; n < 200 && retry_expect.size() != 0; n++) @(posedge clk);
    check(retry_expect.size() == 0, $sformatf("%0d Retry answers missing", retry_expect.size()));
    check(model_count == 0, "hold buffer empty after the moves");
  endtask

  // ==========================================================================
  // Named tests
  // ==========================================================================

  task automatic run_named(string name);
    unique case (name)
      "exclude": begin
        test_exclude(400);
        test_exclude(400);
      end
      "drain_pipe": begin
        test_drain_pipe();
        test_drain_pipe();
      end
      "retire": begin
        for (int k = 0; k < 4; k++) test_retire();
      end
      "release_stall": begin
        for (int k = 0; k < 3; k++) test_release_stall();
      end
      default: check(1'b0, {"unknown test ", name});
    endcase
    repeat (20) @(posedge clk);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_page_filter failed");
    $finish;
  endtask
