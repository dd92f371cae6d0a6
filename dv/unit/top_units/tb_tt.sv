// ============================================================================
// tb_tt.sv : translation table unit test
// ============================================================================

module tb_tt;
  import tsp_pkg::*;
  import tsp_tt_pkg::TT_CODE_W;
  import tsp_tt_pkg::TT_ENTRY_W;

  localparam int unsigned WAYS = 8;
  localparam int unsigned SETS = 1024;
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  // a slice waits for at most 16 turns of the core class, each at most four
  // issues and three stall cycles for each of two writers apart (hazard holds
  // while the writer is in R and D, then its write cycle)
  localparam int unsigned MAX_WAIT = NUM_SLICES * 10;
  localparam int unsigned ANSWER_DEPTH = 4;
  localparam int unsigned POOL_SETS = 3;
  localparam int unsigned POOL_TAGS = 14;
  // stored entry: {valid, moving, permitted, tag, color}, check bits above
  localparam int unsigned ENTRY_BITS = 37;
  localparam int unsigned CODE_BITS = TT_CODE_W;
  localparam int unsigned ROW_BITS = WAYS * CODE_BITS;
  localparam int unsigned TT_UNIT = 17;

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
  logic                                io_rsp_err;
  tsp_color_t                          io_rsp_color;
  logic                                cmd_valid;
  logic                                cmd_ready;
  logic                                cmd_permit;
  tsp_pa_page_t                        cmd_page;
  logic                                cmd_permitted;
  logic                                cmd_rsp_valid;
  logic                                cmd_rsp_present;
  logic                                cmd_rsp_moving;
  logic                                cmd_rsp_err;
  tsp_color_t                          cmd_rsp_color;
  logic                                upd_valid;
  logic                                upd_ready;
  tsp_tt_update_t                      upd;
  logic                                upd_rsp_valid;
  tsp_tt_update_rsp_t                  upd_rsp;
  logic                                fault_valid;
  logic                                fault_ready;
  tsp_fault_t                          fault;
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
      .io_rsp_err_o       (io_rsp_err),
      .io_rsp_color_o     (io_rsp_color),
      .cmd_valid_i        (cmd_valid),
      .cmd_ready_o        (cmd_ready),
      .cmd_permit_i       (cmd_permit),
      .cmd_page_i         (cmd_page),
      .cmd_permitted_i    (cmd_permitted),
      .cmd_rsp_valid_o    (cmd_rsp_valid),
      .cmd_rsp_present_o  (cmd_rsp_present),
      .cmd_rsp_moving_o   (cmd_rsp_moving),
      .cmd_rsp_err_o      (cmd_rsp_err),
      .cmd_rsp_color_o    (cmd_rsp_color),
      .upd_valid_i        (upd_valid),
      .upd_ready_o        (upd_ready),
      .upd_i              (upd),
      .upd_rsp_valid_o    (upd_rsp_valid),
      .upd_rsp_o          (upd_rsp),
      .fault_valid_o      (fault_valid),
      .fault_ready_i      (fault_ready),
      .fault_o            (fault)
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

  model_entry_t model [SETS][WAYS];
  // bits flipped through the backdoor since the entry was last written
  int           damage[SETS][WAYS];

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
      for (int w = 0; w < WAYS; w++) begin
        model[s][w]  = '{default: '0};
        damage[s][w] = 0;
      end
    end
  endfunction

  // a set with a two-bit error in any entry is uncorrectable
  function automatic bit model_set_ue(int set);
    for (int w = 0; w < WAYS; w++) if (damage[set][w] >= 2) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit model_set_ce(int set);
    for (int w = 0; w < WAYS; w++) if (damage[set][w] == 1) return 1'b1;
    return 1'b0;
  endfunction

  // a write stores the corrected row
  function automatic void model_written(int set);
    for (int w = 0; w < WAYS; w++) damage[set][w] = 0;
  endfunction

  typedef struct {
    bit         moving;
    bit         present;
    bit         err;
    tsp_color_t color;
  } model_lookup_t;

  function automatic model_lookup_t model_lookup(tsp_pa_page_t page);
    model_lookup_t result;
    int way;
    way = model_find(page);
    result.err = model_set_ue(model_set(page));
    result.present = !result.err && (way >= 0);
    result.moving = !result.err && (way >= 0) && model[model_set(page)][way].moving;
    result.color = (way >= 0) ? model[model_set(page)][way].color : model_orig(page);
    if (result.err) result.color = '0;
    return result;
  endfunction

  function automatic model_lookup_t model_permit(tsp_pa_page_t page, bit permitted);
    model_lookup_t result;
    int way;
    result = model_lookup(page);
    way = model_find(page);
    if (way >= 0 && !result.err) begin
      model[model_set(page)][way].permitted = permitted;
      model_written(model_set(page));
    end
    return result;
  endfunction

  // the record that a lookup of this page logs, if any
  typedef struct {
    bit         valid;
    tsp_fault_t record;
  } model_fault_t;

  function automatic model_fault_t model_fault(tsp_pa_page_t page, tsp_tt_src_e src,
                                               tsp_core_id_t core);
    model_fault_t result;
    result.valid = model_set_ue(model_set(page)) || model_set_ce(model_set(page));
    result.record = '0;
    result.record.kind = model_set_ue(model_set(page)) ? FAULT_TT_UE : FAULT_TT_CE;
    result.record.unit = 5'(TT_UNIT);
    result.record.from_io = (src == TT_SRC_IO);
    result.record.core = (src == TT_SRC_CORE) ? core : '0;
    // name bits [47:12] are line bits [41:6]
    result.record.line[41:6] = page;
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
    if (model_set_ue(set)) begin
      rsp.err = 1'b1;
      return rsp;
    end
    rsp.color = (way >= 0) ? model[set][way].color : model_orig(request.page);
    free_way = -1;
    victim = -1;
    for (int w = WAYS - 1; w >= 0; w--) begin
      if (!model[set][w].valid) free_way = w;
      if (model[set][w].valid && !model[set][w].moving && model[set][w].permitted) victim = w;
    end
    case (request.op)
      // a move to the page's current color (BAD_ARG) leaves the table as it was
      TT_UPD_SET_MOVING: begin
        if (way >= 0 && model[set][way].moving) begin
          rsp.busy = 1'b1;
        end else if (rsp.color == request.color) begin
          rsp.ok = 1'b0;
        end else if (way >= 0) begin
          model[set][way].moving = 1'b1;
          rsp.ok = 1'b1;
        end else if (free_way >= 0) begin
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
    // every op that changes the row writes it, and only a victim pick with a victim
    if (rsp.ok && (request.op != TT_UPD_PICK_VICTIM || rsp.victim_valid)) model_written(set);
    return rsp;
  endfunction

  // ==========================================================================
  // Monitor: apply served requests to the model, check answers in order
  // ==========================================================================

  // The input registers take several requests in one cycle, and the table
  // serves them later in the order of its arbiter, so requests reach the model
  // where the arbiter takes them from the input registers. Only that order is
  // taken from the design, and every answer comes from the model.
  logic           [NUM_SLICES-1:0] serve_core;
  tsp_tt_lookup_t [NUM_SLICES-1:0] serve_lookup;
  logic                            serve_io;
  tsp_pa_page_t                    serve_io_page;
  logic                            serve_cmd;
  logic                            serve_cmd_permit;
  tsp_pa_page_t                    serve_cmd_page;
  logic                            serve_cmd_permitted;
  logic                            serve_upd;
  tsp_tt_update_t                  serve_upd_req;

