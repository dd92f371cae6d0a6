// ============================================================================
// tsp_mig_load_tests.svh : moves under saturating demand and I/O errors
// ============================================================================

  // ==========================================================================
  // mig_bandwidth_sat: use case 4 between two slices, with demand that offers
  // a request to S and to D in every cycle
  // ==========================================================================
  class test_mig_bandwidth_sat extends tsp_mig_measure;
    function new(tsp_env env);
      super.new(env);
      saturate = 1'b1;
    endfunction

    // One line in each of 240 sets of S and of D, in every color of the slice
    // but the page's, so that the demand is not held to one bank or a few sets.
    virtual function void other_lines(tsp_color_t from, tsp_color_t dest, output tsp_pa_line_t others[$]);
      for (int lc = 0; lc < COLORS_PER_SLICE; lc++)
        for (int l = 0; l < 16; l++) begin
          if (lc != from % COLORS_PER_SLICE)
            others.push_back(make_pa(40, from / COLORS_PER_SLICE * COLORS_PER_SLICE + lc, l));
          if (lc != dest % COLORS_PER_SLICE)
            others.push_back(make_pa(40, dest / COLORS_PER_SLICE * COLORS_PER_SLICE + lc, 16 + l));
        end
    endfunction

    // Every core but the probe loads at full rate with deep miss queues.
    virtual function void demand_on(tsp_pa_line_t others[$]);
      for (int c = 0; c < NUM_CORES; c++) begin
        if (c == probe_core) continue;
        env.cores[c].pool = others;
        env.cores[c].rate_pct = 100;
        env.cores[c].store_pct = 0;
        env.cores[c].drop_after_load = 1'b1;
        env.cores[c].capacity = 128;
        env.cores[c].max_outstanding = 64;
        env.cores[c].random_on = 1'b1;
      end
    endfunction

    virtual task mig_body();
      measure(page_at(2 * COLORS_PER_SLICE + 7, 11), 9 * COLORS_PER_SLICE + 4, "saturated, slice 2 to slice 9");
    endtask
  endclass

  // ==========================================================================
  // io_burst_bad_mid: an I/O read burst across a move, whose lookup after the
  // move meets an uncorrectable translation-table entry
  // ==========================================================================
  class test_io_burst_bad_mid extends tsp_mig_test;
    string  tt_path;
    longint injected_at = -1;
    longint moving_at = -1;
    bit     watched;

    // Once the entry is uncorrectable every lookup of the page meets it, so
    // the final read-back over I/O is left out. The second burst reads the
    // other page.
    function new(tsp_env env);
      super.new(env);
      read_back = 1'b0;
    endfunction

    // the translation-table RAM, one row per set with way w at [44w+43:44w]
    function bit find_tt_ram();
      foreach (ram_registry[path])
        if (ram_registry[path].width == tsp_tt_pkg::TT_ROW_BITS && ram_registry[path].depth == tsp_tt_pkg::TT_SETS) begin
          tt_path = path;
          return 1'b1;
        end
      return 1'b0;
    endfunction

    function tsp_tt_pkg::tsp_tt_entry_t tt_entry(tsp_ram_word_t row, int unsigned way);
      return tsp_tt_pkg::tsp_tt_entry_t'(row[way*tsp_tt_pkg::TT_CODE_W +: tsp_tt_pkg::TT_ENTRY_W]);
    endfunction

    function int tt_way(tsp_ram_word_t row, u64_t page);
      for (int w = 0; w < tsp_tt_pkg::TT_WAYS; w++) begin
        tsp_tt_pkg::tsp_tt_entry_t e;
        e = tt_entry(row, w);
        if (e.valid && e.tag == tsp_tt_pkg::tsp_tt_tag_t'(page >> tsp_tt_pkg::TT_SET_W)) return w;
      end
      return -1;
    endfunction

    // Two color bits of the page's entry are flipped in the first cycle its
    // moving mark is seen clear, before the I/O port can look the page up
    // again.
    task inject_after_release(u64_t page, tsp_color_t dest, longint limit);
      longint start;
      int unsigned row_index;
      start = tsp_log::cycle;
      row_index = env.model.tt_set_of(page);
      while (tsp_log::cycle - start < limit) begin
        tsp_ram_word_t row;
        int way;
        env.bd.peek(tt_path, row_index, row);
        way = tt_way(row, page);
        if (way >= 0) begin
          tsp_tt_pkg::tsp_tt_entry_t e;
          e = tt_entry(row, way);
          if (e.moving && moving_at < 0) moving_at = tsp_log::cycle;
          if (!e.moving && moving_at >= 0) begin
            tsp_log::check(e.color == dest, $sformatf("page %h left moving with color %h, expected %h", page, e.color, dest));
            row[way*tsp_tt_pkg::TT_CODE_W + 0] = ~row[way*tsp_tt_pkg::TT_CODE_W + 0];
            row[way*tsp_tt_pkg::TT_CODE_W + 1] = ~row[way*tsp_tt_pkg::TT_CODE_W + 1];
            env.bd.poke(tt_path, row_index, row);
            env.dma.tt_ue_set[row_index] = 1'b1;
            injected_at = tsp_log::cycle;
            return;
          end
        end
        env.wait_cycles(1);
      end
      tsp_log::fail($sformatf("translation-table entry of page %h %s within %0d cycles", page,
                              moving_at < 0 ? "never seen moving" : "still moving", limit));
    endtask

    virtual task mig_body();
      u64_t         page;
      u64_t         other;
      tsp_color_t   dest;
      tsp_dma_burst first;
      tsp_dma_burst second;
      tsp_dma_burst behind[$];
      int           tag;
      int           okay;
      int           bad;
      int           okay_after_bad;
      bit [31:0]    count;
      bit [31:0]    value;
      bit [31:0]    rec[3];
      int           records;
      longint       start;

      if (!find_tt_ram()) begin
        tsp_log::fail($sformatf("translation-table RAM (%0d x %0d) not among the RAM probes", tsp_tt_pkg::TT_SETS,
                                tsp_tt_pkg::TT_ROW_BITS));
        return;
      end
      page = page_at(3 * COLORS_PER_SLICE + 5, 61);
      other = page_at(6 * COLORS_PER_SLICE + 9, 62);
      dest = 10 * COLORS_PER_SLICE + 2;
      tsp_log::check(env.model.tt_set_of(page) != env.model.tt_set_of(other), "both pages in one translation-table set");
      warm_page(page, LINES_PER_PAGE, 16, 0);
      warm_page(other, 8, 4, 5);
      // a burst left open by the fault fails in 40,000 cycles, not at the
      // default watchdog, because the bridge's assertions report every cycle
      env.watchdog_limit = tsp_log::cycle + 40000;

      // a 64-beat read of the page, and behind it a read of another page
      first = dma_burst(1'b0, 8'h21, pl(page, 0), LINES_PER_PAGE, 1'b0);
      second = dma_burst(1'b0, 8'h22, pl(other, 0), 8, 1'b0);
      env.dma.push(first);
      env.dma.push(second);

      // R held after four beats, so that the move starts in mid-burst
      start = tsp_log::cycle;
      while (first.resp.size() < 4 && tsp_log::cycle - start < 2000) env.wait_cycles(1);
      tsp_log::check(first.resp.size() >= 4, "first burst returned fewer than four beats in 2000 cycles");
      env.dma.bp_pct = 100;
      migrate_push(page, dest, tag);
      settle();
      if (stopped) return;
      fork
        begin
          inject_after_release(page, dest, 20000);
          watched = 1'b1;
        end
      join_none
      wait_until_renamed(page);
      env.dma.bp_pct = 0;
      while (!watched) env.wait_cycles(1);
      tsp_log::info($sformatf("page %h: entry moving %0d cycles after the push, uncorrectable from %0d, with %0d beats returned",
                              page, moving_at - pushed_at[tag], injected_at - pushed_at[tag], first.resp.size()));

      env.wait_dma(20000);
      if (!first.done || !second.done) begin
        tsp_log::fail($sformatf("I/O reads not complete 20000 cycles after the error: first burst %0d of 64 beats, second %0d of 8",
                                first.resp.size(), second.resp.size()));
        env.finish();
      end

      // OKAY beats with their data, then SLVERR to the end of the burst
      foreach (first.resp[i]) begin
        if (first.resp[i] == 2'b00) begin
          okay++;
          if (bad > 0) okay_after_bad++;
        end else bad++;
      end
      tsp_log::info($sformatf("first burst: %0d beats OKAY, then %0d SLVERR, %0d OKAY after the first SLVERR", okay, bad,
                              okay_after_bad));
      tsp_log::check(okay >= 4 && bad >= 1 && okay_after_bad == 0,
                     $sformatf("first burst: %0d beats OKAY and %0d SLVERR (%0d OKAY after an SLVERR), expected 4 or more OKAY, then SLVERR to the end",
                               okay, bad, okay_after_bad));
      behind.push_back(second);
      check_bursts_okay(behind, "behind a burst that met an uncorrectable translation-table entry");

      // TT_UE records of the page's lookups, and nothing else
      wait_tag(tag);
      env.apb.rd(16'h0050, count);
      for (int i = 0; i < count; i++) begin
        env.apb.rd(16'h0040, rec[0]);
        env.apb.rd(16'h0044, rec[1]);
        env.apb.rd(16'h0048, rec[2]);
        env.apb.wr(16'h004C, 32'h1);
        tsp_log::check(rec[0][31] && tsp_fault_e'(rec[0][27:24]) == FAULT_TT_UE && rec[0][20:16] == NUM_SLICES + 1 &&
                       {rec[2][17:0], rec[1]} == tsp_line_t'(page) << LINE_IN_PAGE_W,
                       $sformatf("fault record %0d: word 0 %h, line %h, expected TT_UE of unit %0d for page %h", i, rec[0],
                                 {rec[2][17:0], rec[1]}, NUM_SLICES + 1, page));
        records++;
      end
      tsp_log::check(records >= 1, "no TT_UE record for the lookup that met the uncorrectable entry");
      env.apb.rd(16'h001C, value);
      tsp_log::check(value == records, $sformatf("UE_COUNT %0d with %0d TT_UE records", value, records));
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[1], "IRQ_STATUS.FATAL not set");
    endtask
  endclass

  function automatic tsp_test create_load_test(string name, tsp_env env);
    case (name)
      "mig_bandwidth_sat": begin test_mig_bandwidth_sat t = new(env); return t; end
      "io_burst_bad_mid":  begin test_io_burst_bad_mid t = new(env);  return t; end
      default:             return null;
    endcase
  endfunction
