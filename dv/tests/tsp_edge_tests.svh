// ============================================================================
// tsp_edge_tests.svh : I/O stalls, I/O counters, same-color MIGRATE, victim UE
// ============================================================================

  // ==========================================================================
  // dma_rd_wr_pages: read and write bursts open together on two pages of two
  // slices, so that a read's line request waits on one slice while write
  // beats flow to the other
  // ==========================================================================
  class test_dma_rd_wr_pages extends tsp_test;
    localparam int unsigned Bursts   = 150;
    localparam int unsigned MaxBeats = 16;
    int unsigned slices[2] = '{3, 9};

    function new(tsp_env env);
      super.new(env);
    endfunction

    function tsp_dma_burst burst(bit write, tsp_pa_line_t first, int unsigned beats);
      tsp_dma_burst b;
      b = new();
      b.write = write;
      b.id = 8'($urandom_range(15));
      b.addr = {first, 6'd0};
      b.len = 8'(beats - 1);
      b.part = 4'd0;
      if (write)
        for (int i = 0; i < beats; i++) begin
          tsp_line_data_t d;
          for (int w = 0; w < WORDS_PER_LINE; w++) d[w*WORD_BITS +: WORD_BITS] = env.chk.next_value(18);
          b.data.push_back(d);
          b.strb.push_back($urandom_range(1) ? tsp_byte_mask_t'({$urandom, $urandom}) : '1);
        end
      return b;
    endfunction

    virtual task body();
      tsp_dma_burst bursts[$];
      int unsigned  bad;
      int unsigned  beats_total;
      int unsigned  read_beats;
      int unsigned  waits_before[2];
      int unsigned  changes_before[2];

      foreach (slices[k]) begin
        waits_before[k] = env.vif.io_rd_wait_cycles[slices[k]];
        changes_before[k] = env.vif.io_req_changes[slices[k]];
      end

      // each step opens a read on one page and a write on the other
      for (int i = 0; i < Bursts / 2; i++) begin
        for (int k = 0; k < 2; k++) begin
          int unsigned  s;
          int unsigned  beats;
          int unsigned  first;
          tsp_dma_burst b;
          s = slices[(i + k) % 2];
          beats = $urandom_range(MaxBeats, 1);
          first = $urandom_range(LINES_PER_PAGE - beats);
          b = burst(k == 1, line_at(s, 5, 30, first), beats);
          beats_total += beats;
          if (k == 0) read_beats += beats;
          bursts.push_back(b);
          env.dma.push(b);
        end
      end
      env.wait_dma(200000);
      env.wait_quiet();

      foreach (bursts[i]) begin
        int unsigned errors;
        errors = 0;
        foreach (bursts[i].resp[j]) if (bursts[i].resp[j] != 2'b00) errors++;
        if (!bursts[i].done || errors != 0) bad++;
        tsp_log::check(bursts[i].done && errors == 0,
                       $sformatf("I/O %s burst %0d (id %h, PA %h, %0d beats): done %b, %0d responses not OKAY",
                                 bursts[i].write ? "write" : "read", i, bursts[i].id, bursts[i].addr,
                                 bursts[i].len + 1, bursts[i].done, errors));
      end
      tsp_log::info($sformatf("%0d bursts of %0d beats (%0d read beats) to slices %0d and %0d, %0d not OKAY", bursts.size(),
                              beats_total, read_beats, slices[0], slices[1], bad));

      // a read line request waited at its slice while the other slice took
      // write lines, and no waiting line request changed
      foreach (slices[k]) begin
        int unsigned waited;
        int unsigned changed;
        waited = env.vif.io_rd_wait_cycles[slices[k]] - waits_before[k];
        changed = env.vif.io_req_changes[slices[k]] - changes_before[k];
        tsp_log::info($sformatf("slice %0d: %0d cycles in which a read line request waited while another slice took a write",
                                slices[k], waited));
        tsp_log::check(waited > 0, $sformatf("slice %0d: no read line request waited while another slice took a write",
                                             slices[k]));
        tsp_log::check(changed == 0, $sformatf("slice %0d: %0d I/O line requests changed or withdrawn while they waited",
                                               slices[k], changed));
      end
    endtask
  endclass

  // ==========================================================================
  // io_miss_usage: a one-word I/O write that misses, then reads of the line,
  // with hits, misses and usage read before and after each step
  // ==========================================================================
  class test_io_miss_usage extends tsp_test;
    localparam int unsigned S     = 5;
    localparam int unsigned Color = 7;
    localparam int unsigned Core  = 6;
    // epoch counters of the color by the counting rules, and the lines hit
    int unsigned hits;
    int unsigned misses;
    bit          resident[tsp_line_t];
    bit          touched[tsp_line_t];
    int unsigned cmd_tag = 8'h60;

    function new(tsp_env env);
      super.new(env);
    endfunction

    // one first lookup of a line of the color
    function void count_lookup(tsp_pa_line_t pa);
      tsp_line_t line;
      line = env.model.name_of(pa);
      if (!resident.exists(line)) begin
        misses++;
        resident[line] = 1'b1;
        return;
      end
      hits++;
      touched[line] = 1'b1;
    endfunction

    task snapshot();
      bit refused;
      push_cmd(4, cmd_tag, 0, 0, 0, refused);
      tsp_log::check(!refused, "SNAPSHOT push refused");
      expect_cpl(4, cmd_tag, 0, 0, 1'b1);
      cmd_tag++;
    endtask

    task expect_counters(string when, bit snapshot_copy, int unsigned want_hits, int unsigned want_misses,
                         int unsigned want_usage);
      bit [31:0] got[3];
      for (int kind = 0; kind < 3; kind++) env.mon_read(S, kind, Color, snapshot_copy, got[kind]);
      tsp_log::info($sformatf("%s, %s: hits %0d misses %0d usage %0d", when, snapshot_copy ? "snapshot" : "epoch", got[0],
                              got[1], got[2]));
      tsp_log::check(got[0] == want_hits && got[1] == want_misses && got[2] == want_usage,
                     $sformatf("slice %0d color %0d %s %s: hits %0d misses %0d usage %0d, expected %0d %0d %0d", S, Color,
                               snapshot_copy ? "snapshot" : "epoch", when, got[0], got[1], got[2], want_hits,
                               want_misses, want_usage));
    endtask

    task expect_now(string when);
      expect_counters(when, 1'b0, hits, misses, touched.num());
    endtask

    task io_write_word(tsp_pa_line_t pa, int unsigned word);
      tsp_dma_burst   b;
      tsp_line_data_t d;
      b = new();
      b.write = 1'b1;
      b.id = 8'h21;
      b.addr = {pa, 6'd0};
      b.len = 0;
      for (int w = 0; w < WORDS_PER_LINE; w++) d[w*WORD_BITS +: WORD_BITS] = env.chk.next_value(19);
      b.data.push_back(d);
      b.strb.push_back(tsp_byte_mask_t'(64'hFF) << (8 * word));
      env.dma.push(b);
      env.wait_dma();
      tsp_log::check(b.done && b.resp[0] == 2'b00, $sformatf("one-word I/O write of PA line %h: done %b resp %0d", pa,
                                                             b.done, b.resp.size() > 0 ? b.resp[0] : 2'b11));
      count_lookup(pa);
    endtask

    task io_read(tsp_pa_line_t pa);
      tsp_dma_burst b;
      b = new();
      b.write = 1'b0;
      b.id = 8'h22;
      b.addr = {pa, 6'd0};
      b.len = 0;
      env.dma.push(b);
      env.wait_dma();
      tsp_log::check(b.done && b.resp[0] == 2'b00, $sformatf("I/O read of PA line %h: done %b resp %0d", pa, b.done,
                                                             b.resp.size() > 0 ? b.resp[0] : 2'b11));
      count_lookup(pa);
    endtask

    task core_read(tsp_pa_line_t pa);
      env.core_op(Core, CORE_LOAD, pa);
      env.core_op(Core, CORE_EVICT, pa);
      env.wait_core(Core);
      env.wait_quiet();
      count_lookup(pa);
    endtask

    virtual task body();
      tsp_pa_line_t by_io;
      tsp_pa_line_t by_core;
      bit [31:0]    value;
      by_io = line_at(S, Color, 40, 3);
      by_core = line_at(S, Color, 40, 9);

      // a fresh epoch, then two write misses of one word each
      snapshot();
      expect_now("at the start of the epoch");
      io_write_word(by_io, 2);
      io_write_word(by_core, 5);
      env.wait_quiet();
      expect_now("after two one-word I/O write misses");
      env.mon_read(S, 3, Color, 1'b0, value);
      tsp_log::check(value == resident.num(), $sformatf("slice %0d color %0d occupancy %0d after the write misses, expected %0d",
                                                        S, Color, value, resident.num()));

      // the first hit of each line counts it in usage, the second does not
      io_read(by_io);
      expect_now("after the I/O read of the first line");
      core_read(by_core);
      expect_now("after the core read of the second line");
      io_read(by_io);
      core_read(by_core);
      expect_now("after a second read of each line");

      // the snapshot keeps the epoch and clears it
      snapshot();
      expect_counters("after SNAPSHOT", 1'b1, hits, misses, touched.num());
      expect_counters("after SNAPSHOT", 1'b0, 0, 0, 0);
    endtask
  endclass

  // ==========================================================================
  // mig_same_color: MIGRATE of a page to its current color, then TT_LOOKUP of
  // it 0 to 4 cycles later, while a core sends a TtLookup of it in every cycle
  // ==========================================================================
  class test_mig_same_color extends tsp_mig_test;
    localparam int unsigned Probe    = 5;
    localparam int unsigned MaxGap   = 4;
    localparam int unsigned Lead     = 40;
    localparam int unsigned Trail    = 70;
    localparam tsp_color_t  Unmoved  = 8'h9A;
    localparam tsp_color_t  Origin   = 8'hC5;
    localparam tsp_color_t  Moved    = 8'h14;
    bit          probing;
    int unsigned probes;
    longint      retry_cycles[$];

    function new(tsp_env env);
      super.new(env);
    endfunction

    // Two writes of CMD_PUSH with the arguments already in place. The second
    // is set up gap cycles after the cycle in which the first completes, so a
    // gap of 0 is a back-to-back APB transfer.
    task push_pair(bit [31:0] first, bit [31:0] second, int unsigned gap, output longint first_done, output bit refused);
      refused = 1'b0;
      first_done = -1;
      @(negedge env.vif.clk);
      for (int i = 0; i < 2; i++) begin
        int unsigned waited;
        env.vif.psel = 1'b1;
        env.vif.penable = 1'b0;
        env.vif.pwrite = 1'b1;
        env.vif.paddr = 16'h006C;
        env.vif.pwdata = i == 0 ? first : second;
        env.vif.pstrb = 4'hF;
        @(negedge env.vif.clk);
        env.vif.penable = 1'b1;
        for (waited = 0; waited < 200; waited++) begin
          @(posedge env.vif.clk);
          if (env.vif.pready === 1'b1) break;
        end
        if (waited == 200) tsp_log::fail("CMD_PUSH never completed");
        if (env.vif.pslverr === 1'b1) refused = 1'b1;
        if (i == 0) first_done = tsp_log::cycle;
        @(negedge env.vif.clk);
        if (i == 0 && gap == 0) continue;
        env.apb.drive_idle();
        if (i == 0) repeat (gap - 1) @(negedge env.vif.clk);
      end
    endtask

    task probe_page(u64_t page);
      longint seen;
      probes = 0;
      retry_cycles.delete();
      seen = env.cores[Probe].retries;
      while (probing) begin
        if (env.cores[Probe].tt_probe(pl(page, 0)) >= 0) probes++;
        @(negedge env.vif.clk);
        for (; seen < env.cores[Probe].retries; seen++) retry_cycles.push_back(tsp_log::cycle);
      end
    endtask

    task same_color_run(u64_t page, int unsigned gap, string what);
      tsp_color_t  color;
      bit          present;
      bit [31:0]   want_result;
      bit [95:0]   w;
      bit          refused;
      longint      done_at;
      longint      retries;
      longint      answers;
      int unsigned tag_move;
      int unsigned tag_look;
      int unsigned log_mark;
      int unsigned found;
      color = color_of(page);
      present = env.model.tt_color.exists(page);
      want_result = {22'd0, 1'b0, present, color};
      tsp_log::check(move_of(page) == null, $sformatf("page %h %s: a move is open before the run", page, what));

      env.apb.wr(16'h0060, page[31:0]);
      env.apb.wr(16'h0064, {24'd0, color});
      env.apb.wr(16'h0068, {28'd0, page[35:32]});
      tag_move = take_tag();
      tag_look = take_tag();

      // TtLookups from Lead cycles before the push to Trail after it
      retries = env.cores[Probe].retries;
      answers = env.cores[Probe].tt_resps;
      probing = 1'b1;
      fork
        probe_page(page);
      join_none
      env.wait_cycles(Lead);
      log_mark = cpl_log.size();
      push_pair({16'd0, 8'(tag_move), 4'd0, 4'd1}, {16'd0, 8'(tag_look), 4'd0, 4'd2}, gap, done_at, refused);
      tsp_log::check(!refused, $sformatf("page %h %s: MIGRATE or TT_LOOKUP push refused", page, what));
      want[tag_move] = env.model.migrate_pushed(tag_move, page, color, done_at);
      want_page[tag_move] = page;
      pushed_at[tag_move] = done_at;
      tsp_log::check(want[tag_move] == CPL_BAD_ARG,
                     $sformatf("model expects %s for a MIGRATE of page %h to its current color, not BAD_ARG",
                               want[tag_move].name(), page));

      // BAD_ARG with result 0, and TT_LOOKUP of the table as it was
      wait_tag(tag_move);
      found = 0;
      for (int i = log_mark; i < cpl_log.size(); i++)
        if (cpl_log[i][7:0] == tag_move && cpl_log[i][11:8] == 4'd1) begin
          found++;
          tsp_log::check(cpl_log[i][19:16] == CPL_BAD_ARG && cpl_log[i][63:32] == 0,
                         $sformatf("MIGRATE of page %h to its color %h %s: status %0d result %h, expected BAD_ARG and 0",
                                   page, color, what, cpl_log[i][19:16], cpl_log[i][63:32]));
        end
      tsp_log::check(found == 1, $sformatf("MIGRATE of page %h to its color %h %s: %0d completions", page, color, what,
                                           found));
      wait_cmd(tag_look, w);
      tsp_log::check(w[19:16] == CPL_OK && w[63:32] == want_result,
                     $sformatf("TT_LOOKUP of page %h pushed %0d cycles after the MIGRATE to its color %s: status %0d result %h, expected %h",
                               page, gap, what, w[19:16], w[63:32], want_result));
      while (tsp_log::cycle < done_at + Trail) env.wait_cycles(1);
      probing = 1'b0;
      env.wait_core(Probe);

      // the page was never moving, so every TtLookup gets its color
      tsp_log::info($sformatf("page %h %s, gap %0d: TT_LOOKUP result %h, %0d TtLookups, %0d TtResp, %0d Retry", page, what,
                              gap, w[63:32], probes, env.cores[Probe].tt_resps - answers,
                              env.cores[Probe].retries - retries));
      foreach (retry_cycles[i])
        tsp_log::info($sformatf("  Retry taken by core %0d %0d cycles after the MIGRATE push completed", Probe,
                                retry_cycles[i] - done_at));
      tsp_log::check(env.cores[Probe].retries == retries,
                     $sformatf("page %h %s, gap %0d: %0d TtLookups answered with Retry", page, what, gap,
                               env.cores[Probe].retries - retries));
      tsp_log::check(probes > 0 && env.cores[Probe].tt_resps - answers == probes,
                     $sformatf("page %h %s, gap %0d: %0d TtLookups sent, %0d TtResp", page, what, gap, probes,
                               env.cores[Probe].tt_resps - answers));
    endtask

    virtual task mig_body();
      u64_t bare[$];
      u64_t moved[$];
      for (int g = 0; g <= MaxGap; g++) begin
        bare.push_back(page_at(Unmoved, 60 + g));
        moved.push_back(page_at(Origin, 70 + g));
      end

      // an entry for each moved page, made by a real move
      foreach (moved[i]) begin
        warm_page(moved[i], 2, 1, i);
        migrate(moved[i], Moved);
        if (stopped) return;
      end
      env.wait_quiet();

      for (int g = 0; g <= MaxGap; g++) begin
        same_color_run(bare[g], g, "without an entry");
        if (stopped) return;
        same_color_run(moved[g], g, "with an entry");
        if (stopped) return;
      end

      // the table is as the moves left it
      foreach (bare[i]) tt_lookup(bare[i], 1'b0, "after the MIGRATE to its own color");
      foreach (moved[i]) tt_lookup(moved[i], 1'b0, "after the MIGRATE to its current color");
      foreach (moved[i]) env.core_op(i, CORE_LOAD, pl(moved[i], 1));
      foreach (bare[i]) env.core_op(i + 8, CORE_LOAD, pl(bare[i], 2));
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // ecc_victim_ue: a line that memory returned with every word poisoned is
  // made dirty by a partial store and then evicted as a victim; its DATA_UE
  // record names it, and its writeback carries the poison to memory
  // ==========================================================================
  class test_ecc_victim_ue extends tsp_test;
    localparam int unsigned Attempts = 3;
    localparam int unsigned MaxMisses = 64;

    function new(tsp_env env);
      super.new(env);
    endfunction

    // Reads and pops the whole log. Every record must be a DATA_UE of the
    // line from its slice, with core 0 and the line's partition; the count
    // of them is returned.
    task read_records(tsp_line_t line, int unsigned unit, int unsigned part, tsp_line_t other, string when,
                      output int unsigned found);
      bit [31:0] count;
      bit [31:0] rec[3];
      found = 0;
      env.apb.rd(16'h0050, count);
      for (int i = 0; i < count; i++) begin
        tsp_line_t got;
        env.apb.rd(16'h0040, rec[0]);
        env.apb.rd(16'h0044, rec[1]);
        env.apb.rd(16'h0048, rec[2]);
        env.apb.wr(16'h004C, 32'h1);
        got = {rec[2][17:0], rec[1]};
        tsp_log::info($sformatf("%s: record kind %0d unit %0d core %0d partition %0d line %h", when, rec[0][27:24],
                                rec[0][20:16], rec[0][11:8], rec[0][3:0], got));
        tsp_log::check(rec[0][31] && rec[0][27:24] == FAULT_DATA_UE && got == line && rec[0][20:16] == unit &&
                       rec[0][11:8] == 0 && rec[0][3:0] == part,
                       $sformatf("%s: record kind %0d unit %0d core %0d partition %0d line %h%s, expected DATA_UE unit %0d core 0 partition %0d line %h",
                                 when, rec[0][27:24], rec[0][20:16], rec[0][11:8], rec[0][3:0], got,
                                 got == other ? " (the missing line)" : "", unit, part, line));
        found++;
      end
    endtask

    task attempt(int unsigned s, int unsigned lc, int unsigned owner, int unsigned reader, int unsigned word);
      tsp_pa_line_t   pa;
      tsp_pa_line_t   missing;
      tsp_line_t      line;
      tsp_ref_set     set;
      tsp_version_t   v;
      tsp_poison_t    poison;
      tsp_line_data_t data;
      bit [31:0]      ue_before;
      bit [31:0]      ue_after;
      bit [31:0]      irq;
      int unsigned    at_fill;
      int unsigned    at_evict;
      int unsigned    misses;
      string          what;
      pa = line_at(s, lc, 50, 7 + s);
      line = env.model.name_of(pa);
      what = $sformatf("slice %0d line %h", s, line);
      env.apb.rd(16'h001C, ue_before);

      // memory holds the line with every word poisoned
      env.mem.mem[pa_key(pa)] = initial_line(pa);
      env.mem.mem_poison[pa_key(pa)] = '1;
      env.chk.set_current(pa, initial_line(pa), '1);

      // the owner stores one word and writes the line back
      env.core_op(owner, CORE_STORE, pa, word);
      env.core_op(owner, CORE_EVICT, pa);
      env.wait_core(owner);
      env.wait_quiet();
      v = env.chk.current(pa);
      tsp_log::check(v.poison == ~(tsp_poison_t'(1) << word),
                     $sformatf("%s: model poison %b after a store to word %0d", what, v.poison, word));
      read_records(line, s, env.cores[owner].part, line, {what, " after its fill and writeback"}, at_fill);
      tsp_log::check(at_fill == 0, $sformatf("%s: %0d records after its fill and writeback, expected none", what,
                                             at_fill));

      // misses of other pages to the set until the model evicts the line
      set = env.model.get_set(s, line_set(line));
      tsp_log::check(set.exact && set.find(line) >= 0 && set.ways[set.find(line)].dirty,
                     $sformatf("%s: model does not hold the line dirty", what));
      missing = pa;
      while (set.find(line) >= 0 && misses < MaxMisses) begin
        missing = line_at(s, lc, 51 + misses, 7 + s);
        env.core_op(reader, CORE_LOAD, missing);
        env.core_op(reader, CORE_EVICT, missing);
        env.wait_core(reader);
        env.wait_quiet();
        misses++;
      end
      tsp_log::check(set.find(line) < 0, $sformatf("%s: still resident after %0d misses to its set", what, misses));

      // the writeback carries the poison of every word not stored
      data = env.mem.peek(pa, poison);
      tsp_log::check(line_equal(data, poison, v.data, v.poison),
                     $sformatf("%s: memory image after its eviction: %s", what, env.chk.describe(data, poison, v)));
      tsp_log::check(poison == v.poison, $sformatf("%s: WUSER %b at the writeback, expected %b", what, poison, v.poison));

      read_records(line, s, env.cores[owner].part, env.model.name_of(missing),
                   $sformatf("%s evicted by the miss of %h", what, env.model.name_of(missing)), at_evict);
      tsp_log::check(at_evict == 1, $sformatf("%s: %0d DATA_UE records when it was evicted, expected 1", what,
                                              at_evict));
      env.apb.rd(16'h001C, ue_after);
      tsp_log::check(ue_after - ue_before == at_fill + at_evict,
                     $sformatf("%s: UE_COUNT grew by %0d, %0d records read", what, ue_after - ue_before,
                               at_fill + at_evict));
      env.apb.rd(16'h0010, irq);
      tsp_log::check(irq[0], $sformatf("%s: IRQ_STATUS.UE not set", what));
      env.apb.wr(16'h0010, 32'h7F);
      tsp_log::info($sformatf("%s: %0d records after the fill and writeback, %0d at the eviction after %0d misses", what,
                              at_fill, at_evict, misses));
    endtask

    virtual task body();
      for (int i = 0; i < Attempts; i++) attempt(4 + 5 * i, 10 - i, 2 + i, 9 + i, 3 * i + 1);
    endtask
  endclass

  function automatic tsp_test create_edge_test(string name, tsp_env env);
    case (name)
      "dma_rd_wr_pages": begin test_dma_rd_wr_pages t = new(env); return t; end
      "io_miss_usage":   begin test_io_miss_usage t = new(env);   return t; end
      "mig_same_color":  begin test_mig_same_color t = new(env);  return t; end
      "ecc_victim_ue":   begin test_ecc_victim_ue t = new(env);   return t; end
      default:           return null;
    endcase
  endfunction