`ifndef TSP_GATE_LEVEL
  assign serve_core          = u_dut.u_arb.core_valid_i & u_dut.u_arb.core_ready_o;
  assign serve_lookup        = u_dut.u_arb.core_lookup_i;
  assign serve_io            = u_dut.u_arb.io_valid_i && u_dut.u_arb.io_ready_o;
  assign serve_io_page       = u_dut.u_arb.io_page_i;
  assign serve_cmd           = u_dut.u_arb.cmd_valid_i && u_dut.u_arb.cmd_ready_o;
  assign serve_cmd_permit    = u_dut.u_arb.cmd_permit_i;
  assign serve_cmd_page      = u_dut.u_arb.cmd_page_i;
  assign serve_cmd_permitted = u_dut.u_arb.cmd_permitted_i;
  assign serve_upd           = u_dut.u_arb.upd_valid_i && u_dut.u_arb.upd_ready_o;
  assign serve_upd_req       = u_dut.u_arb.upd_i;
`else
  // The netlist has no arbiter ports, so the order is read one cycle later
  // from the flops of the R stage, which synthesis keeps by name.
  logic                   issued_valid;
  tsp_tt_pkg::tsp_tt_op_t issued;

`ifdef TSP_NETLIST_TAPS
  wire [$bits(tsp_tt_pkg::tsp_tt_op_t)-1:0] issued_bits;

  `include "tb_tt_taps.svh"
  assign issued = issued_bits;
`else
  assign issued_valid = u_dut.r_valid_q;
  assign issued       = u_dut.r_op_q;
`endif

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_serve
    assign serve_core[k]          = issued_valid && issued.src == TT_SRC_CORE && issued.slice == k;
    assign serve_lookup[k].page   = issued.page;
    assign serve_lookup[k].core   = issued.core;
    assign serve_lookup[k].txn_id = issued.txn_id;
  end
  assign serve_io            = issued_valid && issued.src == TT_SRC_IO;
  assign serve_io_page       = issued.page;
  assign serve_cmd           = issued_valid && issued.src == TT_SRC_CTRL;
  assign serve_cmd_permit    = issued.permit;
  assign serve_cmd_page      = issued.page;
  assign serve_cmd_permitted = issued.permitted;
  assign serve_upd           = issued_valid && issued.src == TT_SRC_ENGINE;
  assign serve_upd_req.op    = issued.upd_op;
  assign serve_upd_req.page  = issued.page;
  assign serve_upd_req.color = issued.color;
