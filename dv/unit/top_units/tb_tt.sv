// ============================================================================
// tb_tt.sv : translation table unit test
// ============================================================================

module tb_tt;
  import tsp_pkg::*;

  localparam int unsigned WAYS = 8;
  localparam int unsigned SETS = 1024;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  // a slice waits for at most 16 turns of the core class, each at most four
  // issues and the stall cycles of two writers apart, plus one hazard hold
  localparam int unsigned MAX_WAIT = NUM_SLICES * 8;
  localparam int unsigned ANSWER_DEPTH = 4;
  localparam int unsigned POOL_SETS = 3;
  localparam int unsigned POOL_TAGS = 14;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic               [NUM_SLICES-1:0] core_valid;
  logic               [NUM_SLICES-1:0] core_ready;
  tsp_tt_lookup_t     [NUM_SLICES-1:0] core_lookup;
  logic               [NUM_SLICES-1:0] answer_valid;
  logic               [NUM_SLICES-1:0] answer_ready;
  tsp_tt_answer_t     [NUM_SLICES-1:0] answer;
  logic                                io_valid;
  logic                                io_ready;
  tsp_pa_page_t                        io_page;
  logic                                io_rsp_valid;
  logic                                io_rsp_moving;
  tsp_color_t                          io_rsp_color;
  logic                                cmd_valid;
  logic                                cmd_ready;
  logic                                cmd_permit;
  tsp_pa_page_t                        cmd_page;
  logic                                cmd_permitted;
  logic                                cmd_rsp_valid;
  logic                                cmd_rsp_present;
  tsp_color_t                          cmd_rsp_color;
  logic                                upd_valid;
  logic                                upd_ready;
  tsp_tt_update_t                      upd;
  logic                                upd_rsp_valid;
  tsp_tt_update_rsp_t                  upd_rsp;
  logic                                init_done;

  tsp_tt u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .init_done_o        (init_done),
      .core_valid_i       (core_valid),
      .core_ready_o       (core_ready),
      .core_lookup_i      (core_lookup),
      .core_answer_valid_o(answer_valid),
      .core_answer_ready_i(answer_ready),
      .core_answer_o      (answer),
      .io_req_valid_i     (io_valid),
      .io_req_ready_o     (io_ready),
      .io_req_page_i      (io_page),
      .io_rsp_valid_o     (io_rsp_valid),
      .io_rsp_moving_o    (io_rsp_moving),
      .io_rsp_color_o     (io_rsp_color),
      .cmd_valid_i        (cmd_valid),
      .cmd_ready_o        (cmd_ready),
      .cmd_permit_i       (cmd_permit),
      .cmd_page_i         (cmd_page),
      .cmd_permitted_i    (cmd_permitted),
      .cmd_rsp_valid_o    (cmd_rsp_valid),
      .cmd_rsp_present_o  (cmd_rsp_present),
      .cmd_rsp_color_o    (cmd_rsp_color),
      .upd_valid_i        (upd_valid),
      .upd_ready_o        (upd_ready),
      .upd_i              (upd),
      .upd_rsp_valid_o    (upd_rsp_valid),
      .upd_rsp_o          (upd_rsp)
  );

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // set = PA[21:12] = page[9:0], tag = page[35:10], original color = PA[19:12] = page[7:0]
  typedef struct {
    bit          valid;
    bit          moving;
    bit          permitted;
    logic [25:0] tag;
    tsp_color_t  color;
  } model_entry_t;

  model_entry_t model[SETS][WAYS];

  function automatic int model_set(tsp_pa_page_t page);
    return int'(page[9:0]);
  endfunction

  function automatic logic [25:0] model_tag(tsp_pa_page_t page);
    return page[35:10];
  endfunction

  function automatic tsp_color_t model_orig(tsp_pa_page_t page);
    return page[7:0];
  endfunction

  function automatic int model_find(tsp_pa_page_t page);
    for (int w = 0; w < WAYS; w++) begin
      if (model[model_set(page)][w].valid && model[model_set(page)][w].tag == model_tag(page))
        return w;
    end
    return -1;
  endfunction

  function automatic void model_clear();
    for (int s = 0; s < SETS; s++) begin
      for (int w = 0; w < WAYS; w++) model[s][w] = '{default: '0};
    end
  endfunction

  typedef struct {
    bit         moving;
    bit         present;
    tsp_color_t color;
  } model_lookup_t;

  function automatic model_lookup_t model_lookup(tsp_pa_page_t page);
    model_lookup_t result;
    int way;
    way = model_find(page);
    result.present = (way >= 0);
    result.moving = (way >= 0) && model[model_set(page)][way].moving;
    result.color = (way >= 0) ? model[model_set(page)][way].color : model_orig(page);
    return result;
  endfunction

  function automatic model_lookup_t model_permit(tsp_pa_page_t page, bit permitted);
    model_lookup_t result;
    int way;
    result = model_lookup(page);
    way = model_find(page);
    if (way >= 0) model[model_set(page)][way].permitted = permitted;
    return result;
  endfunction

  function automatic tsp_tt_update_rsp_t model_update(tsp_tt_update_t request);
    tsp_tt_update_rsp_t rsp;
    int set;
    int way;
    int free_way;
    int victim;
    rsp = '0;
    set = model_set(request.page);
    way = model_find(request.page);
    free_way = -1;
    victim = -1;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!model[set][w].valid) free_way = w;
      if (model[set][w].valid && !model[set][w].moving && model[set][w].permitted) victim = w;
    end
    case (request.op)
      TT_UPD_SET_MOVING: begin
        if (way >= 0 && !model[set][way].moving) begin
          model[set][way].moving = 1'b1;
          rsp.ok = 1'b1;
        end else if (way < 0 && free_way >= 0) begin
          model[set][free_way] = '{
              1'b1,
              1'b1,
              1'b0,
              model_tag(request.page),
              model_orig(request.page)
          };
          rsp.ok = 1'b1;
        end
      end
      TT_UPD_COMMIT: begin
        if (way >= 0 && model[set][way].moving) begin
          model[set][way].color = request.color;
          rsp.ok = 1'b1;
        end
      end
      TT_UPD_CLEAR_MOVING: begin
        if (way >= 0 && model[set][way].moving) begin
          model[set][way].moving = 1'b0;
          if (model[set][way].color == model_orig(request.page)) model[set][way] = '{default: '0};
          rsp.ok = 1'b1;
        end
      end
      default: begin
        if (way >= 0 || free_way >= 0) begin
          rsp.ok = 1'b1;
        end else if (victim >= 0) begin
          model[set][victim].moving = 1'b1;
          rsp.ok = 1'b1;
          rsp.victim_valid = 1'b1;
          rsp.victim_page = {model[set][victim].tag, request.page[9:0]};
          rsp.victim_color = model[set][victim].color;
        end
      end
    endcase
    return rsp;
  endfunction

  // ==========================================================================
  // Monitor: apply accepted requests to the model, check answers in order
  // ==========================================================================

  tsp_tt_answer_t     core_expect       [NUM_SLICES] [$];
  model_lookup_t      io_expect         [         $];
  model_lookup_t      cmd_expect        [         $];
  tsp_tt_update_rsp_t upd_expect        [         $];
  int                 accepts_per_cycle;
  int                 answers_checked;
  int                 max_core_wait;
  int                 retries_seen;
  int                 victims_seen;
  int                 no_victims_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      accepts_per_cycle = 0;
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (core_valid[k] && core_ready[k]) begin
          model_lookup_t  result;
          tsp_tt_answer_t expect_answer;
          result = model_lookup(core_lookup[k].page);
          expect_answer.core = core_lookup[k].core;
          expect_answer.txn_id = core_lookup[k].txn_id;
          expect_answer.retry = result.moving;
          expect_answer.color = result.color;
          core_expect[k].push_back(expect_answer);
          accepts_per_cycle++;
        end
      end
      if (io_valid && io_ready) begin
        io_expect.push_back(model_lookup(io_page));
        accepts_per_cycle++;
      end
      if (cmd_valid && cmd_ready) begin
        if (cmd_permit) cmd_expect.push_back(model_permit(cmd_page, cmd_permitted));
        else cmd_expect.push_back(model_lookup(cmd_page));
        accepts_per_cycle++;
      end
      if (upd_valid && upd_ready) begin
        upd_expect.push_back(model_update(upd));
        accepts_per_cycle++;
      end
      check(accepts_per_cycle <= 1, "more than one access in a cycle");
      check(init_done || accepts_per_cycle == 0, "access before init");

      for (int k = 0; k < NUM_SLICES; k++) begin
        if (answer_valid[k] && answer_ready[k]) begin
          if (core_expect[k].size() == 0) begin
            check(1'b0, $sformatf("unexpected answer to slice %0d", k));
          end else begin
            tsp_tt_answer_t expect_answer;
            expect_answer = core_expect[k].pop_front();
            check(answer[k] == expect_answer, $sformatf(
                  "slice %0d answer %p expected %p", k, answer[k], expect_answer));
            if (expect_answer.retry) retries_seen++;
            answers_checked++;
          end
        end
      end
      if (io_rsp_valid) begin
        if (io_expect.size() == 0) check(1'b0, "unexpected I/O answer");
        else begin
          model_lookup_t result;
          result = io_expect.pop_front();
          check(io_rsp_moving == result.moving, "I/O answer moving");
          if (!result.moving) check(io_rsp_color == result.color, "I/O answer color");
          answers_checked++;
        end
      end
      if (cmd_rsp_valid) begin
        if (cmd_expect.size() == 0) check(1'b0, "unexpected command answer");
        else begin
          model_lookup_t result;
          result = cmd_expect.pop_front();
          check(cmd_rsp_present == result.present && cmd_rsp_color == result.color, $sformatf(
                "command answer %0d/%h expected %0d/%h",
                cmd_rsp_present,
                cmd_rsp_color,
                result.present,
                result.color
                ));
          answers_checked++;
        end
      end
      if (upd_rsp_valid) begin
        if (upd_expect.size() == 0) check(1'b0, "unexpected update answer");
        else begin
          tsp_tt_update_rsp_t expect_rsp;
          expect_rsp = upd_expect.pop_front();
          check(upd_rsp.ok == expect_rsp.ok && upd_rsp.victim_valid == expect_rsp.victim_valid,
                $sformatf("update answer %p expected %p", upd_rsp, expect_rsp));
          if (expect_rsp.victim_valid) begin
            check(
                upd_rsp.victim_page == expect_rsp.victim_page &&
                  upd_rsp.victim_color == expect_rsp.victim_color,
                "victim page and color");
            victims_seen++;
          end
          if (!expect_rsp.ok) no_victims_seen++;
          answers_checked++;
        end
      end
    end
  end

  // ==========================================================================
  // Random drivers
  // ==========================================================================

  bit           random_mode;
  int           request_percent;
  int           answer_ready_percent;
  int           core_wait            [           NUM_SLICES];
  int           io_wait;
  int           cmd_wait;
  int           upd_wait;
  tsp_pa_page_t pool_page            [POOL_SETS * POOL_TAGS];

  function automatic tsp_pa_page_t random_pool_page();
    return pool_page[$urandom_range(POOL_SETS*POOL_TAGS-1)];
  endfunction

  always @(posedge clk) begin
    if (rst_n && random_mode) begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (core_valid[k] && !core_ready[k]) begin
          // cycles spent with every answer slot owed do not count
          if (core_expect[k].size() < ANSWER_DEPTH) core_wait[k]++;
          if (core_wait[k] > max_core_wait) max_core_wait = core_wait[k];
          check(core_wait[k] < MAX_WAIT, $sformatf("slice %0d lookup starved", k));
        end else begin
          core_wait[k] = 0;
          if ($urandom_range(99) < request_percent) begin
            tsp_tt_lookup_t lookup;
            lookup.page   = random_pool_page();
            lookup.core   = tsp_core_id_t'($urandom());
            lookup.txn_id = tsp_txn_id_t'($urandom());
            core_lookup[k] <= lookup;
            core_valid[k]  <= 1'b1;
          end else begin
            core_valid[k] <= 1'b0;
          end
        end
        answer_ready[k] <= ($urandom_range(99) < answer_ready_percent);
      end

      if (io_valid && !io_ready) begin
        io_wait++;
        check(io_wait < MAX_WAIT, "I/O lookup starved");
      end else begin
        io_wait = 0;
        io_valid <= ($urandom_range(99) < request_percent);
        io_page  <= random_pool_page();
      end

      if (cmd_valid && !cmd_ready) begin
        cmd_wait++;
        check(cmd_wait < MAX_WAIT, "command starved");
      end else begin
        cmd_wait = 0;
        cmd_valid     <= ($urandom_range(99) < request_percent);
        cmd_page      <= random_pool_page();
        cmd_permit    <= 1'($urandom_range(1));
        cmd_permitted <= ($urandom_range(3) != 0);
      end

      if (upd_valid && !upd_ready) begin
        upd_wait++;
        check(upd_wait < MAX_WAIT, "update starved");
      end else begin
        tsp_tt_update_t request;
        upd_wait = 0;
        request.op = tsp_tt_upd_op_e'($urandom_range(3));
        request.page = random_pool_page();
        request.color = ($urandom_range(3) == 0) ? model_orig(request.page) :
            tsp_color_t'($urandom());
        upd_valid <= ($urandom_range(99) < request_percent);
        upd       <= request;
      end
    end
  end

  // ==========================================================================
  // Directed requests
  // ==========================================================================

  task automatic do_update(input tsp_tt_upd_op_e op, input tsp_pa_page_t page,
                           input tsp_color_t color, output tsp_tt_update_rsp_t rsp);
    upd_valid <= 1'b1;
    upd.op    <= op;
    upd.page  <= page;
    upd.color <= color;
    forever begin
      @(posedge clk);
      if (upd_valid && upd_ready) break;
    end
    upd_valid <= 1'b0;
    forever begin
      @(posedge clk);
      if (upd_rsp_valid) break;
    end
    rsp = upd_rsp;
  endtask

  task automatic do_cmd(input bit permit, input tsp_pa_page_t page, input bit permitted,
                        output bit present, output tsp_color_t color);
    cmd_valid     <= 1'b1;
    cmd_permit    <= permit;
    cmd_page      <= page;
    cmd_permitted <= permitted;
    forever begin
      @(posedge clk);
      if (cmd_valid && cmd_ready) break;
    end
    cmd_valid <= 1'b0;
    forever begin
      @(posedge clk);
      if (cmd_rsp_valid) break;
    end
    present = cmd_rsp_present;
    color   = cmd_rsp_color;
  endtask

  task automatic do_core(input int slice, input tsp_pa_page_t page, output bit retry,
                         output tsp_color_t color);
    core_valid[slice]         <= 1'b1;
    core_lookup[slice].page   <= page;
    core_lookup[slice].core   <= tsp_core_id_t'(slice);
    core_lookup[slice].txn_id <= tsp_txn_id_t'(cycle);
    answer_ready[slice]       <= 1'b1;
    forever begin
      @(posedge clk);
      if (core_valid[slice] && core_ready[slice]) break;
    end
    core_valid[slice] <= 1'b0;
    forever begin
      @(posedge clk);
      if (answer_valid[slice]) break;
    end
    retry = answer[slice].retry;
    color = answer[slice].color;
  endtask

  task automatic do_io(input tsp_pa_page_t page, output bit moving, output tsp_color_t color);
    io_valid <= 1'b1;
    io_page  <= page;
    forever begin
      @(posedge clk);
      if (io_valid && io_ready) break;
    end
    io_valid <= 1'b0;
    forever begin
      @(posedge clk);
      if (io_rsp_valid) break;
    end
    moving = io_rsp_moving;
    color  = io_rsp_color;
  endtask

  // a page moved to a new color: HOLD, COMMIT, RELEASE
  task automatic move_page(input tsp_pa_page_t page, input tsp_color_t color);
    tsp_tt_update_rsp_t rsp;
    do_update(TT_UPD_SET_MOVING, page, '0, rsp);
    check(rsp.ok, "set moving");
    do_update(TT_UPD_COMMIT, page, color, rsp);
    check(rsp.ok, "commit");
    do_update(TT_UPD_CLEAR_MOVING, page, '0, rsp);
    check(rsp.ok, "clear moving");
  endtask

  function automatic tsp_pa_page_t make_page(logic [25:0] tag, logic [9:0] set);
    return {tag, set};
  endfunction

  // row word of the table RAM, way w at bits [w*37 +: 37] as {valid, moving, permitted, tag, color}
  function automatic logic [36:0] ram_entry(logic [9:0] set, int way);
    logic [8*37-1:0] row;
    row = u_dut.u_ram.mem_q[set];
    return row[way*37+:37];
  endfunction

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    tsp_tt_update_rsp_t rsp;
    bit                 flag;
    tsp_color_t         color;
    tsp_pa_page_t       page_a;
    tsp_pa_page_t       page_b;
    tsp_pa_page_t       page_c;
    tsp_pa_page_t       fill         [WAYS];
    tsp_pa_page_t       newcomer;
    int                 init_cycles;
    int                 nonzero_rows;

    passed = 0;
    failed = 0;
    cycle = 0;
    answers_checked = 0;
    max_core_wait = 0;
    retries_seen = 0;
    victims_seen = 0;
    no_victims_seen = 0;
    random_mode = 1'b0;
    request_percent = 30;
    answer_ready_percent = 60;
    io_wait = 0;
    cmd_wait = 0;
    upd_wait = 0;
    model_clear();
    rst_n = 1'b0;
    core_valid = '0;
    core_lookup = '0;
    answer_ready = '0;
    io_valid = 1'b0;
    io_page = '0;
    cmd_valid = 1'b0;
    cmd_permit = 1'b0;
    cmd_page = '0;
    cmd_permitted = 1'b0;
    upd_valid = 1'b0;
    upd = '0;
    for (int k = 0; k < NUM_SLICES; k++) core_wait[k] = 0;

    // ------------------------------------------------------------------------
    // init sweep: garbage rows before reset, every row clear afterwards
    // ------------------------------------------------------------------------
    for (int s = 0; s < SETS; s++) begin
      logic [8*37-1:0] row;
      for (int k = 0; k < 10; k++) row[k*32+:32] = $urandom() | 32'h8000_0000;
      u_dut.u_ram.mem_q[s] = row;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    core_valid[3] <= 1'b1;
    core_lookup[3] <= '0;
    init_cycles = 0;
    while (!init_done) begin
      @(posedge clk);
      if (!init_done) begin
        init_cycles++;
        check(!core_ready[3], "lookup taken during init");
      end
    end
    check(init_cycles == SETS, $sformatf("init took %0d cycles, %0d sets", init_cycles, SETS));
    nonzero_rows = 0;
    for (int s = 0; s < SETS; s++) begin
      if (u_dut.u_ram.mem_q[s] != '0) nonzero_rows++;
    end
    check(nonzero_rows == 0, $sformatf("%0d rows not cleared by init", nonzero_rows));
    // the lookup that waited through init is answered with the original color (0)
    forever begin
      @(posedge clk);
      if (core_valid[3] && core_ready[3]) break;
    end
    core_valid[3]   <= 1'b0;
    answer_ready[3] <= 1'b1;
    repeat (8) @(posedge clk);

    // ------------------------------------------------------------------------
    // set selection and lookup
    // ------------------------------------------------------------------------
    page_a = make_page(26'h2A5_5A5A, 10'h1C3);  // original color C3
    page_b = make_page(26'h0F0_0F0F, 10'h1C3);  // same set, other tag
    page_c = make_page(26'h2A5_5A5A, 10'h2C3);  // same tag, other set
    do_core(5, page_a, flag, color);
    check(!flag && color == 8'hC3, "unmoved page answers its original color");
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(!flag && color == 8'hC3, "TT_LOOKUP of an unmoved page");

    do_update(TT_UPD_SET_MOVING, page_a, '0, rsp);
    check(rsp.ok, "hold");
    repeat (2) @(posedge clk);
    check(ram_entry(10'h1C3, 0) == {1'b1, 1'b1, 1'b0, 26'h2A5_5A5A, 8'hC3},
          "new entry in way 0 of set PA[21:12]");
    do_core(6, page_a, flag, color);
    check(flag, "moving page gets Retry");
    do_io(page_a, flag, color);
    check(flag, "moving page is moving for I/O");
    do_update(TT_UPD_COMMIT, page_a, 8'h47, rsp);
    check(rsp.ok, "commit");
    do_core(6, page_a, flag, color);
    check(flag, "Retry until the move is released");
    do_update(TT_UPD_CLEAR_MOVING, page_a, '0, rsp);
    check(rsp.ok, "release");
    do_core(7, page_a, flag, color);
    check(!flag && color == 8'h47, "moved page answers its new color");
    do_io(page_a, flag, color);
    check(!flag && color == 8'h47, "I/O lookup of the moved page");
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(flag && color == 8'h47, "TT_LOOKUP of the moved page");
    do_core(8, page_b, flag, color);
    check(!flag && color == 8'hC3, "same set, other tag");
    do_core(8, page_c, flag, color);
    check(!flag && color == 8'hC3, "same tag, other set");
    do_cmd(1'b0, page_c, 1'b0, flag, color);
    check(!flag, "no entry for the same tag in another set");
    repeat (2) @(posedge clk);
    check(ram_entry(10'h1C3, 0) == {1'b1, 1'b0, 1'b0, 26'h2A5_5A5A, 8'h47}, "entry after move");

    // back to the original color frees the entry at release
    do_update(TT_UPD_SET_MOVING, page_a, '0, rsp);
    do_update(TT_UPD_COMMIT, page_a, 8'hC3, rsp);
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(flag, "entry kept until release");
    do_update(TT_UPD_CLEAR_MOVING, page_a, '0, rsp);
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(!flag && color == 8'hC3, "entry freed on return");
    repeat (2) @(posedge clk);
    check(ram_entry(10'h1C3, 0) == '0, "way 0 free after return");
    do_update(TT_UPD_COMMIT, page_a, 8'h11, rsp);
    check(!rsp.ok, "commit without an entry");
    do_cmd(1'b1, page_b, 1'b1, flag, color);
    check(!flag, "TT_PERMIT of a page without an entry (NO_ENTRY)");

    // ------------------------------------------------------------------------
    // victim choice
    // ------------------------------------------------------------------------
    for (int w = 0; w < WAYS; w++) begin
      fill[w] = make_page(26'h100 + 26'(w), 10'h077);
      move_page(fill[w], 8'h80 + 8'(w));
    end
    for (int w = 0; w < WAYS; w++) begin
      repeat (2) @(posedge clk);
      check(ram_entry(10'h077, w) == {3'b100, 26'h100 + 26'(w), 8'h80 + 8'(w)}, $sformatf(
            "fill way %0d", w));
    end
    newcomer = make_page(26'h3FF, 10'h077);
    do_update(TT_UPD_PICK_VICTIM, newcomer, '0, rsp);
    check(!rsp.ok && !rsp.victim_valid, "no return-permitted entry gives NO_VICTIM");
    do_update(TT_UPD_SET_MOVING, newcomer, '0, rsp);
    check(!rsp.ok, "no free way for a new entry");
    do_cmd(1'b1, fill[5], 1'b1, flag, color);
    check(flag && color == 8'h85, "TT_PERMIT way 5");
    do_cmd(1'b1, fill[2], 1'b1, flag, color);
    check(flag && color == 8'h82, "TT_PERMIT way 2");
    do_cmd(1'b1, fill[6], 1'b1, flag, color);
    do_cmd(1'b1, fill[6], 1'b0, flag, color);
    check(flag, "TT_PERMIT clear way 6");
    do_update(TT_UPD_SET_MOVING, fill[2], '0, rsp);
    check(rsp.ok, "way 2 moving");
    do_update(TT_UPD_PICK_VICTIM, newcomer, '0, rsp);
    check(rsp.ok && rsp.victim_valid && rsp.victim_page == fill[5] && rsp.victim_color == 8'h85,
          "victim is way 5: valid, not moving, return-permitted");
    do_core(9, fill[5], flag, color);
    check(flag, "chosen victim is moving");
    do_update(TT_UPD_PICK_VICTIM, newcomer, '0, rsp);
    check(!rsp.ok, "both permitted ways moving gives NO_VICTIM");
    do_update(TT_UPD_COMMIT, fill[2], 8'h82, rsp);
    do_update(TT_UPD_CLEAR_MOVING, fill[2], '0, rsp);
    do_update(TT_UPD_PICK_VICTIM, newcomer, '0, rsp);
    check(rsp.ok && rsp.victim_valid && rsp.victim_page == fill[2], "way 2 qualifies again");
    do_update(TT_UPD_COMMIT, fill[5], 8'h77, rsp);
    do_update(TT_UPD_CLEAR_MOVING, fill[5], '0, rsp);
    do_cmd(1'b0, fill[5], 1'b0, flag, color);
    check(!flag && color == 8'h77, "victim returned to its original color");
    do_update(TT_UPD_PICK_VICTIM, newcomer, '0, rsp);
    check(rsp.ok && !rsp.victim_valid, "a free way needs no victim");
    do_update(TT_UPD_PICK_VICTIM, fill[7], '0, rsp);
    check(rsp.ok && !rsp.victim_valid, "a page with an entry needs no victim");
    do_update(TT_UPD_SET_MOVING, newcomer, '0, rsp);
    check(rsp.ok, "newcomer takes the freed way");
    repeat (2) @(posedge clk);
    check(ram_entry(10'h077, 5) == {3'b110, 26'h3FF, 8'h77}, "newcomer in way 5");

    // ------------------------------------------------------------------------
    // random traffic from every port against the model
    // ------------------------------------------------------------------------
    for (int s = 0; s < POOL_SETS; s++) begin
      for (int t = 0; t < POOL_TAGS; t++) begin
        pool_page[s*POOL_TAGS+t] = make_page(26'($urandom()), 10'($urandom()));
      end
    end
    for (int s = 1; s < POOL_SETS; s++) begin
      for (int t = 0; t < POOL_TAGS; t++) begin
        pool_page[s*POOL_TAGS+t][9:0] = pool_page[0][9:0] + 10'(s);
      end
    end
    for (int t = 0; t < POOL_TAGS; t++) pool_page[t][9:0] = pool_page[0][9:0];
    repeat (10) @(posedge clk);
    random_mode = 1'b1;
    repeat (RANDOM_CYCLES / 2) @(posedge clk);
    request_percent = 90;
    answer_ready_percent = 30;
    repeat (RANDOM_CYCLES / 2) @(posedge clk);
    request_percent = 0;
    answer_ready_percent = 100;
    repeat (200) @(posedge clk);
    random_mode = 1'b0;
    core_valid <= '0;
    io_valid   <= 1'b0;
    cmd_valid  <= 1'b0;
    upd_valid  <= 1'b0;
    repeat (20) @(posedge clk);
    for (int k = 0; k < NUM_SLICES; k++) begin
      check(core_expect[k].size() == 0, $sformatf("slice %0d answers missing", k));
    end
    check(io_expect.size() == 0 && cmd_expect.size() == 0 && upd_expect.size() == 0,
          "answers missing");
    check(retries_seen > 0 && victims_seen > 0 && no_victims_seen > 0,
          "Retry, victims and refusals exercised");
    $display("answers %0d, retries %0d, victims %0d, refused updates %0d, longest lookup wait %0d",
             answers_checked, retries_seen, victims_seen, no_victims_seen, max_core_wait);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_tt failed");
    $finish;
  end

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_tt timed out");
  end

endmodule
