// ============================================================================
// tb_slice_rrpv_tests.svh : RRPV of waiting hits, misses and merges
// ============================================================================

  // ==========================================================================
  // SRRIP model of one set
  // ==========================================================================

  typedef struct {
    bit        valid;
    tsp_line_t line;
    int        rrpv;
    bit        dirty;
  } rrpv_way_t;

  localparam int RrpvSettle = 40;
  localparam int RrpvHold   = 1500;

  rrpv_way_t rrpv_ways[NUM_WAYS];
  tsp_set_t  rrpv_set;
  bit        rrpv_on;
  int        rrpv_compares;
  int        rrpv_mismatches;
  string     rrpv_baseline;
  string     rrpv_written[$];

  // initialization leaves every way invalid at RRPV 0
  function automatic void rrpv_start(tsp_set_t set);
    rrpv_set = set;
    rrpv_on  = 1'b1;
    foreach (rrpv_ways[w]) rrpv_ways[w] = '{1'b0, '0, 0, 1'b0};
    rrpv_baseline = rrpv_expected();
    rrpv_written.delete();
  endfunction

  function automatic int rrpv_find(tsp_line_t line);
    foreach (rrpv_ways[w]) if (rrpv_ways[w].valid && rrpv_ways[w].line == line) return w;
    return -1;
  endfunction

  function automatic int rrpv_lowest_at_3();
    foreach (rrpv_ways[w]) if (rrpv_ways[w].rrpv == 3) return w;
    return -1;
  endfunction

  function automatic void rrpv_hit(tsp_line_t line);
    int way = rrpv_find(line);
    if (way < 0) fail($sformatf("testbench: hit on line %h, which the SRRIP model does not hold", line));
    else rrpv_ways[way].rrpv = 0;
  endfunction

  // ages every way until one reaches 3, and returns the lowest such way
  function automatic int rrpv_age();
    int victim = rrpv_lowest_at_3();
    while (victim < 0) begin
      foreach (rrpv_ways[w]) rrpv_ways[w].rrpv++;
      victim = rrpv_lowest_at_3();
    end
    return victim;
  endfunction

  function automatic void rrpv_insert(int way, tsp_line_t line);
    rrpv_ways[way] = '{1'b1, line, 2, 1'b0};
  endfunction

  function automatic int rrpv_miss(tsp_line_t line);
    int way = rrpv_age();
    rrpv_insert(way, line);
    return way;
  endfunction

  // A replay that allocates does not age, so the set must already hold a way at 3.
  function automatic int rrpv_replay_insert(tsp_line_t line);
    int way = rrpv_lowest_at_3();
    if (way < 0) fail("testbench: replay with no way at RRPV 3 in the SRRIP model");
    else rrpv_insert(way, line);
    return way;
  endfunction

  function automatic void rrpv_dirty(tsp_line_t line);
    int way = rrpv_find(line);
    if (way < 0) fail($sformatf("testbench: line %h is not in the SRRIP model", line));
    else rrpv_ways[way].dirty = 1'b1;
  endfunction

  // ==========================================================================
  // Tag row readout
  // ==========================================================================

  function automatic string rrpv_expected();
    string text = "";
    foreach (rrpv_ways[w]) text = {text, $sformatf("%0d", rrpv_ways[w].rrpv)};
    return text;
  endfunction

  function automatic string rrpv_of_row(tsp_tag_row_t row);
    string text = "";
    for (int w = 0; w < NUM_WAYS; w++) text = {text, $sformatf("%0d", row[w].rrpv)};
    return text;
  endfunction

  // every row write of the set, as it enters the tag array
  always @(posedge clk) begin
    if (rst_n && rrpv_on && dut.u_tag_array.wr_valid_i === 1'b1 &&
        dut.u_tag_array.wr_set_i == rrpv_set) begin
      rrpv_written.push_back(rrpv_of_row(dut.u_tag_array.wr_row_i));
    end
  end

  // The newest row of the set is the youngest queued one, else the SRAM's.
  function automatic tsp_tag_row_t rrpv_read_row();
    tsp_bank_t    bank = rrpv_set[BANK_W-1:0];
    int           slot = shadow_newest(rrpv_set);
    tag_ram_row_t word;
    tsp_tag_row_t row;
    if (slot >= 0) return shadow_queue[bank][slot].row;
    word = tag_ram_get(bank, int'(set_row(rrpv_set)));
    for (int w = 0; w < NUM_WAYS; w++) row[w] = tsp_tag_entry_t'(word[w*TAG_CODE_W+:TAG_ENTRY_W]);
    return row;
  endfunction

  task automatic rrpv_settle();
    repeat (RrpvSettle) @(posedge clk);
    for (int i = 0; i < 100 && shadow_queued(rrpv_set) != 0; i++) @(posedge clk);
    @(negedge clk);
  endtask

  function automatic void rrpv_report(string step, string what, string expected, string found,
                                      bit same);
    rrpv_compares++;
    if (!same) rrpv_mismatches++;
    $display("[cycle %0d] rrpv compare %0d, %s, %s: expected %s, read %s, %s", cyc, rrpv_compares,
             step, what, expected, found, same ? "match" : "MISMATCH");
    check(same, $sformatf("%s, %s: expected %s, read %s", step, what, expected, found));
  endfunction

  // RRPV of every way, the line of every way, and the dirty bit of every valid way.
  // With writes set, every row written since the last comparison must hold the
  // RRPVs of that comparison or of this one.
  task automatic rrpv_compare(string step, bit writes = 1'b1);
    tsp_tag_row_t row;
    string        exp_rrpv = "";
    string        got_rrpv = "";
    string        exp_line = "";
    string        got_line = "";
    string        exp_dirty = "";
    string        got_dirty = "";
    bit           same_rrpv = 1'b1;
    bit           same_line = 1'b1;
    bit           same_dirty = 1'b1;

    rrpv_settle();
    row = rrpv_read_row();
    for (int w = 0; w < NUM_WAYS; w++) begin
      bit holds;
      exp_rrpv = {exp_rrpv, $sformatf("%0d", rrpv_ways[w].rrpv)};
      got_rrpv = {got_rrpv, $sformatf("%0d", row[w].rrpv)};
      same_rrpv &= int'(row[w].rrpv) == rrpv_ways[w].rrpv;

      holds = row[w].valid && rrpv_ways[w].valid && row[w].tag == line_tag(rrpv_ways[w].line);
      exp_line = {exp_line, rrpv_ways[w].valid ? "v" : "-"};
      got_line = {got_line, holds ? "v" : (row[w].valid ? "x" : "-")};
      same_line &= rrpv_ways[w].valid ? holds : !row[w].valid;

      exp_dirty = {exp_dirty, rrpv_ways[w].valid ? $sformatf("%0d", rrpv_ways[w].dirty) : "-"};
      got_dirty = {got_dirty, rrpv_ways[w].valid ? $sformatf("%0d", row[w].dirty) : "-"};
      if (rrpv_ways[w].valid) same_dirty &= row[w].dirty == rrpv_ways[w].dirty;
    end
    rrpv_report(step, "RRPV of ways 0 to 15", exp_rrpv, got_rrpv, same_rrpv);
    rrpv_report(step, "lines of ways 0 to 15", exp_line, got_line, same_line);
    rrpv_report(step, "dirty bits of ways 0 to 15", exp_dirty, got_dirty, same_dirty);

    if (writes) begin
      string list = "";
      bit    same_writes = 1'b1;
      foreach (rrpv_written[i]) begin
        list = {list, i == 0 ? "" : " ", rrpv_written[i]};
        same_writes &= rrpv_written[i] == rrpv_baseline || rrpv_written[i] == exp_rrpv;
      end
      rrpv_report(step, "RRPV of the rows written since the last comparison",
                  rrpv_baseline == exp_rrpv ? exp_rrpv : {rrpv_baseline, " or ", exp_rrpv},
                  rrpv_written.size() == 0 ? "no write" : list, same_writes);
    end
    rrpv_written.delete();
    rrpv_baseline = exp_rrpv;
  endtask

  function automatic void rrpv_summary();
    $display("%s: %0d RRPV comparisons, %0d mismatches", test_name, rrpv_compares,
             rrpv_mismatches);
  endfunction

  // ==========================================================================
  // Steps
  // ==========================================================================

  function automatic tsp_line_t rrpv_line(int index);
    return make_line(rrpv_set, 3000 + index);
  endfunction

  task automatic rrpv_wait_accept(int core, tsp_txn_id_t id, string what);
    txn_key_t key = txn_key(core, id);
    longint   start = cyc;
    while (txns.exists(key) && txns[key].accept_cyc < 0 && cyc - start < 2000) @(posedge clk);
    check(txns.exists(key) && txns[key].accept_cyc >= 0,
          $sformatf("%s: request of core %0d not accepted", what, core));
  endtask

  task automatic rrpv_wait_read(tsp_line_t line, int mark, string what);
    longint start = cyc;
    while (reads_of(line, mark) == 0 && cyc - start < 2000) @(posedge clk);
    check(reads_of(line, mark) == 1, $sformatf("%s: %0d memory reads of line %h, expected 1", what,
                                               reads_of(line, mark), line));
  endtask

  int rrpv_lat_min;
  int rrpv_lat_max;

  function automatic void rrpv_hold_reads(bit hold);
    if (hold) begin
      rrpv_lat_min = mem_lat_min;
      rrpv_lat_max = mem_lat_max;
      mem_lat_min  = RrpvHold;
      mem_lat_max  = RrpvHold;
    end else begin
      mem_lat_min = rrpv_lat_min;
      mem_lat_max = rrpv_lat_max;
    end
  endfunction

  function automatic bit rrpv_read_pending(tsp_line_t line);
    foreach (mem_rd_q[i]) if (mem_rd_q[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit rrpv_done(int core, tsp_txn_id_t id);
    return txns.exists(txn_key(core, id)) && txns[txn_key(core, id)].done;
  endfunction

  // clean line with no sharer: RdShared miss, then Evict
  task automatic rrpv_fill(int core, tsp_line_t line);
    req_expect(core, REQ_RD_SHARED, line, DN_DATA, GRANT_E, 1, 1'b0, "fill");
    void'(rrpv_miss(line));
    req_expect(core, REQ_EVICT, line, DN_ACK, GRANT_I, 0, 1'b0, "fill");
  endtask

  // hit with no owner or sharer, so no snoop: RdShared, then Evict
  task automatic rrpv_touch(int core, tsp_line_t line);
    req_expect(core, REQ_RD_SHARED, line, DN_DATA, GRANT_E, 0, 1'b0, "hit");
    rrpv_hit(line);
    req_expect(core, REQ_EVICT, line, DN_ACK, GRANT_I, 0, 1'b0, "hit");
  endtask

  // ==========================================================================
  // Case 1: hit on a way whose fill is outstanding
  // ==========================================================================

  task automatic test_rrpv_busy_hit();
    tsp_line_t   x;
    tsp_txn_id_t miss_id;
    tsp_txn_id_t hit_id;
    tsp_dn_msg_t rsp;
    int          mark;

    rrpv_start(pick_set(41));
    x = rrpv_line(0);

    // miss with its fill held back
    rrpv_hold_reads(1'b1);
    mark    = mem_rd_log.size();
    miss_id = send_req(0, REQ_RD_SHARED, x);
    rrpv_wait_read(x, mark, "miss of X");
    rrpv_hold_reads(1'b0);
    void'(rrpv_miss(x));
    rrpv_compare("case 1, miss of X at its first lookup");

    // the hit is promoted at its first lookup, ahead of the fill
    hit_id = send_req(1, REQ_RD_SHARED, x);
    rrpv_wait_accept(1, hit_id, "hit on the busy way");
    rrpv_hit(x);
    rrpv_compare("case 1, hit on the busy way at its first lookup");
    check(rrpv_read_pending(x), "case 1: the fill of X returned before the hit's first lookup was read");
    check(!rrpv_done(1, hit_id), "case 1: the hit on the busy way was answered before the fill");

    // fill and replay
    wait_rsp(0, miss_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "case 1, miss of X");
    wait_rsp(1, hit_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_S, "case 1, hit replayed after the fill");
    wait_idle();
    rrpv_compare("case 1, after the fill and the hit's replay");
    rrpv_summary();
  endtask

  // ==========================================================================
  // Case 2: hit that starts a snoop
  // ==========================================================================

  task automatic test_rrpv_snoop_hit();
    tsp_line_t   y;
    tsp_txn_id_t hit_id;
    tsp_dn_msg_t rsp;
    int          mark;
    int          count;

    rrpv_start(pick_set(42));
    y = rrpv_line(0);
    req_expect(0, REQ_RD_SHARED, y, DN_DATA, GRANT_E, 1, 1'b0, "case 2, miss of Y");
    void'(rrpv_miss(y));
    rrpv_compare("case 2, miss of Y");

    // the owner's answer is held, so the hit waits on its snoop
    snp_hold[0] = 1'b1;
    mark   = snoop_log.size();
    hit_id = send_req(1, REQ_RD_SHARED, y);
    rrpv_wait_accept(1, hit_id, "hit with an owner");
    rrpv_hit(y);
    rrpv_compare("case 2, snooping hit at its first lookup");
    void'(snoop_targets(y, DN_SNP_SHR, mark, count));
    check(count == 1, $sformatf("case 2: %0d SnpShr for Y, expected 1", count));
    check(!rrpv_done(1, hit_id), "case 2: the snooping hit was answered while its snoop is held");

    snp_hold[0] = 1'b0;
    wait_rsp(1, hit_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_S, "case 2, hit after the snoop");
    wait_idle();
    rrpv_compare("case 2, after the snoop and the hit's replay");
    rrpv_summary();
  endtask

  // ==========================================================================
  // Case 3: one-word I/O write miss
  // ==========================================================================

  task automatic test_rrpv_io_word();
    tsp_line_t lines[NUM_WAYS];
    tsp_line_t z;
    bit        io_done;
    int        mark;

    rrpv_start(pick_set(43));
    foreach (lines[i]) begin
      lines[i] = rrpv_line(i);
      rrpv_fill(i % NUM_CORES, lines[i]);
    end
    rrpv_touch(2, lines[3]);
    rrpv_touch(5, lines[7]);
    rrpv_compare("case 3, full set with ways 3 and 7 promoted", 1'b0);

    // the fetch is held back, so the write waits for its fill
    z       = rrpv_line(NUM_WAYS);
    io_done = 1'b0;
    mark    = mem_rd_log.size();
    rrpv_hold_reads(1'b1);
    fork
      begin
        io_write_expect(z, 64'h0000_0000_0000_ff00, "case 3, one-word write miss");
        io_done = 1'b1;
      end
    join_none
    rrpv_wait_read(z, mark, "one-word write miss");
    rrpv_hold_reads(1'b0);
    void'(rrpv_miss(z));
    rrpv_compare("case 3, one-word write miss at its first lookup");
    check(rrpv_read_pending(z), "case 3: the fetch returned before the first lookup was read");

    // the merge keeps the line at 2 and makes it dirty
    while (!io_done) @(posedge clk);
    rrpv_dirty(z);
    wait_idle();
    rrpv_compare("case 3, after the fill and the merge");
    rrpv_summary();
  endtask

  // ==========================================================================
  // Case 4: miss whose victim is busy
  // ==========================================================================

  task automatic test_rrpv_busy_victim();
    tsp_line_t   lines[NUM_WAYS-1];
    tsp_line_t   first;
    tsp_line_t   second;
    tsp_txn_id_t first_id;
    tsp_txn_id_t second_id;
    tsp_dn_msg_t rsp;
    int          mark;

    rrpv_start(pick_set(44));
    foreach (lines[i]) begin
      lines[i] = rrpv_line(i);
      rrpv_fill(i % NUM_CORES, lines[i]);
    end
    foreach (lines[i]) rrpv_touch((i + 3) % NUM_CORES, lines[i]);
    rrpv_compare("case 4, ways 0 to 14 promoted, way 15 empty", 1'b0);

    // the first miss takes way 15, whose fill is held back
    first  = rrpv_line(20);
    second = rrpv_line(21);
    rrpv_hold_reads(1'b1);
    mark     = mem_rd_log.size();
    first_id = send_req(0, REQ_RD_SHARED, first);
    rrpv_wait_read(first, mark, "first miss");
    rrpv_hold_reads(1'b0);
    void'(rrpv_miss(first));
    rrpv_compare("case 4, first miss at its first lookup");

    // the second miss ages the set and chooses the busy way 15
    mark      = mem_rd_log.size();
    second_id = send_req(1, REQ_RD_SHARED, second);
    rrpv_wait_accept(1, second_id, "miss with a busy victim");
    check(rrpv_age() == NUM_WAYS - 1, "testbench: the busy way is not the model's victim");
    rrpv_compare("case 4, miss with a busy victim at its first lookup");
    check(rrpv_read_pending(first), "case 4: the busy way's fill returned before the first lookup was read");
    check(reads_of(second, mark) == 0, "case 4: the miss with a busy victim read memory at once");

    // the replay takes way 15 and inserts the line at 2
    wait_rsp(0, first_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "case 4, first miss");
    wait_rsp(1, second_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "case 4, miss replayed after the busy way");
    void'(rrpv_replay_insert(second));
    wait_idle();
    rrpv_compare("case 4, after the busy way's fill and the replay");
    rrpv_summary();
  endtask

  // ==========================================================================
  // Case 5: miss that waits for the writeback entry of its line
  // ==========================================================================

  task automatic test_rrpv_wb_wait();
    tsp_line_t   lines[NUM_WAYS];
    tsp_line_t   other;
    tsp_txn_id_t back_id;
    tsp_dn_msg_t rsp;
    int          rd_mark;
    int          wr_mark;

    rrpv_start(pick_set(45));

    // way 0 dirty in the slice, ways 1 to 15 clean and promoted
    lines[0] = rrpv_line(0);
    req_expect(0, REQ_RD_UNIQUE, lines[0], DN_DATA, GRANT_E, 1, 1'b1, "case 5, dirty line");
    void'(rrpv_miss(lines[0]));
    req_expect(0, REQ_WRITEBACK, lines[0], DN_ACK, GRANT_I, 0, 1'b0, "case 5, dirty line");
    rrpv_dirty(lines[0]);
    for (int i = 1; i < NUM_WAYS; i++) begin
      lines[i] = rrpv_line(i);
      rrpv_fill(i % NUM_CORES, lines[i]);
    end
    for (int i = 1; i < NUM_WAYS; i++) rrpv_touch((i + 3) % NUM_CORES, lines[i]);
    rrpv_compare("case 5, way 0 dirty at 2, ways 1 to 15 at 0", 1'b0);

    // a miss evicts the dirty line, whose memory write is held back
    mem_wr_bp_pct = 100;
    other   = rrpv_line(NUM_WAYS);
    wr_mark = mem_wr_log.size();
    req_expect(3, REQ_RD_SHARED, other, DN_DATA, GRANT_E, 1, 1'b0, "case 5, miss evicting way 0");
    void'(rrpv_miss(other));
    rrpv_compare("case 5, miss evicting the dirty way");
    check(writes_of(lines[0], wr_mark) == 0, "case 5: the dirty victim's memory write was not held");

    // the old line again: it ages the set and waits for its writeback entry
    rd_mark = mem_rd_log.size();
    back_id = send_req(1, REQ_RD_SHARED, lines[0]);
    rrpv_wait_accept(1, back_id, "read of the line being written back");
    check(rrpv_age() == 0, "testbench: way 0 is not the model's victim");
    rrpv_compare("case 5, read of the evicted line at its first lookup");
    check(reads_of(lines[0], rd_mark) == 0, "case 5: the evicted line was read before its write");
    check(!rrpv_done(1, back_id), "case 5: the read of the evicted line was answered during its writeback");

    // the write response frees the entry, and the replay inserts alone
    mem_wr_bp_pct = 0;
    wait_rsp(1, back_id, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "case 5, read replayed after the writeback");
    void'(rrpv_replay_insert(lines[0]));
    wait_idle();
    check(writes_of(lines[0], wr_mark) == 1 && reads_of(lines[0], rd_mark) == 1,
          $sformatf("case 5: %0d writes and %0d reads of the evicted line, expected one each",
                    writes_of(lines[0], wr_mark), reads_of(lines[0], rd_mark)));
    rrpv_compare("case 5, after the write response and the replay");
    rrpv_summary();
  endtask

  // ==========================================================================
  // Case 6: plain hit and miss, full-line I/O write miss, WriteBack and Evict
  // ==========================================================================

  task automatic test_rrpv_controls();
    tsp_line_t a;
    tsp_line_t b;
    tsp_line_t c;

    rrpv_start(pick_set(46));
    a = rrpv_line(0);
    b = rrpv_line(1);
    c = rrpv_line(2);

    // plain miss, then Evict at 2
    req_expect(0, REQ_RD_SHARED, a, DN_DATA, GRANT_E, 1, 1'b0, "case 6, plain miss");
    void'(rrpv_miss(a));
    rrpv_compare("case 6, plain miss");
    req_expect(0, REQ_EVICT, a, DN_ACK, GRANT_I, 0, 1'b0, "case 6, Evict");
    rrpv_compare("case 6, Evict of a line at 2");

    // plain hit
    req_expect(1, REQ_RD_SHARED, a, DN_DATA, GRANT_E, 0, 1'b0, "case 6, plain hit");
    rrpv_hit(a);
    rrpv_compare("case 6, plain hit");

    // full-line I/O write miss
    io_write_expect(b, '1, "case 6, full-line write miss");
    void'(rrpv_miss(b));
    rrpv_dirty(b);
    wait_idle();
    rrpv_compare("case 6, full-line I/O write miss");

    // WriteBack of a line at 2
    req_expect(2, REQ_RD_UNIQUE, c, DN_DATA, GRANT_E, 1, 1'b1, "case 6, RdUnique miss");
    void'(rrpv_miss(c));
    rrpv_compare("case 6, RdUnique miss");
    req_expect(2, REQ_WRITEBACK, c, DN_ACK, GRANT_I, 0, 1'b0, "case 6, WriteBack");
    rrpv_dirty(c);
    rrpv_compare("case 6, WriteBack of a line at 2");

    // Evict by the owner of a line at 0
    req_expect(1, REQ_EVICT, a, DN_ACK, GRANT_I, 0, 1'b0, "case 6, Evict by the owner");
    rrpv_compare("case 6, Evict of a line at 0");
    wait_idle();
    rrpv_summary();
  endtask