`endif

  tsp_tt_answer_t     core_expect       [NUM_SLICES] [$];
  model_lookup_t      io_expect         [         $];
  model_lookup_t      cmd_expect        [         $];
  tsp_tt_update_rsp_t upd_expect        [         $];
  tsp_tt_upd_op_e     upd_expect_op     [         $];
  tsp_fault_t         fault_expect      [         $];
  int                 accepts_per_cycle;
  int                 records_seen;
  int                 ce_records_seen;
  int                 ue_records_seen;
  int                 answers_checked;
  int                 max_core_wait;
  int                 retries_seen;
  int                 victims_seen;
  int                 no_victims_seen;

  always @(posedge clk) begin
    if (rst_n) begin
      accepts_per_cycle = 0;
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (serve_core[k]) begin
          model_lookup_t  result;
          tsp_tt_answer_t expect_answer;
          expect_fault(serve_lookup[k].page, TT_SRC_CORE, serve_lookup[k].core);
          result = model_lookup(serve_lookup[k].page);
          expect_answer.core = serve_lookup[k].core;
          expect_answer.txn_id = serve_lookup[k].txn_id;
          expect_answer.retry = result.moving;
          expect_answer.err = result.err;
          expect_answer.color = result.color;
          core_expect[k].push_back(expect_answer);
          accepts_per_cycle++;
        end
      end
      if (serve_io) begin
        expect_fault(serve_io_page, TT_SRC_IO, '0);
        io_expect.push_back(model_lookup(serve_io_page));
        accepts_per_cycle++;
      end
      if (serve_cmd) begin
        expect_fault(serve_cmd_page, TT_SRC_CTRL, '0);
        if (serve_cmd_permit) cmd_expect.push_back(model_permit(serve_cmd_page, serve_cmd_permitted));
        else cmd_expect.push_back(model_lookup(serve_cmd_page));
        accepts_per_cycle++;
      end
      if (serve_upd) begin
        expect_fault(serve_upd_req.page, TT_SRC_ENGINE, '0);
        upd_expect.push_back(model_update(serve_upd_req));
        upd_expect_op.push_back(serve_upd_req.op);
        accepts_per_cycle++;
      end
      check(accepts_per_cycle <= 1, "more than one access in a cycle");
      check(init_done || !((|(core_valid & core_ready)) || (io_valid && io_ready) ||
                           (cmd_valid && cmd_ready) || (upd_valid && upd_ready)),
            "request taken before init");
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
          check(io_rsp_err == result.err, $sformatf("I/O answer err %0d", io_rsp_err));
          if (!result.moving) check(io_rsp_color == result.color, "I/O answer color");
          answers_checked++;
        end
      end
      if (cmd_rsp_valid) begin
        if (cmd_expect.size() == 0) check(1'b0, "unexpected command answer");
        else begin
          model_lookup_t result;
          result = cmd_expect.pop_front();
          check(
              cmd_rsp_present == result.present && cmd_rsp_color == result.color &&
                    cmd_rsp_moving == result.moving && cmd_rsp_err == result.err,
              $sformatf(
              "command answer %0d/%0d/%0d/%h expected %0d/%0d/%0d/%h",
              cmd_rsp_present,
              cmd_rsp_moving,
              cmd_rsp_err,
              cmd_rsp_color,
              result.present,
              result.moving,
              result.err,
              result.color
              ));
          answers_checked++;
        end
      end
      if (upd_rsp_valid) begin
        if (upd_expect.size() == 0) check(1'b0, "unexpected update answer");
        else begin
          tsp_tt_update_rsp_t expect_rsp;
          tsp_tt_upd_op_e     expect_op;
          expect_rsp = upd_expect.pop_front();
          expect_op  = upd_expect_op.pop_front();
          check(
              upd_rsp.ok == expect_rsp.ok && upd_rsp.victim_valid == expect_rsp.victim_valid &&
                    upd_rsp.err == expect_rsp.err && upd_rsp.busy == expect_rsp.busy,
              $sformatf("update answer %p expected %p", upd_rsp, expect_rsp));
          if (expect_op == TT_UPD_SET_MOVING && !expect_rsp.err) begin
            check(upd_rsp.color == expect_rsp.color, $sformatf(
                  "SET_MOVING color %h expected %h", upd_rsp.color, expect_rsp.color));
          end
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
      if (fault_valid && fault_ready) begin
        if (fault_expect.size() == 0) begin
          check(1'b0, $sformatf("unexpected fault record %p", fault));
        end else begin
          tsp_fault_t expect_record;
          expect_record = fault_expect.pop_front();
          check(fault == expect_record, $sformatf(
                "fault record %p expected %p", fault, expect_record));
          records_seen++;
          if (expect_record.kind == FAULT_TT_UE) ue_records_seen++;
          else ce_records_seen++;
        end
      end
    end
  end

  function automatic void expect_fault(tsp_pa_page_t page, tsp_tt_src_e src, tsp_core_id_t core);
    model_fault_t result;
    result = model_fault(page, src, core);
    if (result.valid) fault_expect.push_back(result.record);
  endfunction

  // ==========================================================================
  // Unknown values on the outputs
  // ==========================================================================

  localparam int unsigned CONTROL_BITS = 2 * NUM_SLICES + 8;

  logic [CONTROL_BITS-1:0] controls;
  int                      checked_cycles;

  assign controls = {init_done, core_ready, answer_valid, io_ready, io_rsp_valid, cmd_ready,
                     cmd_rsp_valid, upd_ready, upd_rsp_valid, fault_valid};

  // A netlist starts from unknown values, so every control output must be
  // known from the first edge after reset, and a message whenever its valid is.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checked_cycles++;
      if ($isunknown(controls)) check(1'b0, $sformatf("control outputs unknown: %b", controls));
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (answer_valid[k] === 1'b1 && $isunknown(answer[k]))
          check(1'b0, $sformatf("slice %0d answer unknown", k));
      end
      if (io_rsp_valid === 1'b1 && $isunknown({io_rsp_moving, io_rsp_err}))
        check(1'b0, "I/O answer unknown");
      if (cmd_rsp_valid === 1'b1 && $isunknown({cmd_rsp_present, cmd_rsp_moving, cmd_rsp_err}))
        check(1'b0, "command answer unknown");
      if (upd_rsp_valid === 1'b1 && $isunknown({upd_rsp.ok, upd_rsp.busy, upd_rsp.err}))
        check(1'b0, "update answer unknown");
      if (fault_valid === 1'b1 && $isunknown(fault)) check(1'b0, "fault record unknown");
    end
  end

  // ==========================================================================
  // Random drivers
  // ==========================================================================

  bit           random_mode;
  bit           starve_check;
  int           request_percent;
  int           answer_ready_percent;
  int           fault_ready_percent;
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
          if (starve_check)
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
        if (starve_check) check(io_wait < MAX_WAIT, "I/O lookup starved");
      end else begin
        io_wait = 0;
        io_valid <= ($urandom_range(99) < request_percent);
        io_page  <= random_pool_page();
      end

      if (cmd_valid && !cmd_ready) begin
        cmd_wait++;
        if (starve_check) check(cmd_wait < MAX_WAIT, "command starved");
      end else begin
        cmd_wait = 0;
        cmd_valid     <= ($urandom_range(99) < request_percent);
        cmd_page      <= random_pool_page();
        cmd_permit    <= 1'($urandom_range(1));
        cmd_permitted <= ($urandom_range(3) != 0);
      end

      if (upd_valid && !upd_ready) begin
        upd_wait++;
        if (starve_check) check(upd_wait < MAX_WAIT, "update starved");
      end else begin
        tsp_tt_update_t request;
        upd_wait = 0;
        request.op = tsp_tt_upd_op_e'($urandom_range(3));
        request.page = random_pool_page();
        unique case ($urandom_range(3))
          0: request.color = model_orig(request.page);
          1: request.color = model_lookup(request.page).color;
          default: request.color = tsp_color_t'($urandom());
        endcase
        upd_valid <= ($urandom_range(99) < request_percent);
        upd       <= request;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) fault_ready <= ($urandom_range(99) < fault_ready_percent);
  end

  // ==========================================================================
  // Directed requests
  // ==========================================================================

  bit last_core_err;
  bit last_io_err;
  bit last_cmd_err;
  bit last_cmd_moving;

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
    present         = cmd_rsp_present;
    color           = cmd_rsp_color;
    last_cmd_err    = cmd_rsp_err;
    last_cmd_moving = cmd_rsp_moving;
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
    retry         = answer[slice].retry;
    color         = answer[slice].color;
    last_core_err = answer[slice].err;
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
    moving      = io_rsp_moving;
    color       = io_rsp_color;
    last_io_err = io_rsp_err;
  endtask

  // a page moved to a new color: HOLD, COMMIT, RELEASE
  task automatic move_page(input tsp_pa_page_t page, input tsp_color_t color);
    tsp_tt_update_rsp_t rsp;
    do_update(TT_UPD_SET_MOVING, page, color, rsp);
    check(rsp.ok, "set moving");
    do_update(TT_UPD_COMMIT, page, color, rsp);
    check(rsp.ok, "commit");
    do_update(TT_UPD_CLEAR_MOVING, page, '0, rsp);
    check(rsp.ok, "clear moving");
  endtask

  function automatic tsp_pa_page_t make_page(logic [25:0] tag, logic [9:0] set);
    return {tag, set};
  endfunction

`ifndef TSP_GATE_LEVEL
  // stored entry of way w at bits [w*CODE_BITS +: ENTRY_BITS] of the table RAM row
  function automatic logic [ENTRY_BITS-1:0] ram_entry(logic [9:0] set, int way);
    logic [ROW_BITS-1:0] row;
    row = u_dut.u_ram.mem_q[set];
    return row[way*CODE_BITS+:ENTRY_BITS];
  endfunction

  function automatic logic [ROW_BITS-1:0] ram_row(logic [9:0] set);
    return u_dut.u_ram.mem_q[set];
  endfunction

  // Flips stored bits through the backdoor, only while no op is in flight.
  task automatic flip_bits(input logic [9:0] set, input int way, input int first_bit,
                           input int second_bit);
    logic [ROW_BITS-1:0] row;
    row = u_dut.u_ram.mem_q[set];
    row[way*CODE_BITS+first_bit] = !row[way*CODE_BITS+first_bit];
    damage[set][way]++;
    if (second_bit >= 0) begin
      row[way*CODE_BITS+second_bit] = !row[way*CODE_BITS+second_bit];
      damage[set][way]++;
    end
    u_dut.u_ram.mem_q[set] = row;
  endtask
