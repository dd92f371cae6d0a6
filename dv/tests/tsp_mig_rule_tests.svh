// ============================================================================
// tsp_mig_rule_tests.svh : victim marks, refusals, completion order, I/O waits
// ============================================================================

  class tsp_mig_rule_test extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    // Eight pages of one TT set moved away from their own color, so that the
    // set is full. Page i goes to color base + 0x10 * (i + 1).
    task fill_tt_set(u64_t pages[$], tsp_color_t base);
      for (int i = 0; i < 8; i++) warm_page(pages[i], 2, 1, i);
      for (int i = 0; i < 8; i++) begin
        migrate(pages[i], base + 8'h10 * (i + 1));
        if (stopped) return;
      end
    endtask

    // TT_LOOKUP checked against every state the model allows for the page
    // between the push and the completion; states returns that set
    // (bit 2 * present + moving).
    task tt_lookup_model(u64_t page, string when, output bit [3:0] states, output bit [31:0] result);
      int          tag;
      bit [95:0]   w;
      longint      pushed;
      tsp_ref_move m;
      tsp_color_t  color;
      bit          present;
      states = '0;
      result = '0;
      pushed = tsp_log::cycle;
      push(2, page, 0, tag);
      if (tag < 0) return;
      wait_cmd(tag, w);
      result = w[63:32];
      states = env.model.tt_states_at(page, pushed, tsp_log::cycle);
      m = move_of(page);
      present = result[8];
      color = present ? ((m != null && m.renamed >= 0) ? m.to : color_of(page)) : tsp_color_t'(page);
      tsp_log::check(w[19:16] == CPL_OK && states[2 * present + result[9]] && result[7:0] == color,
                     $sformatf("TT_LOOKUP of page %h %s: status %0d result %h, model states %b, color %h", page, when,
                               w[19:16], result, states, color));
    endtask

    // the open MIGRATE of a tag, not a victim move
    function tsp_ref_move move_of_tag(int tag);
      foreach (env.model.moves[i])
        if (!env.model.moves[i].victim && env.model.moves[i].done < 0 && int'(env.model.moves[i].tag) == tag)
          return env.model.moves[i];
      return null;
    endfunction

    // The model expects exactly this refusal: at the push, or, for a MIGRATE
    // whose outcome the push left open, when its completion settled it.
    function bit model_refusal(tsp_cpl_status_e pushed_want, tsp_ref_move m, tsp_mig_outcome_e outcome,
                               tsp_cpl_status_e status);
      return pushed_want == status || pushed_want == CPL_OK && m != null && m.settled == 5'b1 << outcome;
    endfunction

    // completions of one tag in the log
    function int unsigned count_cpl(int tag, bit victim_only);
      int unsigned n;
      foreach (cpl_log[i])
        if (int'(cpl_log[i][7:0]) == tag &&
            (!victim_only || tsp_cpl_status_e'(cpl_log[i][19:16]) == CPL_VICTIM_MOVED)) n++;
      return n;
    endfunction

    // reads the completion queue for a while, so that a late completion shows
    task drain_completions(int unsigned cycles);
      bit     got;
      longint start;
      start = tsp_log::cycle;
      while (tsp_log::cycle - start < cycles) begin
        poll(got);
        if (!got) env.wait_cycles(8);
      end
    endtask
  endclass

  // ==========================================================================
  // mig_victim_marked: a victim picked while its previous move retires is
  // marked moving from the pick, so no other MIGRATE or lookup can take it
  // ==========================================================================
  class test_mig_victim_marked extends tsp_mig_rule_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t            pages[$];
      u64_t            victim;
      tsp_pa_line_t    probe_line;
      tsp_ref_move     previous;
      tsp_ref_move     owner;
      tsp_ref_move     second;
      tsp_ref_move     busy;
      tsp_cpl_status_e busy_want;
      tsp_cpl_status_e second_want;
      bit [3:0]        states;
      bit [31:0]       result;
      int unsigned     probe_core;
      int unsigned     fence_core;
      int unsigned     retries;
      int              tag_previous;
      int              tag_owner;
      int              tag_busy;
      int              tag_second;
      probe_core = 5;
      fence_core = 15;

      // ten pages of one TT set; 0 to 7 fill it, 2 is the only permitted entry
      for (int i = 0; i < 10; i++) pages.push_back(page_at(8'h46, 4 * (i + 20)));
      victim = pages[2];
      probe_line = pl(victim, 3);
      fill_tt_set(pages, 8'h46);
      if (stopped) return;
      tt_permit(victim, 1'b1);

      // the victim moves on to a third color and stays in RETIRE
      env.cores[fence_core].hold_rename_ack = 1'b1;
      migrate_push(victim, 8'hE6, tag_previous);
      settle();
      if (stopped) return;
      previous = move_of(victim);
      release_probe(victim, 3);
      wait_release(previous);
      env.wait_cycles(100);
      expect_open(victim, "while core 15 held its RenameAck");

      // MIGRATE of a page of the set without an entry picks the victim, whose
      // move waits before HOLD for the previous one
      migrate_push(pages[8], 8'h17, tag_owner);
      owner = move_of(pages[8]);
      tsp_log::check(owner != null && owner.allowed == 5'b1 << MIG_OUT_VICTIM && owner.victim_move != null &&
                     owner.victim_move.page == victim,
                     $sformatf("model: MIGRATE of page %h does not need exactly the victim move of page %h", pages[8],
                               victim));
      env.wait_cycles(200);
      expect_open(victim, "while core 15 held its RenameAck");

      // TT_LOOKUP reports the victim moving
      tt_lookup_model(victim, "picked as a victim", states, result);
      tsp_log::check(states == 4'b1000 && result[9:8] == 2'b11,
                     $sformatf("TT_LOOKUP of the picked victim: result %h, model states %b, expected present and moving",
                               result, states));

      // MIGRATE of the victim is refused
      migrate_push(victim, 8'h26, tag_busy);
      if (tag_busy >= 0) begin
        busy_want = want[tag_busy];
        busy = move_of_tag(tag_busy);
        wait_tag(tag_busy);
        tsp_log::check(status_of.exists(tag_busy) && status_of[tag_busy] == CPL_BUSY_PAGE,
                       $sformatf("MIGRATE of the picked victim completed %s, expected BUSY_PAGE",
                                 status_of.exists(tag_busy) ? status_of[tag_busy].name() : "nothing"));
        tsp_log::check(model_refusal(busy_want, busy, MIG_OUT_BUSY, CPL_BUSY_PAGE),
                       $sformatf("model: MIGRATE of the picked victim expected %s, settled outcomes %b", busy_want.name(),
                                 busy == null ? 5'b0 : busy.settled));
      end

      // a core's TtLookup of the victim is answered with Retry
      retries = env.cores[probe_core].retries;
      env.cores[probe_core].drop_tlb(probe_line);
      env.core_op(probe_core, CORE_LOAD, probe_line);
      env.wait_cycles(300);
      states = env.model.tt_states_at(victim, tsp_log::cycle - 300, tsp_log::cycle);
      tsp_log::check(states == 4'b1000, $sformatf("model states %b for the picked victim, expected present and moving",
                                                  states));
      tsp_log::check(!env.cores[probe_core].tlb.exists(victim) && env.cores[probe_core].retries > retries,
                     $sformatf("core %0d: TtLookup of the picked victim answered with a color (%0d Retry)", probe_core,
                               env.cores[probe_core].retries - retries));

      // a second MIGRATE that needs an entry of the full set finds no victim
      migrate_push(pages[9], 8'h18, tag_second);
      if (tag_second >= 0) begin
        second_want = want[tag_second];
        second = move_of_tag(tag_second);
        wait_tag(tag_second);
        tsp_log::check(status_of.exists(tag_second) && status_of[tag_second] == CPL_NO_VICTIM,
                       $sformatf("second MIGRATE of the full set completed %s, expected NO_VICTIM",
                                 status_of.exists(tag_second) ? status_of[tag_second].name() : "nothing"));
        tsp_log::check(model_refusal(second_want, second, MIG_OUT_NO_VICTIM, CPL_NO_VICTIM),
                       $sformatf("model: second MIGRATE of the full set expected %s, settled outcomes %b",
                                 second_want.name(), second == null ? 5'b0 : second.settled));
      end
      tsp_log::check(count_cpl(tag_owner, 1'b0) == 0, "the victim's owner completed while the victim's previous move retired");

      // the previous move completes, then the victim move and its owner
      env.cores[fence_core].hold_rename_ack = 1'b0;
      wait_moves();
      if (stopped) return;
      tsp_log::check(count_cpl(tag_owner, 1'b1) == 1 && victim_moves == 1,
                     $sformatf("%0d VICTIM_MOVED completions for the owner, expected 1", count_cpl(tag_owner, 1'b1)));
      tt_lookup_model(victim, "after its victim move", states, result);
      tsp_log::check(result[9:8] == 2'b00, $sformatf("TT_LOOKUP of the victim after its victim move: result %h", result));
      tt_lookup_model(pages[8], "after its move", states, result);
      tsp_log::check(result[9:8] == 2'b01, $sformatf("TT_LOOKUP of the owner's page after its move: result %h", result));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_bad_arg_full: MIGRATE of a page without an entry to its own color,
  // with its TT set full and one permitted entry
  // ==========================================================================
  class test_mig_bad_arg_full extends tsp_mig_rule_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t        pages[$];
      u64_t        victim;
      u64_t        page;
      tsp_color_t  victim_color;
      bit [3:0]    states;
      bit [31:0]   result;
      int unsigned logged;
      int          tag;
      for (int i = 0; i < 9; i++) pages.push_back(page_at(8'h5A, 4 * (i + 30)));
      victim = pages[4];
      page = pages[8];
      fill_tt_set(pages, 8'h5A);
      if (stopped) return;
      tt_permit(victim, 1'b1);
      victim_color = color_of(victim);
      logged = cpl_log.size();

      migrate_push(page, color_of(page), tag);
      if (tag < 0) return;
      tsp_log::check(want[tag] == CPL_BAD_ARG,
                     $sformatf("model expects %s for a MIGRATE to the page's own color, not BAD_ARG", want[tag].name()));
      wait_tag(tag);
      drain_completions(3000);
      tsp_log::check(count_cpl(tag, 1'b0) == 1 && count_cpl(tag, 1'b1) == 0 &&
                     status_of.exists(tag) && status_of[tag] == CPL_BAD_ARG,
                     $sformatf("MIGRATE to the page's own color: %0d completions, %0d VICTIM_MOVED, last %s; expected one BAD_ARG",
                               count_cpl(tag, 1'b0), count_cpl(tag, 1'b1),
                               status_of.exists(tag) ? status_of[tag].name() : "none"));
      tsp_log::check(cpl_log.size() - logged == 1,
                     $sformatf("%0d completions after the MIGRATE to the page's own color, expected 1", cpl_log.size() - logged));

      // the table is as it was
      tt_lookup_model(page, "after BAD_ARG", states, result);
      tsp_log::check(result[9:8] == 2'b00 && result[7:0] == color_of(page),
                     $sformatf("TT_LOOKUP of page %h after BAD_ARG: result %h, expected no entry", page, result));
      tt_lookup_model(victim, "after the BAD_ARG of another page", states, result);
      tsp_log::check(result[9:8] == 2'b01 && result[7:0] == victim_color,
                     $sformatf("TT_LOOKUP of the permitted page %h after BAD_ARG: result %h, expected its color %h", victim,
                               result, victim_color));
    endtask
  endclass

  // ==========================================================================
  // mig_cpl_order: a MIGRATE with two victim moves between TT_LOOKUP commands;
  // completion counts, tags and order
  // ==========================================================================
  class test_mig_cpl_order extends tsp_mig_rule_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    task lookup_push(u64_t page, ref int tags[$]);
      int tag;
      push(2, page, 0, tag);
      if (tag >= 0) tags.push_back(tag);
    endtask

    virtual task mig_body();
      u64_t        pages[$];
      int          lookups[$];
      int          tag_owner;
      int          tag_taker;
      int          first;
      int          last_own;
      int unsigned fence_core;
      int unsigned own;
      tsp_ref_move owner;
      tsp_ref_move victim;
      longint      start;
      bit [31:0]   result;
      fence_core = 15;
      for (int i = 0; i < 10; i++) pages.push_back(page_at(8'h6B, 4 * (i + 40)));
      fill_tt_set(pages, 8'h6B);
      if (stopped) return;
      tt_permit(pages[1], 1'b1);
      tt_permit(pages[5], 1'b1);
      first = cpl_log.size();

      // TT_LOOKUP, MIGRATE that needs a victim, TT_LOOKUP
      env.cores[fence_core].hold_rename_ack = 1'b1;
      lookup_push(pages[0], lookups);
      migrate_push(pages[8], 8'h1B, tag_owner);
      lookup_push(pages[0], lookups);
      owner = move_of(pages[8]);

      // The first victim move stays in RETIRE, and another MIGRATE takes the
      // entry it freed, so the owner needs a second victim move.
      start = tsp_log::cycle;
      while (owner != null && (owner.victim_move == null || owner.victim_move.renamed < 0) &&
             tsp_log::cycle - start < 20000)
        env.wait_cycles(4);
      if (owner == null || owner.victim_move == null || owner.victim_move.renamed < 0) begin
        tsp_log::fail($sformatf("no victim move seen for the MIGRATE of page %h", pages[8]));
        env.cores[fence_core].hold_rename_ack = 1'b0;
        return;
      end
      victim = owner.victim_move;
      release_probe(victim.page, 3);
      wait_release(victim);
      lookup_push(pages[0], lookups);
      migrate_push(pages[9], 8'h1C, tag_taker);
      lookup_push(pages[0], lookups);
      env.wait_cycles(600);
      env.cores[fence_core].hold_rename_ack = 1'b0;

      // a TT_LOOKUP between the owner's two VICTIM_MOVED completions
      start = tsp_log::cycle;
      while (count_cpl(tag_owner, 1'b1) == 0 && want.exists(tag_owner) && tsp_log::cycle - start < 20000) begin
        bit got;
        poll(got);
        if (!got) env.wait_cycles(4);
      end
      lookup_push(pages[0], lookups);
      wait_moves();
      if (stopped) return;
      drain_completions(500);
      lookup_push(pages[0], lookups);
      drain_completions(200);

      // counts and tags
      foreach (lookups[i])
        tsp_log::check(count_cpl(lookups[i], 1'b0) == 1,
                       $sformatf("TT_LOOKUP tag %h: %0d completions, expected 1", lookups[i], count_cpl(lookups[i], 1'b0)));
      tsp_log::check(count_cpl(tag_owner, 1'b1) == 2 && count_cpl(tag_owner, 1'b0) == 3 && env.model.second_victims >= 1,
                     $sformatf("MIGRATE tag %h: %0d completions, %0d VICTIM_MOVED (model: %0d second victim moves), expected two VICTIM_MOVED and its own",
                               tag_owner, count_cpl(tag_owner, 1'b0), count_cpl(tag_owner, 1'b1),
                               env.model.second_victims));
      tsp_log::check(count_cpl(tag_taker, 1'b0) == 1 && status_of.exists(tag_taker) && status_of[tag_taker] == CPL_OK,
                     $sformatf("MIGRATE tag %h that took the freed entry: %0d completions", tag_taker,
                               count_cpl(tag_taker, 1'b0)));

      // order: TT_LOOKUPs in command order, a MIGRATE's own completion after its VICTIM_MOVED
      for (int k = 1; k < lookups.size(); k++) begin
        int a;
        int b;
        a = -1;
        b = -1;
        for (int i = first; i < cpl_log.size(); i++) begin
          if (int'(cpl_log[i][7:0]) == lookups[k - 1] && cpl_log[i][11:8] == 4'd2) a = i;
          if (int'(cpl_log[i][7:0]) == lookups[k] && cpl_log[i][11:8] == 4'd2) b = i;
        end
        tsp_log::check(a >= 0 && b > a, $sformatf("TT_LOOKUP tags %h and %h completed at %0d and %0d, out of order",
                                                  lookups[k - 1], lookups[k], a, b));
      end
      last_own = -1;
      own = 0;
      for (int i = first; i < cpl_log.size(); i++) begin
        if (int'(cpl_log[i][7:0]) != tag_owner || cpl_log[i][11:8] != 4'd1) continue;
        if (tsp_cpl_status_e'(cpl_log[i][19:16]) == CPL_VICTIM_MOVED)
          tsp_log::check(last_own < 0, $sformatf("VICTIM_MOVED of tag %h after its MIGRATE's own completion", tag_owner));
        else begin
          last_own = i;
          own++;
        end
      end
      tsp_log::check(own == 1, $sformatf("MIGRATE tag %h: %0d completions of its own", tag_owner, own));
      foreach (lookups[i]) begin
        bit [95:0] w;
        foreach (cpl_log[j]) if (int'(cpl_log[j][7:0]) == lookups[i] && cpl_log[j][11:8] == 4'd2) w = cpl_log[j];
        result = w[63:32];
        tsp_log::check(w[19:16] == CPL_OK && result[9:8] == 2'b01 && result[7:0] == color_of(pages[0]),
                       $sformatf("TT_LOOKUP tag %h of page %h: result %h, expected entry present, color %h", lookups[i],
                                 pages[0], result, color_of(pages[0])));
      end
      for (int i = first; i < cpl_log.size(); i++) begin
        tsp_cpl_status_e status;
        status = tsp_cpl_status_e'(cpl_log[i][19:16]);
        tsp_log::info($sformatf("completion %0d: tag %h opcode %0d status %s", i - first, cpl_log[i][7:0], cpl_log[i][11:8],
                                status.name()));
      end
    endtask
  endclass

  // ==========================================================================
  // mig_io_moving: an I/O read and write to a page that moves back and forth,
  // each MIGRATE queued while the other three contexts are busy
  // ==========================================================================
  class test_mig_io_moving extends tsp_mig_rule_test;
    localparam int unsigned MOVES = 20;
    // A burst must complete before the RELEASE of the second move of the page
    // after its issue has ended. The end of a move's COMMIT (the last rename
    // answer at S) stands for the end of its RELEASE, which follows it within
    // a few cycles when no request is held.
    localparam int unsigned MOVE_BOUND = 2;
    // The specification bounds the wait of no burst, so a longer one is reported and not checked.
    int unsigned beats = 4;
    bit          bounded = 1'b1;

    function new(tsp_env env);
      super.new(env);
    endfunction

    task push_move(u64_t page, tsp_color_t dest, ref int tags[$]);
      int tag;
      migrate_push(page, dest, tag);
      if (tag >= 0) tags.push_back(tag);
    endtask

    virtual task mig_body();
      u64_t         page;
      u64_t         others[3];
      tsp_color_t   colors[2];
      tsp_dma_burst read;
      tsp_dma_burst write;
      tsp_dma_burst bursts[$];
      tsp_ref_move  m;
      int           tags[$];
      longint       done_at[$];
      longint       ended[$];
      int unsigned  pushed;
      int unsigned  held_core;
      int unsigned  answer_core;
      int           tag;
      held_core = 15;
      answer_core = 14;
      page = page_at(2 * COLORS_PER_SLICE + 3, 71);
      colors[0] = 5 * COLORS_PER_SLICE + 9;
      colors[1] = color_of(page);
      warm_page(page, 16, 4, 0);
      for (int i = 0; i < 3; i++) begin
        others[i] = page_at((9 + i) * COLORS_PER_SLICE + 2, 72 + i);
        warm_page(others[i], 2, 0, 4 + i);
      end

      // three contexts held in RETIRE: core 15's RenameAcks to their S slices wait on the mesh
      for (int i = 0; i < 3; i++) env.mesh.req_hold[9 + i][held_core] = 1'b1;
      for (int i = 0; i < 3; i++) begin
        migrate_push(others[i], (12 + i) * COLORS_PER_SLICE + 6, tag);
        settle();
        if (stopped) return;
      end
      foreach (others[i]) begin
        wait_until_renamed(others[i]);
        wait_not_moving(others[i]);
      end

      // The fourth context moves the page. Each next MIGRATE is pushed once
      // the current move has shown its SnpRename and waits for its context.
      env.cores[answer_core].hold_rename_answer = 1'b1;
      push_move(page, colors[0], tags);
      settle();
      if (stopped) return;
      env.wait_cycles(40);
      read = dma_burst(1'b0, 8'h31, pl(page, 0), beats, 1'b0);
      write = dma_burst(1'b1, 8'h21, pl(page, 8), beats, 1'b1);
      env.dma.push(read);
      env.dma.push(write);
      bursts.push_back(read);
      bursts.push_back(write);
      pushed = 1;
      while (done_at.size() < MOVES && !stopped && tags.size() > 0) begin
        m = move_of(page);
        wait_until_renamed(page);
        if (pushed < MOVES) begin
          push_move(page, colors[pushed % 2], tags);
          pushed++;
        end
        env.cores[answer_core].hold_rename_answer = 1'b0;
        while (m != null && m.answered < 0 && m.done < 0) env.wait_cycles(1);
        env.cores[answer_core].hold_rename_answer = 1'b1;
        wait_tag(tags.pop_front());
        done_at.push_back(tsp_log::cycle);
        if (m != null) ended.push_back(m.answered);
      end
      env.cores[answer_core].hold_rename_answer = 1'b0;
      tsp_log::info($sformatf("%0d moves of page %h completed, %0d refused, last at %0d", done_at.size(), page, refusals,
                              done_at.size() > 0 ? done_at[$] : -1));

      if (done_at.size() >= 4 && ended.size() >= 4)
        tsp_log::info($sformatf("first four moves of the page: COMMIT ended at %0d, %0d, %0d and %0d, completions read at %0d, %0d, %0d and %0d",
                                ended[0], ended[1], ended[2], ended[3], done_at[0], done_at[1], done_at[2], done_at[3]));

      // every burst done within the bound
      foreach (bursts[i]) begin
        int unsigned moves;
        moves = 0;
        foreach (ended[k]) if (ended[k] > bursts[i].issued && (!bursts[i].done || ended[k] < bursts[i].done_cycle)) moves++;
        tsp_log::info($sformatf("I/O %s burst of %0d beats issued at %0d: done %b at %0d, %0d moves of the page ended COMMIT meanwhile",
                                bursts[i].write ? "write" : "read", beats, bursts[i].issued, bursts[i].done,
                                bursts[i].done_cycle, moves));
        if (!bounded) continue;
        tsp_log::check(bursts[i].done && moves <= MOVE_BOUND,
                       $sformatf("I/O %s burst to page %h waited through %0d moves of the page (bound %0d)",
                                 bursts[i].write ? "write" : "read", page, moves, MOVE_BOUND));
      end

      for (int i = 0; i < 3; i++) env.mesh.req_hold[9 + i][held_core] = 1'b0;
      wait_moves();
      env.wait_dma(40000);
      check_bursts_okay(bursts, "to a page that moved back and forth");
    endtask
  endclass

  // ==========================================================================
  // mig_victim_edge: a MIGRATE that needs a victim, pushed a few cycles before,
  // at and after the completion of the victim's previous move
  // ==========================================================================
  class test_mig_victim_edge extends tsp_mig_rule_test;
    localparam tsp_color_t  HOME       = 8'h73;
    localparam tsp_color_t  OWNER_DEST = 8'h27;
    localparam int unsigned FENCE_CORE = 15;
    localparam int unsigned PROBE_CORE = 3;
    // push cycles aimed at, relative to the completion found by one calibration run
    localparam int          FIRST_AIM  = -12;
    localparam int          LAST_AIM   = 8;

    longint irq_at;
    int     before_edge;
    int     after_edge;

    function new(tsp_env env);
      super.new(env);
    endfunction

    // first cycle from now on with irq_o high
    task watch_irq(longint limit);
      longint start;
      start = tsp_log::cycle;
      irq_at = -1;
      while (irq_at < 0 && tsp_log::cycle - start < limit) begin
        @(posedge env.vif.clk);
        if (env.vif.irq === 1'b1) irq_at = tsp_log::cycle;
      end
    endtask

    // index of the first completion from index first with this tag, opcode 1 and status
    function int cpl_index(int first, int tag, tsp_cpl_status_e status);
      for (int i = first; i < cpl_log.size(); i++)
        if (int'(cpl_log[i][7:0]) == tag && cpl_log[i][11:8] == 4'd1 && tsp_cpl_status_e'(cpl_log[i][19:16]) == status)
          return i;
      return -1;
    endfunction

    // a move of the page that stays in RETIRE behind core 15's RenameAck
    task move_held(u64_t page, tsp_color_t dest, output int tag);
      tsp_ref_move previous;
      env.cores[FENCE_CORE].hold_rename_ack = 1'b1;
      migrate_push(page, dest, tag);
      settle();
      if (stopped || tag < 0) return;
      previous = move_of(page);
      release_probe(page, PROBE_CORE);
      wait_release(previous);
      env.wait_cycles(60);
      expect_open(page, "while core 15 held its RenameAck");
    endtask

    // Core 15's RenameAck is let go, and a MIGRATE is pushed delay cycles
    // later, with its arguments written ahead. irq_at is the first cycle of
    // irq_o after that.
    task push_after_ack(u64_t page, tsp_color_t dest, int delay, string name, output int tag, output longint released,
                        output longint pushed);
      bit refused;
      env.apb.wr(16'h0010, 32'h10);
      env.apb.wr(16'h0060, page[31:0]);
      env.apb.wr(16'h0064, {24'd0, dest});
      env.apb.wr(16'h0068, {28'd0, page[35:32]});
      tag = take_tag();
      released = tsp_log::cycle;
      env.cores[FENCE_CORE].hold_rename_ack = 1'b0;
      fork
        watch_irq(5000);
        begin
          env.wait_cycles(delay);
          env.apb.write(16'h006C, {16'd0, 8'(tag), 4'd0, 4'd1}, refused);
          pushed = tsp_log::cycle;
          if (refused) begin
            tsp_log::fail($sformatf("%s: MIGRATE of page %h refused", name, page));
            tag = -1;
          end else begin
            want[tag] = env.model.migrate_pushed(tag, page, dest, pushed);
            want_page[tag] = page;
            pushed_at[tag] = pushed;
          end
        end
      join
      tsp_log::check(irq_at >= 0, $sformatf("%s: no completion entered the queue within 5000 cycles of the RenameAck", name));
    endtask

    // One edge run. The victim moves on to another color and stays in RETIRE.
    // The MIGRATE of the owner is pushed delay cycles after the RenameAck is
    // let go. Returns the push cycle less the first cycle of irq_o, which the
    // victim's completion raises.
    task edge_run(u64_t victim, u64_t owner, tsp_color_t victim_dest, int delay, string name, output longint offset);
      tsp_ref_move     owner_move;
      tsp_ref_move     busy;
      tsp_cpl_status_e busy_want;
      bit [4:0]        decided;
      u64_t            picked;
      bit [3:0]        states;
      bit [31:0]       result;
      longint          released;
      longint          pushed;
      int              first;
      int              tag_previous;
      int              tag_owner;
      int              tag_busy;
      int              previous_at;
      int              victim_at;
      int              owner_at;
      offset = 0;
      tt_permit(victim, 1'b1);
      move_held(victim, victim_dest, tag_previous);
      if (stopped || tag_previous < 0) return;
      first = cpl_log.size();
      push_after_ack(owner, OWNER_DEST, delay, name, tag_owner, released, pushed);
      if (tag_owner < 0) return;
      owner_move = move_of_tag(tag_owner);
      decided = owner_move == null ? 5'b0 : owner_move.allowed;
      picked = (owner_move == null || owner_move.victim_move == null) ? '1 : owner_move.victim_move.page;
      offset = pushed - irq_at;

      // the victim is marked moving from the pick, also once its previous move has completed
      migrate_push(victim, 8'h36, tag_busy);
      if (tag_busy >= 0) begin
        busy_want = want[tag_busy];
        busy = move_of_tag(tag_busy);
        wait_tag(tag_busy);
        tsp_log::check(status_of.exists(tag_busy) && status_of[tag_busy] == CPL_BUSY_PAGE,
                       $sformatf("%s: MIGRATE of the picked victim completed %s, expected BUSY_PAGE", name,
                                 status_of.exists(tag_busy) ? status_of[tag_busy].name() : "nothing"));
        tsp_log::check(model_refusal(busy_want, busy, MIG_OUT_BUSY, CPL_BUSY_PAGE),
                       $sformatf("%s: model expects %s for the MIGRATE of the picked victim, settled outcomes %b", name,
                                 busy_want.name(), busy == null ? 5'b0 : busy.settled));
      end
      wait_moves();
      if (stopped) return;

      // The model decides the owner's outcome. A victim that qualifies is
      // moved home after its previous move has completed, and the owner after it.
      previous_at = cpl_index(first, tag_previous, CPL_OK);
      victim_at = cpl_index(first, tag_owner, CPL_VICTIM_MOVED);
      owner_at = cpl_index(first, tag_owner, CPL_OK);
      if (decided == 5'b1 << MIG_OUT_VICTIM) begin
        tsp_log::check(picked == victim, $sformatf("%s: model picks page %h as the victim, expected %h", name, picked,
                                                   victim));
        tsp_log::check(previous_at >= first && victim_at > previous_at && owner_at > victim_at,
                       $sformatf("%s: completions at %0d (previous move), %0d (VICTIM_MOVED) and %0d (owner), expected in that order",
                                 name, previous_at, victim_at, owner_at));
        tsp_log::check(count_cpl(tag_owner, 1'b1) == 1,
                       $sformatf("%s: %0d VICTIM_MOVED completions for the owner, expected 1", name,
                                 count_cpl(tag_owner, 1'b1)));
        tt_lookup_model(victim, "after its victim move", states, result);
        tsp_log::check(result[9:8] == 2'b00 && result[7:0] == HOME,
                       $sformatf("%s: TT_LOOKUP of the victim after its victim move: result %h", name, result));
      end else
        tsp_log::fail($sformatf("%s: model leaves the owner's outcomes %b, expected exactly a victim move", name,
                                decided));
      tsp_log::info($sformatf("%s: RenameAck let go at %0d, owner pushed at %0d, irq_o at %0d, push %0d cycles from it; completions: previous %0d, VICTIM_MOVED %0d, owner %0d",
                              name, released, pushed, irq_at, offset, previous_at - first, victim_at - first,
                              owner_at - first));
      if (offset < 0) before_edge++;
      else after_edge++;
    endtask

    virtual task mig_body();
      u64_t       pages[$];
      u64_t       victim;
      u64_t       owner;
      u64_t       swap;
      longint     offset;
      int         lead;
      tsp_color_t dest;

      // ten pages of one TT set; 0 to 7 fill it, and the victim and the owner
      // trade places in every run
      for (int i = 0; i < 10; i++) pages.push_back(page_at(HOME, 4 * (i + 50)));
      foreach (pages[i])
        if (env.model.tt_set_of(pages[i]) != env.model.tt_set_of(pages[0])) begin
          tsp_log::fail($sformatf("page %h is not in the TT set of page %h", pages[i], pages[0]));
          return;
        end
      fill_tt_set(pages, HOME);
      if (stopped) return;
      env.apb.wr(16'h0014, 32'h10);
      victim = pages[2];
      owner = pages[8];

      // calibration: the owner pushed long after the completion
      dest = 8'hC5;
      edge_run(victim, owner, dest, 150, "calibration", offset);
      if (stopped) return;
      lead = 150 - int'(offset);
      tsp_log::info($sformatf("calibration: push started %0d cycles after the RenameAck is let go, to land as irq_o rises",
                              lead));

      for (int aim = FIRST_AIM; aim <= LAST_AIM; aim++) begin
        swap = victim;
        victim = owner;
        owner = swap;
        dest = (color_of(victim) == 8'hC5) ? 8'hD5 : 8'hC5;
        edge_run(victim, owner, dest, lead + aim < 0 ? 0 : lead + aim, $sformatf("aim %0d", aim), offset);
        if (stopped) return;
      end
      env.apb.wr(16'h0014, 32'h0);
      tsp_log::info($sformatf("%0d pushes before the completion raised irq_o, %0d at or after it", before_edge, after_edge));
      tsp_log::check(before_edge > 0 && after_edge > 0, "the pushes did not fall on both sides of the completion");
    endtask
  endclass

  // ==========================================================================
  // mig_busy_edge: a MIGRATE of a page pushed a few cycles before, at and
  // after the completion of the page's previous move
  // ==========================================================================
  class test_mig_busy_edge extends test_mig_victim_edge;
    localparam tsp_color_t NEXT_COLOR = 8'h36;

    int refused_busy;
    int moved;

    function new(tsp_env env);
      super.new(env);
    endfunction

    // One run: the page moves on and stays in RETIRE, and the next MIGRATE of
    // the page is pushed delay cycles after the RenameAck is let go.
    task busy_run(u64_t page, int delay, string name, output longint offset);
      tsp_color_t dest;
      longint     released;
      longint     pushed;
      int         first;
      int         tag_previous;
      int         tag_next;
      int         previous_at;
      int         busy_at;
      int         next_at;
      offset = 0;
      dest = (color_of(page) == 8'hC5) ? 8'hD5 : 8'hC5;
      move_held(page, dest, tag_previous);
      if (stopped || tag_previous < 0) return;
      first = cpl_log.size();
      push_after_ack(page, NEXT_COLOR, delay, name, tag_next, released, pushed);
      if (tag_next < 0) return;
      wait_moves();
      if (stopped) return;

      // BUSY_PAGE is wrong for a MIGRATE pushed once the previous completion is in the queue
      previous_at = cpl_index(first, tag_previous, CPL_OK);
      busy_at = cpl_index(first, tag_next, CPL_BUSY_PAGE);
      next_at = cpl_index(first, tag_next, CPL_OK);
      offset = pushed - irq_at;
      tsp_log::check(previous_at >= first && (busy_at >= 0) != (next_at >= 0),
                     $sformatf("%s: completions at %0d (previous move), %0d (BUSY_PAGE) and %0d (OK)", name, previous_at,
                               busy_at, next_at));
      if (busy_at >= 0) begin
        refused_busy++;
        tsp_log::check(busy_at < previous_at || offset <= 0,
                       $sformatf("%s: MIGRATE pushed %0d cycles after the previous completion raised irq_o got BUSY_PAGE",
                                 name, offset));
      end else if (next_at >= 0) begin
        moved++;
        tsp_log::check(next_at > previous_at, $sformatf("%s: the next move completed at %0d, ahead of the previous at %0d",
                                                      name, next_at, previous_at));
      end
      tsp_log::info($sformatf("%s: RenameAck let go at %0d, MIGRATE pushed at %0d, irq_o at %0d (raised by the %s), push %0d cycles from it: %s",
                              name, released, pushed, irq_at,
                              busy_at >= 0 && busy_at < previous_at ? "BUSY_PAGE" : "previous completion", offset,
                              busy_at >= 0 ? "BUSY_PAGE" : "moved"));
      if (offset < 0) before_edge++;
      else after_edge++;
    endtask

    virtual task mig_body();
      u64_t   page;
      longint offset;
      int     lead;
      page = page_at(HOME, 4 * 61);
      warm_page(page, 2, 1, 0);
      env.apb.wr(16'h0014, 32'h10);

      // calibration: the MIGRATE pushed long after the completion
      busy_run(page, 150, "calibration", offset);
      if (stopped) return;
      lead = 150 - int'(offset);
      for (int aim = FIRST_AIM; aim <= LAST_AIM; aim++) begin
        busy_run(page, lead + aim < 0 ? 0 : lead + aim, $sformatf("aim %0d", aim), offset);
        if (stopped) return;
      end
      env.apb.wr(16'h0014, 32'h0);
      tsp_log::info($sformatf("%0d pushes before the completion raised irq_o, %0d at or after it; %0d BUSY_PAGE, %0d moved",
                              before_edge, after_edge, refused_busy, moved));
      tsp_log::check(before_edge > 0 && after_edge > 0, "the pushes did not fall on both sides of the completion");
    endtask
  endclass

  function automatic tsp_test create_rule_test(string name, tsp_env env);
    case (name)
      "mig_victim_marked": begin test_mig_victim_marked t = new(env); return t; end
      "mig_bad_arg_full":  begin test_mig_bad_arg_full t = new(env);  return t; end
      "mig_cpl_order":     begin test_mig_cpl_order t = new(env);     return t; end
      "mig_io_moving":     begin test_mig_io_moving t = new(env);     return t; end
      "mig_victim_edge":   begin test_mig_victim_edge t = new(env);   return t; end
      "mig_busy_edge":     begin test_mig_busy_edge t = new(env);     return t; end
      "mig_io_moving_8":   begin
        test_mig_io_moving t = new(env);
        t.beats = 8;
        t.bounded = 1'b0;
        return t;
      end
      default:             return null;
    endcase
  endfunction
