// ============================================================================
// tb_slice_tests.svh : directed, random and measured slice tests
// ============================================================================

  // ==========================================================================
  // Common steps and checks
  // ==========================================================================

  function automatic tsp_set_t random_set();
    return tsp_set_t'($urandom_range(NUM_SETS - 1));
  endfunction

  // distinct sets, one per bank in turn
  function automatic tsp_set_t pick_set(int index);
    tsp_set_t base;
    base = tsp_set_t'((index * 37 + 5) % NUM_SETS);
    base[BANK_W-1:0] = tsp_bank_t'(index);
    return base;
  endfunction

  function automatic int reads_of(tsp_line_t line, int mark);
    int n = 0;
    for (int i = mark; i < mem_rd_log.size(); i++) if (mem_rd_log[i] == line) n++;
    return n;
  endfunction

  function automatic int writes_of(tsp_line_t line, int mark);
    int n = 0;
    for (int i = mark; i < mem_wr_log.size(); i++) if (mem_wr_log[i].line == line) n++;
    return n;
  endfunction

  // snoops of one kind for a line since a mark, OR of their targets
  function automatic tsp_core_vec_t snoop_targets(tsp_line_t line, tsp_dn_op_e op, int mark,
                                                  output int count);
    tsp_core_vec_t targets = '0;
    count = 0;
    for (int i = mark; i < snoop_log.size(); i++) begin
      if (snoop_log[i].line == line && snoop_log[i].op == op) begin
        targets |= snoop_log[i].target;
        count++;
      end
    end
    return targets;
  endfunction

  function automatic tsp_core_vec_t holders(tsp_line_t line, int except = -1);
    tsp_core_vec_t vec = '0;
    for (int c = 0; c < NUM_CORES; c++) if (c != except && l1_get(c, line) != L1_I) vec[c] = 1'b1;
    return vec;
  endfunction

  function automatic void expect_rsp(tsp_dn_msg_t rsp, tsp_dn_op_e op, tsp_grant_e grant,
                                     string what);
    check(rsp.op == op, $sformatf("%s: response %s, expected %s", what, rsp.op.name(), op.name()));
    if (op == DN_DATA) begin
      check(rsp.grant == grant,
            $sformatf("%s: grant %s, expected %s", what, rsp.grant.name(), grant.name()));
    end
  endfunction

  // request, then check response, memory reads and snoops of that line
  task automatic req_expect(int core, tsp_req_op_e op, tsp_line_t line, tsp_dn_op_e rsp_op,
                            tsp_grant_e grant, int reads, bit store = 1'b0,
                            string what = "");
    tsp_dn_msg_t rsp;
    int          rd_mark = mem_rd_log.size();
    do_req(core, op, line, rsp, store);
    expect_rsp(rsp, rsp_op, grant, $sformatf("%s core %0d %s", what, core, op.name()));
    check(reads_of(line, rd_mark) == reads,
          $sformatf("%s core %0d %s line %h: %0d memory reads, expected %0d", what, core, op.name(),
                    line, reads_of(line, rd_mark), reads));
  endtask

  task automatic expect_snoops(tsp_line_t line, tsp_dn_op_e op, int mark, tsp_core_vec_t must,
                               tsp_core_vec_t must_not, string what);
    int            count;
    tsp_core_vec_t targets = snoop_targets(line, op, mark, count);
    check((targets & must) == must,
          $sformatf("%s: %s targets %h, must include %h", what, op.name(), targets, must));
    check((targets & must_not) == '0,
          $sformatf("%s: %s targets %h, must exclude %h", what, op.name(), targets, must_not));
    if (must == '0) check(count == 0, $sformatf("%s: %0d unexpected %s", what, count, op.name()));
  endtask

  // ==========================================================================
  // SRRIP model of one set, for expected hit and miss sequences
  // ==========================================================================

  typedef struct {
    bit        valid;
    tsp_line_t line;
    int        rrpv;
  } model_way_t;

  model_way_t model_set[NUM_WAYS];

  function automatic void model_clear();
    foreach (model_set[w]) model_set[w] = '{1'b0, '0, 3};
  endfunction

  // returns 1 on a hit; a miss installs the line at the chosen victim
  function automatic bit model_access(tsp_line_t line);
    int victim;
    foreach (model_set[w]) begin
      if (model_set[w].valid && model_set[w].line == line) begin
        model_set[w].rrpv = 0;
        return 1'b1;
      end
    end
    victim = -1;
    while (victim < 0) begin
      foreach (model_set[w]) if (victim < 0 && model_set[w].rrpv == 3) victim = w;
      if (victim < 0) foreach (model_set[w]) model_set[w].rrpv++;
    end
    model_set[victim] = '{1'b1, line, 2};
    return 1'b0;
  endfunction

  // ==========================================================================
  // Directed: miss then hit
  // ==========================================================================

  task automatic test_miss_hit();
    for (int b = 0; b < NUM_BANKS; b++) begin
      tsp_line_t line = make_line(pick_set(b), b);
      int        mark;
      req_expect(0, REQ_RD_SHARED, line, DN_DATA, GRANT_E, 1, 1'b0, "miss");
      core_load(0, line);
      req_expect(0, REQ_EVICT, line, DN_ACK, GRANT_I, 0, 1'b0, "evict");
      mark = snoop_log.size();
      req_expect(1, REQ_RD_SHARED, line, DN_DATA, GRANT_E, 0, 1'b0, "hit without sharers");
      expect_snoops(line, DN_SNP_SHR, mark, '0, '0, "hit without sharers");
      expect_snoops(line, DN_SNP_INV, mark, '0, '0, "hit without sharers");
      mark = snoop_log.size();
      req_expect(2, REQ_RD_SHARED, line, DN_DATA, GRANT_S, 0, 1'b0, "hit with owner");
      expect_snoops(line, DN_SNP_SHR, mark, 16'h0002, '0, "hit with owner");
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: every row of the service table
  // ==========================================================================

  task automatic test_service_table();
    tsp_line_t x = make_line(pick_set(0), 1);
    tsp_line_t y = make_line(pick_set(1), 2);
    tsp_line_t z = make_line(pick_set(2), 3);
    tsp_line_t w = make_line(pick_set(3), 4);
    tsp_line_t u = make_line(pick_set(4), 5);
    int        mark;

    // RdShared: miss, other owner, other sharers
    req_expect(0, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 1, 1'b0, "RdShared miss");
    mark = snoop_log.size();
    req_expect(1, REQ_RD_SHARED, x, DN_DATA, GRANT_S, 0, 1'b0, "RdShared, clean owner");
    expect_snoops(x, DN_SNP_SHR, mark, 16'h0001, '1 ^ 16'h0001, "RdShared, clean owner");
    mark = snoop_log.size();
    req_expect(2, REQ_RD_SHARED, x, DN_DATA, GRANT_S, 0, 1'b0, "RdShared, sharers");
    expect_snoops(x, DN_SNP_SHR, mark, '0, '0, "RdShared, sharers");
    expect_snoops(x, DN_SNP_INV, mark, '0, '0, "RdShared, sharers");

    // RdShared of a dirty owner's line, dirty data kept
    req_expect(3, REQ_RD_UNIQUE, y, DN_DATA, GRANT_E, 1, 1'b1, "RdUnique miss");
    mark = snoop_log.size();
    req_expect(4, REQ_RD_SHARED, y, DN_DATA, GRANT_S, 0, 1'b0, "RdShared, dirty owner");
    expect_snoops(y, DN_SNP_SHR, mark, 16'h0008, '1 ^ 16'h0008, "RdShared, dirty owner");
    check(l1_get(3, y) == L1_S, "old owner left in S by SnpShr");
    mark = snoop_log.size();
    req_expect(5, REQ_RD_SHARED, y, DN_DATA, GRANT_S, 0, 1'b0, "RdShared after owner cleared");
    expect_snoops(y, DN_SNP_SHR, mark, '0, '0, "RdShared after owner cleared");

    // RdUnique hit with three sharers
    req_expect(0, REQ_RD_SHARED, z, DN_DATA, GRANT_E, 1, 1'b0, "RdShared miss");
    req_expect(1, REQ_RD_SHARED, z, DN_DATA, GRANT_S, 0, 1'b0, "RdShared, clean owner");
    req_expect(2, REQ_RD_SHARED, z, DN_DATA, GRANT_S, 0, 1'b0, "RdShared, sharers");
    mark = snoop_log.size();
    req_expect(3, REQ_RD_UNIQUE, z, DN_DATA, GRANT_E, 0, 1'b1, "RdUnique hit");
    expect_snoops(z, DN_SNP_INV, mark, 16'h0007, 16'h0008, "RdUnique hit");
    check(holders(z) == 16'h0008, $sformatf("RdUnique hit: holders %h", holders(z)));
    mark = snoop_log.size();
    req_expect(4, REQ_RD_SHARED, z, DN_DATA, GRANT_S, 0, 1'b0, "RdShared after RdUnique");
    expect_snoops(z, DN_SNP_SHR, mark, 16'h0008, '1 ^ 16'h0008, "RdShared after RdUnique");

    // Upgrade from a sharer, then from a core that is not a sharer
    req_expect(0, REQ_RD_SHARED, w, DN_DATA, GRANT_E, 1, 1'b0, "RdShared miss");
    req_expect(1, REQ_RD_SHARED, w, DN_DATA, GRANT_S, 0, 1'b0, "RdShared, clean owner");
    req_expect(2, REQ_RD_SHARED, w, DN_DATA, GRANT_S, 0, 1'b0, "RdShared, sharers");
    mark = snoop_log.size();
    req_expect(1, REQ_UPGRADE, w, DN_ACK, GRANT_I, 0, 1'b1, "Upgrade from sharer");
    expect_snoops(w, DN_SNP_INV, mark, 16'h0005, 16'h0002, "Upgrade from sharer");
    check(l1_get(1, w) == L1_M, "Upgrade: requester holds M after its store");
    mark = snoop_log.size();
    req_expect(5, REQ_UPGRADE, w, DN_DATA, GRANT_E, 0, 1'b1, "Upgrade from non-sharer");
    expect_snoops(w, DN_SNP_INV, mark, 16'h0002, 16'h0020, "Upgrade from non-sharer");

    // WriteBack from the owner: dirty, owner and sharer bit cleared
    mark = snoop_log.size();
    req_expect(5, REQ_WRITEBACK, w, DN_ACK, GRANT_I, 0, 1'b0, "WriteBack from owner");
    req_expect(6, REQ_RD_SHARED, w, DN_DATA, GRANT_E, 0, 1'b0, "RdShared after WriteBack");
    expect_snoops(w, DN_SNP_SHR, mark, '0, '0, "RdShared after WriteBack");
    expect_snoops(w, DN_SNP_INV, mark, '0, '0, "RdShared after WriteBack");

    // Evict from the owner
    mark = snoop_log.size();
    req_expect(6, REQ_EVICT, w, DN_ACK, GRANT_I, 0, 1'b0, "Evict from owner");
    req_expect(7, REQ_RD_SHARED, w, DN_DATA, GRANT_E, 0, 1'b0, "RdShared after Evict");
    expect_snoops(w, DN_SNP_SHR, mark, '0, '0, "RdShared after Evict");

    // RdUnique miss
    req_expect(8, REQ_RD_UNIQUE, u, DN_DATA, GRANT_E, 1, 1'b1, "RdUnique miss");
    req_expect(8, REQ_WRITEBACK, u, DN_ACK, GRANT_I, 0, 1'b0, "WriteBack from owner");
    req_expect(9, REQ_RD_SHARED, u, DN_DATA, GRANT_E, 0, 1'b0, "RdShared of dirty line");
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: stale WriteBack and Evict
  // ==========================================================================

  task automatic test_stale_wb_evict();
    tsp_line_t   a = make_line(pick_set(0), 10);
    tsp_line_t   b = make_line(pick_set(1), 11);
    tsp_line_t   c = make_line(pick_set(2), 12);
    tsp_line_t   d = make_line(pick_set(3), 13);
    tsp_txn_id_t first;
    tsp_txn_id_t second;
    tsp_dn_msg_t rsp;
    int          mark;

    // WriteBack crossing a SnpInv: answered from the writeback buffer, then stale
    req_expect(0, REQ_RD_UNIQUE, a, DN_DATA, GRANT_E, 1, 1'b1, "RdUnique miss");
    mark    = snoop_log.size();
    first   = send_req(1, REQ_RD_UNIQUE, a, 1'b1);
    second  = send_req(0, REQ_WRITEBACK, a);
    wait_rsp(1, first, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "RdUnique crossing a WriteBack");
    wait_rsp(0, second, rsp);
    expect_rsp(rsp, DN_ACK, GRANT_I, "stale WriteBack");
    expect_snoops(a, DN_SNP_INV, mark, 16'h0001, 16'h0002, "RdUnique crossing a WriteBack");
    req_expect(1, REQ_WRITEBACK, a, DN_ACK, GRANT_I, 0, 1'b0, "WriteBack from new owner");
    req_expect(2, REQ_RD_SHARED, a, DN_DATA, GRANT_E, 0, 1'b0, "read after stale WriteBack");

    // WriteBack crossing a SnpShr
    req_expect(3, REQ_RD_UNIQUE, b, DN_DATA, GRANT_E, 1, 1'b1, "RdUnique miss");
    mark   = snoop_log.size();
    first  = send_req(4, REQ_RD_SHARED, b);
    second = send_req(3, REQ_WRITEBACK, b);
    wait_rsp(4, first, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_S, "RdShared crossing a WriteBack");
    wait_rsp(3, second, rsp);
    expect_rsp(rsp, DN_ACK, GRANT_I, "stale WriteBack after SnpShr");
    expect_snoops(b, DN_SNP_SHR, mark, 16'h0008, '1 ^ 16'h0008, "RdShared crossing a WriteBack");
    mark = snoop_log.size();
    req_expect(5, REQ_RD_SHARED, b, DN_DATA, GRANT_S, 0, 1'b0, "read after stale WriteBack");
    expect_snoops(b, DN_SNP_SHR, mark, '0, '0, "read after stale WriteBack");

    // Evict crossing a SnpShr: owner already cleared, Evict changes nothing
    req_expect(6, REQ_RD_SHARED, c, DN_DATA, GRANT_E, 1, 1'b0, "RdShared miss");
    mark   = snoop_log.size();
    first  = send_req(7, REQ_RD_SHARED, c);
    second = send_req(6, REQ_EVICT, c);
    wait_rsp(7, first, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_S, "RdShared crossing an Evict");
    wait_rsp(6, second, rsp);
    expect_rsp(rsp, DN_ACK, GRANT_I, "stale Evict");
    expect_snoops(c, DN_SNP_SHR, mark, 16'h0040, '1 ^ 16'h0040, "RdShared crossing an Evict");
    mark = snoop_log.size();
    req_expect(8, REQ_RD_SHARED, c, DN_DATA, GRANT_S, 0, 1'b0, "read after stale Evict");
    expect_snoops(c, DN_SNP_SHR, mark, '0, '0, "read after stale Evict");

    // Evict crossing a SnpInv: the new owner stays the owner
    req_expect(9, REQ_RD_SHARED, d, DN_DATA, GRANT_E, 1, 1'b0, "RdShared miss");
    first  = send_req(10, REQ_RD_UNIQUE, d, 1'b1);
    second = send_req(9, REQ_EVICT, d);
    wait_rsp(10, first, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "RdUnique crossing an Evict");
    wait_rsp(9, second, rsp);
    expect_rsp(rsp, DN_ACK, GRANT_I, "stale Evict after SnpInv");
    mark = snoop_log.size();
    req_expect(11, REQ_RD_SHARED, d, DN_DATA, GRANT_S, 0, 1'b0, "read after stale Evict");
    expect_snoops(d, DN_SNP_SHR, mark, 16'h0400, '1 ^ 16'h0400, "owner kept after stale Evict");
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: Upgrade whose S copy was invalidated on the way
  // ==========================================================================

  task automatic test_lost_upgrade();
    for (int i = 0; i < 4; i++) begin
      tsp_line_t   line = make_line(pick_set(i), 20 + i);
      tsp_txn_id_t first;
      tsp_txn_id_t second;
      tsp_dn_msg_t rsp;
      int          mark;
      req_expect(0, REQ_RD_SHARED, line, DN_DATA, GRANT_E, 1, 1'b0, "RdShared miss");
      req_expect(1, REQ_RD_SHARED, line, DN_DATA, GRANT_S, 0, 1'b0, "second reader");
      mark   = snoop_log.size();
      first  = send_req(2, REQ_RD_UNIQUE, line, 1'b1);
      second = send_req(1, REQ_UPGRADE, line, 1'b1);
      wait_rsp(2, first, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "RdUnique ahead of the Upgrade");
      wait_rsp(1, second, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "lost Upgrade served as RdUnique");
      expect_snoops(line, DN_SNP_INV, mark, 16'h0007, '0, "lost Upgrade");
      check(holders(line) == 16'h0002, $sformatf("lost Upgrade: holders %h", holders(line)));
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: busy way chosen as victim waits (RdUnique hit with owner)
  // ==========================================================================

  task automatic test_busy_victim();
    tsp_set_t    set = random_set();
    tsp_line_t   lines[NUM_WAYS];
    tsp_line_t   fresh[3];
    tsp_txn_id_t hit_id;
    tsp_txn_id_t miss_id[3];
    tsp_dn_msg_t rsp;
    int          rd_mark;
    int          snp_mark;
    int          count;

    model_clear();
    foreach (lines[i]) begin
      lines[i] = make_line(set, 100 + i);
      req_expect(0, REQ_RD_SHARED, lines[i], DN_DATA, GRANT_E, 1, 1'b0, "fill");
      void'(model_access(lines[i]));
    end
    // second reader on every way: all RRPV at 0
    foreach (lines[i]) begin
      req_expect(1, REQ_RD_SHARED, lines[i], DN_DATA, GRANT_S, 0, 1'b0, "promote");
      void'(model_access(lines[i]));
    end
    req_expect(2, REQ_RD_UNIQUE, lines[0], DN_DATA, GRANT_E, 0, 1'b1, "owner");
    void'(model_access(lines[0]));

    // hold the owner's snoop answer, so way 0 stays busy
    snp_hold[2] = 1'b1;
    snp_mark = snoop_log.size();
    hit_id = send_req(3, REQ_RD_UNIQUE, lines[0], 1'b1);
    void'(model_access(lines[0]));
    foreach (fresh[i]) begin
      fresh[i]   = make_line(set, 200 + i);
      rd_mark    = mem_rd_log.size();
      miss_id[i] = send_req(4 + i, REQ_RD_SHARED, fresh[i]);
      void'(model_access(fresh[i]));
    end
    rd_mark = mem_rd_log.size();
    repeat (400) @(posedge clk);
    check(!txns[txn_key(3, hit_id)].done, "RdUnique hit completed while its snoop is held");
    for (int i = 0; i < 3; i++) begin
      check(!txns[txn_key(4 + i, miss_id[i])].done,
            $sformatf("miss %0d completed ahead of the busy way", i));
    end
    void'(snoop_targets(lines[0], DN_SNP_INV, snp_mark, count));
    check(count == 1, $sformatf("%0d SnpInv for the busy line while one is outstanding", count));
    snp_hold[2] = 1'b0;

    wait_rsp(3, hit_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "RdUnique hit with owner");
    for (int i = 0; i < 3; i++) begin
      wait_rsp(4 + i, miss_id[i], rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, $sformatf("miss %0d behind busy way", i));
      check(reads_of(fresh[i], 0) == 1, $sformatf("miss %0d: %0d reads", i, reads_of(fresh[i], 0)));
    end
    wait_idle();

    // the victims were ways 0 to 2: the model says which lines now miss
    for (int i = 0; i < NUM_WAYS; i++) begin
      tsp_line_t line = lines[(i + 3) % NUM_WAYS];
      int        core = 8 + (i % 8);
      bit        hit;
      core_drop_shared(core, line);
      if (l1_get(core, line) != L1_I) continue;
      hit = model_access(line);
      rd_mark = mem_rd_log.size();
      begin
        tsp_dn_msg_t r;
        do_req(core, REQ_RD_SHARED, line, r);
        check(r.op == DN_DATA, $sformatf("read back of way line %0d: %s", (i + 3) % NUM_WAYS,
                                         r.op.name()));
      end
      check(reads_of(line, rd_mark) == (hit ? 0 : 1),
            $sformatf("line %0d of the set: %0d memory reads, model says %s", (i + 3) % NUM_WAYS,
                      reads_of(line, rd_mark), hit ? "hit" : "miss"));
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: every MSHR busy with replays pending
  // ==========================================================================

  task automatic test_mshr_full();
    tsp_line_t   lines[48];
    tsp_txn_id_t ids[$];
    int          cores[$];
    tsp_dn_msg_t rsp;

    mem_lat_min = 300;
    mem_lat_max = 450;
    dn_bp_pct   = 20;
    foreach (lines[i]) lines[i] = make_line(pick_set(i), 300 + i);
    // misses to 48 sets, then a second request to every line and a hit with a snoop
    foreach (lines[i]) begin
      ids.push_back(send_req(i % NUM_CORES, i % 3 == 0 ? REQ_RD_UNIQUE : REQ_RD_SHARED, lines[i],
                             1'b1));
      cores.push_back(i % NUM_CORES);
    end
    foreach (lines[i]) begin
      int core = (i + 5) % NUM_CORES;
      ids.push_back(send_req(core, REQ_RD_SHARED, lines[i]));
      cores.push_back(core);
    end
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], rsp);
      check(rsp.op == DN_DATA, $sformatf("request %0d: %s", i, rsp.op.name()));
    end
    wait_idle();
    check(rd_outstanding_max <= NUM_MSHR,
          $sformatf("%0d memory reads in flight, more than %0d MSHRs", rd_outstanding_max, NUM_MSHR));
    $display("mshr_full: %0d memory reads in flight at most", rd_outstanding_max);
    foreach (lines[i]) check(reads_of(lines[i], 0) == 1,
                             $sformatf("line %0d read %0d times", i, reads_of(lines[i], 0)));
  endtask

  // ==========================================================================
  // Directed: install with a dirty victim
  // ==========================================================================

  task automatic fill_dirty_set(tsp_set_t set, int base, output tsp_line_t lines[NUM_WAYS]);
    foreach (lines[i]) begin
      int core = i % NUM_CORES;
      lines[i] = make_line(set, base + i);
      req_expect(core, REQ_RD_UNIQUE, lines[i], DN_DATA, GRANT_E, 1, 1'b1, "dirty fill");
      req_expect(core, REQ_WRITEBACK, lines[i], DN_ACK, GRANT_I, 0, 1'b0, "dirty fill");
    end
  endtask

  task automatic test_dirty_victim();
    for (int b = 0; b < NUM_BANKS; b++) begin
      tsp_set_t  set = pick_set(b + 8);
      tsp_line_t lines[NUM_WAYS];
      tsp_line_t fresh;
      int        wr_mark;
      int        snp_mark;
      fill_dirty_set(set, 400 + 32 * b, lines);

      // way 1 also newer in an L1: its copy must reach memory
      req_expect(3, REQ_RD_UNIQUE, lines[1], DN_DATA, GRANT_E, 0, 1'b1, "owner of way 1");

      wr_mark = mem_wr_log.size();
      fresh   = make_line(set, 450 + 32 * b);
      req_expect(2, REQ_RD_SHARED, fresh, DN_DATA, GRANT_E, 1, 1'b0, "miss with dirty victim");
      wait_idle();
      repeat (200) @(posedge clk);
      check(writes_of(lines[0], wr_mark) == 1,
            $sformatf("dirty victim way 0: %0d memory writes", writes_of(lines[0], wr_mark)));

      // way 1 was promoted by its hit, so it leaves after a few rounds of aging
      snp_mark = snoop_log.size();
      for (int i = 1; i < 3 * NUM_WAYS && writes_of(lines[1], wr_mark) == 0; i++) begin
        tsp_dn_msg_t rsp;
        fresh = make_line(set, 450 + 32 * b + i);
        do_req(4, REQ_RD_SHARED, fresh, rsp);
        do_req(4, REQ_EVICT, fresh, rsp);
        repeat (150) @(posedge clk);
      end
      wait_idle();
      expect_snoops(lines[1], DN_SNP_INV, snp_mark, 16'h0008, '0, "back-invalidation of way 1");
      check(writes_of(lines[1], wr_mark) == 1,
            $sformatf("owned dirty victim: %0d memory writes", writes_of(lines[1], wr_mark)));
      check(l1_get(3, lines[1]) == L1_I, "owner's copy invalidated");

      // read both victims back from memory
      req_expect(5, REQ_RD_SHARED, lines[0], DN_DATA, GRANT_E, 1, 1'b0, "victim read back");
      req_expect(6, REQ_RD_SHARED, lines[1], DN_DATA, GRANT_E, 1, 1'b0, "victim read back");
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: a read of a line waits for its writeback's response
  // ==========================================================================

  task automatic test_wb_read_order();
    for (int b = 0; b < NUM_BANKS; b++) begin
      tsp_set_t    set = pick_set(b + 12);
      tsp_line_t   lines[NUM_WAYS];
      tsp_txn_id_t miss_id;
      tsp_txn_id_t back_id;
      tsp_dn_msg_t rsp;
      int          wr_mark;
      int          rd_mark;
      longint      wr_done;

      mem_lat_min = 40;
      mem_lat_max = 60;
      fill_dirty_set(set, 1400 + 32 * b, lines);

      // the miss evicts way 0; the old line is asked for again at once
      mem_lat_min = 300;
      mem_lat_max = 320;
      wr_mark = mem_wr_log.size();
      rd_mark = mem_rd_log.size();
      miss_id = send_req(1, REQ_RD_SHARED, make_line(set, 1420 + 32 * b));
      while (writes_of(lines[0], wr_mark) == 0) @(posedge clk);
      back_id = send_req(2, REQ_RD_SHARED, lines[0]);
      wr_done = -1;
      while (!txns[txn_key(2, back_id)].done) begin
        @(posedge clk);
        if (wr_done < 0 && !wr_pending.exists(pa_of(lines[0]))) wr_done = cyc;
        if (reads_of(lines[0], rd_mark) != 0) begin
          check(wr_done >= 0, "read of a line issued before its writeback's response");
          break;
        end
      end
      wait_rsp(2, back_id, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "read of a line being written back");
      wait_rsp(1, miss_id, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "miss with dirty victim");
      check(reads_of(lines[0], rd_mark) == 1, "line read once after its writeback");
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: partial I/O writes (read-modify-write) and I/O reads
  // ==========================================================================

  function automatic tsp_line_data_t strb_merge(tsp_line_data_t old_data, tsp_line_data_t new_data,
                                                tsp_byte_mask_t strb);
    tsp_line_data_t result = old_data;
    for (int i = 0; i < LINE_BYTES; i++) if (strb[i]) result[i*8+:8] = new_data[i*8+:8];
    return result;
  endfunction

  function automatic tsp_poison_t strb_poison(tsp_poison_t old_poison, tsp_byte_mask_t strb);
    tsp_poison_t result = old_poison;
    for (int w = 0; w < WORDS_PER_LINE; w++) if (&strb[w*8+:8]) result[w] = 1'b0;
    return result;
  endfunction

  task automatic io_write_expect(tsp_line_t line, tsp_byte_mask_t strb, string what,
                                 tsp_io_status_e status = IO_RSP_OKAY, int part = 0);
    tsp_line_data_t data;
    tsp_io_rsp_t    rsp;
    for (int i = 0; i < LINE_BITS / 32; i++) data[i*32+:32] = $urandom();
    latest_touch(line);
    do_io(1'b1, line, strb, data, tsp_part_t'(part), rsp);
    check(rsp.status == status,
          $sformatf("%s: I/O write status %s, expected %s", what, rsp.status.name(), status.name()));
    if (rsp.status == IO_RSP_OKAY) begin
      latest_data[line]   = strb_merge(latest_data[line], data, strb);
      latest_poison[line] = strb_poison(latest_poison[line], strb);
      check(holders(line) == '0, $sformatf("%s: L1 copies %h left after an I/O write", what,
                                           holders(line)));
    end
  endtask

  task automatic io_read_expect(tsp_line_t line, string what);
    tsp_io_rsp_t rsp;
    do_io(1'b0, line, '1, '0, tsp_part_t'(0), rsp);
    check(rsp.status == IO_RSP_OKAY, $sformatf("%s: I/O read status %s", what, rsp.status.name()));
    check_line_data(what, line, rsp.data, rsp.poison);
  endtask

  task automatic test_io_partial_write();
    tsp_line_t      x = make_line(pick_set(0), 500);
    tsp_line_t      y = make_line(pick_set(1), 501);
    tsp_line_t      z = make_line(pick_set(2), 502);
    tsp_line_t      v = make_line(pick_set(3), 503);
    tsp_byte_mask_t strb;
    int             mark;

    // partial write hit on a dirty line
    req_expect(0, REQ_RD_UNIQUE, x, DN_DATA, GRANT_E, 1, 1'b1, "RdUnique miss");
    req_expect(0, REQ_WRITEBACK, x, DN_ACK, GRANT_I, 0, 1'b0, "WriteBack");
    strb = '0;
    strb[3:0]   = '1;
    strb[23:16] = '1;
    strb[63:60] = '1;
    io_write_expect(x, strb, "partial write hit");
    req_expect(1, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 0, 1'b0, "read after partial write");

    // partial write to a line held in M: SnpInv takes the dirty data first
    req_expect(2, REQ_RD_UNIQUE, y, DN_DATA, GRANT_E, 1, 1'b1, "RdUnique miss");
    mark = snoop_log.size();
    strb = 64'h00ff_0000_0f0f_0001;
    io_write_expect(y, strb, "partial write to M line");
    expect_snoops(y, DN_SNP_INV, mark, 16'h0004, '0, "partial write to M line");
    req_expect(3, REQ_RD_SHARED, y, DN_DATA, GRANT_E, 0, 1'b0, "read after write to M line");

    // partial write miss, full write, and reads
    io_write_expect(z, 64'h8000_0000_0000_0f00, "partial write miss");
    io_read_expect(z, "I/O read hit");
    req_expect(4, REQ_RD_SHARED, z, DN_DATA, GRANT_E, 0, 1'b0, "read after write miss");
    io_write_expect(z, '1, "full write with an owner");
    io_read_expect(v, "I/O read miss");
    req_expect(5, REQ_RD_UNIQUE, v, DN_DATA, GRANT_E, 0, 1'b1, "RdUnique after I/O read");
    io_read_expect(v, "I/O read of an M line");

    // partition check on I/O
    part_mask[7] = '1;
    part_mask[7][line_color(x)] = 1'b0;
    io_write_expect(x, '1, "I/O write, partition violation", IO_RSP_DENIED, 7);
    expect_fault(FAULT_PART_VIOL, -1, x, 1'b1, 7, 200, 1'b1);
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: streaming misses with dirty victims
  // ==========================================================================

  task automatic test_wb_stream();
    localparam int Sets = 32;
    tsp_txn_id_t ids[$];
    int          cores[$];
    tsp_dn_msg_t rsp;
    longint      start;
    longint      stop;
    longint      rd_sum0;
    longint      wr_sum0;
    int          wr_mark;
    int          n;

    quiet = 1'b1;
    mem_lat_min = 54;
    mem_lat_max = 62;
    // every way dirty in the LLC, 16 cores in parallel
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        tsp_line_t line = make_line(pick_set(s), 600 + w);
        ids.push_back(send_req(w, REQ_RD_UNIQUE, line, 1'b1));
        cores.push_back(w);
      end
    end
    foreach (ids[i]) wait_rsp(cores[i], ids[i], rsp);
    ids.delete();
    cores.delete();
    for (int s = 0; s < Sets; s++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        send_free(w, REQ_WRITEBACK, make_line(pick_set(s), 600 + w));
      end
    end
    wait_idle();

    // the stream: every miss replaces a dirty line
    wr_mark = mem_wr_log.size();
    start   = cyc;
    rd_sum0 = rd_outstanding_sum;
    wr_sum0 = wr_outstanding_sum;
    n       = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int s = 0; s < Sets; s++) begin
        tsp_line_t line = make_line(pick_set(s), 700 + w);
        ids.push_back(send_req((s + w) % NUM_CORES, REQ_RD_SHARED, line));
        cores.push_back((s + w) % NUM_CORES);
        n++;
      end
    end
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], rsp);
      check(rsp.op == DN_DATA, $sformatf("stream miss %0d: %s", i, rsp.op.name()));
    end
    stop = cyc;
    wait_idle();
    repeat (300) @(posedge clk);
    check(mem_wr_log.size() - wr_mark == n,
          $sformatf("%0d dirty victims written, expected %0d", mem_wr_log.size() - wr_mark, n));
    $display("wb_stream: %0d misses with dirty victims in %0d cycles, %.3f misses per cycle", n,
             stop - start, real'(n) / real'(stop - start));
    $display("wb_stream: reads in flight mean %.1f max %0d, writes in flight mean %.1f max %0d",
             real'(rd_outstanding_sum - rd_sum0) / real'(stop - start), rd_outstanding_max,
             real'(wr_outstanding_sum - wr_sum0) / real'(stop - start), wr_outstanding_max);
    check(rd_outstanding_max <= NUM_MSHR, "more reads in flight than MSHRs");
    check(wr_outstanding_max <= NUM_WBB, "more writes in flight than writeback buffer entries");
  endtask

  // ==========================================================================
  // Directed: hit and miss sequence independent of memory latency
  // ==========================================================================

  task automatic run_set_sequence(tsp_set_t set, int ops[$], int kinds[$], output int misses[$]);
    int rd_mark = mem_rd_log.size();
    misses.delete();
    foreach (ops[i]) begin
      tsp_line_t line = make_line(set, 800 + ops[i]);
      int        core = -1;
      while (core < 0) begin
        for (int k = 0; k < NUM_CORES && core < 0; k++) begin
          int c = (i + k) % NUM_CORES;
          core_drop_shared(c, line);
          if (!core_pending(c, line) && l1_get(c, line) == L1_I) core = c;
        end
        if (core < 0) @(posedge clk);
      end
      send_free(core, kinds[i] != 0 ? REQ_RD_UNIQUE : REQ_RD_SHARED, line, kinds[i] != 0);
    end
    wait_idle();
    for (int i = rd_mark; i < mem_rd_log.size(); i++) begin
      if (line_set(mem_rd_log[i]) == set) misses.push_back(int'(mem_rd_log[i][14+:12]) - 801);
    end
  endtask

  task automatic test_victim_latency();
    int ops[$];
    int kinds[$];
    int expect_miss[$];
    int short_miss[$];
    int long_miss[$];

    model_clear();
    for (int i = 0; i < 80; i++) begin
      ops.push_back($urandom_range(21));
      kinds.push_back($urandom_range(3) == 0);
      if (!model_access(make_line(pick_set(0), 800 + ops[i]))) expect_miss.push_back(ops[i]);
    end

    mem_lat_min = 4;
    mem_lat_max = 6;
    run_set_sequence(pick_set(0), ops, kinds, short_miss);
    mem_lat_min = 250;
    mem_lat_max = 400;
    run_set_sequence(pick_set(1), ops, kinds, long_miss);

    check(short_miss.size() == expect_miss.size(),
          $sformatf("short latency: %0d misses, model %0d", short_miss.size(), expect_miss.size()));
    check(long_miss.size() == expect_miss.size(),
          $sformatf("long latency: %0d misses, model %0d", long_miss.size(), expect_miss.size()));
    for (int i = 0; i < expect_miss.size(); i++) begin
      if (i < short_miss.size()) check(short_miss[i] == expect_miss[i],
          $sformatf("short latency: miss %0d is line %0d, model line %0d", i, short_miss[i],
                    expect_miss[i]));
      if (i < long_miss.size()) check(long_miss[i] == expect_miss[i],
          $sformatf("long latency: miss %0d is line %0d, model line %0d", i, long_miss[i],
                    expect_miss[i]));
    end
    $display("victim_latency: %0d requests, %0d misses by the model, %0d and %0d seen",
             ops.size(), expect_miss.size(), short_miss.size(), long_miss.size());
  endtask

  // ==========================================================================
  // Directed: partition violation
  // ==========================================================================

  task automatic test_part_viol();
    tsp_line_t   x = make_line(pick_set(0), 900);
    tsp_line_t   y = make_line(pick_set(1), 901);
    tsp_dn_msg_t rsp;
    int          rd_mark;

    part_mask[3] = '1;
    part_mask[3][line_color(x)] = 1'b0;
    part_mask[3][line_color(y)] = 1'b0;

    foreach (core_part[c]) core_part[c] = tsp_part_t'(0);
    rd_mark = mem_rd_log.size();
    do_req(0, REQ_RD_SHARED, x, rsp, 1'b0, 3);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "RdShared, colour not allowed");
    expect_fault(FAULT_PART_VIOL, 0, x, 1'b1, 3);
    do_req(1, REQ_RD_UNIQUE, x, rsp, 1'b0, 3);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "RdUnique, colour not allowed");
    expect_fault(FAULT_PART_VIOL, 1, x, 1'b1, 3);
    check(reads_of(x, rd_mark) == 0, "partition violation read memory");

    // nothing was allocated: the allowed partition misses
    req_expect(2, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 1, 1'b0, "allowed after violation");
    req_expect(4, REQ_RD_SHARED, x, DN_DATA, GRANT_S, 0, 1'b0, "second reader");
    do_req(4, REQ_UPGRADE, x, rsp, 1'b0, 3);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "Upgrade, colour not allowed");
    expect_fault(FAULT_PART_VIOL, 4, x, 1'b1, 3);
    check(l1_get(4, x) == L1_S, "refused Upgrade changed the L1");

    // WriteBack and Evict are never checked
    req_expect(5, REQ_RD_UNIQUE, y, DN_DATA, GRANT_E, 1, 1'b1, "RdUnique miss");
    do_req(5, REQ_WRITEBACK, y, rsp, 1'b0, 3);
    expect_rsp(rsp, DN_ACK, GRANT_I, "WriteBack with a refused colour");
    req_expect(6, REQ_RD_SHARED, y, DN_DATA, GRANT_E, 0, 1'b0, "data of the WriteBack kept");
    do_req(6, REQ_EVICT, y, rsp, 1'b0, 3);
    expect_rsp(rsp, DN_ACK, GRANT_I, "Evict with a refused colour");
    req_expect(7, REQ_RD_SHARED, y, DN_DATA, GRANT_E, 0, 1'b0, "owner cleared by Evict");
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: memory read and write errors
  // ==========================================================================

  task automatic test_mem_error();
    tsp_line_t   x = make_line(pick_set(0), 1000);
    tsp_set_t    set = pick_set(5);
    tsp_line_t   lines[NUM_WAYS];
    tsp_dn_msg_t rsp;
    tsp_io_rsp_t io;
    int          wr_mark;

    rd_err_once[pa_of(x)] = 1'b1;
    model.plan_read_error(pa_of(x));
    do_req(0, REQ_RD_SHARED, x, rsp);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "memory read error");
    expect_fault(FAULT_MEM_RD_ERR, 0, x, 1'b1);
    req_expect(0, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 1, 1'b0, "no allocation after read error");

    rd_err_once[pa_of(make_line(pick_set(2), 1001))] = 1'b1;
    do_io(1'b0, make_line(pick_set(2), 1001), '1, '0, '0, io);
    check(io.status == IO_RSP_MEMERR, $sformatf("I/O read, memory error: %s", io.status.name()));
    expect_fault(FAULT_MEM_RD_ERR, -1, '0, 1'b0, -1, 200, 1'b1);

    // write error on a dirty victim
    fill_dirty_set(set, 1010, lines);
    wr_err_once[pa_of(lines[0])] = 1'b1;
    wr_mark = mem_wr_log.size();
    req_expect(1, REQ_RD_SHARED, make_line(set, 1040), DN_DATA, GRANT_E, 1, 1'b0, "miss");
    wait_idle();
    repeat (200) @(posedge clk);
    check(writes_of(lines[0], wr_mark) == 1, "dirty victim written once");
    expect_fault(FAULT_MEM_WR_ERR);
    // the line's memory copy is now unknown to the data checker
    latest_data.delete(lines[0]);
    latest_poison.delete(lines[0]);
    mem_data[pa_of(lines[0])] = mem_default(pa_of(lines[0]));
  endtask

  // ==========================================================================
  // Directed: poison from memory kept in the cache and in memory
  // ==========================================================================

  // enough misses to age a line promoted to 0 out of the set
  task automatic evict_set_by_pressure(tsp_set_t set, int base);
    for (int i = 0; i < 4 * NUM_WAYS + 4; i++) begin
      tsp_line_t   line = make_line(set, base + i);
      tsp_dn_msg_t rsp;
      do_req(15, REQ_RD_SHARED, line, rsp);
      do_req(15, REQ_EVICT, line, rsp);
    end
    wait_idle();
    repeat (300) @(posedge clk);
  endtask

  task automatic test_poison();
    tsp_set_t       set = pick_set(0);
    tsp_line_t      x = make_line(set, 1100);
    tsp_line_t      y = make_line(set, 1101);
    tsp_line_t      v = make_line(pick_set(1), 1102);
    tsp_byte_mask_t strb;
    int             wr_mark;

    mem_poison[pa_of(x)] = 8'b0000_0100;
    mem_poison[pa_of(y)] = 8'b0010_0000;
    mem_poison[pa_of(v)] = 8'b0100_1000;

    req_expect(0, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 1, 1'b0, "poisoned fill");
    req_expect(0, REQ_EVICT, x, DN_ACK, GRANT_I, 0, 1'b0, "evict");
    req_expect(1, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 0, 1'b0, "poison kept in the cache");
    core_store(1, x, 2);
    req_expect(1, REQ_WRITEBACK, x, DN_ACK, GRANT_I, 0, 1'b0, "store clears the word");
    req_expect(2, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 0, 1'b0, "poison cleared");
    req_expect(2, REQ_EVICT, x, DN_ACK, GRANT_I, 0, 1'b0, "evict");

    req_expect(3, REQ_RD_UNIQUE, y, DN_DATA, GRANT_E, 1, 1'b0, "poisoned fill");
    core_store(3, y, 1);
    req_expect(3, REQ_WRITEBACK, y, DN_ACK, GRANT_I, 0, 1'b0, "store to another word");

    // partial I/O write: a covered word loses its poison, a partly covered one keeps it
    strb = '0;
    strb[3*8+:8] = '1;
    strb[6*8+:4] = '1;
    io_write_expect(v, strb, "I/O write on poisoned words");
    req_expect(4, REQ_RD_SHARED, v, DN_DATA, GRANT_E, 0, 1'b0, "poison after partial write");

    wr_mark = mem_wr_log.size();
    evict_set_by_pressure(set, 1120);
    check(writes_of(y, wr_mark) == 1, $sformatf("dirty poisoned line written %0d times",
                                                writes_of(y, wr_mark)));
    check(mem_read_poison(pa_of(y)) == 8'b0010_0000,
          $sformatf("memory poison of the line %b", mem_read_poison(pa_of(y))));

    // records of stored poison are not counted here
    repeat (50) @(posedge clk);
    for (int i = fault_q.size() - 1; i >= 0; i--) begin
      if (fault_q[i].rec.kind == FAULT_DATA_UE) fault_q.delete(i);
    end
  endtask

  // ==========================================================================
  // Directed: tag and data ECC through the backdoor
  // ==========================================================================

  task automatic test_ecc_tag();
    tsp_line_t   x = make_line(pick_set(0), 1200);
    tsp_line_t   y = make_line(pick_set(1), 1201);
    tsp_dn_msg_t rsp;
    int          way;
    int          rd_mark;

    // single error: corrected, served as a hit
    req_expect(0, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 1, 1'b0, "fill");
    req_expect(0, REQ_EVICT, x, DN_ACK, GRANT_I, 0, 1'b0, "evict");
    repeat (20) @(posedge clk);
    way = tag_find_way(x);
    check(way >= 0, "line not found in its tag row");
    if (way >= 0) tag_flip(x, way, $urandom_range(TAG_CODE_W - 1));
    req_expect(1, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 0, 1'b0, "hit with a tag CE");
    expect_fault(FAULT_TAG_CE);

    // double error: Error to the request, way invalidated
    req_expect(2, REQ_RD_SHARED, y, DN_DATA, GRANT_E, 1, 1'b0, "fill");
    req_expect(2, REQ_EVICT, y, DN_ACK, GRANT_I, 0, 1'b0, "evict");
    repeat (20) @(posedge clk);
    way = tag_find_way(y);
    check(way >= 0, "line not found in its tag row");
    model.tag_ue_plan[tb_slice_pkg::u64_t'(slice_id) * NUM_SETS + tb_slice_pkg::u64_t'(line_set(y))] = 1'b1;
    if (way >= 0) begin
      int a = $urandom_range(TAG_CODE_W - 1);
      tag_flip(y, way, a, (a + 1 + $urandom_range(TAG_CODE_W - 2)) % TAG_CODE_W);
    end
    rd_mark = mem_rd_log.size();
    do_req(3, REQ_RD_SHARED, y, rsp);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "request needing a way with a tag UE");
    expect_fault(FAULT_TAG_UE);
    req_expect(3, REQ_RD_SHARED, y, DN_DATA, GRANT_E, 1, 1'b0, "miss after way invalidated");
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: uncorrectable tag errors on owned ways, occupancy of lost ways
  // ==========================================================================

  localparam int unsigned TagFieldLsb = $bits(tsp_tag_entry_t) - 3 - TAG_W;

  // two distinct bits of the tag field, so valid and partition read true
  task automatic flip_tag_field(tsp_line_t line, int way);
    int a = $urandom_range(TAG_W - 1);
    int b = (a + 1 + $urandom_range(TAG_W - 2)) % TAG_W;
    tag_flip(line, way, TagFieldLsb + a, TagFieldLsb + b);
  endtask

  // The slice stops tracking the set exactly once the testbench breaks a way
  // the reference model does not know about; the test checks those lines.
  function automatic void model_leave_set(tsp_set_t set);
    tb_slice_pkg::tsp_ref_set ref_set = model.get_set(slice_id, set);
    ref_set.exact = 1'b0;
    model.counters_exact[slice_id] = 1'b0;
  endfunction

  // Occupancy must equal the valid ways of the tag array, by color and by
  // partition, whenever no MSHR is active.
  task automatic check_occ_against_tags(string what);
    int unsigned color_count[COLORS_PER_SLICE];
    int unsigned part_count[NUM_PARTS];
    repeat (20) @(posedge clk);
    foreach (color_count[c]) color_count[c] = 0;
    foreach (part_count[p]) part_count[p] = 0;
    for (int set = 0; set < NUM_SETS; set++) begin
      tag_ram_row_t row = tag_ram_get(tsp_bank_t'(set), int'(set_row(tsp_set_t'(set))));
      for (int w = 0; w < NUM_WAYS; w++) begin
        tsp_tag_entry_t entry = tsp_tag_entry_t'(row[w*TAG_CODE_W+:TAG_ENTRY_W]);
        if (entry.valid) begin
          color_count[line_local_color(tag_set_to_line(entry.tag, slice_id, tsp_set_t'(set)))]++;
          part_count[entry.part]++;
        end
      end
    end
    foreach (color_count[c]) begin
      check(int'(dut.u_color_mon.occ_color_q[c]) == color_count[c],
            $sformatf("%s: color %0d occupancy %0d, %0d valid ways", what, c,
                      dut.u_color_mon.occ_color_q[c], color_count[c]));
    end
    foreach (part_count[p]) begin
      check(int'(dut.u_color_mon.occ_part_q[p]) == part_count[p],
            $sformatf("%s: partition %0d occupancy %0d, %0d valid ways", what, p,
                      dut.u_color_mon.occ_part_q[p], part_count[p]));
    end
  endtask

  function automatic bit model_holds(tsp_line_t line);
    foreach (model_set[w]) if (model_set[w].valid && model_set[w].line == line) return 1'b1;
    return 1'b0;
  endfunction

  task automatic test_ecc_tag_busy();
    tsp_set_t    set_a = pick_set(2);
    tsp_set_t    set_c = pick_set(3);
    tsp_set_t    set_e = pick_set(5);
    tsp_line_t   a = make_line(set_a, 1400);
    tsp_line_t   b = make_line(set_a, 1401);
    tsp_line_t   c = make_line(set_c, 1410);
    tsp_line_t   d = make_line(set_c, 1411);
    tsp_line_t   e = make_line(set_e, 1420);
    tsp_txn_id_t id_a;
    tsp_txn_id_t id_b;
    tsp_txn_id_t id_c;
    tsp_txn_id_t id_d;
    tsp_dn_msg_t rsp;
    int          way;
    int          snp_mark;
    int          wr_mark;
    bit          hit;

    // fill in flight, the error found by a miss to the same set
    model_clear();
    mem_lat_min = 600;
    mem_lat_max = 600;
    id_a = send_req(0, REQ_RD_SHARED, a);
    void'(model_access(a));
    repeat (60) @(posedge clk);
    way = tag_find_way(a);
    check(way >= 0, "filling line not found in its tag row");
    model_leave_set(set_a);
    // the way is at RRPV 3 while reserved, and its fill writes the line again
    // at 2, where the model put it
    if (way >= 0) flip_tag_field(a, way);
    mem_lat_min = 50;
    mem_lat_max = 66;
    id_b = send_req(1, REQ_RD_SHARED, b);
    repeat (200) @(posedge clk);
    check(!txns[txn_key(0, id_a)].done, "fill answered before its memory read");
    check(!txns[txn_key(1, id_b)].done, "miss beside a reserved way did not wait");
    check(reads_of(b, 0) == 0, "miss beside a reserved way read memory");
    expect_fault(FAULT_TAG_UE, 1, b, 1'b1, 0);
    wait_rsp(0, id_a, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "fill of a reserved way");
    wait_rsp(1, id_b, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "miss replayed after the reserved way's fill");
    void'(model_access(b));
    wait_idle();
    check(reads_of(a, 0) == 1 && reads_of(b, 0) == 1,
          $sformatf("reads %0d and %0d, expected one each", reads_of(a, 0), reads_of(b, 0)));
    check((tag_find_way(a) >= 0) == model_holds(a), "line of the reserved way: presence");
    check(tag_find_way(b) >= 0, "line allocated after the reserved way's fill is absent");
    check_occ_against_tags("after a fill of a reserved way");
    hit = model_holds(a);
    void'(model_access(a));
    req_expect(2, REQ_RD_SHARED, a, DN_DATA, hit ? GRANT_S : GRANT_E, hit ? 0 : 1, 1'b0,
               "read after the reserved fill");
    wait_idle();

    // fill in flight, the error found by the fill's own pass
    mem_lat_min = 600;
    mem_lat_max = 600;
    do_req(6, REQ_RD_SHARED, e, rsp, 1'b0, 2);
    expect_rsp(rsp, DN_DATA, GRANT_E, "warm-up of the set");
    id_a = send_req(7, REQ_RD_SHARED, make_line(set_e, 1421), 1'b0, 3);
    repeat (60) @(posedge clk);
    way = tag_find_way(make_line(set_e, 1421));
    check(way >= 0, "second filling line not found in its tag row");
    model_leave_set(set_e);
    if (way >= 0) flip_tag_field(make_line(set_e, 1421), way);
    mem_lat_min = 50;
    mem_lat_max = 66;
    wait_rsp(7, id_a, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "fill that finds its own way in error");
    expect_fault(FAULT_TAG_UE, 7, make_line(set_e, 1421), 1'b1, 3);
    wait_idle();
    check(tag_find_way(make_line(set_e, 1421)) >= 0, "fill did not write its line again");
    check_occ_against_tags("after a fill that found its own way in error");
    snp_mark = snoop_log.size();
    req_expect(8, REQ_RD_SHARED, make_line(set_e, 1421), DN_DATA, GRANT_S, 0, 1'b0,
               "read of the rewritten line");
    expect_snoops(make_line(set_e, 1421), DN_SNP_SHR, snp_mark, 16'h0080, 16'hff7f,
                  "owner of the rewritten line");
    wait_idle();

    // snoop in flight on a line dirty only in the slice
    model_clear();
    req_expect(2, REQ_RD_UNIQUE, c, DN_DATA, GRANT_E, 1, 1'b1, "owner");
    void'(model_access(c));
    req_expect(2, REQ_WRITEBACK, c, DN_ACK, GRANT_I, 0, 1'b0, "dirty in the slice");
    req_expect(5, REQ_RD_SHARED, c, DN_DATA, GRANT_E, 0, 1'b0, "clean owner");
    void'(model_access(c));
    snp_hold[5] = 1'b1;
    snp_mark = snoop_log.size();
    id_c = send_req(3, REQ_RD_UNIQUE, c);
    void'(model_access(c));
    repeat (60) @(posedge clk);
    way = tag_find_way(c);
    check(way >= 0, "snooped line not found in its tag row");
    model_leave_set(set_c);
    if (way >= 0) flip_tag_field(c, way);
    id_d = send_req(4, REQ_RD_SHARED, d);
    repeat (200) @(posedge clk);
    check(!txns[txn_key(3, id_c)].done, "snooping request answered while its snoop is held");
    check(!txns[txn_key(4, id_d)].done, "miss beside a reserved way did not wait");
    check(reads_of(d, 0) == 0, "miss beside a reserved way read memory");
    expect_fault(FAULT_TAG_UE, 4, d, 1'b1, 0);
    snp_hold[5] = 1'b0;
    wait_rsp(3, id_c, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "RdUnique whose snoop completed on a reserved way");
    expect_snoops(c, DN_SNP_INV, snp_mark, 16'h0020, 16'hffdf, "snoop of the reserved line");
    wait_rsp(4, id_d, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "miss replayed after the snoop");
    void'(model_access(d));
    wait_idle();
    check(reads_of(c, 0) == 1, $sformatf("snooped line read %0d times", reads_of(c, 0)));
    check_occ_against_tags("after a snoop of a reserved way");

    // the new owner is known, and the line is still dirty in the slice
    snp_mark = snoop_log.size();
    req_expect(6, REQ_RD_SHARED, c, DN_DATA, GRANT_S, 0, 1'b0, "read of the rewritten line");
    expect_snoops(c, DN_SNP_SHR, snp_mark, 16'h0008, 16'hfff7, "owner after the snoop");
    wr_mark = mem_wr_log.size();
    evict_set_by_pressure(set_c, 1430);
    check(writes_of(c, wr_mark) == 1,
          $sformatf("line dirty in the slice written back %0d times", writes_of(c, wr_mark)));
    req_expect(9, REQ_RD_SHARED, c, DN_DATA, GRANT_E, 1, 1'b0, "read back from memory");
    wait_idle();
    check_occ_against_tags("at the end");
  endtask

  // Lost ways lower occupancy by the entry as read: one way against the
  // reference model, then two ways of one row in one pass.
  task automatic test_ecc_tag_occ();
    tsp_set_t    set = pick_set(6);
    tsp_line_t   lines[4];
    tsp_dn_msg_t rsp;
    int          way[4];
    int unsigned color = set >> (SET_W - LOCAL_COLOR_W);
    longint unsigned exp_color;
    longint unsigned exp_part[NUM_PARTS];

    foreach (lines[i]) begin
      lines[i] = make_line(set, 1600 + i);
      do_req(i, REQ_RD_SHARED, lines[i], rsp, 1'b0, i + 1);
      expect_rsp(rsp, DN_DATA, GRANT_E, "fill");
      do_req(i, REQ_EVICT, lines[i], rsp);
    end
    wait_idle();
    repeat (20) @(posedge clk);

    // one lost way, found by a request for its own line
    way[1] = tag_find_way(lines[1]);
    check(way[1] >= 0, "line not found in its tag row");
    model.tag_ue_plan[tb_slice_pkg::u64_t'(slice_id) * NUM_SETS + tb_slice_pkg::u64_t'(set)] = 1'b1;
    if (way[1] >= 0) flip_tag_field(lines[1], way[1]);
    do_req(5, REQ_RD_SHARED, lines[1], rsp);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "request for a lost line");
    expect_fault(FAULT_TAG_UE, 5, lines[1], 1'b1);
    wait_idle();
    repeat (10) @(posedge clk);
    check(model.counters_exact[slice_id], "reference model lost exact counters");
    check(longint'(dut.u_color_mon.occ_color_q[color]) == model.occ_color[slice_id][color],
          $sformatf("color %0d occupancy %0d, model %0d", color, dut.u_color_mon.occ_color_q[color],
                    model.occ_color[slice_id][color]));
    for (int p = 0; p < NUM_PARTS; p++) begin
      check(longint'(dut.u_color_mon.occ_part_q[p]) == model.occ_part[slice_id][p],
            $sformatf("partition %0d occupancy %0d, model %0d", p, dut.u_color_mon.occ_part_q[p],
                      model.occ_part[slice_id][p]));
    end
    check_occ_against_tags("after one lost way");

    // two lost ways in one row: the model loses the one it does not know of
    exp_color = model.occ_color[slice_id][color] - 2;
    foreach (exp_part[p]) exp_part[p] = model.occ_part[slice_id][p];
    exp_part[1]--;
    exp_part[3]--;
    way[0] = tag_find_way(lines[0]);
    way[2] = tag_find_way(lines[2]);
    check(way[0] >= 0 && way[2] >= 0, "lines not found in their tag row");
    model_leave_set(set);
    if (way[0] >= 0) flip_tag_field(lines[0], way[0]);
    if (way[2] >= 0) flip_tag_field(lines[2], way[2]);
    do_req(5, REQ_RD_SHARED, make_line(set, 1610), rsp);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "miss in a row with two lost ways");
    expect_fault(FAULT_TAG_UE, 5, make_line(set, 1610), 1'b1);
    wait_idle();
    repeat (10) @(posedge clk);
    check(longint'(dut.u_color_mon.occ_color_q[color]) == exp_color,
          $sformatf("color %0d occupancy %0d after two lost ways, expected %0d", color,
                    dut.u_color_mon.occ_color_q[color], exp_color));
    for (int p = 0; p < NUM_PARTS; p++) begin
      check(longint'(dut.u_color_mon.occ_part_q[p]) == exp_part[p],
            $sformatf("partition %0d occupancy %0d after two lost ways, expected %0d", p,
                      dut.u_color_mon.occ_part_q[p], exp_part[p]));
    end
    check_occ_against_tags("after two lost ways");
    req_expect(6, REQ_RD_SHARED, lines[3], DN_DATA, GRANT_E, 0, 1'b0, "line that stayed valid");
    req_expect(6, REQ_RD_SHARED, lines[2], DN_DATA, GRANT_E, 1, 1'b0, "lost line read again");
    wait_idle();
    check_occ_against_tags("at the end");
  endtask

  // ==========================================================================
  // Directed: a victim of another color than the miss
  // ==========================================================================

  // The layout slice keeps two local color bits in the tag, so the ways of a
  // set hold lines of up to four colors, and an eviction must lower the color
  // of the line it evicts.
  task automatic test_victim_color();
    tsp_set_t    set = pick_set(7);
    tsp_line_t   line;
    tsp_dn_msg_t rsp;
    int unsigned colors[2];

    colors[0] = int'(line_local_color(make_line(set, 1700)));
    colors[1] = int'(line_local_color(make_line(set, 1701 + 4 * NUM_WAYS)));

    // every way of the set in the first color
    for (int i = 0; i < NUM_WAYS; i++) begin
      line = make_line(set, 1700 + 4 * i);
      do_req(i % 4, REQ_RD_SHARED, line, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "fill of the first color");
      do_req(i % 4, REQ_EVICT, line, rsp);
    end
    wait_idle();

    // a miss of the second color replaces one of them
    req_expect(4, REQ_RD_SHARED, make_line(set, 1701 + 4 * NUM_WAYS), DN_DATA, GRANT_E, 1, 1'b0,
               "miss of the second color");
    wait_idle();
    repeat (10) @(posedge clk);
    check(model.counters_exact[slice_id], "reference model lost exact counters");
    foreach (colors[i]) begin
      check(longint'(dut.u_color_mon.occ_color_q[colors[i]]) == model.occ_color[slice_id][colors[i]],
            $sformatf("color %0d occupancy %0d, model %0d", colors[i],
                      dut.u_color_mon.occ_color_q[colors[i]], model.occ_color[slice_id][colors[i]]));
    end
    check_occ_against_tags("after a victim of another color");
  endtask

  task automatic test_ecc_data();
    tsp_line_t   x = make_line(pick_set(0), 1300);
    tsp_line_t   y = make_line(pick_set(1), 1301);
    int          row;
    int          wr_mark;

    // single error in word 3
    req_expect(0, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 1, 1'b0, "fill");
    req_expect(0, REQ_EVICT, x, DN_ACK, GRANT_I, 0, 1'b0, "evict");
    repeat (20) @(posedge clk);
    row = data_find_row(x, latest_data[x]);
    check(row >= 0, "line not found in its data bank");
    if (row >= 0) data_flip(x, row, 3, $urandom_range(DATA_CODE_W - 1));
    req_expect(1, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 0, 1'b0, "hit with a data CE");
    expect_fault(FAULT_DATA_CE);

    // double error in word 5: poisoned, and stays poisoned
    req_expect(2, REQ_RD_UNIQUE, y, DN_DATA, GRANT_E, 1, 1'b1, "fill");
    req_expect(2, REQ_WRITEBACK, y, DN_ACK, GRANT_I, 0, 1'b0, "dirty in the LLC");
    repeat (20) @(posedge clk);
    row = data_find_row(y, latest_data[y]);
    check(row >= 0, "line not found in its data bank");
    if (row >= 0) data_flip(y, row, 5, 10, 40);
    latest_poison[y][5] = 1'b1;
    req_expect(3, REQ_RD_SHARED, y, DN_DATA, GRANT_E, 0, 1'b0, "hit with a data UE");
    expect_fault(FAULT_DATA_UE);
    req_expect(3, REQ_EVICT, y, DN_ACK, GRANT_I, 0, 1'b0, "evict");
    req_expect(4, REQ_RD_SHARED, y, DN_DATA, GRANT_E, 0, 1'b0, "poison kept in the cache");
    req_expect(4, REQ_EVICT, y, DN_ACK, GRANT_I, 0, 1'b0, "evict");
    wr_mark = mem_wr_log.size();
    evict_set_by_pressure(pick_set(1), 1320);
    check(writes_of(y, wr_mark) == 1, "poisoned dirty line written back once");
    check(mem_read_poison(pa_of(y)) == 8'b0010_0000,
          $sformatf("memory poison %b after write back", mem_read_poison(pa_of(y))));
    for (int i = fault_q.size() - 1; i >= 0; i--) begin
      if (fault_q[i].rec.kind == FAULT_DATA_UE) fault_q.delete(i);
    end
  endtask

  // ==========================================================================
  // Directed: a data error record names the line read
  // ==========================================================================

  task automatic test_fault_names_line();
    tsp_set_t    set_p = pick_set(2);
    tsp_set_t    set_c = pick_set(3);
    tsp_line_t   p = make_line(set_p, 1500);
    tsp_line_t   c = make_line(set_c, 1501);
    tsp_dn_msg_t rsp;
    int          row;
    int          wr_mark;

    // every word poisoned in memory; the fill itself logs nothing
    mem_poison[pa_of(p)] = 8'hff;
    do_req(5, REQ_RD_UNIQUE, p, rsp, 1'b1, 6);
    expect_rsp(rsp, DN_DATA, GRANT_E, "poisoned fill for a store");
    do_req(5, REQ_WRITEBACK, p, rsp, 1'b0, 6);
    expect_rsp(rsp, DN_ACK, GRANT_I, "WriteBack of the poisoned line");
    wait_idle();
    repeat (50) @(posedge clk);
    check_no_faults("poisoned fill and its WriteBack");

    // a hit names the line with the requester's core and partition
    do_req(9, REQ_RD_SHARED, p, rsp, 1'b0, 2);
    expect_rsp(rsp, DN_DATA, GRANT_E, "read hit of the poisoned line");
    expect_fault(FAULT_DATA_UE, 9, p, 1'b1, 2);
    do_req(9, REQ_EVICT, p, rsp, 1'b0, 2);
    wait_idle();

    // the miss that evicts it names the victim, core 0 and the victim's partition
    wr_mark = mem_wr_log.size();
    evict_set_by_pressure(set_p, 1520);
    check(writes_of(p, wr_mark) == 1, $sformatf("dirty poisoned victim written %0d times",
                                                writes_of(p, wr_mark)));
    expect_fault(FAULT_DATA_UE, 0, p, 1'b1, 6);
    check_no_faults("poisoned victim");

    // a corrected word of a dirty victim names the victim the same way
    do_req(7, REQ_RD_UNIQUE, c, rsp, 1'b1, 9);
    expect_rsp(rsp, DN_DATA, GRANT_E, "fill for a store");
    do_req(7, REQ_WRITEBACK, c, rsp, 1'b0, 9);
    wait_idle();
    repeat (20) @(posedge clk);
    row = data_find_row(c, latest_data[c]);
    check(row >= 0, "line not found in its data bank");
    if (row >= 0) data_flip(c, row, 2, $urandom_range(DATA_CODE_W - 1));
    wr_mark = mem_wr_log.size();
    evict_set_by_pressure(set_c, 1540);
    check(writes_of(c, wr_mark) == 1, $sformatf("dirty victim written %0d times",
                                                writes_of(c, wr_mark)));
    expect_fault(FAULT_DATA_CE, 0, c, 1'b1, 9);
    check_no_faults("corrected victim");
  endtask

  // ==========================================================================
  // Directed: usage counts a line once per epoch, at its first hit
  // ==========================================================================

  typedef struct {
    longint hits;
    longint misses;
    longint usage;
  } color_count_t;

  function automatic color_count_t color_count(tsp_line_t line);
    color_count_t count;
    int           color = int'(line_local_color(line));
    count.hits   = longint'(dut.u_color_mon.hits_q[color]);
    count.misses = longint'(dut.u_color_mon.misses_q[color]);
    count.usage  = longint'(dut.u_color_mon.usage_q[color]);
    return count;
  endfunction

  // the epoch counters of the line's color against a count taken as a base
  task automatic expect_counts(tsp_line_t line, color_count_t base, int hits, int misses,
                               int usage, string what);
    color_count_t now;
    repeat (10) @(posedge clk);
    now = color_count(line);
    check(now.hits - base.hits == hits && now.misses - base.misses == misses &&
          now.usage - base.usage == usage,
          $sformatf("%s: color %0d counted %0d hits, %0d misses and %0d usage, expected %0d, %0d and %0d",
                    what, line_local_color(line), now.hits - base.hits,
                    now.misses - base.misses, now.usage - base.usage, hits, misses, usage));
  endtask

  // one cycle of snapshot, changed at the falling edge
  task automatic pulse_snapshot();
    @(negedge clk);
    snapshot = 1'b1;
    @(negedge clk);
    snapshot = 1'b0;
  endtask

  task automatic test_usage_first_hit();
    tsp_line_t    w = make_line(pick_set(0), 1400);
    tsp_line_t    m = make_line(pick_set(1), 1401);
    tsp_line_t    b = make_line(pick_set(2), 1402);
    int           color_b = int'(line_local_color(b));
    color_count_t base;
    tsp_dn_msg_t  rsp;
    tsp_txn_id_t  miss_id;
    tsp_txn_id_t  busy_id;
    color_count_t snap;

    // a one-word I/O write miss fetches the line and merges on its replay,
    // so the read after it is the line's first hit
    base = color_count(w);
    io_write_expect(w, 64'h0000_0000_0000_ff00, "one-word write miss");
    wait_idle();
    expect_counts(w, base, 0, 1, 0, "one-word I/O write miss");
    base = color_count(w);
    io_read_expect(w, "read after the write miss");
    expect_counts(w, base, 1, 0, 1, "first hit after an I/O write miss");
    base = color_count(w);
    io_read_expect(w, "second read");
    expect_counts(w, base, 1, 0, 0, "second hit");

    // an I/O write to a line held in M is its first hit, before the snoop
    req_expect(3, REQ_RD_UNIQUE, m, DN_DATA, GRANT_E, 1, 1'b1, "RdUnique miss");
    base = color_count(m);
    io_write_expect(m, 64'h0000_0000_00ff_0000, "write to an M line");
    expect_counts(m, base, 1, 0, 1, "I/O write hit on an M line");
    base = color_count(m);
    io_read_expect(m, "read after the snooped write");
    expect_counts(m, base, 1, 0, 0, "read after the snooped write");

    // A hit on a busy line is counted at its first lookup and waits for the
    // fill. An epoch that starts while it waits has not seen the line hit.
    base    = color_count(b);
    miss_id = send_req(0, REQ_RD_SHARED, b);
    repeat (10) @(posedge clk);
    busy_id = send_req(1, REQ_RD_SHARED, b);
    repeat (10) @(posedge clk);
    check(!txns[txn_key(0, miss_id)].done, "testbench: the fill came before the busy hit");
    expect_counts(b, base, 1, 1, 1, "miss and a hit on the busy line");
    pulse_snapshot();
    repeat (5) @(posedge clk);

    // the snapshot copy holds the epoch with the miss and the busy hit
    snap.hits   = longint'(dut.u_color_mon.snap_hits_q[color_b]);
    snap.misses = longint'(dut.u_color_mon.snap_misses_q[color_b]);
    snap.usage  = longint'(dut.u_color_mon.snap_usage_q[color_b]);
    check(snap.hits == base.hits + 1 && snap.misses == base.misses + 1 &&
          snap.usage == base.usage + 1,
          $sformatf("snapshot of color %0d: %0d hits, %0d misses and %0d usage, expected %0d, %0d and %0d",
                    color_b, snap.hits, snap.misses, snap.usage, base.hits + 1, base.misses + 1,
                    base.usage + 1));
    base = color_count(b);
    check(base.usage == 0 && base.hits == 0 && base.misses == 0,
          "epoch counters not cleared by the snapshot");
    wait_rsp(0, miss_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "miss before the snapshot");
    wait_rsp(1, busy_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_S, "busy hit before the snapshot");
    wait_idle();
    expect_counts(b, base, 0, 0, 0, "replays of the busy hit");
    req_expect(2, REQ_RD_SHARED, b, DN_DATA, GRANT_S, 0, 1'b0, "first hit of the new epoch");
    expect_counts(b, base, 1, 0, 1, "first hit of the new epoch");
    req_expect(4, REQ_RD_SHARED, b, DN_DATA, GRANT_S, 0, 1'b0, "second hit of the new epoch");
    expect_counts(b, base, 2, 0, 1, "second hit of the new epoch");
    wait_idle();
  endtask

  // ==========================================================================
  // Directed: TtLookup forwarding
  // ==========================================================================

  task automatic test_tt_lookup();
    tt_bp_pct = 30;
    dn_bp_pct = 30;
    for (int i = 0; i < 32; i++) begin
      tsp_line_t   line = '0;
      tsp_dn_msg_t rsp;
      line[PA_LINE_W-1:0] = {$urandom(), $urandom()};
      do_req(i % NUM_CORES, REQ_TT_LOOKUP, line, rsp);
      check(rsp.op == DN_TT_RESP, $sformatf("TtLookup answered with %s", rsp.op.name()));
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Random MESI traffic
  // ==========================================================================

  tsp_line_t pool[$];
  bit        traffic_on;
  int        traffic_epoch;
  int        max_out = 3;
  int        rd_err_pct;
  int        rd_err_planned;

  function automatic void build_pool();
    tsp_set_t crowded = random_set();
    pool.delete();
    for (int i = 0; i < NUM_WAYS + 4; i++) pool.push_back(make_line(crowded, 2000 + i));
    for (int s = 0; s < 3; s++) begin
      for (int i = 0; i < 3; i++) pool.push_back(make_line(pick_set(s + 20), 2100 + 10 * s + i));
    end
  endfunction

  bit        rd_err_wait[tsp_pa_line_t];
  int        rd_err_armed;

  // A planned error belongs to the line's next miss lookup, so the memory
  // is armed only once that lookup has taken the plan, and fails the read
  // after those of misses looked up before it. In a set the model no longer
  // tracks exactly every later lookup may fail, so there the memory is armed
  // once the requests for the line that were open at the plan are answered.
  task automatic arm_read_error(tsp_line_t line);
    tsp_pa_line_t pa = pa_of(line);
    tb_slice_pkg::u64_t key = tb_slice_pkg::pa_key(pa);
    txn_key_t     earlier[$];
    foreach (txns[k])
      if (txns[k].line == line && txns[k].accept_cyc >= 0 && !txns[k].done) earlier.push_back(k);
    rd_err_wait[pa] = 1'b1;
    fork
      begin
        int skip;
        int mark;
        skip = -1;
        while (rd_err_wait.exists(pa) && skip < 0) begin
          @(posedge clk);
          if (model.rd_err_plan[key] == 0) begin
            skip = model.exp_mem_rd.exists(key) ? model.exp_mem_rd[key] - 1 : 0;
          end else if (!model.pa_exact(pa)) begin
            bit waiting;
            waiting = 1'b0;
            foreach (earlier[i]) if (txns.exists(earlier[i]) && !txns[earlier[i]].done) waiting = 1'b1;
            if (!waiting) skip = 0;
          end
        end
        mark = mem_rd_log.size();
        while (rd_err_wait.exists(pa) && reads_of(line, mark) < skip) @(posedge clk);
        if (rd_err_wait.exists(pa)) begin
          rd_err_wait.delete(pa);
          rd_err_once[pa] = 1'b1;
          rd_err_armed++;
        end
      end
    join_none
  endtask

  task automatic random_core(int core, int ops, int epoch);
    for (int i = 0; i < ops; i++) begin
      tsp_line_t line;
      int        tries;
      int        r;
      if (!traffic_on || epoch != traffic_epoch) return;
      repeat ($urandom_range(4)) @(posedge clk);
      while (core_out[core] >= max_out && traffic_on && epoch == traffic_epoch) @(posedge clk);
      if (!traffic_on || epoch != traffic_epoch) return;
      tries = 0;
      do begin
        line = pool[$urandom_range(pool.size() - 1)];
        tries++;
      end while (core_pending(core, line) && tries < 20);
      if (core_pending(core, line)) continue;
      r = $urandom_range(99);
      // memory read error planned for this line's next miss
      if (rd_err_pct != 0 && $urandom_range(999) < rd_err_pct && !rd_err_once.exists(pa_of(line)) &&
          !rd_err_wait.exists(pa_of(line))) begin
        model.plan_read_error(pa_of(line));
        rd_err_planned++;
        arm_read_error(line);
      end
      case (l1_get(core, line))
        L1_I: begin
          if (r < 5) send_free(core, REQ_TT_LOOKUP, line);
          else send_free(core, r < 55 ? REQ_RD_SHARED : REQ_RD_UNIQUE, line, 1'b1);
        end
        L1_S: begin
          if (r < 40) core_load(core, line);
          else if (r < 75) send_free(core, REQ_UPGRADE, line, 1'b1);
          else core_drop_shared(core, line);
        end
        L1_E: begin
          if (r < 35) core_load(core, line);
          else if (r < 70) core_store(core, line);
          else send_free(core, REQ_EVICT, line);
        end
        default: begin
          if (r < 35) core_load(core, line);
          else if (r < 70) core_store(core, line);
          else send_free(core, REQ_WRITEBACK, line);
        end
      endcase
    end
  endtask

  task automatic run_random(int ops);
    int epoch = traffic_epoch;
    traffic_on = 1'b1;
    for (int c = 0; c < NUM_CORES; c++) begin
      automatic int core = c;
      fork
        random_core(core, ops, epoch);
      join_none
    end
  endtask

  int        read_back_errors;

  // every core gives its lines back, then every line is read and compared
  task automatic drain_and_read_back();
    wait_idle();
    for (int c = 0; c < NUM_CORES; c++) begin
      foreach (pool[i]) begin
        case (l1_get(c, pool[i]))
          L1_M:    send_free(c, REQ_WRITEBACK, pool[i]);
          L1_E:    send_free(c, REQ_EVICT, pool[i]);
          L1_S:    core_drop_shared(c, pool[i]);
          default: ;
        endcase
      end
    end
    wait_idle();
    foreach (pool[i]) begin
      tsp_dn_msg_t rsp;
      bit          armed;
      armed = rd_err_once.exists(pa_of(pool[i]));
      do_req(0, REQ_RD_SHARED, pool[i], rsp);
      // A read error left armed after the spend step (its line held by the
      // spending core) may meet the read back's own miss. That Error is taken
      // only when this read spent the armed error, and the line is read again.
      if (rsp.op == DN_ERROR && armed && !rd_err_once.exists(pa_of(pool[i]))) begin
        read_back_errors++;
        do_req(0, REQ_RD_SHARED, pool[i], rsp);
      end
      check(rsp.op == DN_DATA, $sformatf("read back: %s", rsp.op.name()));
      if (l1_get(0, pool[i]) == L1_E) do_req(0, REQ_EVICT, pool[i], rsp);
      else core_drop_shared(0, pool[i]);
    end
    wait_idle();
  endtask

  task automatic wait_traffic_done(int limit);
    longint start = cyc;
    // all cores done when nothing is queued or outstanding for a while
    int quiet_cycles = 0;
    while (quiet_cycles < 50 && cyc - start < limit) begin
      @(posedge clk);
      if (outstanding == 0 && req_fifo.size() == 0) quiet_cycles++;
      else quiet_cycles = 0;
    end
  endtask

  task automatic test_random();
    int ops;
    if (!$value$plusargs("OPS=%d", ops)) ops = 300;
    quiet         = 1'b1;
    dn_bp_pct     = 25;
    req_gap_pct   = 20;
    mem_rd_bp_pct = 20;
    mem_wr_bp_pct = 20;
    tt_bp_pct     = 20;
    srsp_delay_max = 12;
    build_pool();
    run_random(ops);
    wait_traffic_done(watchdog_limit);
    traffic_on = 1'b0;
    repeat (100) @(posedge clk);
    foreach (pool[i]) check_directory(pool[i]);
    drain_and_read_back();
    $display("random: %0d stores, %0d errors, %0d retries", store_count, error_count, retry_count);
    check(error_count == 0, "Error responses in random traffic");
  endtask

  // two crowded sets, deep queues, long and varied memory latency, read errors
  task automatic test_random_stress(int error_rate = 0);
    int       ops;
    tsp_set_t crowded[2];
    int       rd_errors;
    if (!$value$plusargs("OPS=%d", ops)) ops = 400;
    quiet          = 1'b1;
    dn_bp_pct      = 50;
    req_gap_pct    = 10;
    mem_rd_bp_pct  = 40;
    mem_wr_bp_pct  = 40;
    mem_lat_min    = 10;
    mem_lat_max    = 200;
    tt_bp_pct      = 40;
    fault_bp_pct   = 30;
    srsp_delay_max = 30;
    max_out        = 8;
    rd_err_pct     = error_rate;
    crowded[0] = random_set();
    crowded[1] = crowded[0] ^ tsp_set_t'(1);
    pool.delete();
    for (int s = 0; s < 2; s++) begin
      for (int i = 0; i < NUM_WAYS + 8; i++) pool.push_back(make_line(crowded[s], 4000 + 40 * s + i));
    end
    for (int i = 0; i < 8; i++) pool.push_back(make_line(pick_set(i + 30), 4100 + i));
    run_random(ops);
    wait_traffic_done(watchdog_limit);
    traffic_on = 1'b0;
    rd_err_pct = 0;
    repeat (300) @(posedge clk);
    foreach (pool[i]) check_directory(pool[i]);
    // reads still planned to fail are spent before the read back
    foreach (pool[i]) begin
      if (rd_err_once.exists(pa_of(pool[i])) || rd_err_wait.exists(pa_of(pool[i]))) begin
        tsp_dn_msg_t rsp;
        int          core = 15;
        if (l1_get(core, pool[i]) == L1_I && !core_pending(core, pool[i])) begin
          do_req(core, REQ_RD_SHARED, pool[i], rsp);
          if (rsp.op == DN_DATA && l1_get(core, pool[i]) == L1_E) do_req(core, REQ_EVICT, pool[i], rsp);
          else core_drop_shared(core, pool[i]);
        end
      end
    end
    drain_and_read_back();
    rd_errors = 0;
    for (int i = fault_q.size() - 1; i >= 0; i--) begin
      if (fault_q[i].rec.kind == FAULT_MEM_RD_ERR) begin
        rd_errors++;
        fault_q.delete(i);
      end
    end
    $display("random_stress: %0d stores, %0d read errors planned, %0d records, %0d Error responses, %0d retries",
             store_count, rd_err_planned, rd_errors, error_count, retry_count);
    $display("random_stress: %0d planned errors armed, %0d met in the read back, %0d never met a miss",
             rd_err_armed, read_back_errors, rd_err_wait.size());
    check(rd_errors == rd_err_armed - rd_err_once.size(),
          $sformatf("%0d MEM_RD_ERR records for %0d failed reads", rd_errors,
                    rd_err_armed - rd_err_once.size()));
  endtask

  // ==========================================================================
  // Reset in mid-traffic, then a request in the first cycle after initialization
  // ==========================================================================

  task automatic test_reset_traffic();
    tsp_txn_id_t id;
    tsp_line_t   line;
    tsp_dn_msg_t rsp;
    longint      first_cycle;

    quiet       = 1'b1;
    dn_bp_pct   = 20;
    req_gap_pct = 10;
    build_pool();
    for (int round = 0; round < 2; round++) begin
      run_random(100000);
      repeat ($urandom_range(4000, 1500)) @(posedge clk);
      // asynchronous assertion away from the clock edge
      @(negedge clk);
      rst_n = 1'b0;
      traffic_on = 1'b0;
      traffic_epoch++;
      clear_traffic_state();
      repeat (3) @(posedge clk);
      rst_n <= 1'b1;

      // presented through initialization, accepted in its first cycle
      line = pool[$urandom_range(pool.size() - 1)];
      id   = send_req(round, REQ_RD_SHARED, line);
      @(posedge clk);
      while (init_done !== 1'b1) @(posedge clk);
      first_cycle = cyc;
      while (txns[txn_key(round, id)].accept_cyc < 0) @(posedge clk);
      check(txns[txn_key(round, id)].accept_cyc == first_cycle,
            $sformatf("request waiting through initialization accepted in cycle %0d, first cycle %0d",
                      txns[txn_key(round, id)].accept_cyc, first_cycle));
      wait_rsp(round, id, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "request in the first cycle after initialization");
    end
    run_random(60);
    wait_traffic_done(watchdog_limit);
    traffic_on = 1'b0;
    drain_and_read_back();
  endtask

  // ==========================================================================
  // Measured: uniform read hits without snoops
  // ==========================================================================

  task automatic test_measure();
    localparam int Lines = 256;
    tsp_line_t   lines[Lines];
    tsp_txn_id_t ids[$];
    int          cores[$];
    tsp_dn_msg_t rsp;
    longint      lat_sum;
    longint      lat_max;
    longint      first_dn;
    longint      last_dn;
    longint      first_acc;
    longint      last_acc;
    int          n;
    real         rate;

    quiet = 1'b1;
    // every line shared by cores 0 and 1, no owner
    for (int i = 0; i < Lines; i++) begin
      int stride = NUM_SETS / Lines;
      // consecutive lines fall in consecutive banks
      lines[i] = make_line(tsp_set_t'(i * stride + (stride >= NUM_BANKS ? i % NUM_BANKS : 0)),
                           3000 + i);
      ids.push_back(send_req(0, REQ_RD_SHARED, lines[i]));
      cores.push_back(0);
    end
    foreach (ids[i]) wait_rsp(cores[i], ids[i], rsp);
    ids.delete();
    cores.delete();
    for (int i = 0; i < Lines; i++) begin
      ids.push_back(send_req(1, REQ_RD_SHARED, lines[i]));
      cores.push_back(1);
    end
    foreach (ids[i]) wait_rsp(cores[i], ids[i], rsp);
    ids.delete();
    cores.delete();
    wait_idle();
    repeat (50) @(posedge clk);

    // unloaded first-data latency
    lat_max = 0;
    lat_sum = 0;
    for (int i = 0; i < 32; i++) begin
      int          core = 2 + i % 14;
      tsp_txn_id_t id = send_req(core, REQ_RD_SHARED, lines[i * 7 % Lines]);
      longint      accept;
      longint      dn;
      while (!txns[txn_key(core, id)].done) @(posedge clk);
      accept = txns[txn_key(core, id)].accept_cyc;
      dn     = txns[txn_key(core, id)].dn_cyc;
      wait_rsp(core, id, rsp);
      check(rsp.op == DN_DATA && rsp.grant == GRANT_S, "unloaded read hit granted S");
      lat_sum += dn - accept;
      if (dn - accept > lat_max) lat_max = dn - accept;
      core_drop_shared(core, lines[i * 7 % Lines]);
      repeat (10) @(posedge clk);
    end
    $display("measure: first-data latency unloaded mean %.2f max %0d cycles (target <= 12)",
             real'(lat_sum) / 32.0, lat_max);
    check(lat_max <= 12, $sformatf("first-data latency %0d cycles, target 12", lat_max));

    // uniform read hits, no backpressure
    n = 14 * Lines / 2;
    for (int k = 0; k < n; k++) begin
      int core = 2 + (k / Lines) % 14;
      core_drop_shared(core, lines[k % Lines]);
      ids.push_back(send_req(core, REQ_RD_SHARED, lines[k % Lines]));
      cores.push_back(core);
    end
    first_dn  = -1;
    last_dn   = 0;
    first_acc = -1;
    last_acc  = 0;
    lat_sum   = 0;
    lat_max   = 0;
    foreach (ids[i]) begin
      txn_key_t key = txn_key(cores[i], ids[i]);
      longint   accept;
      longint   dn;
      while (!txns[key].done) @(posedge clk);
      accept = txns[key].accept_cyc;
      dn     = txns[key].dn_cyc;
      wait_rsp(cores[i], ids[i], rsp);
      check(rsp.op == DN_DATA && rsp.grant == GRANT_S, "read hit granted S");
      if (first_dn < 0 || dn < first_dn) first_dn = dn;
      if (dn > last_dn) last_dn = dn;
      if (first_acc < 0 || accept < first_acc) first_acc = accept;
      if (accept > last_acc) last_acc = accept;
      lat_sum += dn - accept;
      if (dn - accept > lat_max) lat_max = dn - accept;
    end
    rate = real'(n) / real'(last_dn - first_dn + 1);
    $display("measure: %0d read hits, %.3f responses per cycle, %.3f requests accepted per cycle (target >= 0.9)",
             n, rate, real'(n) / real'(last_acc - first_acc + 1));
    $display("measure: first-data latency under load mean %.2f max %0d cycles", real'(lat_sum) / n,
             lat_max);
    check(rate >= 0.9, $sformatf("%.3f lookups per cycle, target 0.9", rate));
    check(mem_rd_log.size() == Lines, $sformatf("%0d memory reads, expected %0d", mem_rd_log.size(),
                                                Lines));
    wait_idle();

    // read hits that must snoop an owner, reported only (the core answers in one cycle)
    srsp_delay_max = 1;
    lat_sum = 0;
    lat_max = 0;
    for (int i = 0; i < 16; i++) begin
      tsp_line_t   line = lines[i * 11 % Lines];
      tsp_txn_id_t id;
      for (int c = 0; c < NUM_CORES; c++) core_drop_shared(c, line);
      do_req(0, REQ_RD_UNIQUE, line, rsp);
      repeat (10) @(posedge clk);
      id = send_req(1, REQ_RD_SHARED, line);
      while (!txns[txn_key(1, id)].done) @(posedge clk);
      lat_sum += txns[txn_key(1, id)].dn_cyc - txns[txn_key(1, id)].accept_cyc;
      if (txns[txn_key(1, id)].dn_cyc - txns[txn_key(1, id)].accept_cyc > lat_max)
        lat_max = txns[txn_key(1, id)].dn_cyc - txns[txn_key(1, id)].accept_cyc;
      wait_rsp(1, id, rsp);
      check(rsp.op == DN_DATA && rsp.grant == GRANT_S, "snooping read hit granted S");
      repeat (10) @(posedge clk);
    end
    $display("measure: snooping read hit, first-data latency mean %.2f max %0d cycles (no target)",
             real'(lat_sum) / 16.0, lat_max);
    wait_idle();
  endtask
