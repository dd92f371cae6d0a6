// ============================================================================
// tsp_rrpv_tests.svh : replacement order around I/O writes
// ============================================================================

  // ==========================================================================
  // rrpv_io_merge: 15 lines fill a set, a 16th line W enters the last way,
  // the 15 are hit, and a 17th line picks its victim by SRRIP. W enters by a
  // one-word I/O write miss, a core read, a full I/O write, a one-word I/O
  // write hit, or a one-word write miss followed by an I/O read of W.
  // ==========================================================================
  typedef enum int {
    W_IO_PARTIAL,
    W_CORE_READ,
    W_IO_FULL,
    W_IO_HIT,
    W_IO_READ_BACK
  } tsp_w_entry_e;

  typedef struct {
    int unsigned  slice;
    int unsigned  color;      // local color
    int unsigned  line;       // line within the page
    int unsigned  word;       // word of a one-word write
    tsp_w_entry_e entry;
    int unsigned  core;       // the case uses this core and the next
  } tsp_rrpv_case_t;

  class test_rrpv_io_merge extends tsp_test;
    localparam int unsigned Filled   = 15;
    localparam int unsigned FirstTag = 'h140;

    tsp_rrpv_case_t cases[$];
    int unsigned    next_id;

    function new(tsp_env env);
      super.new(env);
      // slice, color, line, word, entry, core
      cases.push_back('{2,  3,  5,  0, W_IO_PARTIAL,   0});
      cases.push_back('{7,  9,  40, 3, W_IO_PARTIAL,   2});
      cases.push_back('{7,  2,  11, 7, W_IO_PARTIAL,   4});
      cases.push_back('{12, 15, 63, 5, W_IO_PARTIAL,   6});
      cases.push_back('{5,  6,  22, 0, W_CORE_READ,    8});
      cases.push_back('{9,  12, 8,  0, W_IO_FULL,      10});
      cases.push_back('{0,  1,  33, 2, W_IO_HIT,       12});
      cases.push_back('{13, 4,  50, 6, W_IO_READ_BACK, 14});
    endfunction

    // line i of the case's set: 0 to 14 fill, 15 is W, 16 the 17th line
    function tsp_pa_line_t case_line(tsp_rrpv_case_t c, int unsigned i);
      return line_at(c.slice, c.color, FirstTag + i, c.line);
    endfunction

    function tsp_set_t case_set(tsp_rrpv_case_t c);
      return line_set(env.model.name_of(case_line(c, 0)));
    endfunction

    // ------------------------------------------------------------------------
    // Requests
    // ------------------------------------------------------------------------
    // loads of the lines, each given back by Evict, spread over two cores
    task read_lines(tsp_rrpv_case_t c, int unsigned first, int unsigned last);
      for (int i = first; i <= last; i++) env.core_op(c.core + i % 2, CORE_LOAD, case_line(c, i));
      for (int i = first; i <= last; i++) env.core_op(c.core + i % 2, CORE_EVICT, case_line(c, i));
    endtask

    function tsp_dma_burst io_burst(bit write, tsp_pa_line_t pa, tsp_byte_mask_t strb);
      tsp_dma_burst   b;
      tsp_line_data_t d;
      b = new();
      b.write = write;
      b.id = 8'(next_id++ % 16);
      b.addr = {pa, 6'd0};
      b.len = 0;
      b.part = 4'd0;
      b.ordered = 1'b1;
      if (write) begin
        for (int w = 0; w < WORDS_PER_LINE; w++) d[w*WORD_BITS +: WORD_BITS] = env.chk.next_value(17);
        b.data.push_back(d);
        b.strb.push_back(strb);
      end
      return b;
    endfunction

    task run_bursts(tsp_dma_burst bursts[$]);
      foreach (bursts[i]) env.dma.push(bursts[i]);
      env.wait_dma();
      env.wait_quiet();
      foreach (bursts[i])
        tsp_log::check(bursts[i].done && bursts[i].resp.size() == 1 && bursts[i].resp[0] == 2'b00,
                       $sformatf("I/O %s of PA %h: done %b, response %0d", bursts[i].write ? "write" : "read",
                                 bursts[i].addr, bursts[i].done, bursts[i].resp.size() > 0 ? bursts[i].resp[0] : 2'b11));
    endtask

    // ------------------------------------------------------------------------
    // Set state against the model
    // ------------------------------------------------------------------------
    function string line_name(tsp_rrpv_case_t c, tsp_line_t line);
      for (int i = 0; i <= Filled + 1; i++)
        if (env.model.name_of(case_line(c, i)) == line)
          return i == Filled ? "W" : $sformatf("line %0d", i);
      return $sformatf("line %h", line);
    endfunction

    // Every way of the set in the tag array, read once traffic has drained,
    // against the model: valid, tag, dirty, directory state and RRPV. One
    // failure per set names its first differing ways.
    task check_set(int unsigned k, string when);
      tsp_rrpv_case_t c;
      tsp_ref_set     set;
      int unsigned    wrong;
      string          diffs;
      c = cases[k];
      set = env.model.get_set(c.slice, case_set(c));
      if (!set.exact) begin
        tsp_log::fail($sformatf("case %0d: the model lost exact tracking of slice %0d set %0d %s", k, c.slice,
                                case_set(c), when));
        return;
      end
      for (int w = 0; w < NUM_WAYS; w++) begin
        tsp_tag_entry_t e;
        tsp_ref_way     m;
        bit             same;
        env.bd.tag_entry(c.slice, case_set(c), w, e);
        m = set.ways[w];
        same = e.valid == m.valid && e.rrpv == tsp_rrpv_t'(m.rrpv) && !e.busy;
        if (m.valid)
          same &= e.tag == line_tag(m.line) && e.dirty == m.dirty && e.sharers == m.sharers &&
                  e.owner_valid == m.owner_valid;
        if (same) continue;
        wrong++;
        if (wrong <= 3)
          diffs = {diffs, $sformatf("; way %0d holds %s dirty %b busy %b rrpv %0d, model %s", w,
                                    e.valid ? line_name(c, tag_set_to_line(e.tag, c.slice, case_set(c))) : "nothing",
                                    e.dirty, e.busy, e.rrpv,
                                    m.valid ? $sformatf("%s dirty %b rrpv %0d", line_name(c, m.line), m.dirty, m.rrpv)
                                            : $sformatf("nothing rrpv %0d", m.rrpv))};
      end
      tsp_log::check(wrong == 0, $sformatf("case %0d (%s) slice %0d set %0d %s: %0d ways differ from the model%s", k,
                                           c.entry.name(), c.slice, case_set(c), when, wrong, diffs));
    endtask

    task check_sets(string when);
      if (!backdoor_complete()) return;
      foreach (cases[k]) check_set(k, when);
    endtask

    // ------------------------------------------------------------------------
    // Steps
    // ------------------------------------------------------------------------
    virtual task body();
      tsp_dma_burst bursts[$];

      // 15 fills, way 15 aged to 3
      foreach (cases[k]) read_lines(cases[k], 0, Filled - 1);
      env.wait_quiet();
      check_sets("after the fills");

      // W by a core read, also ahead of the write hit
      foreach (cases[k])
        if (cases[k].entry inside {W_CORE_READ, W_IO_HIT}) read_lines(cases[k], Filled, Filled);
      env.wait_quiet();

      // W by an I/O write
      foreach (cases[k]) begin
        tsp_byte_mask_t strb;
        if (cases[k].entry == W_CORE_READ) continue;
        strb = cases[k].entry == W_IO_FULL ? '1 : tsp_byte_mask_t'(64'hFF) << (8 * cases[k].word);
        bursts.push_back(io_burst(1'b1, case_line(cases[k], Filled), strb));
      end
      run_bursts(bursts);

      // the write's own read
      bursts.delete();
      foreach (cases[k])
        if (cases[k].entry == W_IO_READ_BACK) bursts.push_back(io_burst(1'b0, case_line(cases[k], Filled), '0));
      run_bursts(bursts);
      check_sets("after W entered");

      // hits on the 15
      foreach (cases[k]) read_lines(cases[k], 0, Filled - 1);
      env.wait_quiet();
      check_sets("after the hits");

      // the 17th line takes the victim
      foreach (cases[k]) read_lines(cases[k], Filled + 1, Filled + 1);
      env.wait_quiet();
      foreach (cases[k]) begin
        tsp_ref_set set;
        set = env.model.get_set(cases[k].slice, case_set(cases[k]));
        tsp_log::info($sformatf("case %0d (%s, slice %0d set %0d): the model %s W", k, cases[k].entry.name(),
                                cases[k].slice, case_set(cases[k]),
                                set.find(env.model.name_of(case_line(cases[k], Filled))) >= 0 ? "keeps" : "evicts"));
      end
      check_sets("after the 17th line");

      // the 15 and W again
      foreach (cases[k]) read_lines(cases[k], 0, Filled);
      env.wait_quiet();
      check_sets("after the second reads");
      foreach (cases[k]) begin
        int unsigned colors[$];
        colors.push_back(cases[k].color);
        check_counters(cases[k].slice, colors);
      end
    endtask
  endclass

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function automatic tsp_test create_rrpv_test(string name, tsp_env env);
    case (name)
      "rrpv_io_merge": begin test_rrpv_io_merge t = new(env); return t; end
      default:         return null;
    endcase
  endfunction
