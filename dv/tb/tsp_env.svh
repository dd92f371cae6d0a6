// ============================================================================
// tsp_env.svh : testbench environment and cycle loop
// ============================================================================

class tsp_env;
  virtual tsp_tb_if vif;
  tsp_ref_model     model;
  tsp_data_checker  chk;
  tsp_scoreboard    sb;
  tsp_mesh          mesh;
  tsp_l1_agent      cores[NUM_CORES];
  tsp_axi_mem       mem;
  tsp_dma_agent     dma;
  tsp_apb_driver    apb;
  tsp_backdoor      bd;
  tsp_trk_outcomes  trk[NUM_SLICES];
  tsp_victim_watch  victim_watch;

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  bit          in_reset = 1'b1;
  bit          init_done;
  longint      watchdog_limit = 200000;
  localparam int unsigned MOVE_WATCH_CYCLES = 256;
  longint      first_req_ready = -1;
  longint      reset_release_cycle;
  int unsigned early_valids;
  // The tracker model keeps every counting order the ports allow, which costs
  // more simulation time than the design itself, so only tests that read it turn it on.
  bit          trk_model_on;
  // while set, counted requests wait in trk_held for the test to apply them
  bit          trk_hold;
  tsp_req_msg_t trk_held[NUM_SLICES][$];
  // open core requests of each slice by {core, txn}: their set, the late
  // tracker count each one carries, and the number open in each set
  int unsigned open_set[NUM_SLICES][int unsigned];
  int unsigned open_late[NUM_SLICES][int unsigned];
  int unsigned set_open[NUM_SLICES][int unsigned];

  function new(virtual tsp_tb_if vif);
    this.vif = vif;
    chk = new();
    model = new();
    sb = new(model, chk);
    mesh = new(vif);
    mem = new(vif, model, chk);
    dma = new(vif, model, chk);
    apb = new(vif);
    bd = new();
    victim_watch = new(vif, model, chk);
    for (int c = 0; c < NUM_CORES; c++) begin
      cores[c] = new(c, chk);
      mesh.cores[c] = cores[c];
      sb.cores[c] = cores[c];
      victim_watch.cores[c] = cores[c];
    end
    sb.mesh = mesh;
    foreach (trk[s]) trk[s] = new(s);
  endfunction

  function void drive_idle();
    mesh.drive_idle();
    mem.drive_idle();
    dma.drive_idle();
    apb.drive_idle();
  endfunction

  // Testbench state that the design's reset also clears.
  function void reset_state();
    model.reset();
    sb.reset();
    mesh.reset();
    mem.reset();
    dma.reset();
    foreach (cores[c]) cores[c].reset();
    victim_watch.reset();
    foreach (trk[s]) begin
      trk[s].reset();
      trk_held[s].delete();
      open_set[s].delete();
      open_late[s].delete();
      set_open[s].delete();
    end
    init_done = 1'b0;
    first_req_ready = -1;
  endfunction

  // --------------------------------------------------------------------------
  // Cycle loop: sample at the rising edge, drive at the falling edge
  // --------------------------------------------------------------------------
  task run();
    fork
      watch_moves();
    join_none
    forever begin
      @(posedge vif.clk);
      mesh.sample();
      mem.sample();
      dma.sample();
      if (!in_reset && first_req_ready < 0) begin
        if (vif.mesh_dn_valid != '0 || vif.m_arvalid != '0 || vif.m_awvalid != '0 || vif.m_wvalid != '0 ||
            vif.s_rvalid || vif.s_bvalid) early_valids++;
      end
      if (!in_reset && first_req_ready < 0 && vif.mesh_req_ready != '0) first_req_ready = tsp_log::cycle;
      @(negedge vif.clk);
      tsp_log::cycle++;
      if (tsp_log::cycle > watchdog_limit) begin
        tsp_log::fail($sformatf("watchdog: test still running after %0d cycles", watchdog_limit));
        finish();
      end
      if (in_reset) begin
        drive_idle();
        continue;
      end
      step();
    end
  endtask

  function void step();
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (mesh.req_fire[s]) begin
        tsp_req_msg_t msg;
        msg = mesh.pop_req(s);
        sb.req_accepted(s, msg);
        victim_watch.req_accepted(msg);
        if (trk_model_on) track_request(s, msg);
      end
      if (mesh.srsp_fire[s]) sb.srsp_accepted(s, mesh.pop_srsp(s));
      if (mesh.dn_fire[s]) begin
        if (trk_model_on) track_response(s, mesh.dn_msg[s]);
        sb.dn_accepted(s, mesh.dn_msg[s], mesh.dn_first[s]);
        victim_watch.dn_accepted(mesh.dn_msg[s]);
        mesh.carry_dn(s, mesh.dn_msg[s]);
      end
      if (init_done && mesh.srsp_valid[s] && !mesh.srsp_ready_s[s] && !mesh.srsp_fire[s])
        tsp_log::fail($sformatf("slice %0d: SRSP not accepted", s));
    end
    mem.process();
    dma.process();
    mesh.deliver();
    foreach (cores[c]) cores[c].tick();
    mesh.collect();
    mesh.drive();
    mem.drive();
    dma.drive();
  endfunction

  // --------------------------------------------------------------------------
  // Hot-page tracker
  // --------------------------------------------------------------------------
  // A core read that passes the partition check is counted. It is late when
  // an older request of its set is still open in the slice.
  function void track_request(int unsigned s, tsp_req_msg_t msg);
    int unsigned key;
    int unsigned set;
    bit          behind;
    if (msg.op == REQ_RENAME_ACK || msg.op == REQ_TT_LOOKUP) return;
    key = {msg.src, msg.txn_id};
    set = line_set(msg.line);
    behind = set_open[s].exists(set) && set_open[s][set] != 0;
    open_set[s][key] = set;
    set_open[s][set] = behind ? set_open[s][set] + 1 : 1;
    if (!req_is_checked(msg.op) || !model.part_allowed(msg.part, line_color(msg.line))) return;
    if (trk_hold) trk_held[s].push_back(msg);
    else if (behind) open_late[s][key] = trk[s].add_late(line_page(msg.line), msg.src, set);
    else trk[s].count(line_page(msg.line), msg.src);
  endfunction

  function void track_response(int unsigned s, tsp_dn_msg_t msg);
    int unsigned key;
    if (dn_is_snoop(msg.op) || msg.op == DN_TT_RESP || !$onehot(msg.target)) return;
    key = {tsp_core_id_t'($clog2(msg.target)), msg.txn_id};
    if (open_late[s].exists(key)) begin
      trk[s].late_due(open_late[s][key]);
      open_late[s].delete(key);
    end
    if (open_set[s].exists(key)) begin
      set_open[s][open_set[s][key]]--;
      open_set[s].delete(key);
    end
  endfunction

  function void apply_held(int unsigned s);
    while (trk_held[s].size() > 0) begin
      tsp_req_msg_t msg;
      msg = trk_held[s].pop_front();
      trk[s].count(line_page(msg.line), msg.src);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Move watcher
  // --------------------------------------------------------------------------
  // Lines reach D only by line moves until COMMIT, so a line of a moving page
  // under its new name in D shows that HOLD has ended.
  task watch_moves();
    forever begin
      repeat (MOVE_WATCH_CYCLES) @(negedge vif.clk);
      if (in_reset || !init_done || !bd.ready() || bd.use_cache) continue;
      foreach (model.moves[i]) begin
        tsp_ref_move m;
        m = model.moves[i];
        if (m.done >= 0 || m.renamed >= 0 || m.held_from >= 0 || m.from == m.to) continue;
        if (m.unsure()) continue;
        for (int l = 0; l < LINES_PER_PAGE; l++) begin
          int way;
          bd.find_way(pa_to_line(model.page_line(m.page, l), m.to), way);
          if (way >= 0) begin
            sb.hold_seen(m, tsp_log::cycle);
            break;
          end
        end
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Reset and initialization
  // --------------------------------------------------------------------------
  task apply_reset(int unsigned cycles = 5);
    @(negedge vif.clk);
    in_reset = 1'b1;
    vif.rst_n = 1'b0;
    drive_idle();
    reset_state();
    repeat (cycles) @(negedge vif.clk);
    vif.rst_n = 1'b1;
    in_reset = 1'b0;
    reset_release_cycle = tsp_log::cycle;
  endtask

  // polls STATUS.INIT_DONE; every valid raised before it counts as a failure
  task wait_init(int unsigned limit = 20000);
    bit [31:0] status;
    longint start;
    start = tsp_log::cycle;
    forever begin
      apb.rd(16'h0004, status);
      if (status[0]) break;
      if (tsp_log::cycle - start > limit) begin
        tsp_log::fail("STATUS.INIT_DONE never set");
        break;
      end
    end
    init_done = 1'b1;
    tsp_log::check(early_valids == 0, $sformatf("%0d cycles with a valid raised during initialization", early_valids));
    bd.build();
    tsp_log::info($sformatf("initialization done after %0d cycles", tsp_log::cycle - reset_release_cycle));
  endtask

  // --------------------------------------------------------------------------
  // Waiting
  // --------------------------------------------------------------------------
  function bit quiet();
    foreach (cores[c]) if (!cores[c].idle()) return 1'b0;
    return mesh.idle() && mem.idle() && dma.idle() && sb.open_requests() == 0;
  endfunction

  task wait_quiet(longint limit = 100000);
    longint start;
    start = tsp_log::cycle;
    while (!quiet()) begin
      @(negedge vif.clk);
      if (tsp_log::cycle - start > limit) begin
        tsp_log::fail($sformatf("traffic did not drain in %0d cycles (%0d requests open)", limit, sb.open_requests()));
        break;
      end
    end
    repeat (4) @(negedge vif.clk);
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(negedge vif.clk);
  endtask

  task wait_core(int unsigned c, longint limit = 20000);
    longint start;
    start = tsp_log::cycle;
    while (!cores[c].idle()) begin
      @(negedge vif.clk);
      if (tsp_log::cycle - start > limit) begin
        tsp_log::fail($sformatf("core %0d did not finish its operations", c));
        break;
      end
    end
  endtask

  // Waits for the operations that the test queued on core c, while its
  // random traffic may go on: a core that draws new operations need never
  // be idle.
  task wait_test_ops(int unsigned c, longint limit = 20000);
    longint start;
    start = tsp_log::cycle;
    while (!cores[c].test_ops_done()) begin
      @(negedge vif.clk);
      if (tsp_log::cycle - start > limit) begin
        tsp_log::fail($sformatf("core %0d did not finish the operations of the test", c));
        break;
      end
    end
  endtask

  task wait_dma(longint limit = 20000);
    longint start;
    start = tsp_log::cycle;
    while (!dma.idle()) begin
      @(negedge vif.clk);
      if (tsp_log::cycle - start > limit) begin
        tsp_log::fail("DMA bursts did not complete");
        break;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Operations
  // --------------------------------------------------------------------------
  function void core_op(int unsigned c, tsp_core_op_e kind, tsp_pa_line_t pa, int unsigned word = 0);
    tsp_core_op_t op;
    op.kind = kind;
    op.pa = pa;
    op.word = word;
    op.from_test = 1'b1;
    cores[c].ops.push_back(op);
  endfunction

  task apb_write(bit [15:0] addr, bit [31:0] data);
    apb.wr(addr, data);
  endtask

  task set_part_mask(int unsigned part, bit [NUM_COLORS-1:0] mask);
    for (int w = 0; w < NUM_COLORS / 32; w++)
      apb.wr(16'h0200 + 16'(part * 32 + w * 4), mask[w*32 +: 32]);
    model.part_mask[part] = mask;
  endtask

  task mon_read(int unsigned slice, int unsigned kind, int unsigned index, bit snapshot, output bit [31:0] value);
    apb.wr(16'h0080, {12'd0, 4'(slice), 7'd0, snapshot, 1'b0, 3'(kind), 4'(index)});
    apb.rd(16'h0084, value);
  endtask

  // Reads and pops the whole fault log, and matches it against the model.
  // After a reset the cached copies are gone and memory holds the values.
  function void rebase_on_memory();
    u64_t keys[$];
    foreach (chk.history[k]) keys.push_back(k);
    foreach (keys[i]) begin
      tsp_poison_t poison;
      tsp_line_data_t data;
      data = mem.peek(key_pa(keys[i]), poison);
      chk.set_current(key_pa(keys[i]), data, poison);
    end
  endfunction

  // Kinds in tolerate may appear more often than expected (a re-read of a
  // stored poisoned word, for example).
  task check_fault_log(bit exact_count = 1'b1, bit [7:0] tolerate = '0);
    bit [31:0] count;
    bit [31:0] rec[3];
    apb.rd(16'h0050, count);
    for (int i = 0; i < count; i++) begin
      tsp_exp_fault_t got;
      bit matched;
      apb.rd(16'h0040, rec[0]);
      apb.rd(16'h0044, rec[1]);
      apb.rd(16'h0048, rec[2]);
      apb.wr(16'h004C, 32'h1);
      got.kind = tsp_fault_e'(rec[0][27:24]);
      got.unit = rec[0][20:16];
      got.core = rec[0][11:8];
      got.part = rec[0][3:0];
      got.line = {rec[2][17:0], rec[1]};
      tsp_log::check(rec[0][31], "fault record without its valid bit");
      matched = 1'b0;
      foreach (model.exp_faults[j]) begin
        tsp_exp_fault_t e;
        e = model.exp_faults[j];
        if (e.kind == got.kind && e.unit == got.unit && (!e.check_line || e.line == got.line) &&
            (!e.check_core || (e.core == got.core && e.part == got.part))) begin
          model.exp_faults.delete(j);
          matched = 1'b1;
          break;
        end
      end
      if (!matched && tolerate[got.kind]) matched = 1'b1;
      tsp_log::check(matched, $sformatf("fault record kind %s unit %0d core %0d part %0d line %h was not expected",
                                        got.kind.name(), got.unit, got.core, got.part, got.line));
    end
    if (exact_count) begin
      tsp_log::check(model.exp_faults.size() == 0, $sformatf("%0d expected fault records missing", model.exp_faults.size()));
      foreach (model.exp_faults[j])
        tsp_log::info($sformatf("  missing fault %s unit %0d line %h", model.exp_faults[j].kind.name(),
                               model.exp_faults[j].unit, model.exp_faults[j].line));
    end
    model.exp_faults.delete();
  endtask

  // Every L1 line, writeback entry and TLB entry of a page names its current
  // color. Called with no move open.
  function void check_names();
    int unsigned wrong;
    foreach (cores[c]) begin
      foreach (cores[c].lines[k])
        if (cores[c].lines[k].name != model.name_of(key_pa(k))) begin
          wrong++;
          tsp_log::fail($sformatf("core %0d holds PA line %h as %h, current name %h", c, key_pa(k),
                                  cores[c].lines[k].name, model.name_of(key_pa(k))));
        end
      foreach (cores[c].wbuf[k])
        if (cores[c].wbuf[k].name != model.name_of(key_pa(k))) begin
          wrong++;
          tsp_log::fail($sformatf("core %0d writeback buffer names PA line %h as %h", c, key_pa(k), cores[c].wbuf[k].name));
        end
      foreach (cores[c].tlb[p])
        if (cores[c].tlb[p] != model.page_color(p)) begin
          wrong++;
          tsp_log::fail($sformatf("core %0d TLB gives page %h color %h, current %h", c, p, cores[c].tlb[p], model.page_color(p)));
        end
    end
    tsp_log::check(wrong == 0, $sformatf("%0d core structures hold a name that is not current", wrong));
  endfunction

  // --------------------------------------------------------------------------
  // End of test: every line ever touched read back coherently over I/O
  // --------------------------------------------------------------------------
  task read_back_all(int unsigned part = 0);
    int unsigned n;
    u64_t keys[$];
    foreach (chk.history[k]) keys.push_back(k);
    foreach (keys[i]) begin
      tsp_dma_burst b;
      b = new();
      b.write = 1'b0;
      b.id = 8'(i % 4);
      b.addr = {keys[i][PA_LINE_W-1:0], 6'd0};
      b.len = 0;
      b.part = 4'(part);
      dma.push(b);
      n++;
      if (n % 64 == 0) wait_dma();
    end
    wait_dma();
  endtask

  function void finish();
    $display("%0d passed, %0d failed", tsp_log::passed, tsp_log::failed);
    if (tsp_log::failed != 0) $fatal(1, "first failure: %s", tsp_log::first_fail);
    $finish;
  endfunction
endclass
