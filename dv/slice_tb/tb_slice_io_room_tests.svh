// ============================================================================
// tb_slice_io_room_tests.svh : side answers into a full I/O response FIFO
// ============================================================================

  // ==========================================================================
  // Settings
  // ==========================================================================

  typedef enum int {
    IO_SIDE_DENIED = 0,
    IO_SIDE_RETRY  = 1
  } io_side_e;

  localparam int unsigned IoRoomRounds    = 300;
  localparam int unsigned IoRoomHitsMax   = 4;
  localparam int unsigned IoRoomMissMin   = 6;
  localparam int unsigned IoRoomMissMax   = 12;
  localparam int unsigned IoRoomSideMax   = 4;
  localparam int unsigned IoRoomOffsetMin = 30;
  localparam int unsigned IoRoomOffsetMax = 70;
  localparam int unsigned IoRoomMemLat    = 40;
  localparam int unsigned IoRoomHitSettle = 20;
  localparam int unsigned IoRoomHold      = 160;
  localparam int unsigned IoRoomTakeLimit = 2000;
  localparam int unsigned IoRoomDrain     = 2000;
  localparam int unsigned IoRoomGiveUp    = 4;
  localparam int unsigned IoRoomViolPart  = 7;
  localparam int unsigned IoRoomCtx       = 0;
  localparam int unsigned IoRoomHitTag    = 28000;
  localparam int unsigned IoRoomPageTag   = 29000;
  localparam int unsigned IoRoomLineTag   = 30000;
  localparam int unsigned IoRoomDepth     = tsp_slice_pkg::IO_RSP_FIFO_DEPTH;

  tsp_line_t  io_room_hit[IoRoomHitsMax];
  bit         io_room_hit_set[tsp_set_t];
  tsp_color_t io_room_color;
  tsp_color_t io_room_new_color;
  int         io_room_serial;

  // ==========================================================================
  // Port log of one round
  // ==========================================================================

  // The response port stays low through the hold, so the order in which the
  // answers leave is the order in which they entered the FIFO, and the place
  // of an answer in it counts the answers ahead of it at its entry.
  bit          io_room_on;
  tsp_io_tag_t io_room_order[$];
  longint      io_room_taken[tsp_io_tag_t];
  int          io_room_fills_at[tsp_io_tag_t];
  int          io_room_fills_back;

  always @(posedge clk) begin
    if (rst_n && io_room_on) begin
      if (io_req_valid && io_req_ready) begin
        io_room_taken[io_req.tag]    = cyc;
        io_room_fills_at[io_req.tag] = io_room_fills_back;
      end
      if (io_rsp_valid && io_rsp_ready) io_room_order.push_back(io_rsp.tag);
      if (mem_rd_rsp_valid) io_room_fills_back++;
    end
  end

  // ==========================================================================
  // Steps
  // ==========================================================================

  // An I/O read that nobody waits for, with zero data and strobes as the
  // bridge sends it. Side requests are never looked up, so the model is not
  // told of them.
  function automatic tsp_io_tag_t io_room_send(tsp_line_t line, tsp_part_t part, bit looked_up);
    tsp_io_req_t req;
    tsp_io_tag_t tag;
    tag = io_next_tag;
    io_next_tag++;
    req      = '0;
    req.tag  = tag;
    req.part = part;
    req.line = line;
    io_txns[tag] = '{req, 1'b0, '0};
    if (looked_up && use_model) model.io_access(pa_of(line));
    outstanding++;
    io_fifo.push_back(req);
    return tag;
  endfunction

  function automatic tsp_line_t io_room_fresh(tsp_set_t set);
    io_room_serial++;
    return make_line(set, IoRoomLineTag + io_room_serial);
  endfunction

  // Names are picked with if, because a choice between string literals of
  // different lengths is padded to the longer one in Verilator.
  function automatic string io_room_name(io_side_e side);
    if (side == IO_SIDE_DENIED) return "io_room";
    return "io_room_retry";
  endfunction

  function automatic string io_room_answer(io_side_e side);
    if (side == IO_SIDE_DENIED) return "SLVERR of partition 7";
    return "page filter Retry";
  endfunction

  task automatic io_room_wait_taken(tsp_io_tag_t tags[$], string what);
    longint start = cyc;
    bit     all_taken;
    do begin
      @(posedge clk);
      all_taken = 1'b1;
      foreach (tags[i]) all_taken &= io_room_taken.exists(tags[i]);
    end while (!all_taken && cyc - start < IoRoomTakeLimit);
    check(all_taken, $sformatf("%s: I/O requests not taken within %0d cycles", what, IoRoomTakeLimit));
  endtask

  task automatic io_room_setup(io_side_e side);
    tsp_io_rsp_t  rsp;
    tsp_mig_rsp_t answer;
    tsp_mig_op_t  op;

    mem_lat_min = IoRoomMemLat;
    mem_lat_max = IoRoomMemLat;
    part_mask[IoRoomViolPart] = '1;
    for (int c = 0; c < COLORS_PER_SLICE; c++) part_mask[IoRoomViolPart][local_to_color(c)] = 1'b0;

    // resident lines of the hits, one per bank
    io_room_hit_set.delete();
    for (int i = 0; i < IoRoomHitsMax; i++) begin
      io_room_hit[i] = make_line(pick_set(i), IoRoomHitTag);
      io_room_hit_set[line_set(io_room_hit[i])] = 1'b1;
      do_io(1'b0, io_room_hit[i], '0, '0, '0, rsp);
      check(rsp.status == IO_RSP_OKAY, $sformatf("warming read %0d: status %s", i, rsp.status.name()));
      check_line_data($sformatf("warming read %0d", i), io_room_hit[i], rsp.data, rsp.poison);
    end

    // a page under move in S
    if (side == IO_SIDE_RETRY) begin
      io_room_color     = local_to_color(1);
      io_room_new_color = local_to_color(2);
      op = mig_make(MIG_FILTER_SET, IoRoomCtx, 1'b0,
                    line_page(page_line_of(io_room_color, IoRoomPageTag, io_room_color, 0)));
      op.new_color = io_room_new_color;
      mig_do(op, answer);
      check(answer.done, "FILTER_SET in S answered with done = 0");
    end
    check_no_faults("setup");
  endtask

  // A round that failed can leave answers owed or a FIFO past full, so the
  // slice is reset and set up again before the next round.
  task automatic io_room_restart(io_side_e side);
    @(negedge clk);
    rst_n = 1'b0;
    io_room_on    = 1'b0;
    io_rsp_bp_pct = 0;
    clear_traffic_state();
    mig_rsp_q.delete();
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();
    io_room_setup(side);
  endtask

  // ==========================================================================
  // One round
  // ==========================================================================

  // The response port is held low while up to four read hits answer into the
  // FIFO and 6 to 12 read misses follow. Side requests, answered SLVERR by
  // the partition check or Retry by the page filter, are offered 30 to 70
  // cycles after the last miss was taken, so that their answers wait for room
  // while the fills answer. Once the port opens every request must have
  // exactly one answer.

  typedef struct {
    int responses;
    int side_answers;
    int side_early;
    int side_last_slot;
    int side_next_slot;
    int side_after_open;
    bit contested;
  } io_room_stats_t;

  task automatic io_room_round(io_side_e side, int round, int hits, int misses, int sides,
                               int offset, output bit ok, output io_room_stats_t stats);
    tsp_line_t   hit_lines[$];
    tsp_line_t   miss_lines[$];
    tsp_line_t   side_lines[$];
    tsp_io_tag_t hit_tags[$];
    tsp_io_tag_t miss_tags[$];
    tsp_io_tag_t side_tags[$];
    tsp_io_tag_t all_tags[$];
    bit          miss_set[tsp_set_t];
    int          fails_before = n_fail;
    int          rd_mark;
    longint      last_taken;
    longint      start;
    bit          all_done;
    string       what;

    what  = $sformatf("%s round %0d (hits %0d, misses %0d, side requests %0d, offset %0d)",
                      io_room_name(side), round, hits, misses, sides, offset);
    stats = '{default: 0};
    $display("[cycle %0d] %s", cyc, what);

    // response port low
    io_rsp_bp_pct = 100;
    repeat (2) @(posedge clk);
    check(!io_rsp_ready, $sformatf("%s: I/O response ready still high", what));
    io_room_order.delete();
    io_room_taken.delete();
    io_room_fills_at.delete();
    io_room_fills_back = 0;
    io_room_on         = 1'b1;
    rd_mark            = mem_rd_log.size();

    // hits answered into the FIFO
    for (int i = 0; i < hits; i++) begin
      hit_lines.push_back(io_room_hit[i]);
      hit_tags.push_back(io_room_send(io_room_hit[i], '0, 1'b1));
    end
    io_room_wait_taken(hit_tags, what);
    repeat (IoRoomHitSettle) @(posedge clk);

    // misses, one set each
    while (miss_lines.size() < misses) begin
      tsp_set_t set = random_set();
      if (io_room_hit_set.exists(set) || miss_set.exists(set)) continue;
      miss_set[set] = 1'b1;
      miss_lines.push_back(io_room_fresh(set));
      miss_tags.push_back(io_room_send(miss_lines[$], '0, 1'b1));
    end
    io_room_wait_taken(miss_tags, what);
    last_taken = 0;
    foreach (miss_tags[i]) begin
      if (io_room_taken.exists(miss_tags[i]) && io_room_taken[miss_tags[i]] > last_taken) begin
        last_taken = io_room_taken[miss_tags[i]];
      end
    end

    // side requests while the fills answer, offered from the edge of cycle offset on
    while (cyc < last_taken + offset - 1) @(posedge clk);
    for (int i = 0; i < sides; i++) begin
      if (side == IO_SIDE_DENIED) begin
        side_lines.push_back(io_room_fresh(random_set()));
        side_tags.push_back(io_room_send(side_lines[$], tsp_part_t'(IoRoomViolPart), 1'b0));
      end else begin
        io_room_serial++;
        side_lines.push_back(page_line_of(io_room_color, IoRoomPageTag, io_room_color,
                                          io_room_serial % LINES_PER_PAGE));
        side_tags.push_back(io_room_send(side_lines[$], '0, 1'b0));
      end
    end
    while (cyc < last_taken + IoRoomHold) @(posedge clk);
    io_room_wait_taken(side_tags, what);
    check(io_room_order.size() == 0,
          $sformatf("%s: %0d I/O responses left while ready was low", what, io_room_order.size()));

    // open the port and drain
    all_tags = {hit_tags, miss_tags, side_tags};
    io_rsp_bp_pct = 0;
    start = cyc;
    do begin
      @(posedge clk);
      all_done = 1'b1;
      foreach (all_tags[i]) all_done &= io_txns[all_tags[i]].done;
    end while (!all_done && cyc - start < IoRoomDrain);
    repeat (20) @(posedge clk);
    io_room_on = 1'b0;

    check(io_room_order.size() == all_tags.size(),
          $sformatf("%s: %0d I/O responses for %0d requests", what, io_room_order.size(),
                    all_tags.size()));
    check(mem_rd_log.size() - rd_mark == misses,
          $sformatf("%s: %0d memory reads for %0d misses", what, mem_rd_log.size() - rd_mark, misses));

    // hits and misses: data of the line, one memory read for each miss
    for (int i = 0; i < hits + misses; i++) begin
      bit          hit = (i < hits);
      tsp_io_tag_t tag = hit ? hit_tags[i] : miss_tags[i - hits];
      tsp_line_t   line = hit ? hit_lines[i] : miss_lines[i - hits];
      string       name;
      if (hit) name = $sformatf("%s: hit %0d, line %h", what, i, line);
      else name = $sformatf("%s: miss %0d, line %h", what, i - hits, line);
      check(reads_of(line, rd_mark) == (hit ? 0 : 1),
            $sformatf("%s: %0d memory reads", name, reads_of(line, rd_mark)));
      if (!io_txns[tag].done) begin
        fail($sformatf("%s (tag %0d) never answered", name, tag));
        continue;
      end
      stats.responses++;
      check(io_txns[tag].rsp.status == IO_RSP_OKAY,
            $sformatf("%s: status %s", name, io_txns[tag].rsp.status.name()));
      check_line_data(name, line, io_txns[tag].rsp.data, io_txns[tag].rsp.poison);
    end

    // side answers: no lookup, and a fault record for each partition violation
    foreach (side_tags[i]) begin
      tsp_io_status_e expected = (side == IO_SIDE_DENIED) ? IO_RSP_DENIED : IO_RSP_RETRY;
      string          name = $sformatf("%s: side request %0d, line %h", what, i, side_lines[i]);
      int             place = -1;
      check(reads_of(side_lines[i], rd_mark) == 0,
            $sformatf("%s: %0d memory reads", name, reads_of(side_lines[i], rd_mark)));
      if (!io_txns[side_tags[i]].done) begin
        fail($sformatf("%s (tag %0d) never answered", name, side_tags[i]));
        continue;
      end
      stats.responses++;
      stats.side_answers++;
      check(io_txns[side_tags[i]].rsp.status == expected,
            $sformatf("%s: status %s, expected %s", name, io_txns[side_tags[i]].rsp.status.name(),
                      expected.name()));
      foreach (io_room_order[k]) if (place < 0 && io_room_order[k] == side_tags[i]) place = k;
      if (place == IoRoomDepth - 1) stats.side_last_slot++;
      if (place == IoRoomDepth - 2) stats.side_next_slot++;
      if (place >= IoRoomDepth) stats.side_after_open++;
      if (io_room_fills_at.exists(side_tags[i]) && io_room_fills_at[side_tags[i]] < misses) begin
        stats.side_early++;
      end
    end
    if (side == IO_SIDE_DENIED) begin
      foreach (side_lines[i]) begin
        expect_fault(FAULT_PART_VIOL, -1, side_lines[i], 1'b1, IoRoomViolPart, 200, 1'b1);
      end
    end
    check_no_faults(what);
    stats.contested = (stats.side_early != 0) && (hits + misses + sides > IoRoomDepth);

    foreach (all_tags[i]) begin
      if (io_txns.exists(all_tags[i]) && io_txns[all_tags[i]].done) begin
        io_txns.delete(all_tags[i]);
        outstanding--;
      end
    end
    check(io_fifo.size() == 0, $sformatf("%s: %0d I/O requests never offered", what, io_fifo.size()));

    ok = (n_fail == fails_before);
    if (trace) begin
      string taken = "";
      foreach (all_tags[i]) begin
        taken = {taken, $sformatf(" %0d:%0d", all_tags[i],
                                  io_room_taken.exists(all_tags[i]) ? io_room_taken[all_tags[i]] - last_taken : 0)};
      end
      $display("%s: tag:cycle taken after the last miss%s", what, taken);
    end
    if (!ok || trace) begin
      string places = "";
      foreach (io_room_order[k]) places = {places, $sformatf(" %0d", io_room_order[k])};
      $display("%s: %0d checks failed, last miss taken in cycle %0d, answers by tag in order of exit:%s",
               what, n_fail - fails_before, last_taken, places);
    end
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================

  task automatic test_io_room(io_side_e side);
    string          name = io_room_name(side);
    int             rounds;
    int             run;
    int             failed;
    string          failed_at;
    io_room_stats_t total;
    int             contested;

    quiet = 1'b1;
    if (!$value$plusargs("ROUNDS=%d", rounds)) rounds = IoRoomRounds;
    io_room_setup(side);

    total     = '{default: 0};
    run       = 0;
    failed    = 0;
    contested = 0;
    failed_at = "";
    for (int round = 0; round < rounds && failed < IoRoomGiveUp; round++) begin
      int             hits = $urandom_range(IoRoomHitsMax);
      int             misses = $urandom_range(IoRoomMissMax, IoRoomMissMin);
      int             sides = $urandom_range(IoRoomSideMax, 1);
      int             offset = IoRoomOffsetMin + round % (IoRoomOffsetMax - IoRoomOffsetMin + 1);
      bit             ok;
      io_room_stats_t stats;

      io_room_round(side, round, hits, misses, sides, offset, ok, stats);
      run++;
      total.responses       += stats.responses;
      total.side_answers    += stats.side_answers;
      total.side_early      += stats.side_early;
      total.side_last_slot  += stats.side_last_slot;
      total.side_next_slot  += stats.side_next_slot;
      total.side_after_open += stats.side_after_open;
      if (stats.contested) contested++;
      if (!ok) begin
        failed++;
        failed_at = {failed_at, $sformatf(" %0d", round)};
        io_room_restart(side);
      end
    end

    $display("%s: %0d rounds, %0d failed%s%s", name, run, failed,
             failed == 0 ? "" : {", at rounds", failed_at},
             failed < IoRoomGiveUp ? "" : $sformatf(", the rest skipped after %0d failed rounds", IoRoomGiveUp));
    $display("%s: %0d I/O responses checked, %0d of them side answers (%s)", name, total.responses,
             total.side_answers, io_room_answer(side));
    $display("%s: %0d side requests taken before the last fill of their round came back from memory, %0d rounds with such a request and more answers than the FIFO holds",
             name, total.side_early, contested);
    $display("%s: side answers that entered the %0d-entry FIFO with %0d ahead: %0d, with %0d ahead: %0d, after the port opened: %0d",
             name, IoRoomDepth, IoRoomDepth - 1, total.side_last_slot, IoRoomDepth - 2,
             total.side_next_slot, total.side_after_open);
    check(failed == 0, $sformatf("%0d of %0d rounds failed", failed, run));
    check(contested > 0, "no round offered a side request while fills were still owed to a FIFO too small for the round");
    wait_idle();
  endtask