`endif

  // SET_MOVING to the page's current color answers that color with ok clear,
  // writes no row, and leaves every lookup without a moving mark
  task automatic expect_same_color(input tsp_pa_page_t page, input tsp_color_t current,
                                   input bit present, input string what);
    tsp_tt_update_rsp_t  rsp;
    bit                  flag;
    tsp_color_t          color;
`ifndef TSP_GATE_LEVEL
    logic [ROW_BITS-1:0] saved;
    repeat (2) @(posedge clk);
    saved = ram_row(page[9:0]);
`endif
    do_update(TT_UPD_SET_MOVING, page, current, rsp);
    check(!rsp.ok && !rsp.busy && !rsp.err && rsp.color == current, $sformatf(
          "SET_MOVING to the current color of a page %s: ok %0d busy %0d err %0d color %h",
          what, rsp.ok, rsp.busy, rsp.err, rsp.color));
    do_cmd(1'b0, page, 1'b0, flag, color);
    check(flag == present && !last_cmd_moving && !last_cmd_err && color == current, $sformatf(
          "TT_LOOKUP after SET_MOVING to the current color of a page %s", what));
    do_core(10, page, flag, color);
    check(!flag && !last_core_err && color == current, $sformatf(
          "TtLookup after SET_MOVING to the current color of a page %s", what));
    do_io(page, flag, color);
    check(!flag && !last_io_err && color == current, $sformatf(
          "I/O lookup after SET_MOVING to the current color of a page %s", what));
`ifndef TSP_GATE_LEVEL
    repeat (2) @(posedge clk);
    check(ram_row(page[9:0]) == saved, $sformatf(
          "row written by SET_MOVING to the current color of a page %s", what));
