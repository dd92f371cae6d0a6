// ============================================================================
// tb_advisor.sv : placement advisor unit test
// ============================================================================

module tb_advisor;

  import tsp_pkg::*;
  import tsp_ctrl_pkg::*;
  import tsp_adv_pkg::*;

  `include "tsp_adv_model.svh"

  localparam int unsigned DEFAULT_COMMANDS = 10000;
  localparam int unsigned COMMAND_LIMIT    = 20000;
  localparam int unsigned WATCHDOG_CYCLES  = 40000000;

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
      $fatal(1, "tb_advisor watchdog");
    end
  end

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Design
  // ==========================================================================

  logic                                cmd_valid;
  logic                                cmd_ready;
  tsp_pa_page_t                        cmd_page;
  tsp_color_t                          cmd_color;
  logic                                cmd_core_query;
  tsp_core_id_t                        cmd_core;
  logic             [NUM_COLORS-1:0]   cmd_mask;
  tsp_adv_weight_t                     cmd_alpha_a;
  tsp_adv_weight_t                     cmd_alpha_b;
  logic                                trk_req_valid;
  logic                                trk_req_ready;
  tsp_slice_id_t                       trk_req_slice;
  tsp_page_t                           trk_req_page;
  logic                                trk_rsp_valid;
  logic                                trk_rsp_found;
  tsp_trk_counts_t                     trk_rsp_counts;
  logic [NUM_SLICES-1:0][COLORS_PER_SLICE-1:0][15:0] usage;
  logic                                res_valid;
  logic                                res_ready;
  tsp_cpl_status_e                     res_status;
  tsp_color_t                          res_color;
  tsp_adv_cost_t                       res_cost;

  tsp_advisor u_advisor (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .cmd_valid_i     (cmd_valid),
      .cmd_ready_o     (cmd_ready),
      .cmd_page_i      (cmd_page),
      .cmd_color_i     (cmd_color),
      .cmd_core_query_i(cmd_core_query),
      .cmd_core_i      (cmd_core),
      .cmd_mask_i      (cmd_mask),
      .cmd_alpha_a_i   (cmd_alpha_a),
      .cmd_alpha_b_i   (cmd_alpha_b),
      .trk_req_valid_o (trk_req_valid),
      .trk_req_ready_i (trk_req_ready),
      .trk_req_slice_o (trk_req_slice),
      .trk_req_page_o  (trk_req_page),
      .trk_rsp_valid_i (trk_rsp_valid),
      .trk_rsp_found_i (trk_rsp_found),
      .trk_rsp_counts_i(trk_rsp_counts),
      .usage_i         (usage),
      .res_valid_o     (res_valid),
      .res_ready_i     (res_ready),
      .res_status_o    (res_status),
      .res_color_o     (res_color),
      .res_cost_o      (res_cost)
  );

  // ==========================================================================
  // Commands
  // ==========================================================================

  class adv_command;
    string            kind;
    tsp_pa_page_t     page;
    tsp_color_t       color;
    bit               core_query;
    tsp_core_id_t     core;
    bit [NUM_COLORS-1:0] mask;
    bit [15:0]        alpha_a;
    bit [15:0]        alpha_b;
    longint unsigned  usage[NUM_COLORS];
    bit               tracked;
    tsp_core_counts_t counts;
    // reset this many cycles after acceptance, or never when negative
    int               reset_after = -1;
  endclass

  function automatic tsp_page_t page_name(tsp_pa_page_t page, tsp_color_t color);
    tsp_name_t name;
    name = '0;
    name[SHADOW_LSB +: SHADOW_W] = page[0 +: COLOR_W];
    name[PAGE_TAG_LSB +: PAGE_TAG_W] = page[COLOR_W +: PAGE_TAG_W];
    name[COLOR_LSB +: COLOR_W] = color;
    return name[NAME_W-1:PAGE_OFFSET_W];
  endfunction

  function automatic tsp_adv_answer_t expected(adv_command c);
    tsp_adv_model model;
    model = new();
    model.alpha_a = c.alpha_a;
    model.alpha_b = c.alpha_b;
    model.mask = c.mask;
    foreach (model.usage[i]) model.usage[i] = c.usage[i];
    return model.advise(c.core_query, c.core, c.tracked, c.counts);
  endfunction

  // ==========================================================================
  // Handshake agents
  // ==========================================================================

  adv_command   pending[$];
  adv_command   current;
  adv_command   issued;
  int unsigned  completed;
  int unsigned  lookups;
  int unsigned  core_query_lookups;
  int unsigned  ready_pct_trk;
  int unsigned  ready_pct_res;
  int unsigned  gap;
  int           rsp_due;
  bit           rsp_pending;
  bit           rsp_found;
  tsp_core_counts_t rsp_counts;
  bit           trk_wait;
  tsp_slice_id_t trk_wait_slice;
  tsp_page_t    trk_wait_page;
  bit           res_wait;
  tsp_cpl_status_e res_wait_status;
  tsp_color_t   res_wait_color;
  tsp_adv_cost_t res_wait_cost;
  bit           in_reset;
  longint       accepted_cycle;
  int unsigned  tie_commands;
  int unsigned  saturated_commands;
  int unsigned  resets_in_command;
  int unsigned  idle_cycles;

  task automatic drive_junk_command();
    cmd_page       = tsp_pa_page_t'({$urandom, $urandom});
    cmd_color      = tsp_color_t'($urandom);
    cmd_core_query = 1'($urandom);
    cmd_core       = tsp_core_id_t'($urandom);
    for (int w = 0; w < NUM_COLORS / 32; w++) cmd_mask[w*32 +: 32] = $urandom;
    cmd_alpha_a    = tsp_adv_weight_t'($urandom);
    cmd_alpha_b    = tsp_adv_weight_t'($urandom);
  endtask

  task automatic drive_junk_response();
    trk_rsp_found = 1'($urandom);
    foreach (trk_rsp_counts[k]) trk_rsp_counts[k] = tsp_trk_count_t'($urandom);
  endtask

  task automatic drive_command(adv_command c);
    cmd_page       = c.page;
    cmd_color      = c.color;
    cmd_core_query = c.core_query;
    cmd_core       = c.core;
    cmd_mask       = c.mask;
    cmd_alpha_a    = c.alpha_a;
    cmd_alpha_b    = c.alpha_b;
    for (int s = 0; s < NUM_SLICES; s++)
      for (int i = 0; i < COLORS_PER_SLICE; i++)
        usage[s][i] = 16'(c.usage[s*COLORS_PER_SLICE+i] > 65535 ? 65535 : c.usage[s*COLORS_PER_SLICE+i]);
  endtask

  function automatic void clear_agents();
    current = null;
    issued = null;
    rsp_pending = 1'b0;
    trk_wait = 1'b0;
    res_wait = 1'b0;
    gap = 0;
  endfunction

  // sample at the rising edge
  always @(posedge clk) begin
    if (in_reset) begin
      check(res_valid == 1'b0 && trk_req_valid == 1'b0,
            $sformatf("outputs in reset: res_valid %0b trk_req_valid %0b", res_valid, trk_req_valid));
    end else begin
      // a raised valid stays with its payload until taken
      if (trk_wait)
        check(trk_req_valid && trk_req_slice == trk_wait_slice && trk_req_page == trk_wait_page,
              "tracker request withdrawn or changed before it was taken");
      if (res_wait)
        check(res_valid && res_status == res_wait_status && res_color == res_wait_color && res_cost == res_wait_cost,
              "result withdrawn or changed before it was taken");
      trk_wait = trk_req_valid && !trk_req_ready;
      trk_wait_slice = trk_req_slice;
      trk_wait_page = trk_req_page;
      res_wait = res_valid && !res_ready;
      res_wait_status = res_status;
      res_wait_color = res_color;
      res_wait_cost = res_cost;

      if (issued == null && !res_valid) begin
        check(cmd_ready, "cmd_ready low with no command running");
        idle_cycles++;
      end

      if (cmd_valid && cmd_ready) begin
        check(issued == null, "a command was accepted before the previous result was taken");
        issued = current;
        current = null;
        accepted_cycle = cycle;
        lookups = 0;
      end

      if (trk_req_valid && trk_req_ready) begin
        if (issued == null) check(1'b0, "tracker lookup without a command");
        else begin
          lookups++;
          check(!rsp_pending, "second tracker lookup before the first was answered");
          if (issued.core_query) core_query_lookups++;
          else begin
            check(trk_req_slice == issued.color[7:4],
                  $sformatf("tracker lookup to slice %0d for color %0d", trk_req_slice, issued.color));
            check(trk_req_page == page_name(issued.page, issued.color),
                  $sformatf("tracker lookup page %h, expected %h", trk_req_page, page_name(issued.page, issued.color)));
          end
          rsp_pending = 1'b1;
          rsp_due = cycle + $urandom_range(1, 6);
          rsp_found = issued.tracked;
          rsp_counts = issued.counts;
        end
      end

      if (res_valid && res_ready) begin
        tsp_adv_answer_t exp;
        if (issued == null) check(1'b0, "result without a command");
        else begin
          exp = expected(issued);
          // a core query may look the page up, and ignores the answer
          check(issued.core_query ? lookups <= 1 : lookups == (exp.needs_lookup ? 1 : 0),
                $sformatf("%s: %0d tracker lookups", issued.kind, lookups));
          check(int'(res_status) == exp.status && res_color == tsp_color_t'(exp.color) && 64'(res_cost) == exp.cost,
                $sformatf("%s: status %0d color %0d cost %0d, expected status %0d color %0d cost %0d",
                          issued.kind, res_status, res_color, res_cost, exp.status, exp.color, exp.cost));
          issued = null;
          completed++;
        end
      end
    end
  end

  // drive at the falling edge
  always @(negedge clk) begin
    if (in_reset) begin
      cmd_valid = 1'b0;
      trk_req_ready = 1'($urandom);
      trk_rsp_valid = 1'b0;
      res_ready = 1'($urandom);
      drive_junk_command();
      drive_junk_response();
    end else begin
      // command source
      if (cmd_valid && current == null) begin
        cmd_valid = 1'b0;
        drive_junk_command();
      end
      if (!cmd_valid && current == null && issued == null && pending.size() > 0) begin
        if (gap > 0) gap--;
        else begin
          current = pending.pop_front();
          drive_command(current);
          cmd_valid = 1'b1;
          gap = $urandom_range(0, 4);
        end
      end

      // tracker answers one lookup at a time, after a random delay
      trk_rsp_valid = 1'b0;
      drive_junk_response();
      if (rsp_pending && cycle >= rsp_due) begin
        trk_rsp_valid = 1'b1;
        trk_rsp_found = rsp_found;
        foreach (trk_rsp_counts[k]) trk_rsp_counts[k] = tsp_trk_count_t'(rsp_counts[k]);
        rsp_pending = 1'b0;
      end
      trk_req_ready = ($urandom_range(0, 99) < ready_pct_trk);
      res_ready = ($urandom_range(0, 99) < ready_pct_res);
    end
  end

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic adv_command new_command(string kind);
    adv_command c;
    c = new();
    c.kind = kind;
    c.page = tsp_pa_page_t'({$urandom, $urandom});
    c.color = tsp_color_t'($urandom);
    c.core_query = 1'b0;
    c.core = tsp_core_id_t'($urandom);
    c.mask = '1;
    c.alpha_a = 16'h1000;
    c.alpha_b = 16'h1000;
    foreach (c.usage[i]) c.usage[i] = 0;
    c.tracked = 1'b1;
    foreach (c.counts[k]) c.counts[k] = 0;
    return c;
  endfunction

  function automatic void random_mask(adv_command c);
    case ($urandom_range(0, 5))
      0: c.mask = '1;
      1: begin
        c.mask = '0;
        c.mask[$urandom_range(0, NUM_COLORS - 1)] = 1'b1;
      end
      2: begin
        int unsigned slice;
        slice = $urandom_range(0, NUM_SLICES - 1);
        c.mask = '0;
        c.mask[slice*COLORS_PER_SLICE +: COLORS_PER_SLICE] = 16'($urandom);
      end
      3: begin
        c.mask = '0;
        repeat ($urandom_range(1, 6)) c.mask[$urandom_range(0, NUM_COLORS - 1)] = 1'b1;
      end
      default: for (int w = 0; w < NUM_COLORS / 32; w++) c.mask[w*32 +: 32] = $urandom;
    endcase
  endfunction

  function automatic bit [15:0] random_weight();
    case ($urandom_range(0, 7))
      0:       return 16'h0000;
      1:       return 16'hFFFF;
      2:       return 16'h1000;
      3:       return 16'(1 << $urandom_range(0, 15));
      default: return 16'($urandom);
    endcase
  endfunction

  // one random counter set; shape picks the corner it leans to
  function automatic adv_command random_command();
    adv_command c;
    int unsigned shape;
    shape = $urandom_range(0, 11);
    c = new_command($sformatf("random shape %0d", shape));
    random_mask(c);
    c.alpha_a = random_weight();
    c.alpha_b = random_weight();
    c.core_query = ($urandom_range(0, 5) == 0);
    c.tracked = ($urandom_range(0, 9) != 0);
    case (shape)
      // saturated counts, usage and weights
      0: begin
        foreach (c.counts[k]) c.counts[k] = 255;
        foreach (c.usage[i]) c.usage[i] = 65535;
        c.alpha_a = 16'hFFFF;
        c.alpha_b = 16'hFFFF;
        saturated_commands++;
      end
      // usage above the 16-bit range is presented saturated
      1: begin
        foreach (c.counts[k]) c.counts[k] = ($urandom_range(0, 1) == 1) ? 255 : $urandom_range(0, 255);
        foreach (c.usage[i]) c.usage[i] = ($urandom_range(0, 1) == 1) ? 65535 + $urandom_range(0, 100000) : $urandom_range(0, 65535);
        saturated_commands++;
      end
      // every cost equal: no distance weight and one usage value
      2: begin
        longint unsigned u;
        u = $urandom_range(0, 65535);
        foreach (c.counts[k]) c.counts[k] = $urandom_range(0, 255);
        foreach (c.usage[i]) c.usage[i] = u;
        c.alpha_a = 16'h0000;
        tie_commands++;
      end
      // equal usage within each slice, so colors of a slice tie
      3: begin
        foreach (c.counts[k]) c.counts[k] = $urandom_range(0, 3);
        for (int s = 0; s < NUM_SLICES; s++) begin
          longint unsigned u;
          u = $urandom_range(0, 2);
          for (int i = 0; i < COLORS_PER_SLICE; i++) c.usage[s*COLORS_PER_SLICE+i] = u;
        end
        tie_commands++;
      end
      // no weight at all: every cost is 0
      4: begin
        foreach (c.counts[k]) c.counts[k] = $urandom_range(0, 255);
        foreach (c.usage[i]) c.usage[i] = $urandom_range(0, 65535);
        c.alpha_a = 16'h0000;
        c.alpha_b = 16'h0000;
        tie_commands++;
      end
      // small values, many near-ties
      5: begin
        foreach (c.counts[k]) c.counts[k] = $urandom_range(0, 2);
        foreach (c.usage[i]) c.usage[i] = $urandom_range(0, 3);
      end
      // one core active
      6: begin
        c.counts[$urandom_range(0, NUM_CORES - 1)] = $urandom_range(1, 255);
        foreach (c.usage[i]) c.usage[i] = $urandom_range(0, 1000);
      end
      // empty mask
      7: c.mask = '0;
      // untracked page
      8: begin
        foreach (c.counts[k]) c.counts[k] = $urandom_range(0, 255);
        c.tracked = 1'b0;
        c.core_query = 1'b0;
      end
      default: begin
        foreach (c.counts[k]) c.counts[k] = $urandom_range(0, 255);
        foreach (c.usage[i]) c.usage[i] = $urandom_range(0, 65535);
      end
    endcase
    return c;
  endfunction

  task automatic wait_done(int unsigned target);
    int start;
    start = cycle;
    while (completed < target && cycle - start < COMMAND_LIMIT * 8) @(posedge clk);
    check(completed >= target, $sformatf("%0d of %0d results arrived", completed, target));
  endtask

  task automatic run_one(adv_command c);
    int unsigned target;
    target = completed + 1;
    pending.push_back(c);
    wait_done(target);
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    in_reset = 1'b1;
    pending.delete();
    clear_agents();
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;
  endtask

  // starts c and resets the design a random number of cycles after acceptance
  task automatic run_with_reset(adv_command c);
    int unsigned delay;
    int start;
    delay = $urandom_range(0, 24);
    pending.push_back(c);
    start = cycle;
    while (issued != c && cycle - start < COMMAND_LIMIT) @(posedge clk);
    check(issued == c, "command before a reset was never accepted");
    repeat (delay) begin
      @(posedge clk);
      if (issued == null) break;
    end
    if (issued != null) resets_in_command++;
    apply_reset($urandom_range(1, 3));
  endtask

  // ==========================================================================
  // Model self-checks against hand-worked values
  // ==========================================================================

  task automatic model_checks();
    tsp_adv_model     model;
    tsp_core_counts_t counts;
    tsp_adv_answer_t  answer;
    tsp_trk_model     trk;
    bit [31:0]        care;
    tsp_page_t        step_pages[$];
    int unsigned      step_cores[$];
    tsp_page_t        step_frees[$];

    check(tsp_adv_model::hop(0, 15) == 6 && tsp_adv_model::hop(5, 6) == 1 && tsp_adv_model::hop(9, 9) == 0 &&
          tsp_adv_model::hop(3, 12) == 6 && tsp_adv_model::hop(7, 8) == 4, "model: hop table");
    foreach (counts[k]) counts[k] = 255;
    check(tsp_adv_model::distance(counts, 0) == 12240 && tsp_adv_model::distance(counts, 5) == 8160,
          "model: D(s) with every count saturated");

    // core 0 alone: slice 0 costs 5 x 4096 in usage, slice 1 one hop
    model = new();
    for (int i = 0; i < 16; i++) model.usage[i] = 5;
    answer = model.advise(1'b1, 0, 1'b0, counts);
    check(answer.status == 0 && answer.color == 16 && answer.cost == 4096 && answer.result == 32'h0000_0110,
          $sformatf("model: core 0 query gives color %0d cost %0d", answer.color, answer.cost));

    // saturated terms need all 33 bits
    model = new();
    model.set_weights(32'hFFFF_FFFF);
    foreach (model.usage[i]) model.usage[i] = 70000;
    model.mask = '0;
    model.mask[15] = 1'b1;
    answer = model.advise(1'b0, 0, 1'b1, counts);
    check(answer.cost == 64'd65535 * 12240 + 64'd65535 * 65535 && answer.cost >= (64'd1 << 32) &&
          answer.result == {24'(answer.cost >> 12), 8'd15}, "model: 33-bit cost of a saturated color");

    // ties go to the lowest color; empty mask and missing entry answer 0
    model = new();
    model.set_weights(32'h0000_1000);
    model.mask = '0;
    model.mask[200] = 1'b1;
    model.mask[77] = 1'b1;
    answer = model.advise(1'b0, 0, 1'b1, counts);
    check(answer.color == 77 && answer.cost == 0, "model: tie to the lowest color");
    model.mask = '0;
    answer = model.advise(1'b1, 4, 1'b0, counts);
    check(answer.status == 7 && answer.result == 0, "model: empty mask");
    model.mask = '1;
    answer = model.advise(1'b0, 4, 1'b0, counts);
    check(answer.status == 1 && answer.result == 0, "model: untracked page");

    // tracker: replacement of the least total, halving and freeing
    trk = new();
    for (int p = 0; p < 32; p++) repeat (2 + (p == 9 ? 0 : 1)) trk.count(tsp_page_t'(p + 100), p % 16);
    trk.count(tsp_page_t'(999), 3);
    check(trk.find(tsp_page_t'(109)) < 0 && trk.find(tsp_page_t'(999)) == 9, "model: least total replaced");
    for (int i = 0; i < 254; i++) trk.count(tsp_page_t'(999), 3);
    trk.count(tsp_page_t'(999), 3);
    check(trk.entries[9].counts[3] == 255, "model: count saturates at 255");
    step_pages.push_back(tsp_page_t'(100));
    step_cores.push_back(0);
    trk.step(step_pages, step_cores, step_frees, 1'b1);
    check(trk.entries[0].counts[0] == 2 && trk.entries[9].counts[3] == 127, "model: increment before halving");
    trk.snapshot();
    trk.snapshot();
    check(trk.find(tsp_page_t'(101)) < 0 && trk.find(tsp_page_t'(999)) == 9, "model: entries at 0 freed");
    check(trk.word(9, 1, care) == {1'b1, 19'd0, 12'd0} && trk.word(9, 2, care) == {8'd31, 24'd0} &&
          trk.word(9, 0, care) == 32'd999, "model: window words");
    check(trk.word(1, 0, care) == 32'd101 && care == '1 && trk.word(1, 1, care) == 32'd0 && trk.word(1, 2, care) == 0,
          "model: a freed entry keeps its name with every count 0");

    // a free and a count of one page in one cycle leave it without an entry
    step_pages.delete();
    step_cores.delete();
    step_pages.push_back(tsp_page_t'(999));
    step_cores.push_back(5);
    step_frees.push_back(tsp_page_t'(999));
    trk.step(step_pages, step_cores, step_frees, 1'b0);
    check(trk.find(tsp_page_t'(999)) < 0 && trk.word(9, 0, care) == 32'd999 && trk.word(9, 2, care) == 0 &&
          trk.word(9, 3, care) == 0, "model: free after a count");
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int unsigned commands;
    adv_command  c;

    passed = 0;
    failed = 0;
    cycle = 0;
    completed = 0;
    tie_commands = 0;
    saturated_commands = 0;
    resets_in_command = 0;
    idle_cycles = 0;
    core_query_lookups = 0;
    ready_pct_trk = 70;
    ready_pct_res = 70;
    if (!$value$plusargs("COMMANDS=%d", commands)) commands = DEFAULT_COMMANDS;

    cmd_valid = 1'b0;
    trk_rsp_valid = 1'b0;
    trk_req_ready = 1'b0;
    res_ready = 1'b0;
    usage = '0;
    drive_junk_command();
    drive_junk_response();
    clear_agents();
    in_reset = 1'b1;
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    in_reset = 1'b0;

    model_checks();

    // directed: core 0 with the slice 0 colors in use
    c = new_command("core 0 query");
    c.core_query = 1'b1;
    c.core = 0;
    for (int i = 0; i < 16; i++) c.usage[i] = 5;
    run_one(c);

    // directed: empty mask, untracked page, and both
    c = new_command("empty mask");
    c.mask = '0;
    c.counts[7] = 9;
    run_one(c);
    c = new_command("untracked page");
    c.tracked = 1'b0;
    run_one(c);
    c = new_command("empty mask and untracked page");
    c.tracked = 1'b0;
    c.mask = '0;
    run_one(c);
    c = new_command("empty mask, core query");
    c.mask = '0;
    c.core_query = 1'b1;
    run_one(c);

    // directed: one color left, the highest
    c = new_command("single color 255");
    c.mask = '0;
    c.mask[255] = 1'b1;
    foreach (c.counts[k]) c.counts[k] = 255;
    foreach (c.usage[i]) c.usage[i] = 65535;
    c.alpha_a = 16'hFFFF;
    c.alpha_b = 16'hFFFF;
    run_one(c);

    // directed: every cost equal, lowest color in the mask wins
    c = new_command("all equal");
    c.alpha_a = 16'h0000;
    foreach (c.usage[i]) c.usage[i] = 65535;
    c.mask = '0;
    c.mask[255] = 1'b1;
    c.mask[128] = 1'b1;
    c.mask[129] = 1'b1;
    run_one(c);

    // random counter sets with random handshake delays
    for (int n = 0; n < commands; n++) begin
      c = random_command();
      if (n % 1000 == 0) begin
        ready_pct_trk = $urandom_range(10, 100);
        ready_pct_res = $urandom_range(10, 100);
      end
      if (n % 100 == 50) begin
        adv_command cut;
        cut = random_command();
        cut.kind = {cut.kind, ", reset in the command"};
        run_with_reset(cut);
      end
      run_one(c);
    end

    // a command straight after a reset that cut one short
    c = random_command();
    run_with_reset(c);
    c = new_command("first command after reset");
    c.counts[15] = 200;
    c.counts[0] = 3;
    run_one(c);

    $display("%0d results checked in %0d cycles, %0d with ties, %0d saturated, %0d resets in a command",
             completed, cycle, tie_commands, saturated_commands, resets_in_command);
    $display("%0d core queries looked up the tracker, cmd_ready checked in %0d idle cycles", core_query_lookups,
             idle_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_advisor failed");
    $finish;
  end

endmodule
