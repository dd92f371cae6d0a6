// ============================================================================
// tb_slice_dn_tests.svh : egress under DN backpressure, read hit stream
// ============================================================================

  // ==========================================================================
  // Common steps
  // ==========================================================================

  // Every line ends shared by cores 0 and 1 with no owner: core 0 misses and
  // takes E, core 1 snoops it down to S.
  task automatic dn_share(tsp_line_t lines[$]);
    tsp_txn_id_t ids[$];
    tsp_dn_msg_t rsp;
    for (int core = 0; core < 2; core++) begin
      for (int first = 0; first < lines.size(); first += 128) begin
        ids.delete();
        for (int i = first; i < first + 128 && i < lines.size(); i++) begin
          ids.push_back(send_req(core, REQ_RD_SHARED, lines[i]));
        end
        foreach (ids[i]) begin
          wait_rsp(core, ids[i], rsp);
          expect_rsp(rsp, DN_DATA, core == 0 ? GRANT_E : GRANT_S,
                     $sformatf("core %0d warming read", core));
        end
      end
    end
    wait_idle();
  endtask

  function automatic string dn_histogram(int counts[int]);
    string text = "";
    int    total = 0;
    foreach (counts[lat]) total += counts[lat];
    foreach (counts[lat]) begin
      text = {text, $sformatf(" %0d:%0d (%.1f%%)", lat, counts[lat], 100.0 * counts[lat] / total)};
    end
    return text;
  endfunction

  // ==========================================================================
  // Side messages into a filling egress while DN is stopped
  // ==========================================================================

  // Reads of one page hit without snoops and fill egress while DN is
  // stopped. Each run of the sweep adds one side message at one offset: a TT
  // answer presented in that cycle after the stop, or, from the request at
  // that place of the REQ stream, an ingress Error, the SnpInv of a RdUnique
  // hit or the back-invalidation of a miss's victim. When DN opens every
  // message must leave exactly once, as the model expects it, and a message
  // that waits at DN must hold.
  // Reads offered in every cycle use up the credits while half of them are
  // still in the pipeline, and the REQ stream then stops behind them, so a
  // side request meets only the first half of the fill. The sweeps are
  // therefore run again with a read offered every third cycle, which fills
  // egress further before the credits run out.

  typedef enum int {
    DN_SIDE_TT     = 0,
    DN_SIDE_ERROR  = 1,
    DN_SIDE_SNOOP  = 2,
    DN_SIDE_VICTIM = 3
  } dn_side_e;

  localparam int unsigned DnReaders  = 13;
  localparam int unsigned DnReads    = 48;
  localparam int unsigned DnStopped  = 100;
  localparam int unsigned DnSlowPace = 3;
  localparam int unsigned DnGiveUp   = 8;
  localparam int unsigned DnDrain    = 1000;
  localparam int unsigned DnSideCore = 15;
  localparam int unsigned DnViolPart = 3;
  // egress depth and the reserve for eight stages from T1 to E
  localparam int unsigned DnEgressDepth = 16;
  localparam int unsigned DnReserve     = 10;

  tsp_line_t dn_page[LINES_PER_PAGE];
  tsp_line_t dn_snoop_line;
  tsp_line_t dn_error_line;
  tsp_set_t  dn_victim_set;
  int        dn_victim_count;

  // Entry of the side message into egress, for the log of each run. The
  // edge is an entry at the last slot above the reserve beside a response
  // while DN is stopped.
  bit     dn_probe_on;
  longint dn_probe_stop;
  int     dn_probe_rsp;
  longint dn_probe_side_cyc;
  int     dn_probe_side_rsp;
  bit     dn_probe_edge;

  always @(posedge clk) begin
    if (rst_n && dn_probe_on) begin
      if (dn_probe_side_cyc < 0 &&
          ((dut.u_egress.tt_valid_i && dut.u_egress.tt_ready_o) ||
           (dut.u_egress.ing_valid_i && dut.u_egress.ing_ready_o) ||
           (dut.u_egress.snp_valid_i && dut.u_egress.snp_ready_o))) begin
        dn_probe_side_cyc = cyc - dn_probe_stop;
        dn_probe_side_rsp = dn_probe_rsp;
        dn_probe_edge     = !dn_ready && dut.u_egress.rsp_valid_i &&
            (DnEgressDepth - int'(dut.u_egress.count_q) == DnReserve + 1);
      end
      if (dut.u_egress.rsp_valid_i) dn_probe_rsp++;
    end
  end

  task automatic dn_fill_setup();
    tsp_set_t  base;
    tsp_line_t lines[$];
    int        pages = NUM_SETS / LINES_PER_PAGE;
    int        page = $urandom_range(pages - 1);

    base = tsp_set_t'(page * LINES_PER_PAGE);
    for (int i = 0; i < LINES_PER_PAGE; i++) begin
      dn_page[i] = make_line(tsp_set_t'(base + i), 7000);
      lines.push_back(dn_page[i]);
    end
    dn_snoop_line = make_line(tsp_set_t'((page + 1) % pages * LINES_PER_PAGE + 5), 7001);
    dn_error_line = make_line(tsp_set_t'((page + 2) % pages * LINES_PER_PAGE + 9), 7002);
    dn_victim_set = tsp_set_t'((page + 1) % pages * LINES_PER_PAGE + 17);
    part_mask[DnViolPart] = '1;
    part_mask[DnViolPart][line_color(dn_error_line)] = 1'b0;

    lines.push_back(dn_snoop_line);
    for (int w = 0; w < NUM_WAYS; w++) lines.push_back(make_line(dn_victim_set, 7010 + w));
    dn_share(lines);
    foreach (dn_page[i]) begin
      core_drop_shared(0, dn_page[i]);
      core_drop_shared(1, dn_page[i]);
    end
  endtask

  // A run that failed can leave messages owed forever, so the slice is reset
  // and the lines are warmed again before the next run.
  task automatic dn_fill_restart();
    @(negedge clk);
    rst_n = 1'b0;
    dn_bp_pct = 0;
    tt_hold   = 1'b0;
    clear_traffic_state();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();
    dn_fill_setup();
  endtask

  task automatic dn_fill_run(dn_side_e side, int offset, int pace, int shift, output bit ok);
    tsp_txn_id_t ids[$];
    int          cores[$];
    tsp_txn_id_t side_id;
    tsp_line_t   tt_line;
    tsp_dn_msg_t rsp;
    int          fails_before = n_fail;
    int          expected;
    longint      transfers_before;
    longint      start;
    bit          all_done;

    foreach (dn_page[i]) for (int c = 2; c < NUM_CORES; c++) core_drop_shared(c, dn_page[i]);

    // the lookup reaches the table, whose answer waits
    if (side == DN_SIDE_TT) begin
      tt_line = '0;
      tt_line[PA_LINE_W-1:0] = {$urandom(), $urandom()};
      tt_hold = 1'b1;
      side_id = send_req(DnSideCore, REQ_TT_LOOKUP, tt_line);
      while (tt_q.size() == 0) @(posedge clk);
      repeat (10) @(posedge clk);
    end

    @(posedge clk);
    transfers_before  = dn_transfers;
    dn_bp_pct         = 100;
    dn_probe_stop     = cyc;
    dn_probe_rsp      = 0;
    dn_probe_side_cyc = -1;
    dn_probe_edge     = 1'b0;
    dn_probe_on       = 1'b1;
    start             = cyc;
    fork
      begin
        repeat (DnStopped) @(posedge clk);
        dn_bp_pct = 0;
      end
      if (side == DN_SIDE_TT) begin
        repeat (offset) @(posedge clk);
        tt_hold = 1'b0;
      end
    join_none
    for (int i = 0; i < DnReads; i++) begin
      int core = 2 + i % DnReaders;
      if (i == offset && side == DN_SIDE_ERROR) begin
        side_id = send_req(DnSideCore, REQ_RD_SHARED, dn_error_line, 1'b0, DnViolPart);
      end
      if (i == offset && side == DN_SIDE_SNOOP) begin
        side_id = send_req(DnSideCore, REQ_RD_UNIQUE, dn_snoop_line);
      end
      if (i == offset && side == DN_SIDE_VICTIM) begin
        side_id = send_req(DnSideCore, REQ_RD_SHARED, make_line(dn_victim_set, 7300 + dn_victim_count));
        dn_victim_count++;
      end
      ids.push_back(send_req(core, REQ_RD_SHARED, dn_page[(shift + i) % LINES_PER_PAGE]));
      cores.push_back(core);
      if (pace > 1) repeat (pace) @(posedge clk);
    end

    // every message out within the drain time
    all_done = 1'b0;
    while (!all_done && cyc - start < DnStopped + DnDrain) begin
      @(posedge clk);
      all_done = txns[txn_key(DnSideCore, side_id)].done;
      foreach (ids[i]) all_done &= txns[txn_key(cores[i], ids[i])].done;
    end
    repeat (40) @(posedge clk);
    dn_probe_on = 1'b0;

    foreach (ids[i]) begin
      if (!txns[txn_key(cores[i], ids[i])].done) begin
        fail($sformatf("%s offset %0d: read %0d of core %0d (txn %0d) never answered", side.name(),
                       offset, i, cores[i], ids[i]));
        continue;
      end
      wait_rsp(cores[i], ids[i], rsp);
      expect_rsp(rsp, DN_DATA, GRANT_S, $sformatf("%s offset %0d: read %0d", side.name(), offset, i));
    end
    if (!txns[txn_key(DnSideCore, side_id)].done) begin
      fail($sformatf("%s offset %0d: the side request of core %0d (txn %0d) never answered",
                     side.name(), offset, DnSideCore, side_id));
    end else begin
      wait_rsp(DnSideCore, side_id, rsp);
      case (side)
        DN_SIDE_TT:    expect_rsp(rsp, DN_TT_RESP, GRANT_I, $sformatf("TtLookup, offset %0d", offset));
        DN_SIDE_ERROR: expect_rsp(rsp, DN_ERROR, GRANT_I, $sformatf("partition violation, offset %0d", offset));
        DN_SIDE_SNOOP: expect_rsp(rsp, DN_DATA, GRANT_E, $sformatf("RdUnique, offset %0d", offset));
        default:       expect_rsp(rsp, DN_DATA, GRANT_E, $sformatf("miss with a victim, offset %0d", offset));
      endcase
    end

    // one DN message each: the reads, the side response and a SnpInv
    expected = DnReads + 1 + int'(side inside {DN_SIDE_SNOOP, DN_SIDE_VICTIM});
    check(dn_transfers - transfers_before == expected,
          $sformatf("%s offset %0d: %0d DN messages, expected %0d", side.name(), offset,
                    dn_transfers - transfers_before, expected));
    if (side == DN_SIDE_ERROR) begin
      expect_fault(FAULT_PART_VIOL, DnSideCore, dn_error_line, 1'b1, DnViolPart);
    end
    check_no_faults($sformatf("%s offset %0d", side.name(), offset));

    ok = (n_fail == fails_before);
    if (!ok || trace) begin
      $display("dn_fill: %s pace %0d offset %2d: side message into egress in cycle %0d after the stop, behind %0d responses, %0d checks failed",
               side.name(), pace, offset, dn_probe_side_cyc, dn_probe_side_rsp, n_fail - fails_before);
    end
    if (!ok) return;
    wait_idle();

    // the snooped line back to two sharers and no owner
    if (side == DN_SIDE_SNOOP) begin
      req_expect(DnSideCore, REQ_EVICT, dn_snoop_line, DN_ACK, GRANT_I, 0, 1'b0, "owner leaves");
      req_expect(0, REQ_RD_SHARED, dn_snoop_line, DN_DATA, GRANT_E, 0, 1'b0, "first sharer again");
      req_expect(1, REQ_RD_SHARED, dn_snoop_line, DN_DATA, GRANT_S, 0, 1'b0, "second sharer again");
    end
    repeat (10) @(posedge clk);
  endtask

  // The TT answer is swept over every cycle of the stop, the Error and the
  // snoop over every place in the REQ stream. Each kind must enter egress at
  // the edge in some run.
  task automatic test_dn_fill();
    int runs;
    int failed_runs;
    int edge_runs[dn_side_e];

    quiet = 1'b1;
    dn_fill_setup();
    runs        = 0;
    failed_runs = 0;
    for (int pace = 1; pace <= DnSlowPace; pace += DnSlowPace - 1) begin
      for (int side = DN_SIDE_TT; side <= DN_SIDE_VICTIM; side++) begin
        dn_side_e kind = dn_side_e'(side);
        int       offsets = (kind == DN_SIDE_TT) ? DnStopped : DnReads;
        int       edges = 0;
        int       failed = 0;
        string    failed_at = "";
        string    entries = "";
        for (int offset = 0; offset < offsets && failed < DnGiveUp; offset++) begin
          bit ok;
          dn_fill_run(kind, offset, pace, runs, ok);
          runs++;
          entries = {entries, $sformatf(" %0d/%0d", dn_probe_side_cyc, dn_probe_side_rsp)};
          if (dn_probe_edge) edges++;
          if (!ok) begin
            failed++;
            failed_at = {failed_at, $sformatf(" %0d", offset)};
            dn_fill_restart();
          end
        end
        failed_runs += failed;
        edge_runs[kind] = (edge_runs.exists(kind) ? edge_runs[kind] : 0) + edges;
        $display("dn_fill: %s, a read every %0d cycles, %0d offsets, failed at offsets:%s%s", kind.name(),
                 pace, offsets, failed == 0 ? " none" : failed_at,
                 failed < DnGiveUp ? "" : $sformatf(", the rest skipped after %0d failed runs", DnGiveUp));
        $display("dn_fill: %s, a read every %0d cycles, egress entry cycle after the stop / responses ahead, by offset:%s",
                 kind.name(), pace, entries);
        $display("dn_fill: %s, a read every %0d cycles, %0d runs entered at the last slot above the reserve beside a response while DN was stopped",
                 kind.name(), pace, edges);
      end
    end
    $display("dn_fill: %0d runs, %0d failed, %0d DN messages changed while waiting", runs, failed_runs,
             dn_hold_errors);
    check(failed_runs == 0, $sformatf("%0d of %0d runs failed", failed_runs, runs));
    for (int side = DN_SIDE_TT; side <= DN_SIDE_VICTIM; side++) begin
      dn_side_e kind;
      kind = dn_side_e'(side);
      check(edge_runs.exists(kind) && edge_runs[kind] > 0,
            $sformatf("no %s run entered egress at the last slot above the reserve beside a response while DN was stopped",
                      kind.name()));
    end
    wait_idle();
  endtask

  // ==========================================================================
  // Read hits at line rate on random sets
  // ==========================================================================

  // Every set holds one line shared by cores 0 and 1. Cores 2 to 15 read
  // lines drawn at random with replacement, one RdShared offered in every
  // cycle, so every read is a hit without snoops. A core drops its S copy
  // silently before it reads the line again.
  localparam int unsigned StreamReads  = 10000;
  localparam int unsigned StreamRamp   = 500;
  localparam int unsigned StreamQueued = 8;
  localparam int unsigned HitBudget    = 12;

  task automatic test_hit_stream_random();
    tsp_line_t   lines[$];
    tsp_txn_id_t ids[$];
    int          cores[$];
    int          histogram[int];
    int          late;
    int          window;
    longint      latency_sum;
    longint      latency_max;
    longint      accept_cycles[$];
    longint      dn_cycles[$];
    int          rd_mark;
    int          snoop_mark;
    real         accept_rate;
    real         answer_rate;

    quiet = 1'b1;
    for (int s = 0; s < NUM_SETS; s++) lines.push_back(make_line(tsp_set_t'(s), 7100));
    dn_share(lines);
    repeat (50) @(posedge clk);

    rd_mark    = mem_rd_log.size();
    snoop_mark = snoop_log.size();
    late        = 0;
    latency_sum = 0;
    latency_max = 0;
    fork
      begin : produce
        for (int k = 0; k < StreamReads; k++) begin
          int        core = 2 + k % (NUM_CORES - 2);
          tsp_line_t line;
          while (req_fifo.size() >= StreamQueued) @(posedge clk);
          do line = lines[$urandom_range(lines.size() - 1)]; while (core_pending(core, line));
          core_drop_shared(core, line);
          ids.push_back(send_req(core, REQ_RD_SHARED, line));
          cores.push_back(core);
        end
      end
      begin : consume
        for (int k = 0; k < StreamReads; k++) begin
          txn_key_t    key;
          longint      latency;
          tsp_dn_msg_t rsp;
          while (ids.size() <= k) @(posedge clk);
          key = txn_key(cores[k], ids[k]);
          while (!txns[key].done) @(posedge clk);
          latency = txns[key].dn_cyc - txns[key].accept_cyc;
          accept_cycles.push_back(txns[key].accept_cyc);
          dn_cycles.push_back(txns[key].dn_cyc);
          latency_sum += latency;
          if (latency > latency_max) latency_max = latency;
          if (histogram.exists(int'(latency))) histogram[int'(latency)]++;
          else histogram[int'(latency)] = 1;
          if (latency > HitBudget) begin
            late++;
            if (late <= 10) begin
              fail($sformatf("read hit %0d of core %0d: first data %0d cycles after acceptance, target %0d",
                             k, cores[k], latency, HitBudget));
            end
          end else begin
            n_pass++;
          end
          wait_rsp(cores[k], ids[k], rsp);
          expect_rsp(rsp, DN_DATA, GRANT_S, $sformatf("read hit %0d", k));
        end
      end
    join

    // rates over the reads past the ramp at both ends
    accept_cycles.sort();
    dn_cycles.sort();
    window = StreamReads - 2 * StreamRamp;
    accept_rate = real'(window) /
                  real'(accept_cycles[StreamReads-StreamRamp-1] - accept_cycles[StreamRamp] + 1);
    answer_rate = real'(window) / real'(dn_cycles[StreamReads-StreamRamp-1] - dn_cycles[StreamRamp] + 1);
    $display("hit_stream_random: %0d read hits on %0d sets, first-data latency histogram (cycles:count):%s",
             StreamReads, NUM_SETS, dn_histogram(histogram));
    $display("hit_stream_random: %0d read hits over %0d cycles, first-data latency mean %.2f max %0d",
             late, HitBudget, real'(latency_sum) / StreamReads, latency_max);
    $display("hit_stream_random: %.3f requests accepted and %.3f responses per cycle over %0d read hits past the ramp (target >= 0.9)",
             accept_rate, answer_rate, window);
    check(accept_rate >= 0.9, $sformatf("%.3f requests accepted per cycle, target 0.9", accept_rate));
    check(answer_rate >= 0.9, $sformatf("%.3f responses per cycle, target 0.9", answer_rate));
    check(late == 0, $sformatf("%0d of %0d read hits over %0d cycles", late, StreamReads, HitBudget));
    check(mem_rd_log.size() == rd_mark, $sformatf("%0d memory reads during the hit stream",
                                                  mem_rd_log.size() - rd_mark));
    check(snoop_log.size() == snoop_mark, $sformatf("%0d snoops during the hit stream",
                                                    snoop_log.size() - snoop_mark));
    wait_idle();
  endtask