`endif
  endtask

  // stop the random drivers once every waiting request is taken
  task automatic drain();
    request_percent = 0;
    answer_ready_percent = 100;
    repeat (200) @(posedge clk);
    random_mode = 1'b0;
    core_valid <= '0;
    io_valid   <= 1'b0;
    cmd_valid  <= 1'b0;
    upd_valid  <= 1'b0;
    repeat (20) @(posedge clk);
  endtask

  task automatic wait_records();
    repeat (40) @(posedge clk);
    check(fault_expect.size() == 0, $sformatf("%0d fault records missing", fault_expect.size()));
  endtask

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    tsp_tt_update_rsp_t                rsp;
    bit                                flag;
    tsp_color_t                        color;
    tsp_pa_page_t                      page_a;
    tsp_pa_page_t                      page_b;
    tsp_pa_page_t                      page_c;
    tsp_pa_page_t                      fill           [WAYS];
    tsp_pa_page_t                      newcomer;
    int                                init_cycles;
    int                                nonzero_rows;
    tsp_pa_page_t                      ecc_page;
    tsp_pa_page_t                      ecc_zero_page;
    tsp_pa_page_t                      ue_pages       [   2];
    logic               [ROW_BITS-1:0] saved_row;
    int                                records_before;
    int                                accept_cycles;

    passed = 0;
    failed = 0;
    cycle = 0;
    checked_cycles = 0;
    answers_checked = 0;
    max_core_wait = 0;
    retries_seen = 0;
    victims_seen = 0;
    no_victims_seen = 0;
    random_mode = 1'b0;
    starve_check = 1'b1;
    request_percent = 30;
    answer_ready_percent = 60;
    fault_ready_percent = 100;
    fault_ready = 1'b1;
    records_seen = 0;
    ce_records_seen = 0;
    ue_records_seen = 0;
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
    // A netlist starts with unknown rows instead.
`ifndef TSP_GATE_LEVEL
    for (int s = 0; s < SETS; s++) begin
      logic [ROW_BITS-1:0] row;
      for (int k = 0; k < ROW_BITS / 32; k++) row[k*32+:32] = $urandom() | 32'h8000_0000;
      u_dut.u_ram.mem_q[s] = row;
    end
