// ============================================================================
// tsp_adv_tests.svh : hot-page tracker and placement advisor tests
// ============================================================================

// ==========================================================================
// Base: commands, windows and the usage ledger
// ==========================================================================
class tsp_adv_test extends tsp_test;
  localparam bit [15:0] REG_ADV_WEIGHTS = 16'h003C;
  localparam bit [15:0] REG_CMD_ARG0    = 16'h0060;
  localparam bit [15:0] REG_CMD_ARG1    = 16'h0064;
  localparam bit [15:0] REG_CMD_ARG2    = 16'h0068;
  localparam bit [15:0] REG_CMD_PUSH    = 16'h006C;
  localparam bit [15:0] REG_CPL0        = 16'h0070;
  localparam bit [15:0] REG_CPL1        = 16'h0074;
  localparam bit [15:0] REG_CPL_POP     = 16'h0078;
  localparam bit [15:0] REG_CPL2        = 16'h007C;
  localparam bit [15:0] REG_TRK_SEL     = 16'h0088;
  localparam bit [15:0] REG_TRK_DATA    = 16'h008C;
  localparam bit [15:0] REG_ADV_MASK    = 16'h0100;

  localparam int unsigned OP_ADVISE   = 3;
  localparam int unsigned OP_SNAPSHOT = 4;

  // usage ledger: lines in the cache, loads of this epoch, and the last snapshot
  bit              present[u64_t];
  int unsigned     epoch_loads[u64_t];
  longint unsigned usage_snap[NUM_COLORS];

  bit [NUM_COLORS-1:0] adv_mask;
  bit [31:0]           adv_weights;
  int unsigned         next_tag;
  int unsigned         page_serial;

  function new(tsp_env env);
    super.new(env);
    env.trk_model_on = 1'b1;
    foreach (usage_snap[c]) usage_snap[c] = 0;
    adv_mask = '1;
    adv_weights = 32'h1000_1000;
    next_tag = 1;
    page_serial = 0;
  endfunction

  // every core reads through: each load is one RdShared
  function void read_through();
    foreach (env.cores[c]) begin
      env.cores[c].drop_after_load = 1'b1;
      env.cores[c].capacity = 4096;
      env.cores[c].max_outstanding = 8;
    end
  endfunction

  function void load(int unsigned core, tsp_pa_line_t pa, int unsigned times = 1);
    repeat (times) env.core_op(core, CORE_LOAD, pa);
    if (!epoch_loads.exists(pa_key(pa))) epoch_loads[pa_key(pa)] = 0;
    epoch_loads[pa_key(pa)] += times;
  endfunction

  // A line that was absent is hit from its second load of the epoch, one that
  // was present from its first, whatever the order of the loads.
  function void close_epoch();
    foreach (usage_snap[c]) usage_snap[c] = 0;
    foreach (epoch_loads[k]) begin
      bit hit;
      hit = present.exists(k) ? epoch_loads[k] >= 1 : epoch_loads[k] >= 2;
      if (hit) usage_snap[pa_color(key_pa(k))]++;
      if (epoch_loads[k] >= 1) present[k] = 1'b1;
    end
    epoch_loads.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  task write_args(bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2);
    env.apb.wr(REG_CMD_ARG0, arg0);
    env.apb.wr(REG_CMD_ARG1, arg1);
    env.apb.wr(REG_CMD_ARG2, arg2);
  endtask

  task push(int unsigned opcode, int unsigned tag);
    bit refused;
    env.apb.write(REG_CMD_PUSH, {16'd0, 8'(tag), 4'd0, 4'(opcode)}, refused);
    tsp_log::check(!refused, $sformatf("push of opcode %0d tag %h refused", opcode, tag));
  endtask

  task take_cpl(output bit [31:0] cpl0, output bit [31:0] cpl1, output bit [31:0] cpl2);
    longint start;
    start = tsp_log::cycle;
    do env.apb.rd(REG_CPL0, cpl0);
    while (!cpl0[31] && tsp_log::cycle - start < 5000);
    env.apb.rd(REG_CPL1, cpl1);
    env.apb.rd(REG_CPL2, cpl2);
    tsp_log::check(cpl0[31], "no completion within 5000 cycles");
    if (cpl0[31]) env.apb.wr(REG_CPL_POP, 32'h1);
  endtask

  // SNAPSHOT on a quiet design: every tracker halves, the ledger closes its epoch
  task snapshot(int unsigned tag = 8'h5A);
    bit [31:0] cpl[3];
    write_args(0, 0, 0);
    push(OP_SNAPSHOT, tag);
    take_cpl(cpl[0], cpl[1], cpl[2]);
    tsp_log::check(cpl[0][19:16] == 0 && cpl[0][11:8] == OP_SNAPSHOT && cpl[0][7:0] == 8'(tag),
                   $sformatf("SNAPSHOT completion %h", cpl[0]));
    foreach (env.trk[s]) env.trk[s].snapshot();
    close_epoch();
  endtask

  task set_mask(bit [NUM_COLORS-1:0] mask);
    for (int w = 0; w < NUM_COLORS / 32; w++) env.apb.wr(REG_ADV_MASK + 16'(4 * w), mask[w*32 +: 32]);
    adv_mask = mask;
  endtask

  task set_weights(bit [31:0] weights);
    env.apb.wr(REG_ADV_WEIGHTS, weights);
    adv_weights = weights;
  endtask

  function tsp_adv_answer_t expected(bit core_query, int unsigned core, tsp_pa_line_t pa, tsp_color_t color);
    tsp_adv_model     model;
    tsp_core_counts_t counts;
    tsp_line_t        name;
    bit               tracked;
    model = new();
    model.set_weights(adv_weights);
    model.mask = adv_mask;
    foreach (usage_snap[c]) model.usage[c] = usage_snap[c];
    name = pa_to_line(pa, color);
    tracked = env.trk[line_slice(name)].lookup(line_page(name), counts);
    return model.advise(core_query, core, tracked, counts);
  endfunction

  // ADVISE of the page of pa under the given current color, or a core query
  task advise(string what, tsp_pa_line_t pa, tsp_color_t color, bit core_query = 1'b0, int unsigned core = 0);
    tsp_adv_answer_t exp;
    bit [31:0] cpl[3];
    bit [31:0] arg1;
    int unsigned status;
    u64_t page;
    page = pa_page(pa);
    arg1 = {16'd0, 4'(core), 3'd0, core_query, color};
    write_args(page[31:0], arg1, {28'd0, page[35:32]});
    push(OP_ADVISE, next_tag);
    exp = expected(core_query, core, pa, color);
    take_cpl(cpl[0], cpl[1], cpl[2]);
    status = cpl[0][19:16];
    tsp_log::check(cpl[0][11:8] == OP_ADVISE && cpl[0][7:0] == 8'(next_tag) &&
                   status == exp.status &&
                   cpl[1] == exp.result && cpl[2] == 0,
                   $sformatf("ADVISE %s: CPL0 %h CPL1 %h CPL2 %h, expected status %0d result %h (color %0d cost %0d)",
                             what, cpl[0], cpl[1], cpl[2], exp.status, exp.result, exp.color, exp.cost));
    tsp_log::info($sformatf("ADVISE %s: status %0d, color %0d, cost %0d", what, status, cpl[1][7:0], cpl[1][31:8]));
    next_tag = (next_tag + 1) % 256;
  endtask

  // --------------------------------------------------------------------------
  // Tracker and usage windows
  // --------------------------------------------------------------------------
  task trk_read(int unsigned slice, int unsigned entry, int unsigned word, output bit [31:0] value);
    env.apb.wr(REG_TRK_SEL, {12'd0, 4'(slice), 3'd0, 5'(entry), 5'd0, 3'(word)});
    env.apb.rd(REG_TRK_DATA, value);
  endtask

  // every entry of one slice against the model's outcomes, on a quiet design
  task check_tracker(int unsigned slice, string label);
    bit [31:0]    image[tsp_trk_model::ENTRIES][6];
    tsp_trk_model first;
    int unsigned  outcomes;
    int unsigned  failed_before;
    failed_before = tsp_log::failed;
    outcomes = env.trk[slice].outcomes.size();
    if (env.trk[slice].overflow) begin
      tsp_log::fail($sformatf("%s: slice %0d tracker undecided, late requests allowed more than %0d orders (most %0d)",
                              label, slice, tsp_trk_outcomes::MAX_OUTCOMES, env.trk[slice].most_outcomes));
      return;
    end
    foreach (image[e, w]) image[e][w] = '0;
    for (int e = 0; e < tsp_trk_model::ENTRIES; e++) begin
      bit used;
      trk_read(slice, e, 1, image[e][1]);
      used = image[e][1][31];
      foreach (env.trk[slice].outcomes[o]) if (env.trk[slice].outcomes[o].entries[e].used) used = 1'b1;
      if (!used) continue;
      for (int w = 0; w < 6; w++) if (w != 1) trk_read(slice, e, w, image[e][w]);
    end

    first = env.trk[slice].state();
    if (env.trk[slice].match(image) == 0) begin
      for (int e = 0; e < tsp_trk_model::ENTRIES; e++) begin
        for (int w = 0; w < 6; w++) begin
          bit [31:0] care;
          bit [31:0] exp;
          exp = first.word(e, w, care);
          tsp_log::check((image[e][w] & care) == (exp & care),
                         $sformatf("%s: slice %0d entry %0d word %0d reads %h, model %h (first of %0d outcomes)", label,
                                   slice, e, w, image[e][w], exp, outcomes));
        end
      end
      tsp_log::fail($sformatf("%s: slice %0d tracker window matches none of %0d outcomes", label, slice, outcomes));
    end else begin
      tsp_log::passed++;
      tsp_log::info($sformatf("%s: slice %0d tracker window matches %0d of %0d outcomes, at most %0d kept", label, slice,
                              env.trk[slice].outcomes.size(), outcomes, env.trk[slice].most_outcomes));
    end
    if (tsp_log::failed != failed_before)
      tsp_log::info($sformatf("%s: slice %0d tracker window, %0d failed checks", label, slice,
                              tsp_log::failed - failed_before));
  endtask

  task check_usage(string label);
    int unsigned wrong;
    int unsigned used;
    wrong = 0;
    used = 0;
    for (int c = 0; c < NUM_COLORS; c++) begin
      bit [31:0] value;
      env.mon_read(c / COLORS_PER_SLICE, 2, c % COLORS_PER_SLICE, 1'b1, value);
      tsp_log::check(value == usage_snap[c],
                     $sformatf("%s: snapshot usage of color %0d is %0d, ledger %0d", label, c, value, usage_snap[c]));
      if (value != usage_snap[c]) wrong++;
      if (usage_snap[c] != 0) used++;
    end
    tsp_log::info($sformatf("%s: snapshot usage of %0d colors read, %0d in use, %0d differ from the ledger",
                            label, NUM_COLORS, used, wrong));
  endtask

  // fresh page of color c, one not used before in this test
  function tsp_pa_line_t new_page(int unsigned color);
    page_serial++;
    return make_pa(page_serial + 1000, color, 0);
  endfunction

  function tsp_pa_line_t line_of(tsp_pa_line_t page_pa, int unsigned line);
    tsp_pa_line_t pa;
    pa = page_pa;
    pa[0 +: LINE_IN_PAGE_W] = LINE_IN_PAGE_W'(line);
    return pa;
  endfunction
endclass

// ==========================================================================
// adv_page: ADVISE on counts and usage that core traffic produced
// ==========================================================================
class test_adv_page extends tsp_adv_test;
  function new(tsp_env env);
    super.new(env);
  endfunction

  virtual task body();
    tsp_pa_line_t page_a;
    tsp_pa_line_t page_b;
    tsp_pa_line_t page_c;
    tsp_pa_line_t page_d;
    tsp_pa_line_t page_e;
    bit [NUM_COLORS-1:0] mask;
    int unsigned a_loads[NUM_CORES];

    read_through();
    env.watchdog_limit = 1000000;
    check_reg(REG_ADV_WEIGHTS, 32'h1000_1000, "ADV_WEIGHTS after reset");
    for (int w = 0; w < NUM_COLORS / 32; w++)
      check_reg(REG_ADV_MASK + 16'(4 * w), 32'hFFFF_FFFF, $sformatf("ADV_MASK word %0d after reset", w));

    // page A in slice 5 read by four cores, page B in slice 10 by two
    page_a = make_pa(21, 8'h53, 0);
    page_b = make_pa(22, 8'hA7, 0);
    page_c = make_pa(23, 8'h31, 0);
    page_d = make_pa(24, 8'hF0, 0);
    foreach (a_loads[k]) a_loads[k] = 0;
    a_loads[0] = 7;
    a_loads[6] = 3;
    a_loads[10] = 12;
    a_loads[15] = 1;
    foreach (a_loads[k])
      for (int i = 0; i < a_loads[k]; i++) load(k, line_of(page_a, (i + k) % 8));
    for (int i = 0; i < 20; i++) begin
      load(2, line_of(page_b, i % 5));
      load(13, line_of(page_b, (i + 2) % 5));
    end

    // usage shaped on 40 colors: u distinct lines hit twice each
    for (int i = 0; i < 40; i++) begin
      int unsigned color;
      int unsigned u;
      tsp_pa_line_t p;
      color = (i * 37 + 11) % NUM_COLORS;
      u = 1 + (i * 7) % 6;
      p = new_page(color);
      for (int l = 0; l < u; l++) load(i % NUM_CORES, line_of(p, l * 3), 2);
    end
    env.wait_quiet();
    snapshot(8'h40);
    check_usage("first epoch");
    for (int s = 0; s < NUM_SLICES; s++) check_tracker(s, "first epoch");

    // page queries: default weights, every color, then masks
    advise("page A, every color", page_a, 8'h53);
    advise("page B, every color", page_b, 8'hA7);
    mask = '0;
    mask[0 +: 64] = '1;
    set_mask(mask);
    advise("page A, slices 0 to 3", page_a, 8'h53);
    mask = '0;
    mask[8'hC4] = 1'b1;
    set_mask(mask);
    advise("page A, one color", page_a, 8'h53);
    for (int w = 0; w < NUM_COLORS / 32; w++) mask[w*32 +: 32] = $urandom;
    set_mask(mask);
    advise("page B, random mask", page_b, 8'hA7);

    // weights at their ends
    set_mask('1);
    set_weights(32'h0800_3000);
    advise("page A, alpha_A 0.5 alpha_B 3", page_a, 8'h53);
    set_weights(32'hFFFF_FFFF);
    advise("page A, weights saturated", page_a, 8'h53);
    set_weights(32'hFFFF_0000);
    advise("page B, no usage weight", page_b, 8'hA7);
    set_weights(32'h0000_FFFF);
    advise("page B, no distance weight", page_b, 8'hA7);
    set_weights(32'h0000_0000);
    advise("page A, no weight, every cost 0", page_a, 8'h53);
    set_weights(32'h1000_1000);

    // core queries
    for (int k = 0; k < NUM_CORES; k += 5) advise($sformatf("core %0d", k), page_c, 0, 1'b1, k);
    for (int w = 0; w < NUM_COLORS / 32; w++) mask[w*32 +: 32] = $urandom;
    set_mask(mask);
    advise("core 9, random mask", page_c, 0, 1'b1, 9);
    set_mask('1);

    // no result: untracked pages, a wrong current color, an empty mask
    advise("untracked page C", page_c, 8'h31);
    advise("page A under another color", page_a, 8'h54);
    set_mask('0);
    advise("page A, empty mask", page_a, 8'h53);
    advise("core 3, empty mask", page_c, 0, 1'b1, 3);
    advise("untracked page D, empty mask", page_d, 8'hF0);
    set_mask('1);

    // a count saturated at 255 in the running epoch
    page_e = make_pa(25, 8'h3C, 0);
    load(12, line_of(page_e, 1), 300);
    load(1, line_of(page_e, 2), 6);
    env.wait_quiet();
    check_tracker(3, "saturated count");
    advise("page E, count saturated", page_e, 8'h3C);
    set_weights(32'hFFFF_FFFF);
    advise("page E, count and weights saturated", page_e, 8'h3C);
    set_weights(32'h1000_1000);

    // second epoch: more reads of page A, counts halved at the snapshot
    for (int i = 0; i < 9; i++) load(3, line_of(page_a, i % 8));
    for (int i = 0; i < 4; i++) load(15, line_of(page_b, i));
    env.wait_quiet();
    snapshot(8'h41);
    check_usage("second epoch");
    check_tracker(5, "second epoch");
    check_tracker(10, "second epoch");
    advise("page A, second epoch", page_a, 8'h53);
    advise("page B, second epoch", page_b, 8'hA7);
  endtask
endclass

// ==========================================================================
// adv_empty: ADVISE with no candidate and with no tracker entry
// ==========================================================================
class test_adv_empty extends tsp_adv_test;
  function new(tsp_env env);
    super.new(env);
  endfunction

  virtual task body();
    tsp_pa_line_t page;
    bit [NUM_COLORS-1:0] mask;
    read_through();
    env.watchdog_limit = 1000000;
    page = make_pa(40, 8'h12, 0);

    // nothing tracked yet
    advise("untracked page after reset", page, 8'h12);
    set_mask('0);
    advise("empty mask, core query", page, 0, 1'b1, 7);
    advise("empty mask, untracked page", page, 8'h12);

    // four reads make the page tracked, halved to 2
    load(1, page, 4);
    env.wait_quiet();
    snapshot();
    check_tracker(1, "after four reads");
    advise("empty mask, tracked page", page, 8'h12);
    mask = '0;
    mask[8'hFF] = 1'b1;
    set_mask(mask);
    advise("only color 255", page, 8'h12);
    set_mask('1);
    advise("tracked page", page, 8'h12);

    // halving frees it again: 2, 1, then 0
    snapshot();
    advise("page with count 1", page, 8'h12);
    snapshot();
    check_tracker(1, "after the entry was freed");
    advise("page freed by halving", page, 8'h12);
  endtask
endclass

// ==========================================================================
// trk_window: tracker windows read under traffic and at rest
// ==========================================================================
class test_trk_window extends tsp_adv_test;
  function new(tsp_env env);
    super.new(env);
  endfunction

  localparam int unsigned TRK_SEEN_ENTRIES = 32;

  // Under traffic a count lags the model, which counts a request at REQ
  // acceptance or, when it is late, up to its response, so it must lie between
  // the last value read and the most that an outcome allows.
  task check_live(int unsigned slice, ref bit [7:0] seen[TRK_SEEN_ENTRIES][NUM_CORES]);
    for (int e = 0; e < tsp_trk_model::ENTRIES; e++) begin
      bit [31:0] word1;
      bit [31:0] word0;
      tsp_page_t page;
      trk_read(slice, e, 1, word1);
      if (!word1[31]) continue;
      trk_read(slice, e, 0, word0);
      page = {word1[11:0], word0};
      for (int w = 2; w < 6; w++) begin
        bit [31:0] value;
        trk_read(slice, e, w, value);
        for (int b = 0; b < 4; b++) begin
          int unsigned core;
          int unsigned bound;
          bit          holds;
          core = 4 * (w - 2) + b;
          bound = env.trk[slice].count_bound(e, page, core, holds);
          if (core == 0)
            tsp_log::check(holds, $sformatf("live: slice %0d entry %0d holds page %h, which no outcome puts there",
                                            slice, e, page));
          tsp_log::check(value[8*b +: 8] >= seen[e][core] && value[8*b +: 8] <= bound,
                         $sformatf("live: slice %0d entry %0d core %0d count %0d, last read %0d, model at most %0d",
                                   slice, e, core, value[8*b +: 8], seen[e][core], bound));
          seen[e][core] = value[8*b +: 8];
        end
      end
    end
  endtask

  localparam int unsigned RANDOM_READS = 600;
  localparam int unsigned RANDOM_WAVE  = 16;

  virtual task body();
    tsp_pa_line_t pages[$];
    bit [7:0] seen[TRK_SEEN_ENTRIES][NUM_CORES];
    int unsigned late_before;
    int unsigned late_after;
    int unsigned sent;
    read_through();
    env.watchdog_limit = 1000000;
    foreach (seen[e, k]) seen[e][k] = 0;

    // 20 pages of slice 7 read at random by every core, with windows read meanwhile
    for (int i = 0; i < 20; i++) pages.push_back(make_pa(60 + i, 8'h70 + i % 16, 0));
    for (int round = 0; round < 6; round++) begin
      for (int n = 0; n < 80; n++)
        load($urandom_range(0, NUM_CORES - 1), line_of(pages[$urandom_range(0, 19)], $urandom_range(0, 7)));
      check_live(7, seen);
      check_live(7, seen);
    end
    env.wait_quiet();
    check_tracker(7, "after live reads");

    // 45 pages of slice 12, one read at a time, so entries are replaced
    for (int i = 0; i < 45; i++) begin
      tsp_pa_line_t p;
      p = make_pa(90 + i, 8'hC0 + i % 16, 0);
      load(i % NUM_CORES, p, 1 + i % 3);
      env.wait_core(i % NUM_CORES);
      if (i % 15 == 14) check_tracker(12, $sformatf("after %0d pages", i + 1));
    end
    env.wait_quiet();
    check_tracker(12, "after replacement");

    // counts that saturate: 300 reads of one page by core 4
    load(4, make_pa(140, 8'hC3, 0), 300);
    env.wait_quiet();
    check_tracker(12, "saturated count");

    // Many cores on many pages across slices, then at rest. Each wave sends at
    // most one read to a set and drains before the next, so no read waits
    // behind another of its set and every count has one order. Reads that
    // overlap in a set are checked by the live phase above.
    late_before = 0;
    foreach (env.trk[s]) late_before += env.trk[s].next_id;
    sent = 0;
    while (sent < RANDOM_READS) begin
      bit wave_set[u64_t];
      for (int n = 0; n < RANDOM_WAVE && sent < RANDOM_READS; n++) begin
        tsp_pa_line_t pa;
        tsp_line_t    name;
        u64_t         key;
        pa = make_pa(150 + $urandom_range(0, 39), $urandom_range(0, 5) * 51, $urandom_range(0, 15));
        name = pa_to_line(pa, pa_color(pa));
        key = u64_t'(line_slice(name)) * NUM_SETS + u64_t'(line_set(name));
        if (wave_set.exists(key)) continue;
        wave_set[key] = 1'b1;
        load($urandom_range(0, NUM_CORES - 1), pa);
        sent++;
      end
      env.wait_quiet();
    end
    late_after = 0;
    foreach (env.trk[s]) late_after += env.trk[s].next_id;
    tsp_log::check(late_after == late_before,
                   $sformatf("random phase: %0d reads met an open read of their set", late_after - late_before));
    for (int s = 0; s < NUM_SLICES; s++) check_tracker(s, "random traffic at rest");
    snapshot();
    for (int s = 0; s < NUM_SLICES; s++) check_tracker(s, "after a snapshot");
  endtask
endclass

// ==========================================================================
// trk_snap_cycle: a snapshot in the cycle of a count increment
// ==========================================================================
class test_trk_snap_cycle extends tsp_adv_test;
  function new(tsp_env env);
    super.new(env);
  endfunction

  // The boundary read is a hit, so the monitor shows in which epoch its lookup
  // fell. Sweeping its start cycle past the SNAPSHOT puts one lookup in the
  // snapshot cycle, which must count in the epoch that ends.
  virtual task body();
    int unsigned slice = 6;
    int unsigned local_color = 2;
    int unsigned core = 9;
    int first_after;
    int last_before;
    bit seen_after = 1'b0;
    bit seen_before = 1'b0;
    bit monotone = 1'b1;
    read_through();
    env.watchdog_limit = 1000000;
    env.mesh.jitter = 0;
    env.mesh.req_bp_pct = 0;
    env.mesh.dn_bp_pct = 0;

    for (int offset = -30; offset <= 40; offset++) begin
      tsp_pa_line_t pa;
      bit [31:0] epoch_hits;
      bit [31:0] snap_hits;
      bit [31:0] cpl[3];
      bit after;

      // count 2, even, so increment-then-halve and halve-then-increment differ
      pa = make_pa(400 + offset, slice * COLORS_PER_SLICE + local_color, 0);
      load(core, pa, 2);
      env.wait_quiet();

      write_args(0, 0, 0);
      env.trk_hold = 1'b1;
      fork
        begin
          if (offset < 0) env.wait_cycles(-offset);
          push(OP_SNAPSHOT, 8'h60);
        end
        begin
          if (offset > 0) env.wait_cycles(offset);
          load(core, pa);
        end
      join
      take_cpl(cpl[0], cpl[1], cpl[2]);
      tsp_log::check(cpl[0][19:16] == 0 && cpl[0][11:8] == OP_SNAPSHOT, $sformatf("SNAPSHOT completion %h", cpl[0]));
      env.wait_quiet();
      env.trk_hold = 1'b0;

      env.mon_read(slice, 0, local_color, 1'b0, epoch_hits);
      env.mon_read(slice, 0, local_color, 1'b1, snap_hits);
      after = (epoch_hits == 1);
      tsp_log::check(epoch_hits + snap_hits == 2 && epoch_hits <= 1,
                     $sformatf("offset %0d: hits %0d in the new epoch and %0d in the snapshot, 2 expected in all",
                               offset, epoch_hits, snap_hits));

      // the model takes the increment on the side of the snapshot that the monitor shows
      foreach (env.trk[s]) begin
        if (s == slice && !after) env.apply_held(s);
        env.trk[s].snapshot();
        env.apply_held(s);
      end
      close_epoch();
      check_tracker(slice, $sformatf("offset %0d, lookup %s the snapshot", offset, after ? "after" : "before or in"));

      // two more halvings free the page, so every offset starts from entry 0
      snapshot();
      snapshot();

      if (after && !seen_after) begin
        first_after = offset;
        seen_after = 1'b1;
      end
      if (!after) begin
        if (seen_after) monotone = 1'b0;
        last_before = offset;
        seen_before = 1'b1;
      end
    end
    tsp_log::info($sformatf("last offset counted in the ending epoch %0d, first in the new one %0d", last_before, first_after));
    tsp_log::check(seen_before && seen_after && first_after == last_before + 1 && monotone,
                   "the sweep did not bracket the snapshot cycle with one clean step");
  endtask
endclass

function automatic tsp_test create_adv_test(string name, tsp_env env);
  case (name)
    "adv_page":       begin test_adv_page t = new(env);       return t; end
    "adv_empty":      begin test_adv_empty t = new(env);      return t; end
    "trk_window":     begin test_trk_window t = new(env);     return t; end
    "trk_snap_cycle": begin test_trk_snap_cycle t = new(env); return t; end
    default:          return null;
  endcase
endfunction
