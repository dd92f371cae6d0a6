// ============================================================================
// tb_slice_mig_tests.svh : page moves driven as the engine would
// ============================================================================

  // ==========================================================================
  // Engine driver
  // ==========================================================================

  tsp_mig_rsp_t mig_rsp_q[$];
  tsp_dn_msg_t  rename_log[$];

  initial begin
    mig_valid     = 1'b0;
    mig_op        = '0;
    mig_fwd_valid = 1'b0;
    mig_fwd       = '0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mig_rsp_ready <= 1'b0;
    end else begin
      if (mig_rsp_valid && mig_rsp_ready) begin
        last_progress = cyc;
        mig_rsp_q.push_back(mig_rsp);
        if (trace) $display("[%0d] MIG RSP %s ctx %0d done %0b index %0d valid %0b", cyc,
                            mig_rsp.op.name(), mig_rsp.ctx, mig_rsp.done, mig_rsp.line_index,
                            mig_rsp.state.valid);
      end
      mig_rsp_ready <= init_done && ($urandom_range(99) >= mig_rsp_bp_pct);
    end
  end

  // The operation changes at the falling edge, so the rising edge sees it settled.
  task automatic mig_send(tsp_mig_op_t op);
    @(negedge clk);
    mig_valid = 1'b1;
    mig_op    = op;
    #0.1ns;
    while (!mig_ready) begin
      @(negedge clk);
      #0.1ns;
    end
    @(negedge clk);
    last_progress = cyc;
    mig_valid = 1'b0;
  endtask

  // forwards to D have their own port and no answer
  task automatic mig_fwd_send(tsp_mig_fwd_t fwd);
    @(negedge clk);
    mig_fwd_valid = 1'b1;
    mig_fwd       = fwd;
    #0.1ns;
    while (!mig_fwd_ready) begin
      @(negedge clk);
      #0.1ns;
    end
    @(negedge clk);
    last_progress = cyc;
    mig_fwd_valid = 1'b0;
  endtask

  // oldest answer of one context and operation
  task automatic mig_wait(int ctx, tsp_mig_op_e op, output tsp_mig_rsp_t rsp,
                          input int limit = 20000);
    longint start = cyc;
    forever begin
      foreach (mig_rsp_q[i]) begin
        if (mig_rsp_q[i].ctx == MIG_CTX_W'(ctx) && mig_rsp_q[i].op == op) begin
          rsp = mig_rsp_q[i];
          mig_rsp_q.delete(i);
          return;
        end
      end
      if (cyc - start > limit) begin
        fail($sformatf("no %s answer for context %0d after %0d cycles", op.name(), ctx, limit));
        rsp = '0;
        return;
      end
      @(posedge clk);
    end
  endtask

  function automatic tsp_mig_op_t mig_make(tsp_mig_op_e op, int ctx, bit dest, tsp_page_t page,
                                           int index = 0);
    tsp_mig_op_t m;
    m            = '0;
    m.op         = op;
    m.ctx        = MIG_CTX_W'(ctx);
    m.role_dest  = dest;
    m.page       = page;
    m.line_index = tsp_line_index_t'(index);
    return m;
  endfunction

  task automatic mig_do(tsp_mig_op_t op, output tsp_mig_rsp_t rsp);
    mig_send(op);
    mig_wait(op.ctx, op.op, rsp);
  endtask

  // ==========================================================================
  // Names of a page under two colors of this slice
  // ==========================================================================

  function automatic tsp_color_t local_to_color(int local_color);
    return {slice_id, LOCAL_COLOR_W'(local_color)};
  endfunction

  function automatic tsp_line_t page_line_of(tsp_color_t shadow, int tag_index, tsp_color_t color,
                                             int index);
    return {shadow, PAGE_TAG_W'(tag_index + 1), color, LINE_IN_PAGE_W'(index)};
  endfunction

  function automatic tsp_line_t renamed(tsp_line_t line, tsp_color_t color);
    tsp_line_t out = line;
    out[COLOR_LSB-LINE_OFFSET_W+:COLOR_W] = color;
    return out;
  endfunction

  // ==========================================================================
  // Core agents: SnpRename
  // ==========================================================================

  // Each core renames every structure that names the page, then sends its
  // rename answer on SRSP and a RenameAck on REQ behind its earlier requests,
  // as a fence.
  function automatic void mig_on_rename(tsp_dn_msg_t msg);
    tsp_page_t   old_page = line_page(msg.line);
    core_line_t  keys[$];
    txn_key_t    tkeys[$];
    tsp_line_t   lines[$];

    rename_log.push_back(msg);
    check(msg.target == '1, $sformatf("SnpRename targets %h", msg.target));
    check(msg.snp_tag.owner == SNP_OWNER_RENAME, "SnpRename tag owner");

    foreach (l1_state[k]) if (line_page(tsp_line_t'(k)) == old_page) keys.push_back(k);
    foreach (keys[i]) begin
      core_line_t nk = {keys[i][CoreLineW-1:LINE_NAME_W], renamed(tsp_line_t'(keys[i]), msg.color)};
      l1_state[nk] = l1_state[keys[i]];
      l1_data[nk]  = l1_data[keys[i]];
      l1_poison[nk] = l1_poison[keys[i]];
      l1_state.delete(keys[i]);
    end
    keys.delete();
    foreach (wb_data[k]) if (line_page(tsp_line_t'(k)) == old_page) keys.push_back(k);
    foreach (keys[i]) begin
      core_line_t nk = {keys[i][CoreLineW-1:LINE_NAME_W], renamed(tsp_line_t'(keys[i]), msg.color)};
      wb_data[nk]   = wb_data[keys[i]];
      wb_poison[nk] = wb_poison[keys[i]];
      wb_data.delete(keys[i]);
      wb_poison.delete(keys[i]);
    end
    keys.delete();
    foreach (evict_fly[k]) if (line_page(tsp_line_t'(k)) == old_page) keys.push_back(k);
    foreach (keys[i]) begin
      evict_fly[{keys[i][CoreLineW-1:LINE_NAME_W], renamed(tsp_line_t'(keys[i]), msg.color)}] = 1'b1;
      evict_fly.delete(keys[i]);
    end
    keys.delete();
    foreach (pend_cnt[k]) if (line_page(tsp_line_t'(k)) == old_page) keys.push_back(k);
    foreach (keys[i]) begin
      pend_cnt[{keys[i][CoreLineW-1:LINE_NAME_W], renamed(tsp_line_t'(keys[i]), msg.color)}] =
          pend_cnt[keys[i]];
      pend_cnt.delete(keys[i]);
    end
    foreach (txns[k]) begin
      if (line_page(txns[k].line) == old_page) begin
        txns[k].line     = renamed(txns[k].line, msg.color);
        txns[k].msg.line = renamed(txns[k].msg.line, msg.color);
      end
    end
    foreach (req_fifo[i]) begin
      if (req_fifo[i].op != REQ_RENAME_ACK && line_page(req_fifo[i].line) == old_page) begin
        req_fifo[i].line = renamed(req_fifo[i].line, msg.color);
      end
    end
    foreach (latest_data[l]) if (line_page(l) == old_page) lines.push_back(l);
    foreach (lines[i]) begin
      latest_data[renamed(lines[i], msg.color)]   = latest_data[lines[i]];
      latest_poison[renamed(lines[i], msg.color)] = latest_poison[lines[i]];
    end

    for (int c = 0; c < NUM_CORES; c++) begin
      tsp_req_msg_t  ack;
      tsp_srsp_msg_t answer;
      answer         = '0;
      answer.kind    = SRSP_RENAME;
      answer.src     = tsp_core_id_t'(c);
      answer.snp_tag = msg.snp_tag;
      srsp_q[c].push_back('{cyc + $urandom_range(srsp_delay_max, 1), answer});
      ack         = '0;
      ack.op      = REQ_RENAME_ACK;
      ack.src     = tsp_core_id_t'(c);
      ack.snp_tag = msg.snp_tag;
      ack.line    = msg.line;
      req_fifo.push_back(ack);
    end
  endfunction

  // ==========================================================================
  // Page setup
  // ==========================================================================

  typedef enum int {
    PAGE_ABSENT = 0,
    PAGE_OWNED  = 1,
    PAGE_DIRTY  = 2,
    PAGE_SHARED = 3
  } page_kind_e;

  // Line i of the page takes kind i mod 4: absent, E in one core, dirty in the
  // cache with no copy, or S in two cores.
  task automatic mig_fill_page(tsp_line_t lines[LINES_PER_PAGE]);
    tsp_dn_msg_t rsp;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      case (page_kind_e'(i % 4))
        PAGE_OWNED: do_req(i % NUM_CORES, REQ_RD_SHARED, lines[i], rsp);
        PAGE_DIRTY: begin
          do_req(i % NUM_CORES, REQ_RD_UNIQUE, lines[i], rsp, 1'b1);
          do_req(i % NUM_CORES, REQ_WRITEBACK, lines[i], rsp);
        end
        PAGE_SHARED: begin
          do_req(1, REQ_RD_SHARED, lines[i], rsp);
          do_req(2, REQ_RD_SHARED, lines[i], rsp);
        end
        default: begin
        end
      endcase
    end
    wait_idle();
  endtask

  task automatic mig_drain(int ctx, tsp_page_t page, int limit = 200);
    tsp_mig_rsp_t rsp;
    for (int n = 0; n < limit; n++) begin
      mig_do(mig_make(MIG_DRAIN_POLL, ctx, 1'b0, page), rsp);
      if (rsp.done) return;
      repeat (20) @(posedge clk);
    end
    fail($sformatf("page %h not drained after %0d polls", page, limit));
  endtask

  // TAKE every line in S and INSTALL the present ones in D
  task automatic mig_move_lines(int ctx, tsp_page_t s_page, tsp_page_t d_page,
                                tsp_line_t s_lines[LINES_PER_PAGE], output int moved,
                                input bit check_data = 1'b1);
    tsp_mig_rsp_t rsp;
    tsp_mig_op_t  op;
    moved = 0;
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      mig_do(mig_make(MIG_LINE_TAKE, ctx, 1'b0, s_page, i), rsp);
      check(rsp.line_index == tsp_line_index_t'(i),
            $sformatf("TAKE answer for line %0d names line %0d", i, rsp.line_index));
      if (!rsp.state.valid) continue;
      moved++;
      if (check_data) check_line_data($sformatf("TAKE of line %0d", i), s_lines[i], rsp.data, rsp.poison);
      op        = mig_make(MIG_LINE_INSTALL, ctx, 1'b1, d_page, i);
      op.state  = rsp.state;
      op.data   = rsp.data;
      op.poison = rsp.poison;
      for (int n = 0; n < 100; n++) begin
        tsp_mig_rsp_t irsp;
        mig_do(op, irsp);
        if (irsp.done) break;
        check(n < 99, $sformatf("INSTALL of line %0d never done", i));
        repeat (50) @(posedge clk);
      end
    end
  endtask

  // RENAME, then RELEASE in S with every forward sent on to D, then RELEASE in D
  task automatic mig_commit_release(int ctx, tsp_page_t s_page, tsp_page_t d_page,
                                    output int forwards);
    tsp_mig_rsp_t rsp;
    tsp_mig_fwd_t fwd;
    longint       start;
    mig_do(mig_make(MIG_RENAME, ctx, 1'b0, s_page), rsp);
    check(rsp.done, "RENAME answered with done = 0");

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
    mig_do(mig_make(MIG_RELEASE, ctx, 1'b1, d_page), rsp);
    check(rsp.done, "RELEASE in D answered with done = 0");
  endtask

  function automatic void mig_start_test();
    use_model    = 1'b0;
    mig_retry_ok = 1'b1;
  endfunction

  // ==========================================================================
  // Directed: one-slice move with held requests
  // ==========================================================================

  task automatic test_mig_move();
    int            ctx = 1;
    tsp_color_t    s_color = local_to_color(1);
    tsp_color_t    d_color = local_to_color(2);
    tsp_line_t     s_lines[LINES_PER_PAGE];
    tsp_line_t     d_lines[LINES_PER_PAGE];
    tsp_page_t     s_page;
    tsp_page_t     d_page;
    tsp_line_t     victims[NUM_WAYS];
    tsp_mig_rsp_t  rsp;
    tsp_mig_op_t   op;
    tsp_txn_id_t   held_id[4];
    int            held_core[4];
    tsp_io_rsp_t   io_rsp;
    int            moved;
    int            forwards;
    int            rd_mark;
    int            wr_mark;
    int            snp_mark;
    int            count;

    mig_start_test();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      s_lines[i] = page_line_of(s_color, 700, s_color, i);
      d_lines[i] = page_line_of(s_color, 700, d_color, i);
    end
    s_page = line_page(s_lines[0]);
    d_page = line_page(d_lines[0]);
    mig_fill_page(s_lines);

    // D's set of line 2 full of dirty lines, so its install evicts one
    fill_dirty_set(line_set(d_lines[2]), 900, victims);
    wait_idle();

    // HOLD
    op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
    op.new_color = d_color;
    mig_do(op, rsp);
    check(rsp.done, "FILTER_SET in S");
    mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);
    check(rsp.done, "FILTER_SET in D");

    // requests for the page wait in S: a read of an owned line, a read of an
    // absent line, a store to a dirty line and a WriteBack-free read of a shared one
    held_core[0] = 9;
    held_id[0] = send_req(9, REQ_RD_SHARED, s_lines[1]);
    held_core[1] = 10;
    held_id[1] = send_req(10, REQ_RD_SHARED, s_lines[4]);
    held_core[2] = 11;
    held_id[2] = send_req(11, REQ_RD_UNIQUE, s_lines[2], 1'b1);
    held_core[3] = 12;
    held_id[3] = send_req(12, REQ_RD_SHARED, s_lines[3]);
    do_io(1'b0, s_lines[5], '1, '0, '0, io_rsp);
    check(io_rsp.status == IO_RSP_RETRY,
          $sformatf("I/O read of a held page answered %s", io_rsp.status.name()));
    mig_drain(ctx, s_page);
    repeat (50) @(posedge clk);
    foreach (held_id[i]) begin
      check(!txns[txn_key(held_core[i], held_id[i])].done,
            $sformatf("held request %0d answered during HOLD", i));
    end

    // MOVE
    rd_mark  = mem_rd_log.size();
    wr_mark  = mem_wr_log.size();
    mig_move_lines(ctx, s_page, d_page, s_lines, moved);
    check(moved == 3 * LINES_PER_PAGE / 4, $sformatf("%0d lines moved, expected %0d", moved,
                                                     3 * LINES_PER_PAGE / 4));
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      check(tag_find_way(s_lines[i]) < 0, $sformatf("line %0d still present under the old name", i));
      check((tag_find_way(d_lines[i]) >= 0) == (i % 4 != 0),
            $sformatf("line %0d under the new name: way %0d", i, tag_find_way(d_lines[i])));
    end
    check(mem_rd_log.size() == rd_mark, "memory read during the line moves");
    repeat (1000) @(posedge clk);
    count = 0;
    for (int i = wr_mark; i < mem_wr_log.size(); i++) begin
      foreach (victims[v]) if (mem_wr_log[i].line == victims[v]) count++;
    end
    check(count == 1, $sformatf("%0d dirty victims of the install written back, expected 1", count));

    // COMMIT and RELEASE
    snp_mark = rename_log.size();
    mig_commit_release(ctx, s_page, d_page, forwards);
    check(rename_log.size() == snp_mark + 1, "one SnpRename per move");
    if (rename_log.size() == snp_mark + 1) begin
      check(rename_log[snp_mark].color == d_color, "SnpRename carries the new color");
      check(line_page(rename_log[snp_mark].line) == s_page, "SnpRename names the old page");
    end
    check(forwards == 4, $sformatf("%0d requests forwarded, expected 4", forwards));
    wait_idle();

    // the moved lines hit under the new name with their owners and data
    rd_mark  = mem_rd_log.size();
    snp_mark = snoop_log.size();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      tsp_dn_msg_t r;
      int core = 14 + (i % 2);
      if (l1_get(core, d_lines[i]) != L1_I) continue;
      do_req(core, REQ_RD_SHARED, d_lines[i], r);
      check(r.op == DN_DATA, $sformatf("read of moved line %0d: %s", i, r.op.name()));
    end
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      if (i % 4 == 0) continue;
      check(reads_of(d_lines[i], rd_mark) == 0,
            $sformatf("moved line %0d read from memory", i));
    end
    void'(snoop_targets(d_lines[5], DN_SNP_SHR, snp_mark, count));
    check(count == 1, $sformatf("owner of moved line 5 snooped %0d times", count));
    wait_idle();
    check_no_faults("move");
  endtask

  // ==========================================================================
  // Directed: full hold buffer and line buffers
  // ==========================================================================

  task automatic test_mig_hold_full();
    int            ctx = 2;
    tsp_color_t    s_color = local_to_color(3);
    tsp_color_t    d_color = local_to_color(4);
    tsp_line_t     lines[LINES_PER_PAGE];
    tsp_line_t     d_lines[LINES_PER_PAGE];
    tsp_page_t     page;
    tsp_page_t     d_page;
    tsp_mig_rsp_t  rsp;
    tsp_mig_op_t   op;
    tsp_dn_msg_t   r;
    tsp_txn_id_t   ids[$];
    int            cores[$];
    int            retries;
    int            moved;
    int            forwards;

    mig_start_test();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      lines[i]   = page_line_of(s_color, 800, s_color, i);
      d_lines[i] = page_line_of(s_color, 800, d_color, i);
    end
    page   = line_page(lines[0]);
    d_page = line_page(d_lines[0]);

    // ten lines in M in core 0, for WriteBacks during HOLD
    for (int i = 0; i < 10; i++) do_req(0, REQ_RD_UNIQUE, lines[i], r, 1'b1);
    wait_idle();

    op = mig_make(MIG_FILTER_SET, ctx, 1'b0, page);
    op.new_color = d_color;
    mig_do(op, rsp);
    mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);

    // ten WriteBacks take the eight line buffers, the last two retry
    retries = retry_count;
    for (int i = 0; i < 10; i++) begin
      ids.push_back(send_req(0, REQ_WRITEBACK, lines[i]));
      cores.push_back(0);
    end
    repeat (200) @(posedge clk);
    check(retry_count - retries >= 2,
          $sformatf("%0d Retry answers with ten WriteBacks and eight line buffers",
                    retry_count - retries));

    // 32 entries: 8 WriteBacks held and 40 reads sent, so 16 reads or more retry
    retries = retry_count;
    for (int i = 0; i < 40; i++) begin
      ids.push_back(send_req(1 + i % 15, REQ_RD_SHARED, lines[10 + i]));
      cores.push_back(1 + i % 15);
    end
    repeat (400) @(posedge clk);
    check(retry_count - retries >= 16,
          $sformatf("%0d Retry answers with 48 requests and 32 entries", retry_count - retries));
    foreach (ids[i]) begin
      check(!txns[txn_key(cores[i], ids[i])].done,
            $sformatf("request %0d answered while its page is held", i));
    end

    // the move ends, and every request, held or retried, is then served in D
    mig_drain(ctx, page);
    // the newest data of lines 0 to 9 is in the held WriteBacks, not in the cache
    mig_move_lines(ctx, page, d_page, lines, moved, 1'b0);
    check(moved == 10, $sformatf("%0d lines moved, expected 10", moved));
    mig_commit_release(ctx, page, d_page, forwards);
    check(forwards >= 16, $sformatf("%0d held requests forwarded with a full hold buffer", forwards));
    foreach (ids[i]) wait_rsp(cores[i], ids[i], r);
    wait_idle();
    for (int i = 0; i < 10; i++) begin
      do_req(5, REQ_RD_SHARED, d_lines[i], r);
      check(r.op == DN_DATA, $sformatf("read after the move of line %0d", i));
    end
    wait_idle();
    check_no_faults("hold full");
  endtask

  // ==========================================================================
  // Directed T1: a request of the page waits in the replay queue across HOLD
  // ==========================================================================

  task automatic test_mig_replay_drain();
    int            ctx = 0;
    tsp_color_t    s_color = local_to_color(1);
    tsp_color_t    d_color = local_to_color(2);
    tsp_line_t     s_lines[LINES_PER_PAGE];
    tsp_line_t     d_lines[LINES_PER_PAGE];
    tsp_page_t     s_page;
    tsp_page_t     d_page;
    tsp_line_t     x_line;
    tsp_txn_id_t   x_id;
    tsp_txn_id_t   y_id;
    tsp_txn_id_t   p_id;
    tsp_mig_rsp_t  rsp;
    tsp_mig_op_t   op;
    tsp_dn_msg_t   r;
    int            moved;
    int            forwards;
    int            polls_not_done;

    mig_start_test();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      s_lines[i] = page_line_of(s_color, 600, s_color, i);
      d_lines[i] = page_line_of(s_color, 600, d_color, i);
    end
    s_page = line_page(s_lines[0]);
    d_page = line_page(d_lines[0]);
    // X shares the set of P0 and is not in the page
    x_line = page_line_of(s_color, 601, s_color, 0);

    // X misses with a slow memory read, a second read of X waits on its way,
    // and P0 waits behind that one in set order
    mem_lat_min = 3000;
    mem_lat_max = 3000;
    x_id = send_req(3, REQ_RD_SHARED, x_line);
    repeat (30) @(posedge clk);
    mem_lat_min = 50;
    mem_lat_max = 66;
    y_id = send_req(4, REQ_RD_SHARED, x_line);
    repeat (10) @(posedge clk);
    p_id = send_req(5, REQ_RD_SHARED, s_lines[0]);
    repeat (30) @(posedge clk);

    op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
    op.new_color = d_color;
    mig_do(op, rsp);
    mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);

    // the drain waits while P0 is in the replay queue
    polls_not_done = 0;
    for (int n = 0; n < 10; n++) begin
      mig_do(mig_make(MIG_DRAIN_POLL, ctx, 1'b0, s_page), rsp);
      if (!rsp.done) polls_not_done++;
      repeat (100) @(posedge clk);
    end
    check(polls_not_done == 10, $sformatf("drain done while P0 waits behind X (%0d of 10 polls)",
                                          10 - polls_not_done));
    mig_drain(ctx, s_page);
    check(!txns[txn_key(5, p_id)].done, "P0 answered in S during HOLD");
    check(tag_find_way(s_lines[0]) < 0, "P0 allocated under the old name");

    mig_move_lines(ctx, s_page, d_page, s_lines, moved);
    mig_commit_release(ctx, s_page, d_page, forwards);
    check(forwards == 1, $sformatf("%0d requests forwarded, expected P0 only", forwards));
    wait_rsp(5, p_id, r);
    check(r.op == DN_DATA, $sformatf("P0 answered %s", r.op.name()));
    check(tag_find_way(s_lines[0]) < 0, "P0 present under the old name after the move");
    check(tag_find_way(d_lines[0]) >= 0, "P0 absent under the new name after its read");
    wait_rsp(3, x_id, r);
    wait_rsp(4, y_id, r);
    wait_idle();
    check_no_faults("replay drain");
  endtask

  // ==========================================================================
  // Directed T5: HOLD waits for the page's writeback entry
  // ==========================================================================

  task automatic test_mig_wbb_drain();
    int            ctx = 3;
    tsp_color_t    s_color = local_to_color(1);
    tsp_color_t    d_color = local_to_color(3);
    tsp_line_t     s_lines[LINES_PER_PAGE];
    tsp_line_t     d_lines[LINES_PER_PAGE];
    tsp_page_t     s_page;
    tsp_page_t     d_page;
    tsp_line_t     p_line;
    tsp_txn_id_t   p_id;
    tsp_mig_rsp_t  rsp;
    tsp_mig_op_t   op;
    tsp_dn_msg_t   r;
    int            moved;
    int            forwards;
    int            polls_not_done;

    mig_start_test();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      s_lines[i] = page_line_of(s_color, 500, s_color, i);
      d_lines[i] = page_line_of(s_color, 500, d_color, i);
    end
    s_page = line_page(s_lines[0]);
    d_page = line_page(d_lines[0]);
    p_line = s_lines[7];

    // core 6 holds P7 in E; its eviction from S waits on core 6's held SRSP
    do_req(6, REQ_RD_UNIQUE, p_line, r, 1'b1);
    wait_idle();
    snp_hold[6] = 1'b1;
    evict_set_by_pressure_async(line_set(p_line), 5000);
    repeat (300) @(posedge clk);
    check(tag_find_way(p_line) < 0, "P7 still in its set after the pressure");

    op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
    op.new_color = d_color;
    mig_do(op, rsp);
    mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);

    polls_not_done = 0;
    for (int n = 0; n < 5; n++) begin
      mig_do(mig_make(MIG_DRAIN_POLL, ctx, 1'b0, s_page), rsp);
      if (!rsp.done) polls_not_done++;
      repeat (100) @(posedge clk);
    end
    check(polls_not_done == 5, "drain done while the writeback entry of P7 is busy");

    // the core reads the line again while its snoop answer is late
    p_id = send_req(7, REQ_RD_SHARED, p_line);
    snp_hold[6] = 1'b0;
    mig_drain(ctx, s_page);
    mig_move_lines(ctx, s_page, d_page, s_lines, moved);
    check(moved == 0, $sformatf("%0d lines moved, expected none", moved));
    mig_commit_release(ctx, s_page, d_page, forwards);
    wait_rsp(7, p_id, r);
    check(r.op == DN_DATA, $sformatf("read of P7 answered %s", r.op.name()));
    wait_idle();
    check_no_faults("writeback drain");
  endtask

  // ==========================================================================
  // Directed: a miss during HOLD keeps the filtered page's line
  // ==========================================================================

  // Every way of the set of P0 is valid at RRPV 2, so the miss ages them all
  // to 3 and SRRIP's first choice is P0's way unless the filter excludes it.
  task automatic test_mig_hold_victim();
    int           ctx = 1;
    tsp_color_t   s_color = local_to_color(1);
    tsp_color_t   d_color = local_to_color(2);
    tsp_line_t    p_line;
    tsp_page_t    s_page;
    tsp_set_t     set;
    tsp_dn_msg_t  r;
    tsp_mig_rsp_t rsp;
    tsp_mig_op_t  op;

    mig_start_test();
    p_line = page_line_of(s_color, 700, s_color, 0);
    s_page = line_page(p_line);
    set    = line_set(p_line);

    // P0 first, then the other ways of its set
    do_req(0, REQ_RD_SHARED, p_line, r);
    for (int i = 0; i < NUM_WAYS - 1; i++) begin
      do_req(1 + i % 8, REQ_RD_SHARED, make_line(set, 900 + i), r);
    end
    wait_idle();
    check(tag_find_way(p_line) >= 0, "P0 not in its set before HOLD");

    // HOLD in S
    op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
    op.new_color = d_color;
    mig_do(op, rsp);
    check(rsp.done, "FILTER_SET in S");

    // miss of another page to the set
    do_req(12, REQ_RD_SHARED, make_line(set, 950), r);
    check(r.op == DN_DATA, $sformatf("miss answered %s", r.op.name()));
    wait_idle();
    check(tag_find_way(p_line) >= 0, "P0 evicted by a miss while its page is filtered");

    mig_do(mig_make(MIG_LINE_TAKE, ctx, 1'b0, s_page, 0), rsp);
    check(rsp.state.valid, "TAKE of P0 after the miss found no line");
  endtask

  // ==========================================================================
  // Directed: data error records of a line take and of an install's victim
  // ==========================================================================

  // A take names the taken line and its partition. An install whose victim
  // is dirty names the victim and the victim's partition. Neither names a core.
  task automatic test_mig_fault_line();
    int           ctx = 3;
    tsp_color_t   s_color = local_to_color(5);
    tsp_color_t   d_color = local_to_color(6);
    tsp_line_t    s_lines[LINES_PER_PAGE];
    tsp_line_t    d_lines[LINES_PER_PAGE];
    tsp_page_t    s_page;
    tsp_page_t    d_page;
    tsp_line_t    victims[NUM_WAYS];
    tsp_mig_rsp_t rsp;
    tsp_mig_op_t  op;
    int           moved;
    int           forwards;
    int           wr_mark;
    int           row;
    int           evicted;
    int           count;

    mig_start_test();
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      s_lines[i] = page_line_of(s_color, 720, s_color, i);
      d_lines[i] = page_line_of(s_color, 720, d_color, i);
    end
    s_page = line_page(s_lines[0]);
    d_page = line_page(d_lines[0]);

    // the page in partition 5, and D's set of line 6 full of dirty lines of partition 11
    foreach (core_part[c]) core_part[c] = tsp_part_t'(5);
    mig_fill_page(s_lines);
    foreach (core_part[c]) core_part[c] = tsp_part_t'(11);
    fill_dirty_set(line_set(d_lines[6]), 940, victims);
    foreach (core_part[c]) core_part[c] = tsp_part_t'(0);
    wait_idle();
    repeat (20) @(posedge clk);

    // a poisoned word in the page's dirty line 2 and in every line of that set
    row = data_find_row(s_lines[2], latest_data[s_lines[2]]);
    check(row >= 0, "line 2 of the page not found in its data bank");
    if (row >= 0) data_flip(s_lines[2], row, 4, 7, 30);
    latest_poison[s_lines[2]][4] = 1'b1;
    foreach (victims[v]) begin
      row = data_find_row(victims[v], latest_data[victims[v]]);
      check(row >= 0, $sformatf("dirty line %0d of D's set not found in its data bank", v));
      if (row >= 0) data_flip(victims[v], row, 1, 3, 40);
      latest_poison[victims[v]][1] = 1'b1;
    end

    // HOLD
    op = mig_make(MIG_FILTER_SET, ctx, 1'b0, s_page);
    op.new_color = d_color;
    mig_do(op, rsp);
    check(rsp.done, "FILTER_SET in S");
    mig_do(mig_make(MIG_FILTER_SET, ctx, 1'b1, d_page), rsp);
    check(rsp.done, "FILTER_SET in D");
    mig_drain(ctx, s_page);

    // MOVE
    wr_mark = mem_wr_log.size();
    mig_move_lines(ctx, s_page, d_page, s_lines, moved);
    check(moved == 3 * LINES_PER_PAGE / 4, $sformatf("%0d lines moved, expected %0d", moved,
                                                     3 * LINES_PER_PAGE / 4));
    expect_fault(FAULT_DATA_UE, 0, s_lines[2], 1'b1, 5);
    repeat (1000) @(posedge clk);
    evicted = -1;
    count   = 0;
    for (int i = wr_mark; i < mem_wr_log.size(); i++) begin
      foreach (victims[v]) begin
        if (mem_wr_log[i].line == victims[v]) begin
          evicted = v;
          count++;
        end
      end
    end
    check(count == 1, $sformatf("%0d dirty victims of the install written back, expected 1", count));
    if (evicted >= 0) expect_fault(FAULT_DATA_UE, 0, victims[evicted], 1'b1, 11);

    // COMMIT and RELEASE
    mig_commit_release(ctx, s_page, d_page, forwards);
    check(forwards == 0, $sformatf("%0d requests forwarded, expected none", forwards));
    wait_idle();
    check_no_faults("take and install of poisoned lines");
  endtask

  // capacity pressure from core 15 without waiting for the result
  task automatic evict_set_by_pressure_async(tsp_set_t set, int base);
    for (int i = 0; i < NUM_WAYS + 4; i++) begin
      send_free(15, REQ_RD_SHARED, make_line(set, base + i));
    end
  endtask
