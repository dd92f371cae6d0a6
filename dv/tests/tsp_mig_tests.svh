// ============================================================================
// tsp_mig_tests.svh : page migration tests
// ============================================================================

  import tsp_ctrl_pkg::*;

  // ==========================================================================
  // Base: commands, completions, holds and checkpoints
  // ==========================================================================
  class tsp_mig_test extends tsp_test;
    int unsigned     next_tag = 8'h40;
    bit              stopped;
    tsp_cpl_status_e want[int];
    u64_t            want_page[int];
    longint          pushed_at[int];
    bit [95:0]       cmd_cpl[int];
    longint          last_move_cycles;
    int unsigned     victim_moves;
    int unsigned     moves_ok;
    int unsigned     refusals;
    // every completion read, in order, and the last status of each tag
    bit [95:0]       cpl_log[$];
    tsp_cpl_status_e status_of[int];

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
    endtask

    // The body always ends with every hold released and every move complete,
    // so that the common end checks can drain the traffic.
    virtual task body();
      mig_body();
      release_all();
      if (want.num() > 0) wait_moves();
      if (want.num() == 0) begin
        env.wait_quiet();
        mig_checks();
      end
      tsp_log::info($sformatf("%0d moves completed (%0d victim moves), %0d SnpRename, %0d rename answers, %0d RenameAck, %0d Retry in moves, %0d TtLookup Retry",
                              moves_ok, victim_moves, env.sb.renames, env.sb.rename_answers, env.sb.rename_acks,
                              env.sb.move_retries, env.sb.tt_retries));
      tsp_log::info($sformatf("Retry after COMMIT: %0d from S's retiring entry, %0d from D", env.sb.retire_retries,
                              env.sb.release_retries));
      tsp_log::info($sformatf("%0d requests forwarded from S to D, %0d held requests answered by D (%0d accepted before the push), %0d I/O bursts met a move (longest %0d cycles)",
                              env.sb.forwarded, env.sb.held_answers, env.sb.released_inexact, env.dma.move_bursts,
                              env.dma.move_latency_max));
      tsp_log::info($sformatf("moves: %0d swap, %0d victim, %0d within one slice", env.sb.swap_moves, env.sb.victim_moves,
                              env.sb.one_slice_moves));
      for (int p = 0; p < 3; p++)
        tsp_log::info($sformatf("requests accepted %s: %0d answered by S, %0d by D, %0d Retry, %0d TtResp",
                                p == 0 ? "from the push to COMMIT" : p == 1 ? "in COMMIT" : "after the last rename answer",
                                env.sb.phase_outcomes[p][0], env.sb.phase_outcomes[p][1], env.sb.phase_outcomes[p][2],
                                env.sb.phase_outcomes[p][3]));
    endtask

    // ------------------------------------------------------------------------
    // Pages
    // ------------------------------------------------------------------------
    function u64_t page_at(int unsigned color, int unsigned tag);
      return pa_page(make_pa(tag, color, 0));
    endfunction

    function tsp_pa_line_t pl(u64_t page, int unsigned line);
      return env.model.page_line(page, line);
    endfunction

    function tsp_color_t color_of(u64_t page);
      return env.model.page_color(page);
    endfunction

    function tsp_ref_move move_of(u64_t page);
      return env.model.open_move(page);
    endfunction

    function bit renamed(u64_t page);
      tsp_ref_move m;
      m = move_of(page);
      return m != null && m.renamed >= 0;
    endfunction

    // ------------------------------------------------------------------------
    // Commands and completions
    // ------------------------------------------------------------------------
    function int unsigned take_tag();
      int unsigned t;
      do begin
        t = next_tag;
        next_tag = (next_tag == 255) ? 8'h40 : next_tag + 1;
      end while (want.exists(t) || cmd_cpl.exists(t));
      return t;
    endfunction

    task push(int unsigned opcode, u64_t page, bit [31:0] arg1, output int tag);
      bit refused;
      tag = take_tag();
      env.apb.wr(16'h0060, page[31:0]);
      env.apb.wr(16'h0064, arg1);
      env.apb.wr(16'h0068, {28'd0, page[35:32]});
      env.apb.write(16'h006C, {16'd0, 8'(tag), 4'd0, 4'(opcode)}, refused);
      if (refused) begin
        tsp_log::fail($sformatf("command %0d for page %h refused", opcode, page));
        tag = -1;
      end
    endtask

    task migrate_push(u64_t page, tsp_color_t dest, output int tag);
      push(1, page, {24'd0, dest}, tag);
      if (tag < 0) return;
      want[tag] = env.model.migrate_pushed(tag, page, dest, tsp_log::cycle);
      want_page[tag] = page;
      pushed_at[tag] = tsp_log::cycle;
    endtask

    local function void forget(int tag);
      want.delete(tag);
      want_page.delete(tag);
      pushed_at.delete(tag);
    endfunction

    function void completion(bit [31:0] w0, bit [31:0] w1, bit [31:0] w2);
      int              tag;
      tsp_cpl_status_e status;
      tsp_ref_move     m;
      string           why;
      tag = int'(w0[7:0]);
      status = tsp_cpl_status_e'(w0[19:16]);
      cpl_log.push_back({w2, w1, w0});
      status_of[tag] = status;
      if (w0[11:8] != 4'd1) begin
        if (tsp_log::trace_moves) tsp_log::trace($sformatf("command completion %h %h %h", w0, w1, w2));
        cmd_cpl[tag] = {w2, w1, w0};
        return;
      end
      if (!want.exists(tag)) begin
        tsp_log::fail($sformatf("MIGRATE completion tag %h status %s with no MIGRATE open", tag, status.name()));
        return;
      end
      if (status == CPL_UNSUPPORTED) begin
        tsp_log::fail($sformatf("MIGRATE of page %h completed UNSUPPORTED", want_page[tag]));
        env.model.migrate_abandon(tag, tsp_log::cycle);
        forget(tag);
        stopped = 1'b1;
        return;
      end
      if (want[tag] != CPL_OK) begin
        tsp_log::check(status == want[tag], $sformatf("MIGRATE of page %h completed %s, expected %s", want_page[tag],
                                                      status.name(), want[tag].name()));
        forget(tag);
        return;
      end
      why = env.model.migrate_done(tag, status, w1, w2, tsp_log::cycle, m);
      if (why != "") begin
        tsp_log::fail(why);
        env.model.migrate_abandon(tag, tsp_log::cycle);
        forget(tag);
        return;
      end
      tsp_log::passed++;

      // refused, as the model allowed for the TT set at the engine's accept
      if (m == null) begin
        refusals++;
        forget(tag);
        return;
      end
      env.sb.move_done(m);
      if (status == CPL_VICTIM_MOVED) begin
        victim_moves++;
        return;
      end
      moves_ok++;
      last_move_cycles = tsp_log::cycle - pushed_at[tag];
      forget(tag);
    endfunction

    task poll(output bit got);
      bit [31:0] w0;
      bit [31:0] w1;
      bit [31:0] w2;
      env.apb.rd(16'h0070, w0);
      got = w0[31];
      if (!got) return;
      env.apb.rd(16'h0074, w1);
      env.apb.rd(16'h007C, w2);
      env.apb.wr(16'h0078, 32'h1);
      completion(w0, w1, w2);
    endtask

    task give_up(string what);
      int tags[$];
      tsp_log::fail(what);
      foreach (want[t]) tags.push_back(t);
      foreach (tags[i]) begin
        tsp_log::info($sformatf("  MIGRATE tag %h of page %h open since %0d", tags[i], want_page[tags[i]], pushed_at[tags[i]]));
        env.model.migrate_abandon(tags[i], tsp_log::cycle);
        forget(tags[i]);
      end
      stopped = 1'b1;
    endtask

    task wait_moves(longint limit = 60000);
      longint start;
      bit got;
      start = tsp_log::cycle;
      while (want.num() > 0) begin
        poll(got);
        if (!got) env.wait_cycles(4);
        if (tsp_log::cycle - start > limit) begin
          give_up($sformatf("%0d MIGRATE commands not complete after %0d cycles", want.num(), limit));
          return;
        end
      end
    endtask

    task wait_tag(int tag, longint limit = 60000);
      longint start;
      bit got;
      start = tsp_log::cycle;
      while (want.exists(tag)) begin
        poll(got);
        if (!got) env.wait_cycles(2);
        if (tsp_log::cycle - start > limit) begin
          give_up($sformatf("MIGRATE tag %h not complete after %0d cycles", tag, limit));
          return;
        end
      end
    endtask

    task wait_cmd(int tag, output bit [95:0] words);
      longint start;
      bit got;
      start = tsp_log::cycle;
      words = '0;
      while (!cmd_cpl.exists(tag)) begin
        poll(got);
        if (tsp_log::cycle - start > 5000) begin
          tsp_log::fail($sformatf("command tag %h never completed", tag));
          return;
        end
      end
      words = cmd_cpl[tag];
      cmd_cpl.delete(tag);
    endtask

    task migrate(u64_t page, tsp_color_t dest, longint limit = 60000);
      int tag;
      migrate_push(page, dest, tag);
      if (tag >= 0) wait_tag(tag, limit);
    endtask

    // TT_LOOKUP: [9] moving, [8] entry present, [7:0] color
    // During COMMIT and RELEASE the entry holds the new color already.
    task tt_lookup(u64_t page, bit moving, string when);
      int          tag;
      bit [95:0]   w;
      bit          present;
      tsp_color_t  color;
      tsp_ref_move m;
      m = move_of(page);
      color = (m != null && m.renamed >= 0) ? m.to : color_of(page);
      present = env.model.tt_color.exists(page) || (m != null && color != tsp_color_t'(page));
      push(2, page, 0, tag);
      if (tag < 0) return;
      wait_cmd(tag, w);
      tsp_log::check(w[19:16] == CPL_OK && w[32+9] == moving && w[32+8] == present && w[39:32] == color,
                     $sformatf("TT_LOOKUP of page %h %s: status %0d result %h, expected moving %b present %b color %h",
                               page, when, w[19:16], w[63:32], moving, present, color));
    endtask

    task tt_permit(u64_t page, bit value);
      int tag;
      bit [95:0] w;
      tsp_cpl_status_e status;
      status = env.model.tt_color.exists(page) ? CPL_OK : CPL_NO_ENTRY;
      push(5, page, {31'd0, value}, tag);
      if (tag < 0) return;
      wait_cmd(tag, w);
      tsp_log::check(w[19:16] == status, $sformatf("TT_PERMIT of page %h: status %0d, expected %s", page, w[19:16], status.name()));
      env.model.permit(page, value);
    endtask

    task set_tokens(int unsigned rate, int unsigned depth);
      env.apb.wr(16'h0034, rate);
      env.apb.wr(16'h0038, depth);
    endtask

    // ------------------------------------------------------------------------
    // Holds
    // ------------------------------------------------------------------------
    function void release_all();
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      foreach (env.mesh.dn_hold[c, s]) begin
        env.mesh.dn_hold[c][s] = 1'b0;
        env.mesh.req_hold[s][c] = 1'b0;
        env.mesh.srsp_hold[s][c] = 1'b0;
      end
      foreach (env.cores[c]) begin
        env.cores[c].hold_rename_answer = 1'b0;
        env.cores[c].hold_rename_ack = 1'b0;
      end
      env.mem.rd_hold.delete();
    endfunction

    // a MIGRATE refused at once shows here, before a test waits on its phases
    task settle();
      bit got;
      env.wait_cycles(20);
      poll(got);
    endtask

    task wait_until_renamed(u64_t page, longint limit = 20000);
      longint start;
      start = tsp_log::cycle;
      while (!renamed(page) && move_of(page) != null) begin
        env.wait_cycles(1);
        if (tsp_log::cycle - start > limit) begin
          tsp_log::fail($sformatf("no SnpRename for page %h within %0d cycles", page, limit));
          return;
        end
      end
    endtask

    // A core with no TLB entry for the page looks it up with no pause between
    // retries. Its TtLookup is answered with Retry until D's RELEASE has ended,
    // so the first TtResp of the new color bounds that end from above.
    task release_probe(u64_t page, int unsigned core);
      tsp_ref_move m;
      m = move_of(page);
      wait_until_renamed(page);
      env.cores[core].retry_delay = 0;
      env.cores[core].drop_tlb(pl(page, 0));
      env.core_op(core, CORE_LOAD, pl(page, 1));
    endtask

    task wait_release(tsp_ref_move m, longint limit = 20000);
      longint start;
      start = tsp_log::cycle;
      while (m != null && m.release_by < 0) begin
        env.wait_cycles(1);
        if (tsp_log::cycle - start > limit) begin
          tsp_log::fail($sformatf("no TtResp of the new color for the %s within %0d cycles", m.describe(), limit));
          return;
        end
      end
    endtask

    // TT_LOOKUP until the page's entry is no longer marked moving
    task wait_not_moving(u64_t page, longint limit = 20000);
      longint start;
      int tag;
      bit [95:0] w;
      start = tsp_log::cycle;
      forever begin
        push(2, page, 0, tag);
        if (tag < 0) return;
        wait_cmd(tag, w);
        if (!w[32+9]) return;
        if (tsp_log::cycle - start > limit) begin
          tsp_log::fail($sformatf("page %h still marked moving after %0d cycles", page, limit));
          return;
        end
        env.wait_cycles(8);
      end
    endtask

    // Checks that no completion has arrived for the page's move (the
    // completion queue is read and any other completion dispatched).
    task expect_open(u64_t page, string why);
      bit got;
      poll(got);
      tsp_log::check(move_of(page) != null, $sformatf("move of page %h completed %s", page, why));
    endtask

    // ------------------------------------------------------------------------
    // Traffic helpers
    // ------------------------------------------------------------------------
    // lines [0, lines) resident, [0, dirty) dirty in the LLC, the rest clean in L1s
    task warm_page(u64_t page, int unsigned lines, int unsigned dirty, int unsigned first_core = 0);
      for (int l = 0; l < lines; l++) begin
        int unsigned c;
        c = (first_core + l) % NUM_CORES;
        if (l < dirty) begin
          env.core_op(c, CORE_STORE, pl(page, l), l % WORDS_PER_LINE);
          env.core_op(c, CORE_EVICT, pl(page, l));
        end else env.core_op(c, CORE_LOAD, pl(page, l));
      end
      env.wait_quiet();
    endtask

    task wait_requests_answered(longint limit = 5000);
      longint start;
      start = tsp_log::cycle;
      while (env.sb.open_requests() != 0 && tsp_log::cycle - start < limit) env.wait_cycles(1);
    endtask

    // lines of the page present in the LLC under a color
    task resident(u64_t page, tsp_color_t color, output int count);
      count = 0;
      for (int l = 0; l < LINES_PER_PAGE; l++) begin
        int w;
        env.bd.find_way(pa_to_line(pl(page, l), color), w);
        if (w >= 0) count++;
      end
    endtask

    function int unsigned traffic_count(int unsigned slices[$]);
      int unsigned n;
      foreach (slices[i]) n += env.mesh.req_accepted[slices[i]];
      return n;
    endfunction

    // Checkpoint with no move open: one name per line, directory covers the L1s,
    // and every core structure names its page's current color.
    task mig_checks();
      tsp_pa_line_t lines[$];
      if (!backdoor_complete()) return;
      foreach (env.chk.history[k]) lines.push_back(key_pa(k));
      env.bd.check_invariants(env.cores, lines, 1'b1);
      env.check_names();

      // a line in no cache holds its newest value in memory
      foreach (env.bd.absent[i]) begin
        tsp_poison_t    poison;
        tsp_line_data_t data;
        tsp_version_t   v;
        string          why;
        data = env.mem.peek(env.bd.absent[i], poison);
        v = env.chk.current(env.bd.absent[i]);
        if (env.chk.pending.exists(pa_key(env.bd.absent[i])) && env.chk.pending[pa_key(env.bd.absent[i])].size() > 0) continue;
        tsp_log::check(line_equal(data, poison, v.data, v.poison),
                       $sformatf("memory image of PA line %h, in no cache: %s", env.bd.absent[i], env.chk.describe(data, poison, v)));
      end
    endtask

    // In mid-move, with line moves stopped: every line of the page under at
    // most one name, and the directory covering the L1 copies, which may
    // still carry the old name.
    task mid_move_scan(u64_t page, output int in_src, output int in_dst);
      tsp_pa_line_t lines[$];
      tsp_ref_move  m;
      m = move_of(page);
      in_src = 0;
      in_dst = 0;
      if (m == null || !env.bd.ready()) return;
      for (int l = 0; l < LINES_PER_PAGE; l++) lines.push_back(pl(page, l));
      env.bd.check_invariants(env.cores, lines, 1'b0);
      resident(page, m.from, in_src);
      resident(page, m.to, in_dst);
      tsp_log::info($sformatf("mid-move scan of page %h: %0d lines in S, %0d in D", page, in_src, in_dst));
    endtask

    task quiet_checkpoint();
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      wait_moves();
      env.wait_quiet();
      mig_checks();
    endtask

    function tsp_dma_burst dma_burst(bit write, int unsigned id, tsp_pa_line_t pa, int unsigned beats, bit partial);
      tsp_dma_burst b;
      b = new();
      b.write = write;
      b.id = 8'(id);
      b.addr = {pa, 6'd0};
      b.len = 8'(beats - 1);
      b.part = 4'd0;
      if (write)
        for (int i = 0; i < beats; i++) begin
          tsp_line_data_t d;
          for (int w = 0; w < WORDS_PER_LINE; w++) d[w*WORD_BITS +: WORD_BITS] = env.chk.next_value(20);
          b.data.push_back(d);
          b.strb.push_back(partial ? tsp_byte_mask_t'({$urandom, $urandom}) : '1);
        end
      return b;
    endfunction

    task check_bursts_okay(tsp_dma_burst bursts[$], string when);
      foreach (bursts[i]) begin
        int bad;
        bad = 0;
        foreach (bursts[i].resp[j]) if (bursts[i].resp[j] != 2'b00) bad++;
        tsp_log::check(bursts[i].done && bad == 0,
                       $sformatf("I/O %s burst %0d (id %h, PA %h) %s: done %b, %0d responses not OKAY",
                                 bursts[i].write ? "write" : "read", i, bursts[i].id, bursts[i].addr, when,
                                 bursts[i].done, bad));
      end
    endtask
  endclass

  // ==========================================================================
  // mig_random: random moves under traffic from every core and DMA, with TT
  // victim moves and two-move swaps in the mix
  // ==========================================================================
  class test_mig_random extends tsp_mig_test;
    int unsigned migrations = 120;
    int unsigned swaps_pushed;

    function new(tsp_env env);
      super.new(env);
    endfunction

    function tsp_color_t random_dest(u64_t page);
      tsp_color_t dest;
      int pick;
      pick = $urandom_range(9);
      if (pick < 3) dest = tsp_color_t'(page);
      else if (pick < 5) dest = tsp_color_t'((color_of(page) & 8'hF0) | 8'($urandom_range(15)));
      else dest = tsp_color_t'($urandom_range(NUM_COLORS - 1));
      if (dest == color_of(page)) dest = dest ^ 8'h11;
      return dest;
    endfunction

    virtual task mig_body();
      tsp_pa_line_t pool[$];
      u64_t         pages[$];
      u64_t         tt_group[$];
      int unsigned  issued;
      int unsigned  checkpoint_every;
      int unsigned  next_checkpoint;
      void'($value$plusargs("MIGRATIONS=%d", migrations));
      env.watchdog_limit = 400000 + longint'(migrations) * 6000;
      checkpoint_every = migrations < 40 ? migrations : migrations / 4;
      next_checkpoint = checkpoint_every;

      // 32 pages over all slices, eight lines of each in use
      for (int i = 0; i < 32; i++) begin
        u64_t page;
        page = page_at((i * 37 + 5) % NUM_COLORS, 1 + i);
        pages.push_back(page);
        for (int l = 0; l < 8; l++) pool.push_back(pl(page, l * 5));
      end
      // Ten pages of one TT set (color 0x9A, page tags 1 mod 4): once eight of
      // them sit away from their color and are return-permitted, a move of
      // another one needs a victim move.
      for (int i = 0; i < 10; i++) begin
        u64_t page;
        page = page_at(8'h9A, 401 + 4 * i);
        tt_group.push_back(page);
        pages.push_back(page);
        for (int l = 0; l < 4; l++) pool.push_back(pl(page, l * 13 + i));
      end
      env.mesh.hop_latency = 2;
      env.mesh.jitter = 2;
      env.mesh.req_bp_pct = 10;
      env.mesh.dn_bp_pct = 10;
      env.mem.jitter = 16;
      env.dma.bp_pct = 10;
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 30;
        env.cores[c].store_pct = 40;
        env.cores[c].capacity = 24;
        env.cores[c].evict_permille = 10;
        env.cores[c].max_outstanding = 8;
        env.cores[c].random_on = 1'b1;
      end
      set_tokens($urandom_range(64, 256), $urandom_range(8, 64));

      while (issued < migrations && !stopped) begin
        bit got;
        int kind;
        kind = $urandom_range(9);
        if (kind < 2 && want.num() <= 2) begin
          // two pages of different colors swap them in two moves at once
          u64_t a;
          u64_t b;
          int tag_a;
          int tag_b;
          a = pages[$urandom_range(pages.size() - 1)];
          b = pages[$urandom_range(pages.size() - 1)];
          if (a != b && move_of(a) == null && move_of(b) == null && color_of(a) != color_of(b)) begin
            tsp_color_t ca;
            ca = color_of(a);
            migrate_push(a, color_of(b), tag_a);
            migrate_push(b, ca, tag_b);
            issued += 2;
            swaps_pushed++;
          end
        end else if (kind < 4 && want.num() < 4) begin
          // A page of the TT group, return-permitted once it has an entry.
          // Once the set is full, a page at its own color is chosen half the
          // time, so that its move needs a victim.
          u64_t page;
          u64_t homed[$];
          int   entries;
          int   tag;
          foreach (tt_group[i])
            if (env.model.tt_color.exists(tt_group[i])) entries++;
            else if (move_of(tt_group[i]) == null) homed.push_back(tt_group[i]);
          if (entries >= 8 && homed.size() > 0 && $urandom_range(1)) page = homed[$urandom_range(homed.size() - 1)];
          else page = tt_group[$urandom_range(tt_group.size() - 1)];
          if (move_of(page) == null) begin
            if (env.model.tt_color.exists(page) && !env.model.tt_permit[page] && $urandom_range(3) != 0)
              tt_permit(page, 1'b1);
            else begin
              tsp_color_t dest;
              dest = $urandom_range(5) == 0 ? tsp_color_t'(page) : tsp_color_t'(8'h9A ^ 8'(8'h10 * $urandom_range(1, 15)));
              if (dest == color_of(page)) dest = dest ^ 8'h01;
              migrate_push(page, dest, tag);
              issued++;
            end
          end
        end else if (want.num() < 4) begin
          // up to four moves at once, each on a page not already moving
          u64_t page;
          int tag;
          page = pages[$urandom_range(pages.size() - 1)];
          if (move_of(page) == null) begin
            migrate_push(page, random_dest(page), tag);
            issued++;
          end
        end
        // DMA among the traffic; writes share one ID so that they land in issue order
        if ($urandom_range(99) < 30 && env.dma.aw_todo.size() + env.dma.ar_todo.size() + env.dma.b_wait.size() +
                                       env.dma.r_wait.size() < 4) begin
          tsp_pa_line_t first;
          bit write;
          first = pool[$urandom_range(pool.size() - 1)];
          write = $urandom_range(1);
          env.dma.push(dma_burst(write, write ? 8'h20 : 8'h30 + $urandom_range(3), first, 1, $urandom_range(1)));
        end
        poll(got);
        env.wait_cycles($urandom_range(4, 40));
        if (issued >= next_checkpoint && issued < migrations) begin
          quiet_checkpoint();
          next_checkpoint += checkpoint_every;
          foreach (env.cores[c]) env.cores[c].random_on = 1'b1;
        end
      end
      wait_moves();
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      tsp_log::info($sformatf("%0d MIGRATE commands issued, %0d of them in %0d swaps", issued, 2 * swaps_pushed,
                              swaps_pushed));
      tsp_log::info($sformatf("%0d MIGRATE outcomes left open at the push by the TT set's timing, %0d refusals among them",
                              env.model.open_outcomes, refusals));
      tsp_log::info($sformatf("%0d second victim moves, %0d victim moves whose owner the rename left open",
                              env.model.second_victims, env.model.owner_opens));
      tsp_log::check(migrations < 40 || (env.sb.victim_moves > 0 && env.sb.swap_moves > 0),
                     $sformatf("the mix had %0d victim moves and %0d swap moves", env.sb.victim_moves, env.sb.swap_moves));
    endtask
  endclass

  // ==========================================================================
  // Move time and demand bandwidth during a move (shared by mig_bandwidth and
  // mig_one_slice)
  // ==========================================================================
  class tsp_mig_measure extends tsp_mig_test;
    int unsigned budget_cycles = 400;
    real         min_share     = 0.8;
    // a one-slice move costs two passes per line in one pipeline
    bit          one_slice;
    int unsigned probe_core    = 1;
    // the demand must offer a request to S and to D in every cycle
    bit          saturate;

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual function void demand_on(tsp_pa_line_t others[$]);
      for (int c = 4; c < NUM_CORES; c++) begin
        env.cores[c].pool = others;
        env.cores[c].rate_pct = 100;
        env.cores[c].store_pct = 0;
        env.cores[c].drop_after_load = 1'b1;
        env.cores[c].capacity = 32;
        env.cores[c].max_outstanding = 16;
        env.cores[c].random_on = 1'b1;
      end
    endfunction

    // other pages of S and D, resident before the move
    virtual function void other_lines(tsp_color_t from, tsp_color_t dest, output tsp_pa_line_t others[$]);
      int unsigned s_slice;
      int unsigned d_slice;
      s_slice = from / COLORS_PER_SLICE;
      d_slice = dest / COLORS_PER_SLICE;
      for (int t = 0; t < 8; t++)
        for (int l = 0; l < 8; l++) begin
          others.push_back(make_pa(40 + t, s_slice * COLORS_PER_SLICE + 3 + t % 2, l * 8));
          others.push_back(make_pa(40 + t, d_slice * COLORS_PER_SLICE + 5 + t % 2, l * 8 + 1));
        end
    endfunction

    function longint offered(int unsigned slice);
      return longint'(env.mesh.req_offered[slice]);
    endfunction

    // Demand is plain hits on other pages resident in S and D, from 12 cores,
    // with the token bucket at its reset settings. The move time runs from the
    // push to the end of RELEASE in D, and the demand share is taken over the
    // same cycles.
    task measure(u64_t page, tsp_color_t dest, string what);
      tsp_pa_line_t others[$];
      int unsigned  slices[$];
      int unsigned  s_slice;
      int unsigned  d_slice;
      longint       start;
      longint       unloaded_cycles;
      int unsigned  unloaded;
      int unsigned  loaded;
      longint       release_cycles;
      longint       release_after;
      longint       loaded_cycles;
      longint       mem_before;
      real          rate_unloaded;
      real          rate_loaded;
      real          share;
      tsp_ref_move  m;
      tsp_color_t   from;
      int           tag;
      int           count;
      longint       offered_unloaded[2];
      longint       offered_loaded[2];

      from = color_of(page);
      s_slice = from / COLORS_PER_SLICE;
      d_slice = dest / COLORS_PER_SLICE;
      slices.push_back(s_slice);
      if (d_slice != s_slice) slices.push_back(d_slice);
      other_lines(from, dest, others);

      // the page: 64 lines resident, 16 of them dirty, sharers in the L1s
      warm_page(page, LINES_PER_PAGE, 16, 0);
      foreach (others[i]) begin
        env.core_op(i % NUM_CORES, CORE_LOAD, others[i]);
        env.core_op(i % NUM_CORES, CORE_EVICT, others[i]);
      end
      env.wait_quiet();
      resident(page, from, count);
      tsp_log::check(count == LINES_PER_PAGE, $sformatf("%0d of 64 lines of page %h resident before the move", count, page));

      demand_on(others);
      env.wait_cycles(300);

      start = tsp_log::cycle;
      unloaded = traffic_count(slices);
      foreach (slices[i]) offered_unloaded[i] = offered(slices[i]);
      env.wait_cycles(budget_cycles);
      unloaded = traffic_count(slices) - unloaded;
      unloaded_cycles = tsp_log::cycle - start;
      foreach (slices[i]) offered_unloaded[i] = offered(slices[i]) - offered_unloaded[i];

      mem_before = (env.mem.page_reads.exists(page) ? env.mem.page_reads[page] : 0) +
                   (env.mem.page_writes.exists(page) ? env.mem.page_writes[page] : 0);
      migrate_push(page, dest, tag);
      start = pushed_at.exists(tag) ? pushed_at[tag] : tsp_log::cycle;
      loaded = traffic_count(slices);
      foreach (slices[i]) offered_loaded[i] = offered(slices[i]);
      m = move_of(page);
      if (m == null) begin
        tsp_log::fail($sformatf("%s: MIGRATE of page %h not taken", what, page));
        return;
      end
      release_probe(page, probe_core);
      wait_release(m);
      loaded = traffic_count(slices) - loaded;
      foreach (slices[i]) offered_loaded[i] = offered(slices[i]) - offered_loaded[i];
      loaded_cycles = tsp_log::cycle - start;
      release_cycles = m.release_by - start;
      release_after = m.release_after < 0 ? -1 : m.release_after - start;
      wait_tag(tag, 20000);
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      if (stopped || m.release_by < 0) return;

      rate_unloaded = real'(unloaded) / real'(unloaded_cycles);
      rate_loaded = real'(loaded) / real'(loaded_cycles);
      share = rate_loaded / rate_unloaded;
      tsp_log::info($sformatf("%s: page %h from color %h to %h, RELEASE in D ended %0d cycles after the push (last TtLookup Retry at %0d), budget %0d, TOKEN_RATE %0d, TOKEN_DEPTH %0d",
                              what, page, from, dest, release_cycles, release_after, budget_cycles, TOKEN_RATE_RESET,
                              TOKEN_DEPTH_RESET));
      tsp_log::info($sformatf("%s: completion after the RenameAcks %0d cycles after the push (last rename answer at %0d, last RenameAck at %0d)",
                              what, last_move_cycles, m.answered - start, m.fenced - start));
      tsp_log::info($sformatf("%s: demand to S and D %.3f requests per cycle unloaded, %.3f until the end of RELEASE, share %.3f (target %.2f)",
                              what, rate_unloaded, rate_loaded, share, min_share));
      foreach (slices[i]) begin
        real unloaded_offer;
        unloaded_offer = real'(offered_unloaded[i]) / real'(unloaded_cycles);
        tsp_log::info($sformatf("%s: slice %0d offered a request in %.3f of the cycles unloaded and %.3f during the move",
                                what, slices[i], unloaded_offer, real'(offered_loaded[i]) / real'(loaded_cycles)));
        if (saturate)
          tsp_log::check(unloaded_offer >= 0.99,
                         $sformatf("%s: slice %0d offered a request in only %.3f of the cycles unloaded, so the load does not saturate it",
                                   what, slices[i], unloaded_offer));
      end
      if (one_slice) begin
        // In one pipeline the move takes 2 x 64 passes. Both figures hold only
        // if 0.8 x demand x 400 + 128 passes fit in 400 cycles at one issue
        // per cycle, that is for a demand of at most (400 - 128) / (0.8 x 400).
        real limit;
        limit = real'(budget_cycles - 2 * LINES_PER_PAGE) / (min_share * real'(budget_cycles));
        if (rate_unloaded > limit)
          tsp_log::info($sformatf("%s: demand %.3f per cycle saturates the slice: 0.8 x %.3f x %0d + %0d passes = %.0f > %0d issue slots, so the %0d-cycle and %.2f figures cannot both hold (known limit)",
                                  what, rate_unloaded, rate_unloaded, budget_cycles, 2 * LINES_PER_PAGE,
                                  min_share * rate_unloaded * budget_cycles + 2 * LINES_PER_PAGE, budget_cycles,
                                  budget_cycles, min_share));
        else begin
          tsp_log::check(release_cycles <= budget_cycles,
                         $sformatf("%s: demand %.3f per cycle does not saturate the slice (limit %.3f), yet RELEASE ended after %0d cycles, budget %0d",
                                   what, rate_unloaded, limit, release_cycles, budget_cycles));
          tsp_log::check(share >= min_share,
                         $sformatf("%s: demand %.3f per cycle does not saturate the slice, yet its share during the move was %.2f, target %.2f",
                                   what, rate_unloaded, share, min_share));
        end
      end else begin
        tsp_log::check(release_cycles <= budget_cycles,
                       $sformatf("%s: RELEASE in D ended %0d cycles after the push, budget %0d", what, release_cycles,
                                 budget_cycles));
        tsp_log::check(share >= min_share, $sformatf("%s: demand bandwidth share %.3f during the move, target %.2f", what,
                                                     share, min_share));
      end
      tsp_log::check((env.mem.page_reads.exists(page) ? env.mem.page_reads[page] : 0) +
                     (env.mem.page_writes.exists(page) ? env.mem.page_writes[page] : 0) == mem_before,
                     $sformatf("%s: memory was read or written for page %h during its move", what, page));
      env.wait_quiet();
      resident(page, dest, count);
      tsp_log::check(count == LINES_PER_PAGE, $sformatf("%s: %0d of 64 lines of page %h resident in D after the move",
                                                        what, count, page));
      for (int l = 0; l < LINES_PER_PAGE; l++) env.core_op(l % NUM_CORES, CORE_LOAD, pl(page, l));
      env.wait_quiet();
    endtask
  endclass

  // mig_bandwidth: use case 4 between two slices
  class test_mig_bandwidth extends tsp_mig_measure;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      measure(page_at(2 * COLORS_PER_SLICE + 7, 11), 9 * COLORS_PER_SLICE + 4, "slice 2 to slice 9");
    endtask
  endclass

  // mig_one_slice: use case 4 between two colors of one slice (review row 14)
  class test_mig_one_slice extends tsp_mig_measure;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      one_slice = 1'b1;
      measure(page_at(6 * COLORS_PER_SLICE + 1, 12), 6 * COLORS_PER_SLICE + 9, "colors 1 and 9 of slice 6");
    endtask
  endclass

  // ==========================================================================
  // mig_dma: use case 6, I/O reads and writes in every phase of a move
  // ==========================================================================
  class test_mig_dma extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    tsp_dma_burst all[$];

    // Writes are single lines whose ID follows the line, so that two writes
    // to one line share their ID and land in issue order; reads span 1 to 3 lines.
    task bursts(u64_t page, int unsigned round);
      for (int i = 0; i < 6; i++) begin
        tsp_dma_burst b;
        int unsigned  l;
        l = (round * 7 + i * 9) % 60;
        if (i % 2 == 0) b = dma_burst(1'b1, 8'h40 + l % 8, pl(page, l), 1, i % 4 == 2);
        else b = dma_burst(1'b0, 8'h50 + i, pl(page, l), 1 + i % 3, 1'b0);
        env.dma.push(b);
        all.push_back(b);
      end
    endtask

    virtual task mig_body();
      u64_t         page;
      tsp_color_t   dest;
      int           tag;
      int           in_src;
      int           in_dst;
      page = page_at(4 * COLORS_PER_SLICE + 2, 21);
      dest = 13 * COLORS_PER_SLICE + 6;
      warm_page(page, 48, 12, 3);
      for (int l = 0; l < 24; l++) env.core_op(l % NUM_CORES, l % 3 == 0 ? CORE_STORE : CORE_LOAD, pl(page, l), l % 8);
      env.wait_quiet();

      // before the move and at its push, one line move per 32 cycles
      bursts(page, 0);
      env.wait_cycles(30);
      set_tokens(8, 4);
      migrate_push(page, dest, tag);
      bursts(page, 1);
      settle();
      if (stopped) return;

      // MOVE stopped part way with an empty token bucket
      env.wait_cycles(400);
      set_tokens(8, 0);
      bursts(page, 2);
      env.wait_cycles(300);
      tsp_log::check(!renamed(page), "SnpRename sent while the token bucket was empty");
      mid_move_scan(page, in_src, in_dst);
      tsp_log::check(in_dst > 0 && in_src > 0, $sformatf("move of page %h not part way at the scan: %0d lines in S, %0d in D",
                                                         page, in_src, in_dst));

      // COMMIT held by core 9's rename answer
      env.cores[9].hold_rename_answer = 1'b1;
      set_tokens(32'h100, 16);
      wait_until_renamed(page);
      bursts(page, 3);
      env.wait_cycles(400);
      expect_open(page, "while core 9 held its rename answer");
      env.cores[9].hold_rename_answer = 1'b0;

      // RELEASE and after
      bursts(page, 4);
      wait_tag(tag);
      bursts(page, 5);
      env.wait_dma(40000);
      check_bursts_okay(all, "to a page in a move");
      for (int l = 0; l < 64; l += 3) env.core_op((l * 5) % NUM_CORES, CORE_LOAD, pl(page, l));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_dma_write_moving: I/O writes that reach S after its filter entry is
  // set, from bursts looked up before the page was marked moving
  // ==========================================================================
  class test_mig_dma_write_moving extends tsp_mig_test;
    localparam int unsigned WRITE_ID = 8'h70;
    localparam int unsigned READ_ID  = 8'h71;

    tsp_dma_burst all[$];

    function new(tsp_env env);
      super.new(env);
    endfunction

    task write(u64_t page, int unsigned first, int unsigned beats, bit partial);
      tsp_dma_burst b;
      b = dma_burst(1'b1, WRITE_ID, pl(page, first), beats, partial);
      env.dma.push(b);
      all.push_back(b);
    endtask

    // One ID for every write, so that writes to one line land in issue order.
    // A beat reaches S after S's filter entry is set only if its burst was
    // looked up before SET_MOVING and the port still sends beats of it then,
    // which needs writes that are answered fast. With every line dirty in the
    // LLC and in no L1, the beats flow at about one a cycle.
    task move_round(u64_t page, tsp_color_t dest, int unsigned lead, bit l1_copies);
      int           tag;
      int unsigned  seen;
      tsp_dma_burst b;
      seen = env.vif.dma_write_moving_cycles;
      if (l1_copies) warm_page(page, 40, 10, lead % NUM_CORES);
      else warm_page(page, LINES_PER_PAGE, LINES_PER_PAGE, lead % NUM_CORES);

      // writes every cycle across the push
      for (int i = 0; i < 4; i++) write(page, 0, LINES_PER_PAGE, i % 2 == 1);
      env.wait_cycles(lead);
      migrate_push(page, dest, tag);
      settle();
      if (stopped) return;

      // writes queued in MOVE and COMMIT, held until the entry stops moving
      for (int l = 0; l < 8; l++) write(page, (l * 9) % LINES_PER_PAGE, 1, l % 2 == 0);
      write(page, 16, 16, 1'b0);
      wait_until_renamed(page);
      for (int l = 0; l < 8; l++) write(page, (l * 7 + 3) % LINES_PER_PAGE, 1, l % 2 == 1);
      wait_tag(tag);
      env.wait_dma(40000);
      tsp_log::info($sformatf("page %h: %0d cycles with an I/O write entering a slice for the moving page",
                              page, env.vif.dma_write_moving_cycles - seen));

      // every line read back through a core and through the I/O port
      for (int l = 0; l < LINES_PER_PAGE; l++) env.core_op((l * 5 + lead) % NUM_CORES, CORE_LOAD, pl(page, l));
      env.wait_quiet();
      b = dma_burst(1'b0, READ_ID, pl(page, 0), LINES_PER_PAGE, 1'b0);
      env.dma.push(b);
      all.push_back(b);
      env.wait_dma(40000);
    endtask

    virtual task mig_body();
      move_round(page_at(2 * COLORS_PER_SLICE + 3, 61), 11 * COLORS_PER_SLICE + 5, 30 + $urandom_range(0, 15), 1'b0);
      if (!stopped)
        move_round(page_at(6 * COLORS_PER_SLICE + 9, 62), 14 * COLORS_PER_SLICE + 2, 90 + $urandom_range(0, 15), 1'b0);
      if (!stopped)
        move_round(page_at(10 * COLORS_PER_SLICE + 1, 63), 3 * COLORS_PER_SLICE + 12, 60 + $urandom_range(0, 15), 1'b1);
      check_bursts_okay(all, "to a page around its move");
      tsp_log::check(env.vif.dma_write_moving_cycles > 0,
                     "no I/O write entered a slice for a moving page between S's filter set and the end of RELEASE in D");
    endtask
  endclass

  // ==========================================================================
  // mig_late_old_name: an old-name request reaches S after RELEASE, meets the
  // retiring entry and is sent again to D; its RenameAck keeps the move open
  // ==========================================================================
  class test_mig_late_old_name extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t line;
      int unsigned  s;
      longint       retries;
      tsp_line_t    name;
      int           tag;
      page = page_at(5 * COLORS_PER_SLICE + 3, 31);
      s = 5;
      line = pl(page, 17);
      warm_page(page, 32, 8, 0);
      env.core_op(12, CORE_LOAD, pl(page, 2));
      env.wait_quiet();

      // core 12's RdUnique waits in the mesh on its way to S
      env.mesh.req_hold[s][12] = 1'b1;
      env.core_op(12, CORE_STORE, line, 3);
      env.wait_cycles(20);
      migrate_push(page, 11 * COLORS_PER_SLICE + 8, tag);
      settle();
      if (stopped) return;
      wait_until_renamed(page);
      wait_not_moving(page);
      env.wait_cycles(200);
      expect_open(page, "before core 12's RenameAck, which waits behind its old-name request");
      retries = env.cores[12].retries;
      env.mesh.req_hold[s][12] = 1'b0;
      wait_tag(tag);
      env.wait_quiet();
      if (stopped) return;
      tsp_log::check(env.cores[12].retries > retries, "the old-name request was not retried by S's retiring entry");
      tsp_log::check(env.sb.retire_retries > 0, "no Retry from S after COMMIT");
      tsp_log::check(env.cores[12].holds_name(line, name) && name == env.model.name_of(line),
                     $sformatf("core 12 holds PA %h as %h after the move, current name %h", line, name, env.model.name_of(line)));
      env.core_op(3, CORE_LOAD, line);
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_tt_full_victim: a full TT set gives up a permitted page that is dirty
  // in an L1, and the L1 writes the line back under the victim move's name;
  // NO_VICTIM, BUSY_PAGE and BAD_ARG on the way
  // ==========================================================================
  class test_mig_tt_full_victim extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         pages[9];
      tsp_pa_line_t dirty_line;
      tsp_line_t    name;
      tsp_version_t written;
      int           tag;
      int           row;
      // nine pages of one TT set: color 0x35 and page tags of equal low bits
      foreach (pages[i]) pages[i] = page_at(8'h35, 4 * (i + 1));
      dirty_line = pl(pages[2], 9);
      for (int i = 0; i < 9; i++) warm_page(pages[i], 4, 1, i);

      for (int i = 0; i < 8; i++) begin
        migrate(pages[i], 8'h35 + 8'h10 * (i + 1));
        if (stopped) return;
      end
      tt_lookup(pages[2], 1'b0, "after its move");

      // page 2 dirty in core 7, then the only permitted entry
      env.core_op(7, CORE_STORE, dirty_line, 5);
      env.wait_quiet();
      migrate(pages[8], 8'hA0);
      tt_permit(pages[2], 1'b1);
      tt_permit(pages[8], 1'b1);

      // BAD_ARG, then BUSY_PAGE while the victim's move is held in MOVE
      migrate(pages[3], color_of(pages[3]));
      set_tokens(32'h100, 0);
      migrate_push(pages[8], 8'hA1, tag);
      env.wait_cycles(300);
      migrate(pages[2], 8'h11);
      set_tokens(32'h100, 16);
      wait_tag(tag);
      if (stopped) return;
      tsp_log::check(victim_moves == 1, $sformatf("%0d victim moves, expected 1", victim_moves));
      tt_lookup(pages[2], 1'b0, "after its victim move");
      tsp_log::check(env.cores[7].holds_name(dirty_line, name) && name == env.model.name_of(dirty_line),
                     $sformatf("core 7 holds PA %h as %h after the victim move, current %h", dirty_line, name,
                               env.model.name_of(dirty_line)));

      // core 7 writes its M copy back under the new name, and D keeps that data
      env.core_op(7, CORE_STORE, dirty_line, 6);
      env.core_op(7, CORE_EVICT, dirty_line);
      env.wait_core(7);
      env.wait_quiet();
      tsp_log::check(env.victim_watch.writebacks == 1,
                     $sformatf("%0d WriteBacks of lines renamed in M by a victim move, expected 1",
                               env.victim_watch.writebacks));
      written = env.chk.current(dirty_line);
      env.bd.find_data_row(env.model.name_of(dirty_line), written.data, written.poison, row);
      tsp_log::check(row >= 0, $sformatf("data written back for PA %h not found in slice %0d", dirty_line,
                                         line_slice(env.model.name_of(dirty_line))));
      env.core_op(1, CORE_LOAD, dirty_line);
      env.wait_quiet();
      mig_checks();

      // no permitted entry left: the set is full of unpermitted pages
      tt_permit(pages[8], 1'b0);
      migrate(pages[2], 8'h12);
    endtask
  endclass

  // ==========================================================================
  // mig_swap: two pages swap colors in two moves at once
  // ==========================================================================
  class test_mig_swap extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         a;
      u64_t         b;
      tsp_pa_line_t pool[$];
      int           tag_a;
      int           tag_b;
      a = page_at(3 * COLORS_PER_SLICE + 5, 41);
      b = page_at(12 * COLORS_PER_SLICE + 10, 42);
      warm_page(a, 40, 10, 0);
      warm_page(b, 40, 10, 8);
      for (int l = 0; l < 64; l += 4) begin
        pool.push_back(pl(a, l));
        pool.push_back(pl(b, l));
      end
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 20;
        env.cores[c].store_pct = 40;
        env.cores[c].random_on = 1'b1;
      end
      for (int round = 0; round < 3 && !stopped; round++) begin
        tsp_color_t ca;
        tsp_color_t cb;
        ca = color_of(a);
        cb = color_of(b);
        migrate_push(a, cb, tag_a);
        migrate_push(b, ca, tag_b);
        wait_moves();
        quiet_checkpoint();
        foreach (env.cores[c]) env.cores[c].random_on = 1'b1;
      end
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
    endtask
  endclass

  // ==========================================================================
  // mig_ecc: a single-bit error in a line being moved is corrected
  // ==========================================================================
  class test_mig_ecc extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t           page;
      tsp_pa_line_t   line;
      tsp_version_t   v;
      tsp_exp_fault_t f;
      bit [31:0]      ce;
      int             row;
      page = page_at(7 * COLORS_PER_SLICE + 12, 51);
      line = pl(page, 33);
      warm_page(page, 64, 16, 0);
      env.core_op(4, CORE_STORE, line, 2);
      env.core_op(4, CORE_EVICT, line);
      env.wait_quiet();

      v = env.chk.current(line);
      env.bd.find_data_row(env.model.name_of(line), v.data, v.poison, row);
      tsp_log::check(row >= 0, $sformatf("data row of PA line %h not found", line));
      if (row < 0) return;
      env.bd.flip_data(env.model.name_of(line), row, 5, 17);

      f.kind = FAULT_DATA_CE;
      f.unit = 7;
      f.check_core = 1'b0;
      f.check_line = 1'b0;
      env.model.exp_faults.push_back(f);
      migrate(page, 2 * COLORS_PER_SLICE + 1);
      if (stopped) return;

      // read twice from D: the second read finds no error left
      env.core_op(9, CORE_LOAD, line);
      env.core_op(9, CORE_EVICT, line);
      env.core_op(10, CORE_LOAD, line);
      env.wait_quiet();
      env.apb.rd(16'h0018, ce);
      tsp_log::check(ce == 1, $sformatf("CE_COUNT %0d after one corrected bit, expected 1", ce));
      env.check_fault_log();
    endtask
  endclass

  // ==========================================================================
  // mig_reset: reset in mid-move, and an access in the first cycle after it
  // ==========================================================================
  class test_mig_reset extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t pool[$];
      int           tag;
      int           count;
      longint       accepted_before;
      longint       accepted_at;
      longint       first_done;
      bit [31:0]    status;
      page = page_at(10 * COLORS_PER_SLICE + 4, 61);
      warm_page(page, 64, 24, 0);
      for (int l = 0; l < 64; l += 2) pool.push_back(pl(page, l));
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 20;
        env.cores[c].store_pct = 50;
        env.cores[c].random_on = 1'b1;
      end
      set_tokens(32'h8, 8);
      migrate_push(page, 1 * COLORS_PER_SLICE + 2, tag);
      settle();
      if (stopped) return;
      env.wait_cycles(600);
      resident(page, 1 * COLORS_PER_SLICE + 2, count);
      tsp_log::info($sformatf("%0d lines of page %h in D at the reset", count, page));
      expect_open(page, "before the reset");
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;

      // reset; the TT, the engine and every cached copy are gone
      @(negedge env.vif.clk);
      env.in_reset = 1'b1;
      env.vif.rst_n = 1'b0;
      env.drive_idle();
      env.reset_state();
      env.rebase_on_memory();
      want.delete();
      want_page.delete();
      pushed_at.delete();
      cmd_cpl.delete();
      repeat (4) @(negedge env.vif.clk);
      env.mesh.hop_latency = 0;
      env.vif.rst_n = 1'b1;
      env.in_reset = 1'b0;
      env.core_op(env.model.home_slice(pl(page, 5)), CORE_LOAD, pl(page, 5));
      env.cores[env.model.home_slice(pl(page, 5))].tick();
      env.mesh.collect();
      foreach (env.mesh.req_q[s, c]) if (env.mesh.req_q[s][c].size() > 0) env.mesh.req_q[s][c][0].at = 0;
      env.mesh.drive();
      env.reset_release_cycle = tsp_log::cycle;
      accepted_before = 0;
      foreach (env.mesh.req_accepted[s]) accepted_before += env.mesh.req_accepted[s];
      accepted_at = -1;
      first_done = -1;
      fork
        begin
          while (accepted_at < 0 && tsp_log::cycle - env.reset_release_cycle < 30000) begin
            longint now_accepted;
            @(negedge env.vif.clk);
            now_accepted = 0;
            foreach (env.mesh.req_accepted[s]) now_accepted += env.mesh.req_accepted[s];
            if (now_accepted != accepted_before) accepted_at = tsp_log::cycle;
          end
        end
        begin
          do env.apb.rd(16'h0004, status);
          while (!status[0] && tsp_log::cycle - env.reset_release_cycle < 30000);
          first_done = tsp_log::cycle;
        end
      join
      env.init_done = 1'b1;
      env.bd.build();
      tsp_log::check(status[0], "INIT_DONE never set after the reset");
      tsp_log::check(accepted_at >= 0 && accepted_at <= first_done + 2,
                     $sformatf("the access waiting since the first cycle after reset was accepted at %0d, INIT_DONE read at %0d",
                               accepted_at, first_done));
      env.mesh.hop_latency = 1;
      env.wait_quiet();
      tt_lookup(page, 1'b0, "after a reset in mid-move");

      // the page moves again after the reset
      warm_page(page, 16, 4, 2);
      set_tokens(32'h100, 16);
      migrate(page, 1 * COLORS_PER_SLICE + 2);
      for (int l = 0; l < 16; l++) env.core_op(l, CORE_LOAD, pl(page, l));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_rename_order (T2, review row 1): Data to the owner still crossing the
  // mesh at COMMIT, long hops and DN held to the owner
  // ==========================================================================
  class test_mig_rename_order extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t line;
      int unsigned  owner;
      int unsigned  s;
      int           tag;
      page = page_at(0 * COLORS_PER_SLICE + 6, 71);
      s = 0;
      owner = 15;
      line = pl(page, 20);
      env.mesh.hop_latency = 8;
      warm_page(page, 32, 8, 1);
      env.core_op(3, CORE_LOAD, line);
      env.core_op(3, CORE_LOAD, pl(page, 21));
      env.wait_quiet();

      // the owner's Data E leaves S and waits in the mesh with the SnpRename
      // behind it, while S's DN port is back-pressured half of the cycles
      env.mesh.dn_bp_pct = 50;
      env.mesh.dn_bp_slice_mask = 1 << s;
      env.mesh.dn_hold[owner][s] = 1'b1;
      env.core_op(owner, CORE_STORE, line, 4);
      env.wait_cycles(40);
      wait_requests_answered();
      migrate_push(page, 10 * COLORS_PER_SLICE + 3, tag);
      settle();
      if (stopped) return;
      wait_until_renamed(page);

      // core 3 reads the line under the old name: held in S, answered by D after the owner's data
      env.core_op(3, CORE_LOAD, line);
      env.wait_cycles(600);
      expect_open(page, "while the owner's SnpRename was held in the mesh");
      env.mesh.dn_hold[owner][s] = 1'b0;
      wait_tag(tag);
      env.wait_quiet();
      env.core_op(6, CORE_LOAD, line);
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_replay_filter (T1, review row 2): a page request in S's replay queue
  // across the move
  // ==========================================================================
  class test_mig_replay_filter extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t fill[16];
      tsp_pa_line_t x;
      tsp_pa_line_t y;
      tsp_pa_line_t p0;
      int           tag;
      int unsigned  lc;
      lc = 9;
      page = page_at(3 * COLORS_PER_SLICE + lc, 80);
      p0 = pl(page, 12);
      x = make_pa(81, 3 * COLORS_PER_SLICE + lc, 12);
      y = make_pa(82, 3 * COLORS_PER_SLICE + lc, 12);
      warm_page(page, 8, 2, 0);

      // Set s full at RRPV 2, then every way but 0 hit: X takes way 0 and Y's
      // victim is X's busy way, so Y waits and P0 waits behind Y.
      foreach (fill[i]) fill[i] = make_pa(90 + i, 3 * COLORS_PER_SLICE + lc, 12);
      foreach (fill[i]) begin
        env.core_op(i, CORE_LOAD, fill[i]);
        env.core_op(i, CORE_EVICT, fill[i]);
        env.wait_quiet();
      end
      for (int i = 1; i < 16; i++) env.core_op(i, CORE_LOAD, fill[i]);
      env.wait_quiet();

      env.mem.rd_hold[pa_key(x)] = 1'b1;
      env.core_op(1, CORE_LOAD, x);
      env.wait_cycles(60);
      env.core_op(2, CORE_LOAD, y);
      env.wait_cycles(60);
      env.core_op(4, CORE_STORE, p0, 1);
      env.wait_cycles(60);
      migrate_push(page, 14 * COLORS_PER_SLICE + 2, tag);
      settle();
      if (stopped) return;
      env.wait_cycles(3000);
      tsp_log::check(!renamed(page), "COMMIT began while a request of the page waited in S's replay queue");
      env.mem.rd_hold.delete();
      wait_tag(tag);
      env.wait_quiet();
      env.core_op(8, CORE_LOAD, p0);
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_dma_same_id (T12, review row 5): two same-ID I/O writes to one line
  // across COMMIT with S's hold buffer full
  // ==========================================================================
  class test_mig_dma_same_id extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t line;
      tsp_pa_line_t pool[$];
      tsp_dma_burst all[$];
      tsp_dma_burst b;
      int           tag;
      page = page_at(8 * COLORS_PER_SLICE + 8, 101);
      line = pl(page, 40);
      warm_page(page, 64, 16, 0);
      for (int l = 0; l < 64; l++) if (l != 40) pool.push_back(pl(page, l));

      // the hold buffer filled by every core while MOVE waits for tokens
      set_tokens(32'h100, 0);
      migrate_push(page, 2 * COLORS_PER_SLICE + 13, tag);
      settle();
      if (stopped) return;
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 100;
        env.cores[c].store_pct = 30;
        env.cores[c].capacity = 64;
        env.cores[c].max_outstanding = 8;
        env.cores[c].random_on = 1'b1;
      end
      env.wait_cycles(300);
      b = dma_burst(1'b1, 8'h66, line, 1, 1'b0);
      env.dma.push(b);
      all.push_back(b);
      env.cores[5].hold_rename_answer = 1'b1;
      set_tokens(32'h100, 16);
      wait_until_renamed(page);
      b = dma_burst(1'b1, 8'h66, line, 1, 1'b1);
      env.dma.push(b);
      all.push_back(b);
      env.wait_cycles(300);
      env.cores[5].hold_rename_answer = 1'b0;
      wait_tag(tag);
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      env.wait_dma(40000);
      env.wait_quiet();
      tsp_log::check(env.sb.move_retries > 0, "no request met a full hold buffer");
      check_bursts_okay(all, "across COMMIT");
      env.core_op(0, CORE_LOAD, line);
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_stale_tlb_victim (review row 7): TLB refills around a victim move
  // ==========================================================================
  class test_mig_stale_tlb_victim extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         pages[9];
      u64_t         victim;
      int           tag;
      foreach (pages[i]) pages[i] = page_at(8'h62, 8 * (i + 1));
      victim = pages[4];
      for (int i = 0; i < 9; i++) warm_page(pages[i], 2, 1, i);
      for (int i = 0; i < 8 && !stopped; i++) migrate(pages[i], 8'h62 ^ 8'(8'h10 * (i + 1)));
      if (stopped) return;
      tt_permit(victim, 1'b1);
      for (int c = 0; c < NUM_CORES; c++) env.core_op(c, CORE_LOAD, pl(victim, c));
      env.wait_quiet();

      // the victim move is held in MOVE; cores drop their TLB entries and refill
      set_tokens(32'h100, 0);
      migrate_push(pages[8], 8'hE3, tag);
      env.wait_cycles(300);
      for (int c = 0; c < NUM_CORES; c += 2) begin
        env.cores[c].drop_tlb(pl(victim, 0));
        env.core_op(c, CORE_LOAD, pl(victim, 32 + c));
      end
      env.wait_cycles(300);
      set_tokens(32'h100, 16);
      for (int c = 1; c < NUM_CORES; c += 2) begin
        env.cores[c].drop_tlb(pl(victim, 0));
        env.core_op(c, CORE_STORE, pl(victim, 48 + c / 2), 1);
      end
      wait_tag(tag);
      env.wait_quiet();
      if (stopped) return;
      tsp_log::check(victim_moves == 1, $sformatf("%0d victim moves, expected 1", victim_moves));
      mig_checks();
      for (int c = 0; c < NUM_CORES; c++) env.core_op(c, CORE_LOAD, pl(victim, (c * 3) % 64));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_hold_full (review row 9): 16 cores on a moving page fill the hold
  // buffer; demand to other pages of S is measured
  // ==========================================================================
  class test_mig_hold_full extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t hot[$];
      tsp_pa_line_t others[$];
      int unsigned  slices[$];
      int           base;
      int           during;
      int           tag;
      page = page_at(11 * COLORS_PER_SLICE + 1, 111);
      slices.push_back(11);
      warm_page(page, 64, 16, 0);
      for (int l = 0; l < 64; l++) hot.push_back(pl(page, l));
      for (int t = 0; t < 8; t++)
        for (int l = 0; l < 8; l++) others.push_back(make_pa(120 + t, 11 * COLORS_PER_SLICE + 4 + t % 4, l * 7));
      foreach (others[i]) env.core_op(i % NUM_CORES, CORE_LOAD, others[i]);
      env.wait_quiet();

      // cores 0-7 on the page, cores 8-15 on other pages of S
      for (int c = 0; c < NUM_CORES; c++) begin
        env.cores[c].pool = c < 8 ? hot : others;
        env.cores[c].rate_pct = 100;
        env.cores[c].store_pct = c < 8 ? 30 : 0;
        env.cores[c].drop_after_load = c >= 8;
        env.cores[c].capacity = c < 8 ? 64 : 4;
        env.cores[c].max_outstanding = 16;
        env.cores[c].random_on = c >= 8;
      end
      env.wait_cycles(200);
      base = 0;
      for (int c = 8; c < NUM_CORES; c++) base -= int'(env.cores[c].loads);
      env.wait_cycles(1000);
      for (int c = 8; c < NUM_CORES; c++) base += int'(env.cores[c].loads);

      set_tokens(32'h100, 0);
      migrate_push(page, 4 * COLORS_PER_SLICE + 7, tag);
      settle();
      if (stopped) return;
      for (int c = 0; c < 8; c++) env.cores[c].random_on = 1'b1;
      env.wait_cycles(200);
      during = 0;
      for (int c = 8; c < NUM_CORES; c++) during -= int'(env.cores[c].loads);
      env.wait_cycles(1000);
      for (int c = 8; c < NUM_CORES; c++) during += int'(env.cores[c].loads);
      set_tokens(32'h100, 16);
      wait_tag(tag);
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      env.wait_quiet();
      tsp_log::info($sformatf("slice 11: other pages' loads %0d in 1000 cycles unloaded, %0d in 1000 cycles with the hold buffer full (share %.2f)",
                              base, during, base == 0 ? 0.0 : real'(during) / real'(base)));
      tsp_log::check(env.sb.move_retries > 0, "no request met a full hold buffer");
      tsp_log::check(during > 0, "REQ to S blocked for other pages while the hold buffer was full");
    endtask
  endclass

  // ==========================================================================
  // mig_warm_dest (review row 11): installs in D evict dirty, shared victims
  // ==========================================================================
  class test_mig_warm_dest extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t        page;
      tsp_color_t  dest;
      int          count;
      page = page_at(1 * COLORS_PER_SLICE + 11, 131);
      dest = 5 * COLORS_PER_SLICE + 14;
      warm_page(page, 16, 6, 0);

      // D's sets for lines 0-15 hold 16 lines each, dirty in the LLC or held by L1s
      for (int t = 0; t < 16; t++) begin
        for (int l = 0; l < 16; l++) begin
          tsp_pa_line_t pa;
          pa = make_pa(140 + t, dest, l);
          if (t % 3 == 0) begin
            env.core_op((t + l) % NUM_CORES, CORE_STORE, pa, t % 8);
            env.core_op((t + l) % NUM_CORES, CORE_EVICT, pa);
          end else env.core_op((t + l) % NUM_CORES, t % 3 == 1 ? CORE_STORE : CORE_LOAD, pa, l % 8);
        end
        env.wait_quiet();
      end
      migrate(page, dest);
      if (stopped) return;
      env.wait_quiet();
      resident(page, dest, count);
      tsp_log::check(count == 16, $sformatf("%0d of 16 lines of page %h in D after the move", count, page));
      for (int l = 0; l < 16; l++) env.core_op((l + 3) % NUM_CORES, CORE_LOAD, pl(page, l));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_ttlookup_retry (T3, review row 16): TtLookup of a page in COMMIT
  // ==========================================================================
  class test_mig_ttlookup_retry extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t line;
      int unsigned  core;
      int unsigned  s;
      longint       retries;
      int           tag;
      s = 2;
      core = 13;
      page = page_at(s * COLORS_PER_SLICE + 4, 151);
      line = pl(page, 6);
      warm_page(page, 16, 4, 0);
      env.core_op(core, CORE_LOAD, line);
      env.wait_quiet();

      // core 13 sits at D's position; its SnpRename from S is held
      env.mesh.dn_hold[core][s] = 1'b1;
      migrate_push(page, core * COLORS_PER_SLICE + 9, tag);
      settle();
      if (stopped) return;
      wait_until_renamed(page);
      retries = env.sb.tt_retries;
      env.cores[core].drop_tlb(line);
      env.core_op(core, CORE_STORE, line, 7);
      env.wait_cycles(500);
      tt_lookup(page, 1'b1, "in COMMIT");
      tsp_log::check(env.sb.tt_retries > retries, "TtLookup of a page in COMMIT was not answered with Retry");
      expect_open(page, "while core 13 had not seen its SnpRename");
      env.mesh.dn_hold[core][s] = 1'b0;
      wait_tag(tag);
      env.wait_quiet();
      env.core_op(core, CORE_STORE, line, 2);
      env.core_op(0, CORE_LOAD, line);
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_ttresp_after_rename (T4): an old TtResp arrives after the SnpRename
  // ==========================================================================
  class test_mig_ttresp_after_rename extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t line;
      int unsigned  core;
      int unsigned  renames;
      tsp_color_t   dest;
      int           tag;
      core = 10;
      page = page_at(6 * COLORS_PER_SLICE + 2, 161);
      dest = core * COLORS_PER_SLICE + 3;
      line = pl(page, 9);
      warm_page(page, 16, 4, 0);

      // the TtResp waits on D's DN path to core 10, which is at D's position
      env.mesh.dn_hold[core][core] = 1'b1;
      env.cores[core].drop_tlb(line);
      env.core_op(core, CORE_LOAD, line);
      env.wait_cycles(30);
      wait_requests_answered();
      renames = env.cores[core].renames;
      migrate_push(page, dest, tag);
      settle();
      if (stopped) return;
      wait_until_renamed(page);
      while (env.cores[core].renames == renames && move_of(page) != null) env.wait_cycles(1);
      env.mesh.dn_hold[core][core] = 1'b0;
      wait_tag(tag);
      env.wait_quiet();
      tsp_log::check(env.cores[core].tlb.exists(pa_page(line)) && env.cores[core].tlb[pa_page(line)] == dest,
                     $sformatf("core %0d TLB does not hold the new color %h of page %h", core, dest, page));
      env.core_op(core, CORE_STORE, pl(page, 10), 1);
      env.core_op(core, CORE_LOAD, pl(page, 11));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_hold_wbb (T5): HOLD waits for S's writeback entry of a page line
  // ==========================================================================
  class test_mig_hold_wbb extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t x;
      int unsigned  s;
      int unsigned  core;
      int           tag;
      s = 9;
      core = 2;
      page = page_at(s * COLORS_PER_SLICE + 6, 171);
      x = pl(page, 30);
      warm_page(page, 8, 2, 0);

      // X is the oldest line of its set, dirty in core 2
      env.core_op(core, CORE_STORE, x, 3);
      env.wait_quiet();
      env.mesh.srsp_hold[s][core] = 1'b1;
      for (int i = 0; i < 16; i++) env.core_op(5, CORE_LOAD, make_pa(180 + i, s * COLORS_PER_SLICE + 6, 30));
      env.wait_cycles(400);
      migrate_push(page, 0 * COLORS_PER_SLICE + 5, tag);
      settle();
      if (stopped) return;
      env.core_op(core, CORE_LOAD, x);
      env.wait_cycles(1500);
      tsp_log::check(!renamed(page), "COMMIT began while S's writeback entry of a page line waited for its snoop");
      env.mesh.srsp_hold[s][core] = 1'b0;
      wait_tag(tag);
      env.wait_quiet();
      env.core_op(7, CORE_LOAD, x);
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_stale_evict (T6): a stale Evict retried across the move
  // ==========================================================================
  class test_mig_stale_evict extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t           page;
      tsp_pa_line_t   x;
      tsp_pa_line_t   pool[$];
      tsp_tag_entry_t e;
      int unsigned    s;
      longint         retries;
      int             way;
      int             tag;
      s = 12;
      page = page_at(s * COLORS_PER_SLICE + 3, 191);
      x = pl(page, 50);
      warm_page(page, 48, 8, 2);
      env.core_op(1, CORE_LOAD, x);
      env.wait_quiet();

      // core 1's Evict waits in the mesh while S's capacity eviction back-invalidates it
      env.mesh.req_hold[s][1] = 1'b1;
      env.core_op(1, CORE_EVICT, x);
      for (int i = 0; i < 16; i++) env.core_op(3, CORE_LOAD, make_pa(200 + i, s * COLORS_PER_SLICE + 3, 50));
      env.wait_core(3, 40000);

      // MOVE held with the hold buffer kept full by cores 4-15
      for (int l = 0; l < 48; l++) if (l != 50) pool.push_back(pl(page, l));
      set_tokens(32'h100, 0);
      migrate_push(page, 7 * COLORS_PER_SLICE + 12, tag);
      settle();
      if (stopped) return;
      for (int c = 4; c < NUM_CORES; c++) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 100;
        env.cores[c].store_pct = 0;
        env.cores[c].capacity = 64;
        env.cores[c].max_outstanding = 12;
        env.cores[c].random_on = 1'b1;
      end
      env.wait_cycles(300);
      env.core_op(0, CORE_LOAD, x);
      env.wait_cycles(100);
      retries = env.cores[1].retries;
      env.mesh.req_hold[s][1] = 1'b0;
      env.wait_cycles(300);
      tsp_log::check(env.cores[1].retries > retries, "core 1's stale Evict did not meet a full hold buffer");
      for (int c = 4; c < NUM_CORES; c++) env.cores[c].random_on = 1'b0;
      set_tokens(32'h100, 16);
      wait_tag(tag);
      env.wait_quiet();
      if (stopped) return;
      env.bd.find_way(env.model.name_of(x), way);
      if (way >= 0) env.bd.tag_entry(line_slice(env.model.name_of(x)), line_set(env.model.name_of(x)), way, e);
      tsp_log::check(way >= 0 && e.owner_valid && e.owner == 0 && env.cores[0].lines.exists(pa_key(x)) &&
                     env.cores[0].lines[pa_key(x)].state == GRANT_E,
                     $sformatf("core 0 is not the recorded E owner of PA %h in D after core 1's stale Evict (way %0d owner %b %0d)",
                               x, way, e.owner_valid, e.owner));
    endtask
  endclass

  // ==========================================================================
  // mig_mask_commit (review row 6): a partition mask cleared during COMMIT
  // stops neither a rename answer, a RenameAck nor a WriteBack
  // ==========================================================================
  class test_mig_mask_commit extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t                page;
      tsp_pa_line_t        line;
      tsp_color_t          dest;
      bit [NUM_COLORS-1:0] mask;
      int                  tag;
      page = page_at(14 * COLORS_PER_SLICE + 7, 211);
      dest = 3 * COLORS_PER_SLICE + 1;
      line = pl(page, 44);
      warm_page(page, 16, 4, 0);
      env.core_op(3, CORE_STORE, line, 6);
      env.wait_quiet();

      env.cores[3].hold_rename_answer = 1'b1;
      env.cores[3].hold_rename_ack = 1'b1;
      migrate_push(page, dest, tag);
      settle();
      if (stopped) return;
      wait_until_renamed(page);
      mask = '1;
      mask[color_of(page)] = 1'b0;
      mask[dest] = 1'b0;
      env.set_part_mask(3, mask);
      env.cores[3].hold_rename_answer = 1'b0;
      env.wait_cycles(200);
      env.cores[3].hold_rename_ack = 1'b0;
      wait_tag(tag);
      if (stopped) return;
      env.core_op(3, CORE_EVICT, line);
      env.wait_quiet();
      tsp_log::check(env.cores[3].errors.size() == 0, "core 3's WriteBack refused after its partition lost the page's colors");
      env.set_part_mask(3, '1);
      env.core_op(0, CORE_LOAD, line);
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_hold_answer: requests that reach S in MOVE stay unanswered until D
  // issues them in RELEASE
  // ==========================================================================
  class test_mig_hold_answer extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      int unsigned  first = 20;
      int unsigned  count = 12;
      u64_t         page;
      tsp_ref_move  m;
      longint       start;
      int unsigned  open_before;
      int           in_src;
      int           in_dst;
      int           tag;
      page = page_at(6 * COLORS_PER_SLICE + 9, 221);
      warm_page(page, 64, 16, 0);

      // line moves at one per 32 cycles until the watcher sees one in D
      set_tokens(8, 4);
      migrate_push(page, 9 * COLORS_PER_SLICE + 5, tag);
      settle();
      if (stopped) return;
      m = move_of(page);
      start = tsp_log::cycle;
      while (m != null && m.held_from < 0 && tsp_log::cycle - start < 20000) env.wait_cycles(16);
      tsp_log::check(m != null && m.held_from >= 0, "no line of the page seen in D within 20,000 cycles of the push");
      if (m == null || m.held_from < 0) return;
      set_tokens(8, 0);
      mid_move_scan(page, in_src, in_dst);

      // loads and stores from cores that hold none of these lines
      wait_requests_answered();
      open_before = env.sb.open_requests();
      for (int l = first; l < first + count; l++)
        env.core_op((l + 5) % NUM_CORES, l % 3 == 0 ? CORE_STORE : CORE_LOAD, pl(page, l), l % 8);
      env.wait_cycles(1500);
      tsp_log::check(env.sb.open_requests() == open_before + count,
                     $sformatf("%0d of %0d requests sent in MOVE were answered before the move went on",
                               open_before + count - env.sb.open_requests(), count));
      tsp_log::check(!renamed(page), "SnpRename sent while the token bucket was empty");
      expect_open(page, "with the token bucket empty");

      // the rest of the move; D answers every held request
      set_tokens(32'h100, 16);
      wait_tag(tag);
      env.wait_quiet();
      if (stopped) return;
      for (int l = first; l < first + count; l++) env.core_op((l + 9) % NUM_CORES, CORE_LOAD, pl(page, l));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_fence_order (review row 16): S's MSHRs all busy, so old-name requests
  // and every RenameAck wait behind the blocked head of S's ingress while the
  // move commits and releases; the fences must be counted behind them
  // ==========================================================================
  class test_mig_fence_order extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t x;
      tsp_pa_line_t y;
      tsp_pa_line_t blockers[$];
      int unsigned  s;
      longint       retries_wb;
      longint       retries_rd;
      longint       retired;
      int           tag;
      s = 13;
      page = page_at(s * COLORS_PER_SLICE + 10, 231);
      x = pl(page, 21);
      y = pl(page, 3);
      warm_page(page, 32, 8, 0);

      // X dirty in core 6; Y dirty in the LLC and in no L1
      env.core_op(6, CORE_STORE, x, 4);
      env.wait_quiet();

      // 40 misses to other pages of S whose fills are held: 32 take every
      // MSHR and the rest block the head of the request class
      for (int i = 0; i < 40; i++) begin
        tsp_pa_line_t b;
        b = make_pa(300 + i, s * COLORS_PER_SLICE + i % 8, (i * 7) % LINES_PER_PAGE);
        blockers.push_back(b);
        env.mem.rd_hold[pa_key(b)] = 1'b1;
        env.core_op(i % 4, CORE_LOAD, b);
      end
      env.wait_cycles(300);

      // old-name WriteBack of X and RdShared of Y queue behind the blocked head
      retries_wb = env.cores[6].retries;
      retries_rd = env.cores[7].retries;
      retired = env.sb.retire_retries;
      env.core_op(6, CORE_EVICT, x);
      env.core_op(7, CORE_LOAD, y);
      env.wait_cycles(50);
      migrate_push(page, 4 * COLORS_PER_SLICE + 2, tag);
      settle();
      if (stopped) return;

      // COMMIT ends on the rename answers and RELEASE ends, but every RenameAck
      // to S is still queued behind the old-name requests
      wait_until_renamed(page);
      wait_not_moving(page);
      env.wait_cycles(300);
      expect_open(page, "while every RenameAck waited behind S's blocked ingress");
      tsp_log::check(env.cores[6].wbuf.exists(pa_key(x)), "core 6's WriteBack of X was answered while S's ingress was blocked");

      env.mem.rd_hold.delete();
      wait_tag(tag);
      env.wait_quiet();
      if (stopped) return;
      tsp_log::check(env.cores[6].retries > retries_wb, "core 6's old-name WriteBack was not retried by S's retiring entry");
      tsp_log::check(env.cores[7].retries > retries_rd, "core 7's old-name RdShared was not retried by S's retiring entry");
      tsp_log::check(env.sb.retire_retries - retired >= 2,
                     $sformatf("%0d Retry from S's retiring entry, expected the old-name WriteBack and RdShared",
                               env.sb.retire_retries - retired));

      // the store of core 6 reaches another core from D, under the one name
      env.core_op(9, CORE_LOAD, x);
      env.core_op(10, CORE_LOAD, y);
      env.wait_quiet();
      mig_checks();
    endtask
  endclass

  // ==========================================================================
  // mig_release_load (review row 17): 16 cores load and store the page at the
  // full rate through RELEASE, and the move still completes within its bound
  // ==========================================================================
  class test_mig_release_load extends tsp_mig_test;
    // The move budget of 400 cycles, plus 16 cores x 8 outstanding requests
    // ahead of the last RenameAck at one acceptance per cycle (128), plus the
    // hold buffer's 32 forwards and 32 issues at up to three cycles each (192),
    // rounded up to leave room for the page's own Retry traffic.
    int unsigned bound_cycles = 1000;

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t pool[$];
      longint       pushed;
      longint       not_moving;
      longint       retries;
      int           tag;
      page = page_at(10 * COLORS_PER_SLICE + 6, 241);
      warm_page(page, 64, 16, 0);
      for (int l = 0; l < LINES_PER_PAGE; l++) pool.push_back(pl(page, l));
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 100;
        env.cores[c].store_pct = 20;
        env.cores[c].capacity = 16;
        env.cores[c].drop_after_load = 1'b1;
        env.cores[c].max_outstanding = 8;
        env.cores[c].random_on = 1'b1;
      end
      env.wait_cycles(200);

      retries = env.sb.move_retries;
      migrate_push(page, 1 * COLORS_PER_SLICE + 12, tag);
      if (tag < 0) return;
      pushed = pushed_at[tag];
      wait_until_renamed(page);
      wait_not_moving(page, 20000);
      not_moving = tsp_log::cycle - pushed;
      wait_tag(tag, 20000);
      if (stopped) return;
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      tsp_log::info($sformatf("page %h under full load: not moving by %0d cycles after the push (TT_LOOKUP), completed after %0d cycles (bound %0d), %0d Retry during the move",
                              page, not_moving, last_move_cycles, bound_cycles, env.sb.move_retries - retries));
      tsp_log::check(last_move_cycles <= bound_cycles,
                     $sformatf("move of page %h under full load completed after %0d cycles, bound %0d", page,
                               last_move_cycles, bound_cycles));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_release_hold_full (review row 18): RELEASE of a move whose hold
  // buffer in S is full (32 held requests)
  // ==========================================================================
  class test_mig_release_hold_full extends tsp_mig_test;
    // COMMIT's end to D's end of RELEASE: S's forwards at one per cycle, D's
    // issues of those and of up to 32 requests of its own hold buffer at one
    // migration-class turn (at most three cycles) each, and 32 cycles for S's
    // and D's MIG_RELEASE and the probe's TtLookup round trip. S forwards more
    // than its 32 held requests when old-name requests still queued in its
    // ingress reach the filter check after the first forwards have freed
    // entries, so the bound is taken from the count of forwards.
    function int unsigned bound_cycles(int unsigned forwards);
      return forwards + 3 * (forwards + 32) + 32;
    endfunction

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t         page;
      tsp_pa_line_t pool[$];
      tsp_ref_move  m;
      longint       release_time;
      int           tag;
      page = page_at(12 * COLORS_PER_SLICE + 5, 251);
      warm_page(page, 64, 16, 0);
      for (int l = 0; l < LINES_PER_PAGE; l++) pool.push_back(pl(page, l));

      // MOVE waits for tokens while cores 0-13 fill S's hold buffer
      set_tokens(32'h100, 0);
      migrate_push(page, 7 * COLORS_PER_SLICE + 9, tag);
      settle();
      if (stopped) return;
      m = move_of(page);
      for (int c = 0; c < 14; c++) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 100;
        env.cores[c].store_pct = 30;
        env.cores[c].capacity = 64;
        env.cores[c].max_outstanding = 8;
        env.cores[c].random_on = 1'b1;
      end
      env.wait_cycles(400);
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      env.wait_cycles(100);
      tsp_log::check(env.sb.move_retries > 0, "no request met a full hold buffer");

      set_tokens(TOKEN_RATE_RESET, TOKEN_DEPTH_RESET);
      release_probe(page, 14);
      wait_release(m);
      wait_tag(tag);
      if (stopped || m == null || m.release_by < 0) return;
      release_time = m.release_by - m.answered;
      tsp_log::info($sformatf("page %h with %0d held requests forwarded: RELEASE in D ended %0d cycles after the last rename answer (last TtLookup Retry %0d cycles after it), bound %0d; RELEASE ended %0d cycles and the completion %0d cycles after the push",
                              page, m.forwarded, release_time, m.release_after < 0 ? -1 : m.release_after - m.answered,
                              bound_cycles(m.forwarded), m.release_by - m.pushed, last_move_cycles));
      tsp_log::check(m.forwarded >= 32, $sformatf("%0d requests held in S and answered by D, expected at least a full hold buffer of 32",
                                                  m.forwarded));
      tsp_log::check(release_time <= bound_cycles(m.forwarded),
                     $sformatf("RELEASE with a full hold buffer took %0d cycles after the last rename answer, bound %0d for %0d forwards",
                               release_time, bound_cycles(m.forwarded), m.forwarded));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // mig_mask_after_cpl (review row 19): the old color leaves the partition's
  // mask as soon as the move completes, while an old-name store was queued to S
  // ==========================================================================
  class test_mig_mask_after_cpl extends tsp_mig_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task mig_body();
      u64_t                page;
      tsp_pa_line_t        line;
      tsp_color_t          from;
      tsp_color_t          dest;
      bit [NUM_COLORS-1:0] mask;
      bit [31:0]           viol;
      int unsigned         s;
      int unsigned         core;
      longint              retired;
      int                  tag;
      s = 9;
      core = 3;
      page = page_at(s * COLORS_PER_SLICE + 4, 261);
      from = color_of(page);
      dest = 2 * COLORS_PER_SLICE + 8;
      line = pl(page, 40);
      warm_page(page, 48, 8, 0);
      mask = '1;
      mask[from] = 1'b0;

      // core 3's old-name store waits on the mesh to S, its RenameAck behind it
      retired = env.sb.retire_retries;
      env.mesh.req_hold[s][core] = 1'b1;
      env.core_op(core, CORE_STORE, line, 2);
      env.wait_cycles(20);
      migrate_push(page, dest, tag);
      settle();
      if (stopped) return;
      wait_until_renamed(page);
      wait_not_moving(page);

      // the page still retires: a second MIGRATE is refused, the first stays open
      migrate(page, 5 * COLORS_PER_SLICE + 1);
      env.wait_cycles(300);
      expect_open(page, "while core 3's old-name store was still queued to S");
      if (move_of(page) == null) env.set_part_mask(env.cores[core].part, mask);

      // software takes the old color away at the completion
      env.mesh.req_hold[s][core] = 1'b0;
      wait_tag(tag);
      env.set_part_mask(env.cores[core].part, mask);
      tsp_log::check(env.sb.retire_retries > retired,
                     "core 3's old-name store was not answered with Retry by S's retiring entry before the completion");
      env.wait_quiet();
      if (stopped) return;
      env.apb.rd(16'h0020, viol);
      tsp_log::check(env.cores[core].errors.size() == 0 && env.model.viol_count == 0 && viol == 0,
                     $sformatf("core %0d's old-name store failed the partition check (%0d Error responses, VIOL_COUNT %0d)",
                               core, env.cores[core].errors.size(), viol));
      env.check_fault_log();
      env.set_part_mask(env.cores[core].part, '1);
      env.core_op(0, CORE_LOAD, line);
      env.wait_quiet();
    endtask
  endclass

  function automatic tsp_test create_mig_test(string name, tsp_env env);
    case (name)
      "mig_random":             begin test_mig_random t = new(env);             return t; end
      "mig_bandwidth":          begin test_mig_bandwidth t = new(env);          return t; end
      "mig_one_slice":          begin test_mig_one_slice t = new(env);          return t; end
      "mig_dma":                begin test_mig_dma t = new(env);                return t; end
      "mig_dma_write_moving":   begin test_mig_dma_write_moving t = new(env);   return t; end
      "mig_late_old_name":      begin test_mig_late_old_name t = new(env);      return t; end
      "mig_tt_full_victim":     begin test_mig_tt_full_victim t = new(env);     return t; end
      "mig_swap":               begin test_mig_swap t = new(env);               return t; end
      "mig_ecc":                begin test_mig_ecc t = new(env);                return t; end
      "mig_reset":              begin test_mig_reset t = new(env);              return t; end
      "mig_rename_order":       begin test_mig_rename_order t = new(env);       return t; end
      "mig_replay_filter":      begin test_mig_replay_filter t = new(env);      return t; end
      "mig_dma_same_id":        begin test_mig_dma_same_id t = new(env);        return t; end
      "mig_stale_tlb_victim":   begin test_mig_stale_tlb_victim t = new(env);   return t; end
      "mig_hold_full":          begin test_mig_hold_full t = new(env);          return t; end
      "mig_warm_dest":          begin test_mig_warm_dest t = new(env);          return t; end
      "mig_ttlookup_retry":     begin test_mig_ttlookup_retry t = new(env);     return t; end
      "mig_ttresp_after_rename": begin test_mig_ttresp_after_rename t = new(env); return t; end
      "mig_hold_wbb":           begin test_mig_hold_wbb t = new(env);           return t; end
      "mig_stale_evict":        begin test_mig_stale_evict t = new(env);        return t; end
      "mig_mask_commit":        begin test_mig_mask_commit t = new(env);        return t; end
      "mig_hold_answer":        begin test_mig_hold_answer t = new(env);        return t; end
      "mig_fence_order":        begin test_mig_fence_order t = new(env);        return t; end
      "mig_release_load":       begin test_mig_release_load t = new(env);       return t; end
      "mig_release_hold_full":  begin test_mig_release_hold_full t = new(env);  return t; end
      "mig_mask_after_cpl":     begin test_mig_mask_after_cpl t = new(env);     return t; end
      default:                  return null;
    endcase
  endfunction