`endif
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
`ifndef TSP_GATE_LEVEL
    nonzero_rows = 0;
    for (int s = 0; s < SETS; s++) begin
      if (u_dut.u_ram.mem_q[s] != '0) nonzero_rows++;
    end
    check(nonzero_rows == 0, $sformatf("%0d rows not cleared by init", nonzero_rows));
`endif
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
`ifndef TSP_GATE_LEVEL
    repeat (2) @(posedge clk);
    check(ram_entry(10'h1C3, 0) == {1'b1, 1'b1, 1'b0, 26'h2A5_5A5A, 8'hC3},
          "new entry in way 0 of set PA[21:12]");
`endif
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
`ifndef TSP_GATE_LEVEL
    repeat (2) @(posedge clk);
    check(ram_entry(10'h1C3, 0) == {1'b1, 1'b0, 1'b0, 26'h2A5_5A5A, 8'h47}, "entry after move");
`endif

    // back to the original color frees the entry at release
    do_update(TT_UPD_SET_MOVING, page_a, '0, rsp);
    do_update(TT_UPD_COMMIT, page_a, 8'hC3, rsp);
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(flag, "entry kept until release");
    do_update(TT_UPD_CLEAR_MOVING, page_a, '0, rsp);
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(!flag && color == 8'hC3, "entry freed on return");
`ifndef TSP_GATE_LEVEL
    repeat (2) @(posedge clk);
    check(ram_entry(10'h1C3, 0) == '0, "way 0 free after return");
`endif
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
`ifndef TSP_GATE_LEVEL
    for (int w = 0; w < WAYS; w++) begin
      repeat (2) @(posedge clk);
      check(ram_entry(10'h077, w) == {3'b100, 26'h100 + 26'(w), 8'h80 + 8'(w)}, $sformatf(
            "fill way %0d", w));
    end
`endif
    newcomer = make_page(26'h3FF, 10'h077);
    do_update(TT_UPD_PICK_VICTIM, newcomer, '0, rsp);
    check(!rsp.ok && !rsp.victim_valid, "no return-permitted entry gives NO_VICTIM");
    do_update(TT_UPD_SET_MOVING, newcomer, '0, rsp);
    check(!rsp.ok && !rsp.busy && !rsp.err && rsp.color == 8'h77,
          "no free way for a new entry, original color");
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
`ifndef TSP_GATE_LEVEL
    repeat (2) @(posedge clk);
    check(ram_entry(10'h077, 5) == {3'b110, 26'h3FF, 8'h77}, "newcomer in way 5");
`endif

    // ------------------------------------------------------------------------
    // SET_MOVING answers: ok, busy and the page's current color
    // ------------------------------------------------------------------------
    page_a = make_page(26'h0AB_CDEF, 10'h25E);  // original color 5E
    do_update(TT_UPD_SET_MOVING, page_a, '0, rsp);
    check(rsp.ok && !rsp.busy && !rsp.err && rsp.color == 8'h5E,
          "SET_MOVING of a page without an entry answers its original color");
    do_update(TT_UPD_SET_MOVING, page_a, '0, rsp);
    check(!rsp.ok && rsp.busy && !rsp.err && rsp.color == 8'h5E,
          "SET_MOVING of a moving page is busy");
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(flag && last_cmd_moving && !last_cmd_err && color == 8'h5E,
          "TT_LOOKUP shows the moving mark");
    do_update(TT_UPD_COMMIT, page_a, 8'h3C, rsp);
    check(rsp.ok, "commit to 3C");
    do_update(TT_UPD_SET_MOVING, page_a, '0, rsp);
    check(!rsp.ok && rsp.busy && rsp.color == 8'h3C, "busy after COMMIT, with the new color");
    do_update(TT_UPD_CLEAR_MOVING, page_a, '0, rsp);
    check(rsp.ok, "release at 3C");
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(flag && !last_cmd_moving && color == 8'h3C, "TT_LOOKUP after release");
    do_update(TT_UPD_SET_MOVING, page_a, '0, rsp);
    check(rsp.ok && !rsp.busy && !rsp.err && rsp.color == 8'h3C,
          "SET_MOVING of a moved page answers its current color");
    do_update(TT_UPD_COMMIT, page_a, 8'h5E, rsp);
    do_update(TT_UPD_CLEAR_MOVING, page_a, '0, rsp);
    do_cmd(1'b0, page_a, 1'b0, flag, color);
    check(!flag && !last_cmd_moving && color == 8'h5E, "entry freed back at 5E");

    // ------------------------------------------------------------------------
    // SET_MOVING to the current color: nothing created, marked or written
    // ------------------------------------------------------------------------
    // without an entry, original color 9A, in a set with free ways
    page_a = make_page(26'h11E_0D9A, 10'h19A);
    expect_same_color(page_a, 8'h9A, 1'b0, "without an entry");
    // with an entry at color 14, original color B7
    page_b = make_page(26'h0C5_1314, 10'h2B7);
    move_page(page_b, 8'h14);
    expect_same_color(page_b, 8'h14, 1'b1, "with an entry");
    // the set's last free way stays free for another page
    for (int w = 0; w < WAYS - 1; w++) begin
      fill[w] = make_page(26'h200 + 26'(w), 10'h0E7);
      move_page(fill[w], 8'h90 + 8'(w));
    end
    newcomer = make_page(26'h3FE, 10'h0E7);
    do_update(TT_UPD_SET_MOVING, newcomer, 8'hE7, rsp);
    check(!rsp.ok && !rsp.busy && rsp.color == 8'hE7, "SET_MOVING to the original color, one way free");
    page_c = make_page(26'h3FD, 10'h0E7);
    do_update(TT_UPD_PICK_VICTIM, page_c, '0, rsp);
    check(rsp.ok && !rsp.victim_valid, "SET_MOVING to the original color took the free way");
    move_page(page_c, 8'h31);
    do_cmd(1'b0, newcomer, 1'b0, flag, color);
    check(!flag && color == 8'hE7, "no entry for the page moved to its original color");

    // ------------------------------------------------------------------------
    // back-to-back lookups issue one per cycle
    // ------------------------------------------------------------------------
    for (int k = 0; k < NUM_SLICES; k++) begin
      core_lookup[k].page   <= make_page(26'h1234 + 26'(k), 10'h100 + 10'(k));
      core_lookup[k].core   <= tsp_core_id_t'(k);
      core_lookup[k].txn_id <= 8'(k);
    end
    answer_ready <= '1;
    core_valid   <= '1;
    repeat (10) @(posedge clk);
    accept_cycles = 0;
    for (int c = 0; c < 200; c++) begin
      @(posedge clk);
      if (|serve_core) accept_cycles++;
    end
    check(accept_cycles == 200, $sformatf("%0d lookups in 200 cycles", accept_cycles));
    while (core_valid != '0) begin
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (core_valid[k] && core_ready[k]) core_valid[k] <= 1'b0;
      end
      @(posedge clk);
    end
    repeat (20) @(posedge clk);

    // Errors are planted through the RAM backdoor, which a netlist does not have.
`ifndef TSP_GATE_LEVEL
    // ------------------------------------------------------------------------
    // single-bit errors: every bit of a valid entry, and an empty entry
    // ------------------------------------------------------------------------
    ecc_page      = make_page(26'h155_AAAA, 10'h2F0);  // original color F0
    ecc_zero_page = make_page(26'h0, 10'h2F0);
    move_page(ecc_page, 8'h5A);
    repeat (4) @(posedge clk);
    for (int b = 0; b < CODE_BITS; b++) begin
      saved_row = ram_row(10'h2F0);
      records_before = ce_records_seen;
      flip_bits(10'h2F0, 0, b, -1);
      do_core(4, ecc_page, flag, color);
      check(!flag && !last_core_err && color == 8'h5A, $sformatf("bit %0d: core lookup corrected", b
            ));
      do_io(ecc_page, flag, color);
      check(!flag && !last_io_err && color == 8'h5A, $sformatf("bit %0d: I/O lookup corrected", b));
      do_cmd(1'b0, ecc_page, 1'b0, flag, color);
      check(flag && !last_cmd_err && !last_cmd_moving && color == 8'h5A, $sformatf(
            "bit %0d: TT_LOOKUP corrected", b));
      do_core(4, ecc_zero_page, flag, color);
      check(!flag && !last_core_err && color == 8'hF0, $sformatf("bit %0d: other page of the set", b
            ));
      wait_records();
      check(ce_records_seen == records_before + 4, $sformatf(
            "bit %0d: %0d TT_CE records for 4 reads", b, ce_records_seen - records_before));
      check(ram_row(10'h2F0) != saved_row, $sformatf("bit %0d: reads do not rewrite the row", b));
      // the same permitted value, so the corrected row equals the row before the flip
      do_cmd(1'b1, ecc_page, 1'b0, flag, color);
      check(flag && !last_cmd_err, $sformatf("bit %0d: TT_PERMIT", b));
      repeat (4) @(posedge clk);
      check(ram_row(10'h2F0) == saved_row, $sformatf("bit %0d: row rewritten corrected", b));
      wait_records();
      check(ce_records_seen == records_before + 5, $sformatf("bit %0d: TT_CE for the permit", b));
      records_before = ce_records_seen;
      do_core(4, ecc_page, flag, color);
      check(!flag && !last_core_err && color == 8'h5A, $sformatf("bit %0d: after the write", b));
      wait_records();
      check(ce_records_seen == records_before, $sformatf("bit %0d: no record after the write", b));
    end
    // a flipped valid bit in an empty way must not make a hit for tag 0
    records_before = ce_records_seen;
    flip_bits(10'h2F0, 3, ENTRY_BITS - 1, -1);
    do_core(4, ecc_zero_page, flag, color);
    check(!flag && !last_core_err && color == 8'hF0, "empty way with its valid bit flipped");
    // two single-bit errors in two entries: one record per read
    flip_bits(10'h2F0, 0, 12, -1);
    do_io(ecc_page, flag, color);
    check(!flag && !last_io_err && color == 8'h5A, "two corrected entries in one set");
    wait_records();
    check(ce_records_seen == records_before + 2, "one TT_CE record per read");
    do_update(TT_UPD_SET_MOVING, ecc_page, '0, rsp);
    check(rsp.ok && !rsp.err && rsp.color == 8'h5A, "SET_MOVING of a corrected entry");
    do_update(TT_UPD_COMMIT, ecc_page, 8'hF0, rsp);
    do_update(TT_UPD_CLEAR_MOVING, ecc_page, '0, rsp);
    repeat (4) @(posedge clk);
    check(ram_row(10'h2F0) == '0, "corrected row freed and written back");
    wait_records();

    // ------------------------------------------------------------------------
    // double-bit errors: the set answers with errors and stays as found
    // ------------------------------------------------------------------------
    ue_pages[0] = make_page(26'h2_0001, 10'h3A5);  // original color A5
    ue_pages[1] = make_page(26'h2_0002, 10'h3A5);
    move_page(ue_pages[0], 8'h11);
    move_page(ue_pages[1], 8'h22);
    do_cmd(1'b1, ue_pages[0], 1'b1, flag, color);
    repeat (4) @(posedge clk);
    flip_bits(10'h3A5, 1, 3, 20);
    flip_bits(10'h3A5, 0, 40, -1);
    saved_row = ram_row(10'h3A5);
    records_before = ue_records_seen;
    do_core(6, ue_pages[0], flag, color);
    check(last_core_err && !flag, "TtLookup of a good entry in a damaged set gets an error");
    do_core(7, make_page(26'h2_0003, 10'h3A5), flag, color);
    check(last_core_err && !flag, "TtLookup of a page without an entry in a damaged set");
    do_io(ue_pages[1], flag, color);
    check(last_io_err && !flag, "I/O lookup gets an error");
    do_cmd(1'b0, ue_pages[1], 1'b0, flag, color);
    check(last_cmd_err && !flag && !last_cmd_moving, "TT_LOOKUP gets TT_ERROR");
    do_cmd(1'b1, ue_pages[0], 1'b0, flag, color);
    check(last_cmd_err && !flag, "TT_PERMIT gets TT_ERROR");
    do_update(TT_UPD_SET_MOVING, ue_pages[0], '0, rsp);
    check(rsp.err && !rsp.ok && !rsp.busy, "SET_MOVING gets err");
    do_update(TT_UPD_SET_MOVING, make_page(26'h2_0004, 10'h3A5), '0, rsp);
    check(rsp.err && !rsp.ok, "SET_MOVING of a new page gets err");
    do_update(TT_UPD_COMMIT, ue_pages[1], 8'h33, rsp);
    check(rsp.err && !rsp.ok, "COMMIT gets err");
    do_update(TT_UPD_CLEAR_MOVING, ue_pages[1], '0, rsp);
    check(rsp.err && !rsp.ok, "CLEAR_MOVING gets err");
    do_update(TT_UPD_PICK_VICTIM, make_page(26'h2_0005, 10'h3A5), '0, rsp);
    check(rsp.err && !rsp.ok && !rsp.victim_valid, "PICK_VICTIM gets err");
    wait_records();
    check(ue_records_seen == records_before + 10, $sformatf(
          "%0d TT_UE records for 10 lookups", ue_records_seen - records_before));
    check(ram_row(10'h3A5) == saved_row, "damaged set kept as found");
    do_core(6, make_page(26'h2_0001, 10'h3A6), flag, color);
    check(!flag && !last_core_err && color == 8'hA6, "neighbouring set unaffected");
    wait_records();

`endif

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
    // keep clear of the damaged set 3A5
    if (pool_page[0][9:0] inside {[10'h3A3 : 10'h3A5]}) begin
      for (int p = 0; p < POOL_SETS * POOL_TAGS; p++) pool_page[p][9:8] = 2'b00;
    end
    repeat (10) @(posedge clk);
    records_before = records_seen;
    random_mode = 1'b1;
    repeat (RANDOM_CYCLES / 2) @(posedge clk);
    request_percent = 90;
    answer_ready_percent = 30;
    repeat (RANDOM_CYCLES / 2) @(posedge clk);
    request_percent = 0;
    answer_ready_percent = 100;
    drain();
    check(records_seen == records_before, "no record without a flipped bit");

`ifndef TSP_GATE_LEVEL
    // ------------------------------------------------------------------------
    // random traffic with flipped bits, injected while nothing is in flight
    // ------------------------------------------------------------------------
    for (int round = 0; round < 10; round++) begin
      for (int n = 0; n < 3; n++) begin
        int set;
        int way;
        set = (int'(pool_page[0][9:0]) + $urandom_range(POOL_SETS - 1)) % SETS;
        way = $urandom_range(WAYS - 1);
        // one bit per entry, two in one entry of the last set in the last round
        if (round == 9 && n == 0) begin
          set = (int'(pool_page[0][9:0]) + POOL_SETS - 1) % SETS;
          if (damage[set][way] == 0) flip_bits(10'(set), way, 0, 1 + $urandom_range(CODE_BITS - 2));
        end else if (damage[set][way] == 0) begin
          flip_bits(10'(set), way, $urandom_range(CODE_BITS - 1), -1);
        end
      end
      // the record port is slow in some rounds, which holds the pipeline back
      starve_check = (round % 3 != 1);
      fault_ready_percent = starve_check ? 100 : 20;
      request_percent = 60;
      answer_ready_percent = 70;
      random_mode = 1'b1;
      repeat (3000) @(posedge clk);
      drain();
      fault_ready_percent = 100;
      starve_check = 1'b1;
    end
`endif
    for (int k = 0; k < NUM_SLICES; k++) begin
      check(core_expect[k].size() == 0, $sformatf("slice %0d answers missing", k));
    end
    check(io_expect.size() == 0 && cmd_expect.size() == 0 && upd_expect.size() == 0,
          "answers missing");
    check(fault_expect.size() == 0, "fault records missing");
    check(retries_seen > 0 && victims_seen > 0 && no_victims_seen > 0,
          "Retry, victims and refusals exercised");
`ifndef TSP_GATE_LEVEL
    check(ce_records_seen > 0 && ue_records_seen > 0, "TT_CE and TT_UE records exercised");
`endif
    check(checked_cycles > 0, "control outputs sampled after reset");
    $display("control outputs checked on %0d cycles after reset", checked_cycles);
    $display("answers %0d, retries %0d, victims %0d, refused updates %0d, longest lookup wait %0d",
             answers_checked, retries_seen, victims_seen, no_victims_seen, max_core_wait);
    $display("records %0d: TT_CE %0d, TT_UE %0d", records_seen, ce_records_seen, ue_records_seen);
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
