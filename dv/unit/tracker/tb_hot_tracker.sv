// ============================================================================
// tb_hot_tracker.sv : hot-page tracker unit test
// ============================================================================

module tb_hot_tracker;

  import tsp_pkg::*;
  import tsp_adv_pkg::*;

  localparam int unsigned NUM_ROUNDS = 60;
  localparam int unsigned WATCHDOG_CYCLES = 400000;
  localparam int unsigned COUNT_LIMIT = 255;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: %0d cycles", cycle);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "tb_hot_tracker watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // The tracking rule, applied one input cycle at a time: the counted
  // request first, then the halving of a snapshot, then the freeing of a
  // moved page.
  class trk_model;
    bit              valid [TRK_ENTRIES];
    longint unsigned page  [TRK_ENTRIES];
    int unsigned     count [TRK_ENTRIES][NUM_CORES];

    function new();
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        valid[e] = 0;
        page[e]  = 0;
        foreach (count[e][k]) count[e][k] = 0;
      end
    endfunction

    function trk_model copy();
      trk_model other;
      other = new();
      other.valid = valid;
      other.page  = page;
      other.count = count;
      return other;
    endfunction

    function int unsigned total(int e);
      int unsigned sum;
      sum = 0;
      for (int k = 0; k < NUM_CORES; k++) sum += count[e][k];
      return sum;
    endfunction

    function int find(longint unsigned p);
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        if (valid[e] && page[e] == p) return e;
      end
      return -1;
    endfunction

    function int choose_victim();
      int          best;
      int unsigned best_total;
      for (int e = 0; e < TRK_ENTRIES; e++) begin
        if (!valid[e]) return e;
      end
      best = 0;
      best_total = total(0);
      for (int e = 1; e < TRK_ENTRIES; e++) begin
        if (total(e) < best_total) begin
          best = e;
          best_total = total(e);
        end
      end
      return best;
    endfunction

    function void apply(bit upd, longint unsigned p, int core, bit snap, bit free_v,
                        longint unsigned free_p);
      int e;
      if (upd) begin
        e = find(p);
        if (e >= 0) begin
          if (count[e][core] < COUNT_LIMIT) count[e][core]++;
        end else begin
          e = choose_victim();
          valid[e] = 1;
          page[e]  = p;
          foreach (count[e][k]) count[e][k] = 0;
          count[e][core] = 1;
        end
      end
      if (snap) begin
        for (int i = 0; i < TRK_ENTRIES; i++) begin
          foreach (count[i][k]) count[i][k] = count[i][k] / 2;
          if (valid[i] && total(i) == 0) valid[i] = 0;
        end
      end
      if (free_v) begin
        e = find(free_p);
        if (e >= 0) begin
          valid[e] = 0;
          foreach (count[e][k]) count[e][k] = 0;
        end
      end
    endfunction

    function logic [31:0] word(int e, int w);
      logic [31:0] value;
      value = '0;
      if (w == 0) value = page[e][31:0];
      else if (w == 1) value = {valid[e], 19'd0, page[e][43:32]};
      else if (w >= 2 && w <= 5) begin
        for (int i = 0; i < 4; i++) value[8*i+:8] = count[e][4*(w-2)+i];
      end
      return value;
    endfunction
  endclass

  // ==========================================================================
  // Design
  // ==========================================================================

  logic            upd_valid;
  tsp_page_t       upd_page;
  tsp_core_id_t    upd_core;
  logic            snapshot;
  logic            free_valid;
  tsp_page_t       free_page;
  logic            lookup_valid;
  tsp_page_t       lookup_page;
  logic            lookup_rsp_valid;
  logic            lookup_found;
  tsp_trk_counts_t lookup_counts;
  logic            rd_valid;
  tsp_trk_addr_t   rd_addr;
  logic [31:0]     rd_data;

  tsp_hot_tracker u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .upd_valid_i       (upd_valid),
      .upd_page_i        (upd_page),
      .upd_core_i        (upd_core),
      .snapshot_i        (snapshot),
      .free_valid_i      (free_valid),
      .free_page_i       (free_page),
      .lookup_valid_i    (lookup_valid),
      .lookup_page_i     (lookup_page),
      .lookup_rsp_valid_o(lookup_rsp_valid),
      .lookup_found_o    (lookup_found),
      .lookup_counts_o   (lookup_counts),
      .rd_valid_i        (rd_valid),
      .rd_addr_i         (rd_addr),
      .rd_data_o         (rd_data)
  );

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  // A lookup sees every input cycle before its own, and a window read every
  // input cycle before the previous one.
  trk_model model;
  trk_model model_prev;

  typedef struct {
    bit          found;
    int unsigned counts[NUM_CORES];
  } lookup_exp_t;

  lookup_exp_t lookup_exp[$];
  int          lookups_checked;
  int          snap_with_update;

  task automatic step(input bit upd, input longint unsigned p, input int core, input bit snap,
                      input bit free_v = 0, input longint unsigned free_p = 0,
                      input bit look = 0, input longint unsigned look_p = 0, input bit rd = 0,
                      input int rd_entry = 0, input int rd_word = 0);
    lookup_exp_t exp;
    logic [31:0] rd_exp;
    int          e;

    upd_valid    = upd;
    upd_page     = tsp_page_t'(p);
    upd_core     = tsp_core_id_t'(core);
    snapshot     = snap;
    free_valid   = free_v;
    free_page    = tsp_page_t'(free_p);
    lookup_valid = look;
    lookup_page  = tsp_page_t'(look_p);
    rd_valid     = rd;
    rd_addr.entry = tsp_trk_entry_id_t'(rd_entry);
    rd_addr.word  = 3'(rd_word);

    if (look) begin
      e = model.find(look_p);
      exp.found = (e >= 0);
      for (int k = 0; k < NUM_CORES; k++) exp.counts[k] = (e >= 0) ? model.count[e][k] : 0;
      lookup_exp.push_back(exp);
    end
    rd_exp = model_prev.word(rd_entry, rd_word);
    if (upd && snap) snap_with_update++;

    model_prev = model.copy();
    model.apply(upd, p, core, snap, free_v, free_p);

    @(posedge clk);
    #1;
    if (rd) check(rd_data == rd_exp, $sformatf("window read %h, expected %h", rd_data, rd_exp));
  endtask

  always @(posedge clk) begin
    if (rst_n && lookup_rsp_valid) begin
      lookup_exp_t exp;
      bit          ok;
      if (lookup_exp.size() == 0) begin
        check(0, "lookup answer without a lookup");
      end else begin
        exp = lookup_exp.pop_front();
        ok  = (lookup_found == exp.found);
        for (int k = 0; k < NUM_CORES; k++) begin
          ok = ok && (int'(lookup_counts[k]) == (exp.found ? exp.counts[k] : 0));
        end
        check(ok, $sformatf("lookup found %0b, expected %0b", lookup_found, exp.found));
        lookups_checked++;
      end
    end
  end

  task automatic idle(int cycles = 1);
    repeat (cycles) step(0, 0, 0, 0);
  endtask

  // Read every word of every entry through the window and compare.
  task automatic read_all(input string what);
    int failed_before;
    failed_before = failed;
    idle(2);
    for (int e = 0; e < TRK_ENTRIES; e++) begin
      for (int w = 0; w < 8; w++) begin
        step(0, 0, 0, 0, 0, 0, w == 0, model.page[e], 1, e, w);
      end
    end
    idle(3);
    check(failed == failed_before, {"state after ", what});
  endtask

  function automatic longint unsigned random_page(int unsigned pool);
    longint unsigned p;
    p = longint'($urandom_range(0, pool - 1));
    // spread the pool over the whole name so that every page bit is compared
    return {p[11:0], 32'h5a00_0000 | 32'(p * 32'h9e37)};
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  task automatic directed();
    // lowest free entry first
    for (int i = 0; i < TRK_ENTRIES; i++) step(1, 64'h100 + i, i % NUM_CORES, 0);
    read_all("filling every entry");
    check(model.page[31] == 64'h11f, "model: entry 31 took the last page");

    // replacement of the least total, lowest index on ties
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      if (i != 5 && i != 9) step(1, 64'h100 + i, 0, 0);
    end
    step(1, 64'h200, 3, 0);
    step(1, 64'h200, 3, 0);
    read_all("replacement on a tie");
    check(model.page[5] == 64'h200, "model: entry 5 replaced on a tie with entry 9");

    // a just-replaced page hit in the next cycle, then the same page back to back
    step(1, 64'h300, 7, 0);
    step(1, 64'h300, 7, 0);
    step(1, 64'h300, 8, 0);
    step(1, 64'h300, 7, 0, 0, 0, 1, 64'h300);
    step(0, 0, 0, 0, 0, 0, 1, 64'h300);
    idle(3);
    check(model.page[9] == 64'h300 && model.count[9][7] == 3, "model: back-to-back page");
    read_all("back-to-back page after its replacement");

    // saturation at 255
    for (int i = 0; i < 300; i++) step(1, 64'h200, 12, 0);
    read_all("saturation");
    check(model.count[5][12] == COUNT_LIMIT, "model: count saturated");

    // halving after an increment in the same cycle, and freeing by halving
    step(1, 64'h300, 7, 1);
    read_all("snapshot with an increment");
    step(1, 64'h400, 2, 1);
    read_all("snapshot with a replacement");
    check(model.find(64'h400) < 0, "model: a page counted once is freed by the snapshot");
    step(1, 64'h300, 7, 0);
    step(1, 64'h300, 7, 1);
    step(1, 64'h300, 7, 1);
    read_all("back-to-back snapshots");

    // freeing by a move, alone, with a hit and with a new page in one cycle
    step(0, 0, 0, 0, 1, 64'h200);
    step(1, 64'h300, 1, 0, 1, 64'h300);
    step(1, 64'h500, 1, 0, 1, 64'h500);
    step(1, 64'h600, 1, 0);
    read_all("freeing by a move");
    check(model.find(64'h500) < 0 && model.find(64'h600) >= 0, "model: free with a new page");

    // snapshots until everything is free
    repeat (9) step(0, 0, 0, 1);
    read_all("every entry freed");
    for (int e = 0; e < TRK_ENTRIES; e++) check(!model.valid[e], "model: entry free");
    step(1, 64'h700, 15, 0);
    read_all("after freeing everything");
    check(model.page[0] == 64'h700, "model: lowest free entry after halving");

    // a move frees the victim's page in the cycle that replaces it
    for (int i = 1; i < TRK_ENTRIES; i++) step(1, 64'h800 + i, 0, 0);
    for (int i = 0; i < TRK_ENTRIES; i++) begin
      if (i != 3) step(1, model.page[i], 1, 0);
    end
    step(1, 64'h900, 2, 0, 1, 64'h803);
    read_all("free of the page being replaced");
    check(model.find(64'h900) == 3, "model: the new page keeps the replaced entry");
  endtask

  task automatic random_rounds();
    for (int round = 0; round < NUM_ROUNDS; round++) begin
      int unsigned length;
      int unsigned pool;
      length = $urandom_range(50, 400);
      pool   = (round % 3 == 0) ? 24 : ((round % 3 == 1) ? 40 : 200);
      for (int i = 0; i < length; i++) begin
        bit              upd;
        bit              snap;
        bit              free_v;
        bit              look;
        longint unsigned p;
        longint unsigned q;
        upd    = ($urandom_range(0, 7) != 0);
        snap   = ($urandom_range(0, 60) == 0);
        free_v = ($urandom_range(0, 30) == 0);
        look   = ($urandom_range(0, 2) == 0);
        p      = random_page(pool);
        q      = ($urandom_range(0, 1) == 1) ? p : random_page(pool);
        // repeat the previous page now and then
        if ($urandom_range(0, 3) == 0 && i > 0) p = upd_page;
        step(upd, p, $urandom_range(0, NUM_CORES - 1), snap, free_v, random_page(pool), look, q,
             1, $urandom_range(0, TRK_ENTRIES - 1), $urandom_range(0, 7));
      end
      read_all($sformatf("round %0d", round));
    end
  endtask

  initial begin
    string test;
    if (!$value$plusargs("TEST=%s", test)) test = "default";
    model      = new();
    model_prev = new();
    rst_n      = 1'b0;
    step(0, 0, 0, 0);
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle(2);

    if (test == "default" || test == "directed") begin
      directed();
    end

    // reset in the middle of traffic, then a request in the first cycle after it
    if (test == "default" || test == "random") begin
      random_rounds();
      for (int i = 0; i < 40; i++) step(1, random_page(40), i % NUM_CORES, 0);
      rst_n = 1'b0;
      upd_valid = 1'b1;
      snapshot = 1'b1;
      repeat (2) @(posedge clk);
      #1;
      rst_n      = 1'b1;
      model      = new();
      model_prev = new();
      lookup_exp.delete();
      step(1, 64'h123, 4, 0);
      read_all("after a reset in traffic");
    end
    check(lookups_checked > 10, "lookups were answered and checked");
    if (test != "directed") check(snap_with_update > 0, "random traffic met a snapshot with an update");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_hot_tracker failed");
    $finish;
  end

endmodule
