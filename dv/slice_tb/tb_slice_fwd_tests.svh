// ============================================================================
// tb_slice_fwd_tests.svh : reads of sets with queued tag rows
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================

  // A younger op of a set issues once the older has left T1, two cycles after
  // it, so that the older row write in D1 comes by the younger read's T2. An
  // older row that joined its queue before the younger read's T1 is forwarded
  // from the queue, or has drained.
  localparam int unsigned SameSetGap = 2;
  localparam int unsigned LastLateGap = tsp_slice_pkg::TAG_RD_LATENCY + 1;
  localparam int unsigned DrainGap = tsp_slice_pkg::TAG_RD_LATENCY + 3;
  localparam int unsigned RowsPerBank = NUM_SETS / NUM_BANKS;

  function automatic tsp_set_t bank_set(tsp_bank_t bank, int index);
    return tsp_set_t'(index % RowsPerBank * NUM_BANKS + int'(bank));
  endfunction

  // a line held by no core, whose next RdShared is a hit without snoops
  task automatic fwd_install(tsp_line_t line, int core = 0);
    tsp_dn_msg_t rsp;
    do_req(core, REQ_RD_SHARED, line, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "install");
    do_req(core, REQ_EVICT, line, rsp);
    expect_rsp(rsp, DN_ACK, GRANT_I, "install evict");
  endtask

  // Cores 8 to 15 keep the bank busy with random traffic on lines of four
  // other sets of the bank, so its queue rarely drains.
  task automatic fwd_filler_start(tsp_bank_t bank, int first_index, int lines_per_set = 6);
    int epoch;
    pool.delete();
    for (int s = 0; s < 4; s++) begin
      for (int i = 0; i < lines_per_set; i++) begin
        pool.push_back(make_line(bank_set(bank, first_index + 5 * s), 5000 + 20 * s + i));
      end
    end
    traffic_epoch++;
    epoch      = traffic_epoch;
    traffic_on = 1'b1;
    for (int c = 8; c < NUM_CORES; c++) begin
      automatic int core = c;
      fork
        random_core(core, 1000000, epoch);
      join_none
    end
  endtask

  task automatic fwd_filler_stop();
    traffic_on = 1'b0;
    traffic_epoch++;
    wait_idle();
    repeat (tsp_slice_pkg::TAG_WQ_DEPTH + 20) @(posedge clk);
  endtask

  // first-data latency of an answered request
  function automatic longint fwd_latency(int core, tsp_txn_id_t id);
    return txns[txn_key(core, id)].dn_cyc - txns[txn_key(core, id)].accept_cyc;
  endfunction

  // Two reads of lines of one set from cores 1 and 2, accepted about gap
  // cycles apart. Both lines are held by no core, so both are plain hits.
  // Where the younger read of an idle pair, issued issue_gap cycles after the
  // older, finds the older row: written in its T1..T2, queued, or just drained
  function automatic void fwd_check_source(longint issue_gap, int late, int forwarded, int drained);
    check(late == int'(issue_gap <= LastLateGap) && forwarded == int'(issue_gap == LastLateGap + 1) &&
          drained == int'(issue_gap == DrainGap),
          $sformatf("issue gap %0d: %0d rows written during the read, %0d forwarded, %0d drained before it",
                    issue_gap, late, forwarded, drained));
  endfunction

  task automatic fwd_read_pair(tsp_line_t a, tsp_line_t b, int gap, output longint lat_a,
                               output longint lat_b, output longint accept_gap);
    tsp_txn_id_t id_a;
    tsp_txn_id_t id_b;
    tsp_dn_msg_t rsp;
    id_a = send_req(1, REQ_RD_SHARED, a);
    repeat (gap) @(posedge clk);
    id_b = send_req(2, REQ_RD_SHARED, b);
    while (!txns[txn_key(1, id_a)].done || !txns[txn_key(2, id_b)].done) @(posedge clk);
    lat_a      = fwd_latency(1, id_a);
    lat_b      = fwd_latency(2, id_b);
    accept_gap = txns[txn_key(2, id_b)].accept_cyc - txns[txn_key(1, id_a)].accept_cyc;
    wait_rsp(1, id_a, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "older read of the pair");
    wait_rsp(2, id_b, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "younger read of the pair");
    do_req(1, REQ_EVICT, a, rsp);
    do_req(2, REQ_EVICT, b, rsp);
  endtask

  // ==========================================================================
  // Two reads of one set from different cores, 1 to 6 cycles apart
  // ==========================================================================

  // In an idle slice the younger read waits only for the older op to leave
  // T1, so its first data comes max(0, SameSetGap - gap) cycles later than
  // the older's, and within 12 cycles at every gap. Issued up to LastLateGap
  // cycles after the older, it takes the older row as written in D1. One
  // cycle later its own read holds the row in the queue, so it is forwarded,
  // and one more cycle later the row drained in the cycle before the read.
  // With the bank kept busy the row is still queued and is forwarded.
  task automatic test_fwd_pair();
    tsp_bank_t bank = tsp_bank_t'($urandom_range(NUM_BANKS - 1));
    tsp_set_t  set = bank_set(bank, 3);
    tsp_line_t a = make_line(set, 4800);
    tsp_line_t b = make_line(set, 4801);
    longint    lat_a;
    longint    lat_b;
    longint    accept_gap;
    int        drained_before;
    int        fwd_before;

    quiet = 1'b1;
    fwd_install(a);
    fwd_install(b);
    wait_idle();
    repeat (20) @(posedge clk);

    for (int gap = 1; gap <= 6; gap++) begin
      longint expect_delay;
      longint issue_gap;
      int     late_before;
      drained_before = shadow_read_after_drain;
      late_before    = shadow_late;
      fwd_before     = shadow_fwd;
      fwd_read_pair(a, b, gap, lat_a, lat_b, accept_gap);
      expect_delay = (accept_gap < SameSetGap) ? SameSetGap - accept_gap : 0;
      issue_gap    = accept_gap + expect_delay;
      $display("fwd_pair: idle, accepted %0d cycles apart, first data after %0d and %0d cycles",
               accept_gap, lat_a, lat_b);
      check(accept_gap == gap, $sformatf("testbench: reads accepted %0d cycles apart, sent %0d",
                                         accept_gap, gap));
      check(lat_a <= 12, $sformatf("older read: first data after %0d cycles, target 12", lat_a));
      check(lat_b == lat_a + expect_delay,
            $sformatf("younger read %0d cycles after the older: first data after %0d cycles, expected %0d",
                      accept_gap, lat_b, lat_a + expect_delay));
      check(lat_b <= 12,
            $sformatf("younger read %0d cycles after the older: first data after %0d cycles, target 12",
                      accept_gap, lat_b));
      fwd_check_source(issue_gap, shadow_late - late_before, shadow_fwd - fwd_before,
                       shadow_read_after_drain - drained_before);
      wait_idle();
      repeat (20) @(posedge clk);
    end

    // the same pairs while cores 8 to 15 keep the bank busy
    fwd_before = shadow_fwd;
    fwd_filler_start(bank, 20);
    repeat (200) @(posedge clk);
    for (int round = 0; round < 3; round++) begin
      for (int gap = 1; gap <= 6; gap++) begin
        fwd_read_pair(a, b, gap, lat_a, lat_b, accept_gap);
        repeat ($urandom_range(20, 5)) @(posedge clk);
      end
    end
    fwd_filler_stop();
    $display("fwd_pair: %0d forwarded rows under load, %0d rows compared", shadow_fwd - fwd_before,
             shadow_rows);
    check(shadow_fwd > fwd_before, "no read took a queued row under load");
  endtask

  // ==========================================================================
  // A read in the cycle its row reaches the SRAM
  // ==========================================================================

  // The older op's row drains in the cycle after its D1 when nothing reads
  // the bank. A younger read DrainGap cycles after the older reads in the
  // next cycle, while the row is in the flops of the macro pins, and must see
  // it. Earlier reads take the row as written or queued, later ones no longer
  // meet the drain.
  task automatic test_fwd_drain_read();
    tsp_bank_t bank = tsp_bank_t'($urandom_range(NUM_BANKS - 1));
    tsp_set_t  set = bank_set(bank, 7);
    tsp_line_t a = make_line(set, 4810);
    tsp_line_t b = make_line(set, 4811);
    longint    lat_a;
    longint    lat_b;
    longint    accept_gap;
    int        drained_before;
    int        fwd_before;

    quiet = 1'b1;
    fwd_install(a);
    fwd_install(b);
    wait_idle();
    repeat (20) @(posedge clk);
    for (int round = 0; round < 4; round++) begin
      for (int gap = 1; gap <= DrainGap + 2; gap++) begin
        int late_before;
        drained_before = shadow_read_after_drain;
        fwd_before     = shadow_fwd;
        late_before    = shadow_late;
        fwd_read_pair(a, b, gap, lat_a, lat_b, accept_gap);
        fwd_check_source(accept_gap < SameSetGap ? SameSetGap : accept_gap, shadow_late - late_before,
                         shadow_fwd - fwd_before, shadow_read_after_drain - drained_before);
        wait_idle();
        repeat ($urandom_range(30, 12)) @(posedge clk);
      end
    end
  endtask

  // ==========================================================================
  // Bursts of reads around a pair
  // ==========================================================================

  // Lines of sets 40 and up of the bank, one per set, read by cores 3 to 14
  function automatic tsp_line_t fwd_other_line(tsp_bank_t bank, int index);
    return make_line(bank_set(bank, 40 + index), 5200 + index);
  endfunction

  function automatic int fwd_core(int index);
    return 3 + index % 12;
  endfunction

  task automatic fwd_install_burst(tsp_bank_t bank, int count);
    for (int i = 0; i < count; i++) fwd_install(fwd_other_line(bank, i));
  endtask

  // A core gives back the line it was granted.
  task automatic fwd_give_back(int core, tsp_line_t line);
    tsp_dn_msg_t rsp;
    case (l1_get(core, line))
      L1_M:    do_req(core, REQ_WRITEBACK, line, rsp);
      L1_E:    do_req(core, REQ_EVICT, line, rsp);
      L1_S:    core_drop_shared(core, line);
      default: ;
    endcase
  endtask

  // Reads of `older` lines of other sets of the bank, then op_a of core 1 on
  // line a, then `middle` more such reads, and op_b of core 2 on line b once a
  // is accepted. Every other line is held by no core, so each of its reads is
  // a hit that makes its core the owner and writes its row. The requests
  // arrive back to back, so the bank is read in every cycle from the first
  // older read on, except where b waits for a to leave D1: the older rows
  // stand ahead of a's row in the queue, and b finds a's row still queued.
  // With plan_ue the model is told, once a is accepted, that b's lookup meets
  // an uncorrectable way.
  task automatic fwd_burst(tsp_bank_t bank, int older, int middle, tsp_req_op_e op_a, tsp_line_t a,
                           tsp_req_op_e op_b, tsp_line_t b, bit plan_ue, output tsp_txn_id_t id_a,
                           output tsp_txn_id_t id_b, output tsp_txn_id_t ids[$]);
    ids.delete();
    for (int i = 0; i < older; i++) begin
      ids.push_back(send_req(fwd_core(i), REQ_RD_SHARED, fwd_other_line(bank, i)));
    end
    id_a = send_req(1, op_a, a, op_a != REQ_RD_SHARED);
    for (int i = older; i < older + middle; i++) begin
      ids.push_back(send_req(fwd_core(i), REQ_RD_SHARED, fwd_other_line(bank, i)));
    end
    while (txns[txn_key(1, id_a)].accept_cyc < 0) @(posedge clk);
    if (plan_ue) begin
      model.tag_ue_plan[tb_slice_pkg::u64_t'(slice_id) * NUM_SETS +
                        tb_slice_pkg::u64_t'(line_set(b))] = 1'b1;
    end
    id_b = send_req(2, op_b, b);
  endtask

  // answers of the other reads, then every line goes back
  task automatic fwd_burst_end(tsp_bank_t bank, int count, tsp_txn_id_t ids[$], tsp_line_t a,
                               tsp_line_t b);
    tsp_dn_msg_t rsp;
    foreach (ids[i]) begin
      wait_rsp(fwd_core(i), ids[i], rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "read of another set of the bank");
    end
    for (int i = 0; i < count; i++) fwd_give_back(fwd_core(i), fwd_other_line(bank, i));
    fwd_give_back(1, a);
    fwd_give_back(2, b);
    wait_idle();
    repeat (tsp_slice_pkg::TAG_WQ_DEPTH + 20) @(posedge clk);
  endtask

  // ==========================================================================
  // Forward from a slot, then a drain that shifts the slot
  // ==========================================================================

  // With n older reads, a's row stands in slot n-1 at b's read, because the
  // bank drains one row in the cycle in which b waits. Nothing reads the bank
  // in the cycle after b's read, so it drains again and every slot shifts
  // towards the head. A forward that took a slot number at the read and the
  // row a cycle later would take the next younger row.
  task automatic test_fwd_slot_shift();
    tsp_bank_t   bank = tsp_bank_t'($urandom_range(NUM_BANKS - 1));
    tsp_set_t    set = bank_set(bank, 17);
    tsp_line_t   a = make_line(set, 4850);
    tsp_line_t   b = make_line(set, 4851);
    tsp_txn_id_t id_a;
    tsp_txn_id_t id_b;
    tsp_txn_id_t ids[$];
    tsp_dn_msg_t rsp;
    int          fwd_before;
    int          shift_before;

    quiet = 1'b1;
    fwd_install(a);
    fwd_install(b);
    fwd_install_burst(bank, 8);
    wait_idle();
    repeat (20) @(posedge clk);
    for (int round = 0; round < 12; round++) begin
      int older = 1 + round % 4;
      fwd_before   = shadow_fwd;
      shift_before = shadow_fwd_shift;
      fwd_burst(bank, older, 4, REQ_RD_SHARED, a, REQ_RD_SHARED, b, 1'b0, id_a, id_b, ids);
      wait_rsp(1, id_a, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "older read of the pair");
      wait_rsp(2, id_b, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "younger read of the pair");
      check(shadow_fwd - fwd_before == 1,
            $sformatf("%0d older reads: %0d rows forwarded, expected b's only", older,
                      shadow_fwd - fwd_before));
      check(older < 2 || shadow_fwd_shift - shift_before == 1,
            $sformatf("%0d older reads: %0d forwards from behind the head before a drain, expected 1",
                      older, shadow_fwd_shift - shift_before));
      fwd_burst_end(bank, older + 4, ids, a, b);
    end
    $display("fwd_slot_shift: %0d forwards, %0d from behind the head before a drain, %0d rows compared",
             shadow_fwd, shadow_fwd_shift, shadow_rows);
  endtask

  // ==========================================================================
  // Busy bank: several rows of one set
  // ==========================================================================

  // Cores 1 to 7 read lines of one set, each a few cycles after the last,
  // while cores 8 to 15 keep the bank busy. Every read makes its core the
  // owner, so every op writes its row.
  task automatic fwd_target_round(tsp_line_t lines[$], int max_gap);
    tsp_txn_id_t ids[$];
    int          cores[$];
    tsp_dn_msg_t rsp;
    foreach (lines[i]) begin
      int core = 1 + i % 7;
      if (core_pending(core, lines[i]) || l1_get(core, lines[i]) != L1_I) continue;
      ids.push_back(send_req(core, REQ_RD_SHARED, lines[i]));
      cores.push_back(core);
      repeat ($urandom_range(max_gap)) @(posedge clk);
    end
    foreach (ids[i]) begin
      wait_rsp(cores[i], ids[i], rsp);
      check(rsp.op == DN_DATA, $sformatf("target read: %s", rsp.op.name()));
    end
    foreach (lines[i]) fwd_give_back(1 + i % 7, lines[i]);
  endtask

  task automatic test_fwd_two_rows();
    tsp_bank_t bank = tsp_bank_t'($urandom_range(NUM_BANKS - 1));
    tsp_set_t  set = bank_set(bank, 11);
    tsp_line_t lines[$];
    int        rounds;

    quiet          = 1'b1;
    srsp_delay_max = 6;
    for (int i = 0; i < 7; i++) begin
      lines.push_back(make_line(set, 4900 + i));
      fwd_install(lines[i]);
    end
    wait_idle();
    fwd_filler_start(bank, 30);
    rounds = 0;
    while (shadow_fwd_two == 0 && rounds < 80) begin
      fwd_target_round(lines, 8);
      rounds++;
    end
    fwd_filler_stop();
    $display("fwd_two_rows: %0d rounds, %0d rows compared, %0d forwarded, %0d with two rows of the set, %0d from behind the head",
             rounds, shadow_rows, shadow_fwd, shadow_fwd_two, shadow_fwd_behind);
    check(shadow_fwd_two > 0, "no read met two queued rows of its set");
  endtask

  // ==========================================================================
  // A full queue takes the bank
  // ==========================================================================

  // A burst of row-writing reads of one bank, read in every cycle, fills its
  // queue until the arbiter counts it full and issues nothing of the bank, so
  // the queue drains. Reads of the bank then go on, and b, a few reads behind
  // a, takes a's row from the queue, where it stands behind the rows of the
  // burst.
  task automatic test_fwd_full();
    tsp_bank_t   bank = tsp_bank_t'($urandom_range(NUM_BANKS - 1));
    tsp_set_t    set = bank_set(bank, 19);
    tsp_line_t   a = make_line(set, 4860);
    tsp_line_t   b = make_line(set, 4861);
    tsp_txn_id_t id_a;
    tsp_txn_id_t id_b;
    tsp_txn_id_t ids[$];
    tsp_dn_msg_t rsp;
    int          refused_before;
    int          fwd_before;

    quiet = 1'b1;
    fwd_install(a);
    fwd_install(b);
    fwd_install_burst(bank, 18);
    wait_idle();
    repeat (20) @(posedge clk);
    for (int round = 0; round < 6; round++) begin
      int older = 12 + round % 3;
      refused_before = shadow_refused;
      fwd_before     = shadow_fwd;
      fwd_burst(bank, older, 4, REQ_RD_SHARED, a, REQ_RD_SHARED, b, 1'b0, id_a, id_b, ids);
      wait_rsp(1, id_a, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "read of a in the burst");
      wait_rsp(2, id_b, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "read of b in the burst");
      check(shadow_refused > refused_before,
            $sformatf("%0d older reads: the arbiter never counted the queue full", older));
      check(shadow_fwd - fwd_before == 1,
            $sformatf("%0d older reads: %0d rows forwarded, expected b's only", older,
                      shadow_fwd - fwd_before));
      fwd_burst_end(bank, older + 4, ids, a, b);
    end
    $display("fwd_full: %0d cycles counted full, %0d forwards within four cycles of one, at most %0d rows queued (of %0d)",
             shadow_refused, shadow_fwd_after_refusal, shadow_most_rows, tsp_slice_pkg::TAG_WQ_DEPTH);
    check(shadow_fwd_after_refusal > 0, "no forward right after the queue was counted full");
  endtask

  // ==========================================================================
  // The forwarded owner is snooped
  // ==========================================================================

  // A RdUnique of core 1 makes it the owner, and a RdShared of core 2 for the
  // same line right behind it must take that row from the queue and snoop
  // core 1, which stored to the line, instead of granting E from the old row.
  task automatic test_fwd_owner_snoop();
    tsp_bank_t   bank = tsp_bank_t'($urandom_range(NUM_BANKS - 1));
    tsp_set_t    set = bank_set(bank, 23);
    tsp_line_t   line = make_line(set, 4870);
    tsp_txn_id_t id_a;
    tsp_txn_id_t id_b;
    tsp_txn_id_t ids[$];
    tsp_dn_msg_t rsp;
    int          fwd_before;
    int          mark;

    quiet          = 1'b1;
    srsp_delay_max = 2;
    fwd_install(line);
    fwd_install_burst(bank, 5);
    wait_idle();
    repeat (20) @(posedge clk);
    for (int round = 0; round < 6; round++) begin
      fwd_before = shadow_fwd;
      mark       = snoop_log.size();
      fwd_burst(bank, 1 + round % 2, 4, REQ_RD_UNIQUE, line, REQ_RD_SHARED, line, 1'b0, id_a, id_b,
                ids);
      wait_rsp(1, id_a, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "RdUnique hit");
      wait_rsp(2, id_b, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_S, "RdShared right behind the RdUnique");
      expect_snoops(line, DN_SNP_SHR, mark, tsp_core_vec_t'(1) << 1, ~(tsp_core_vec_t'(1) << 1),
                    "RdShared right behind the RdUnique");
      check(shadow_fwd > fwd_before, "the RdShared did not take the queued row");
      fwd_burst_end(bank, 5 + round % 2, ids, line, line);
      // back to no sharer, so that every round starts alike
      do_req(0, REQ_RD_UNIQUE, line, rsp);
      expect_rsp(rsp, DN_DATA, GRANT_E, "RdUnique that clears the sharers");
      fwd_give_back(0, line);
      wait_idle();
    end
  endtask

  // ==========================================================================
  // Errors in queued rows and SRAM rows
  // ==========================================================================

  // way of the newest queued row of the line's set that holds the line, or -1
  function automatic int fwd_queued_way(tsp_line_t line);
    tsp_set_t set = line_set(line);
    int       slot = shadow_newest(set);
    if (slot < 0) return -1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      tsp_tag_entry_t entry = shadow_queue[set[BANK_W-1:0]][slot].row[w];
      if (entry.valid && entry.tag == line_tag(line)) return w;
    end
    return -1;
  endfunction

  // In a burst, at the first falling edge after a's row joins the queue and
  // before b can read the set, the way of b is broken in that row (kind 0
  // once, kind 1 twice), or (kind 2) a way of line c is broken twice in the
  // SRAM row beneath it. b takes a's row from the queue.
  task automatic fwd_queued_error(tsp_bank_t bank, tsp_line_t a, tsp_line_t b, tsp_line_t c,
                                  int kind);
    tsp_set_t    set = line_set(a);
    tsp_txn_id_t id_a;
    tsp_txn_id_t id_b;
    tsp_txn_id_t ids[$];
    tsp_dn_msg_t rsp;
    int          way;
    int          bit_a;
    int          bit_b;
    bit          broken;
    longint      start;

    way = (kind == 2) ? tag_find_way(c) : -1;
    fwd_burst(bank, 1, 4, REQ_RD_SHARED, a, REQ_RD_SHARED, b, 1'(kind == 1), id_a, id_b, ids);
    start = cyc;
    @(negedge clk);
    while (shadow_newest(set) < 0 && cyc - start < 100) @(negedge clk);
    bit_a = $urandom_range(TAG_CODE_W - 1);
    bit_b = (bit_a + 1 + $urandom_range(TAG_CODE_W - 2)) % TAG_CODE_W;
    if (kind == 2) begin
      broken = way >= 0 && shadow_newest(set) >= 0;
      if (broken) tag_flip(c, way, bit_a, bit_b);
    end else begin
      way    = fwd_queued_way(b);
      broken = way >= 0 && shadow_break_queued(set, way, bit_a, (kind == 1) ? bit_b : -1);
    end
    check(broken, $sformatf("testbench: no queued row of set %h to break after a's read", set));

    wait_rsp(1, id_a, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "read that queues the row");
    wait_rsp(2, id_b, rsp);
    case (kind)
      0: begin
        expect_rsp(rsp, DN_DATA, GRANT_E, "read of a way broken once in a queued row");
        expect_fault(FAULT_TAG_CE, 2, b, 1'b1);
      end
      1: begin
        expect_rsp(rsp, DN_ERROR, GRANT_I, "read of a way broken twice in a queued row");
        expect_fault(FAULT_TAG_UE, 2, b, 1'b1);
      end
      default: begin
        expect_rsp(rsp, DN_DATA, GRANT_E, "read of a queued row over a broken SRAM row");
      end
    endcase
    fwd_burst_end(bank, 5, ids, a, b);
    if (kind == 1) begin
      req_expect(2, REQ_RD_SHARED, b, DN_DATA, GRANT_E, 1, 1'b0, "miss after the way was lost");
      fwd_give_back(2, b);
      wait_idle();
    end
  endtask

  // Single and double errors in an SRAM row and in a queued row end alike: a
  // correctable way is served and logged, an uncorrectable one fails the
  // request with one TAG_UE record. An SRAM row in error under a newer queued
  // row is never seen.
  task automatic test_fwd_ecc();
    tsp_bank_t   bank = tsp_bank_t'($urandom_range(NUM_BANKS - 1));
    tsp_set_t    set = bank_set(bank, 13);
    tsp_line_t   a = make_line(set, 4950);
    tsp_line_t   b = make_line(set, 4951);
    tsp_line_t   c = make_line(set, 4952);
    tsp_dn_msg_t rsp;
    int          way;
    int          seen[3];

    quiet = 1'b1;
    fwd_install(a);
    fwd_install(b);
    fwd_install(c);
    fwd_install_burst(bank, 5);
    wait_idle();
    repeat (20) @(posedge clk);

    // SRAM row: one flipped bit, then two
    way = tag_find_way(b);
    check(way >= 0, "line not found in its tag row");
    @(negedge clk);
    if (way >= 0) tag_flip(b, way, $urandom_range(TAG_CODE_W - 1));
    req_expect(2, REQ_RD_SHARED, b, DN_DATA, GRANT_E, 0, 1'b0, "hit with a tag CE in the SRAM row");
    expect_fault(FAULT_TAG_CE, 2, b, 1'b1);
    fwd_give_back(2, b);
    wait_idle();
    repeat (20) @(posedge clk);
    way = tag_find_way(b);
    check(way >= 0, "line not found in its tag row");
    model.tag_ue_plan[tb_slice_pkg::u64_t'(slice_id) * NUM_SETS + tb_slice_pkg::u64_t'(set)] = 1'b1;
    @(negedge clk);
    if (way >= 0) begin
      int bit_a = $urandom_range(TAG_CODE_W - 1);
      tag_flip(b, way, bit_a, (bit_a + 1 + $urandom_range(TAG_CODE_W - 2)) % TAG_CODE_W);
    end
    do_req(2, REQ_RD_SHARED, b, rsp);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "read of a way with a tag UE in the SRAM row");
    expect_fault(FAULT_TAG_UE, 2, b, 1'b1);
    req_expect(2, REQ_RD_SHARED, b, DN_DATA, GRANT_E, 1, 1'b0, "miss after the way was lost");
    fwd_give_back(2, b);
    wait_idle();
    repeat (20) @(posedge clk);

    // queued rows, twice each
    for (int round = 0; round < 6; round++) begin
      int kind = round % 3;
      seen[0] = shadow_fwd_ce;
      seen[1] = shadow_fwd_ue;
      seen[2] = shadow_sram_hidden;
      fwd_queued_error(bank, a, b, c, kind);
      check(shadow_fwd_ce - seen[0] == int'(kind == 0) && shadow_fwd_ue - seen[1] == int'(kind == 1) &&
            shadow_sram_hidden - seen[2] == int'(kind == 2),
            $sformatf("error kind %0d: forwards with a CE %0d, with a UE %0d, over an SRAM error %0d",
                      kind, shadow_fwd_ce - seen[0], shadow_fwd_ue - seen[1],
                      shadow_sram_hidden - seen[2]));
    end
    $display("fwd_ecc: %0d forwarded rows with a CE, %0d with a UE, %0d over a broken SRAM row, %0d rows compared",
             shadow_fwd_ce, shadow_fwd_ue, shadow_sram_hidden, shadow_rows);
  endtask

  // ==========================================================================
  // An uncorrectable way read twice in a row
  // ==========================================================================

  // The first read finds the broken way, fails with one TAG_UE record and
  // writes the way invalid. The second read, right behind it, takes that row
  // from the queue and must neither log the way again nor lower its
  // occupancy a second time.
  task automatic test_fwd_ue_twice();
    tsp_bank_t       bank = tsp_bank_t'($urandom_range(NUM_BANKS - 1));
    tsp_set_t        set = bank_set(bank, 29);
    tsp_line_t       x = make_line(set, 4880);
    tsp_line_t       y = make_line(set, 4881);
    tsp_txn_id_t     id_a;
    tsp_txn_id_t     id_b;
    tsp_txn_id_t     ids[$];
    tsp_dn_msg_t     rsp;
    int              way;
    int              fwd_before;
    int unsigned     color = int'(line_local_color(x));

    quiet = 1'b1;
    fwd_install(x);
    fwd_install(y);
    fwd_install_burst(bank, 5);
    wait_idle();
    repeat (20) @(posedge clk);
    way = tag_find_way(x);
    check(way >= 0, "line not found in its tag row");
    model.tag_ue_plan[tb_slice_pkg::u64_t'(slice_id) * NUM_SETS + tb_slice_pkg::u64_t'(set)] = 1'b1;
    @(negedge clk);
    if (way >= 0) flip_tag_field(x, way);
    fwd_before = shadow_fwd;
    fwd_burst(bank, 1, 4, REQ_RD_SHARED, x, REQ_RD_SHARED, y, 1'b0, id_a, id_b, ids);
    wait_rsp(1, id_a, rsp);
    expect_rsp(rsp, DN_ERROR, GRANT_I, "first read of the broken way");
    wait_rsp(2, id_b, rsp);
    expect_rsp(rsp, DN_DATA, GRANT_E, "read of the set right behind it");
    check(shadow_fwd > fwd_before, "the second read did not take the queued row");
    expect_fault(FAULT_TAG_UE, 1, x, 1'b1);
    fwd_burst_end(bank, 5, ids, x, y);
    check_no_faults("after the second read");
    check(model.counters_exact[slice_id], "reference model lost exact counters");
    check(longint'(dut.u_color_mon.occ_color_q[color]) == model.occ_color[slice_id][color],
          $sformatf("color %0d occupancy %0d, model %0d", color, dut.u_color_mon.occ_color_q[color],
                    model.occ_color[slice_id][color]));
    for (int p = 0; p < NUM_PARTS; p++) begin
      check(longint'(dut.u_color_mon.occ_part_q[p]) == model.occ_part[slice_id][p],
            $sformatf("partition %0d occupancy %0d, model %0d", p, dut.u_color_mon.occ_part_q[p],
                      model.occ_part[slice_id][p]));
    end
    check_occ_against_tags("after an uncorrectable way read twice");
    req_expect(1, REQ_RD_SHARED, x, DN_DATA, GRANT_E, 1, 1'b0, "lost line read again");
    fwd_give_back(1, x);
    wait_idle();
  endtask
