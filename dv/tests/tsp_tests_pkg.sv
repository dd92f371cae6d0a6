// ============================================================================
// tsp_tests_pkg.sv : top-level tests, selected by +TEST=<name>
// ============================================================================

package tsp_tests_pkg;
  import tsp_pkg::*;
  import tsp_tb_pkg::*;

  // ==========================================================================
  // Port monitor: mesh and memory activity, sampled at the rising edge
  // ==========================================================================
  // one request of the watched core and whether memory was read for it
  typedef struct {
    tsp_pa_line_t pa;
    tsp_req_op_e  op;
    int unsigned  part;
    longint       accept;
    longint       done;
    int unsigned  reads;
  } tsp_watch_t;

  // one accepted request, until its first data
  typedef struct {
    longint    cycle;
    tsp_line_t line;
  } tsp_accept_t;

  // slowest first data of a slice
  typedef struct {
    int        lat;
    longint    accept;
    int        core;
    tsp_line_t line;
  } tsp_slow_read_t;

  class tsp_port_monitor;
    virtual tsp_tb_if vif;
    bit     on;
    longint cycles;

    // mesh, per slice
    longint req_fire[NUM_SLICES];
    longint req_stall[NUM_SLICES];
    longint req_empty[NUM_SLICES];
    longint dn_fire[NUM_SLICES];
    longint dn_data[NUM_SLICES];
    longint dn_idle[NUM_SLICES];
    longint dn_stall[NUM_SLICES];
    longint lat_sum[NUM_SLICES];
    longint lat_count[NUM_SLICES];
    int     lat_max[NUM_SLICES];
    longint lat_late[NUM_SLICES];
    longint lat_hist[NUM_SLICES][int];
    tsp_slow_read_t slowest[NUM_SLICES];
    bit     log_late;
    tsp_accept_t accept_at[bit [15:0]];
    bit     dn_held[NUM_SLICES];

    // memory, per port
    int     rd_open[NUM_MEM_PORTS];
    longint ar_fire[NUM_MEM_PORTS];
    longint ar_stall[NUM_MEM_PORTS];
    longint r_fire[NUM_MEM_PORTS];
    longint aw_fire[NUM_MEM_PORTS];
    longint w_fire[NUM_MEM_PORTS];
    longint rd_open_sum[NUM_MEM_PORTS];
    int     rd_open_max[NUM_MEM_PORTS];
    longint rd_full[NUM_MEM_PORTS];

    // reads of one core, with the memory reads of their line while open
    int          watch_core = -1;
    tsp_watch_t  watched[$];
    int          watch_txn[bit [11:0]];
    int          watch_pa[u64_t];

    function new(virtual tsp_tb_if vif);
      this.vif = vif;
    endfunction

    function void clear();
      cycles = 0;
      foreach (req_fire[s]) begin
        req_fire[s] = 0;
        req_stall[s] = 0;
        req_empty[s] = 0;
        dn_fire[s] = 0;
        dn_data[s] = 0;
        dn_idle[s] = 0;
        dn_stall[s] = 0;
        lat_sum[s] = 0;
        lat_count[s] = 0;
        lat_max[s] = 0;
        lat_late[s] = 0;
        lat_hist[s].delete();
        slowest[s].lat = 0;
        slowest[s].accept = -1;
        slowest[s].core = -1;
        slowest[s].line = '0;
      end
      foreach (ar_fire[p]) begin
        ar_fire[p] = 0;
        ar_stall[p] = 0;
        r_fire[p] = 0;
        aw_fire[p] = 0;
        w_fire[p] = 0;
        rd_open_sum[p] = 0;
        rd_open_max[p] = 0;
        rd_full[p] = 0;
      end
    endfunction

    // reads in flight are counted from reset on
    function void reset_open();
      foreach (rd_open[p]) rd_open[p] = 0;
      watch_txn.delete();
      watch_pa.delete();
      accept_at.delete();
      foreach (dn_held[s]) dn_held[s] = 1'b0;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (vif.rst_n !== 1'b1) reset_open();
        else sample();
      end
    endtask

    local function void sample();
      if (on) cycles++;
      for (int s = 0; s < NUM_SLICES; s++) begin
        tsp_req_msg_t req;
        tsp_dn_msg_t  dn;
        if (vif.mesh_req_valid[s] && vif.mesh_req_ready[s]) begin
          req = vif.mesh_req[s];
          accept_at[{4'(s), req.src, req.txn_id}].cycle = tsp_log::cycle;
          accept_at[{4'(s), req.src, req.txn_id}].line = req.line;
          if (on) req_fire[s]++;
          if (int'(req.src) == watch_core && req_is_checked(req.op)) begin
            tsp_watch_t w;
            w.pa = line_to_pa(req.line);
            w.op = req.op;
            w.part = req.part;
            w.accept = tsp_log::cycle;
            w.done = -1;
            w.reads = 0;
            watch_txn[{4'(s), req.txn_id}] = watched.size();
            watch_pa[pa_key(w.pa)] = watched.size();
            watched.push_back(w);
          end
        end else if (on) begin
          if (vif.mesh_req_valid[s]) req_stall[s]++;
          else req_empty[s]++;
        end
        if (!vif.mesh_dn_valid[s]) begin
          if (on) dn_idle[s]++;
          dn_held[s] = 1'b0;
          continue;
        end
        dn = vif.mesh_dn[s];
        // first cycle this message is offered
        if (!dn_held[s] && dn.op == DN_DATA && $onehot(dn.target)) begin
          bit [15:0] key;
          key = {4'(s), 4'($clog2(dn.target)), dn.txn_id};
          if (accept_at.exists(key)) begin
            int          lat;
            tsp_accept_t acc;
            acc = accept_at[key];
            lat = int'(tsp_log::cycle - acc.cycle);
            accept_at.delete(key);
            if (on) begin
              lat_sum[s] += lat;
              lat_count[s]++;
              lat_hist[s][lat] = lat_hist[s].exists(lat) ? lat_hist[s][lat] + 1 : 1;
              if (lat > lat_max[s]) begin
                lat_max[s] = lat;
                slowest[s].lat = lat;
                slowest[s].accept = acc.cycle;
                slowest[s].core = $clog2(dn.target);
                slowest[s].line = acc.line;
              end
              if (lat > 12) begin
                lat_late[s]++;
                if (log_late)
                  tsp_log::info($sformatf("late read: slice %0d core %0d txn %0d set %0d line %h accepted at %0d, first data after %0d",
                                          s, $clog2(dn.target), dn.txn_id, line_set(acc.line), acc.line, acc.cycle, lat));
              end
            end
          end
        end
        dn_held[s] = !vif.mesh_dn_ready[s];
        if (vif.mesh_dn_ready[s] && !dn_is_snoop(dn.op) && watch_core >= 0 && dn.target[watch_core] &&
            watch_txn.exists({4'(s), dn.txn_id})) begin
          int i;
          i = watch_txn[{4'(s), dn.txn_id}];
          watched[i].done = tsp_log::cycle;
          watch_txn.delete({4'(s), dn.txn_id});
          watch_pa.delete(pa_key(watched[i].pa));
        end
        if (on) begin
          if (vif.mesh_dn_ready[s]) begin
            dn_fire[s]++;
            if (dn.op == DN_DATA) dn_data[s]++;
          end else dn_stall[s]++;
        end
      end
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (vif.m_arvalid[p] && vif.m_arready[p]) rd_open[p]++;
        if (vif.m_rvalid[p] && vif.m_rready[p]) rd_open[p]--;
        if (vif.m_arvalid[p] && vif.m_arready[p] && watch_core >= 0) begin
          tsp_pa_line_t pa;
          pa = tsp_pa_line_t'(vif.m_araddr[p] >> LINE_OFFSET_W);
          if (watch_pa.exists(pa_key(pa))) watched[watch_pa[pa_key(pa)]].reads++;
        end
        if (!on) continue;
        if (vif.m_arvalid[p] && vif.m_arready[p]) ar_fire[p]++;
        if (vif.m_arvalid[p] && !vif.m_arready[p]) ar_stall[p]++;
        if (vif.m_rvalid[p] && vif.m_rready[p]) r_fire[p]++;
        if (vif.m_awvalid[p] && vif.m_awready[p]) aw_fire[p]++;
        if (vif.m_wvalid[p] && vif.m_wready[p]) w_fire[p]++;
        rd_open_sum[p] += rd_open[p];
        if (rd_open[p] > rd_open_max[p]) rd_open_max[p] = rd_open[p];
        if (rd_open[p] >= NUM_MSHR * SLICES_PER_PORT) rd_full[p]++;
      end
    endfunction
  endclass

  // ==========================================================================
  // Base test
  // ==========================================================================
  class tsp_test;
    tsp_env env;
    bit     read_back = 1'b1;
    bit     check_invariants = 1'b1;

    function new(tsp_env env);
      this.env = env;
    endfunction

    // line l of page tag t in local color lc of slice s
    function tsp_pa_line_t line_at(int unsigned s, int unsigned lc, int unsigned t, int unsigned l);
      return make_pa(t, s * COLORS_PER_SLICE + lc, l);
    endfunction

    virtual task body();
    endtask

    task run();
      env.apply_reset();
      env.wait_init();
      body();
      end_checks();
    endtask

    // drains traffic, then checks invariants, open transactions and data
    task end_checks();
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      env.wait_quiet();
      if (check_invariants) invariants();
      env.sb.final_checks();
      if (read_back) begin
        env.read_back_all(0);
        env.wait_quiet();
      end
      tsp_log::info($sformatf("%0d data checks, %0d stores, %0d DN responses (%0d checked exactly against the model)",
                              env.chk.checked_loads, env.chk.store_count, env.sb.responses, env.sb.exact_responses));
      tsp_log::info($sformatf("%0d snoops (%0d back-invalidations), %0d snoop responses with data, %0d Upgrades served as RdUnique",
                              env.sb.snoops_seen, env.sb.victim_snoops, env.sb.snoop_data, env.sb.upgrade_as_unique));
      tsp_log::info($sformatf("%0d snoops of lines without exact tracking checked against their L1 holders and possible sharers",
                              env.sb.bounded_snoops));
    endtask

    // every tag and data bank found by the RAM probes
    function bit backdoor_complete();
      if (env.bd.ready()) return 1'b1;
      tsp_log::fail($sformatf("array backdoor incomplete: %0d tag and %0d data banks found",
                              env.bd.found_tag, env.bd.found_data));
      env.bd.describe();
      return 1'b0;
    endfunction

    virtual task invariants();
      tsp_pa_line_t lines[$];
      if (!backdoor_complete()) return;
      foreach (env.chk.history[k]) lines.push_back(key_pa(k));
      env.bd.check_invariants(env.cores, lines);
    endtask

    // hit, miss and occupancy counters of some colors, and every partition's occupancy
    task check_counters(int unsigned slice, int unsigned local_colors[$]);
      bit [31:0] value;
      foreach (local_colors[i]) begin
        int unsigned lc;
        lc = local_colors[i];
        env.mon_read(slice, 0, lc, 1'b0, value);
        tsp_log::check(value == env.model.hits[slice][lc],
                       $sformatf("slice %0d color %0d: %0d hits counted, model %0d", slice, lc, value, env.model.hits[slice][lc]));
        env.mon_read(slice, 1, lc, 1'b0, value);
        tsp_log::check(value == env.model.misses[slice][lc],
                       $sformatf("slice %0d color %0d: %0d misses counted, model %0d", slice, lc, value, env.model.misses[slice][lc]));
        env.mon_read(slice, 3, lc, 1'b0, value);
        tsp_log::check(value == env.model.occ_color[slice][lc],
                       $sformatf("slice %0d color %0d: occupancy %0d, model %0d", slice, lc, value, env.model.occ_color[slice][lc]));
      end
      for (int p = 0; p < NUM_PARTS; p++) begin
        env.mon_read(slice, 4, p, 1'b0, value);
        tsp_log::check(value == env.model.occ_part[slice][p],
                       $sformatf("slice %0d partition %0d: occupancy %0d, model %0d", slice, p, value, env.model.occ_part[slice][p]));
      end
    endtask

    task push_cmd(int unsigned opcode, int unsigned tag, bit [31:0] arg0, bit [31:0] arg1, bit [31:0] arg2,
                  output bit refused);
      env.apb.wr(16'h0060, arg0);
      env.apb.wr(16'h0064, arg1);
      env.apb.wr(16'h0068, arg2);
      env.apb.write(16'h006C, {16'd0, 8'(tag), 4'd0, 4'(opcode)}, refused);
    endtask

    task expect_cpl(int unsigned opcode, int unsigned tag, int unsigned status, bit [31:0] result, bit check_result);
      bit [31:0] cpl0;
      bit [31:0] cpl1;
      longint start;
      start = tsp_log::cycle;
      do begin
        env.apb.rd(16'h0070, cpl0);
      end while (!cpl0[31] && tsp_log::cycle - start < 2000);
      env.apb.rd(16'h0074, cpl1);
      tsp_log::check(cpl0[31] && cpl0[11:8] == opcode && cpl0[7:0] == tag && cpl0[19:16] == status,
                     $sformatf("completion %h, expected opcode %0d tag %0d status %0d", cpl0, opcode, tag, status));
      if (check_result)
        tsp_log::check(cpl1 == result, $sformatf("opcode %0d result %h, expected %h", opcode, cpl1, result));
      env.apb.wr(16'h0078, 32'h1);
    endtask

    task check_reg(bit [15:0] addr, bit [31:0] expected, string name);
      bit [31:0] value;
      env.apb.rd(addr, value);
      tsp_log::check(value == expected, $sformatf("%s reads %h, expected %h", name, value, expected));
    endtask
  endclass

  // ==========================================================================
  // smoke: register reset values, one miss and one hit per slice
  // ==========================================================================
  class test_smoke extends tsp_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      bit [31:0] value;
      bit slverr;
      check_reg(16'h0000, 32'h5453_5001, "ID");
      check_reg(16'h0004, 32'h0000_0001, "STATUS");
      check_reg(16'h0034, 32'h2d, "TOKEN_RATE");
      check_reg(16'h0038, 32'h10, "TOKEN_DEPTH");
      check_reg(16'h003C, 32'h1000_1000, "ADV_WEIGHTS");
      check_reg(16'h0018, 0, "CE_COUNT");
      check_reg(16'h0050, 0, "FAULT_COUNT");
      check_reg(16'h0200 + 16'(7 * 32 + 12), 32'hFFFF_FFFF, "PART_MASK[7] word 3");
      env.apb.read(16'h0ffc, value, slverr);
      tsp_log::check(slverr, "unmapped APB read completed without PSLVERR");
      env.apb.write(16'h0000, 32'h1234, slverr);
      tsp_log::check(slverr, "write to ID completed without PSLVERR");
      check_reg(16'h0000, 32'h5453_5001, "ID after a refused write");

      for (int s = 0; s < NUM_SLICES; s++) begin
        tsp_pa_line_t pa;
        int unsigned c;
        c = s;
        pa = line_at(s, s % COLORS_PER_SLICE, 3, s);
        env.core_op(c, CORE_LOAD, pa);
        env.core_op(c, CORE_EVICT, pa);
        env.core_op(c, CORE_LOAD, pa);
        env.core_op(c, CORE_STORE, pa, 2);
        env.wait_core(c);
        env.core_op((c + 5) % NUM_CORES, CORE_LOAD, pa);
        env.wait_core((c + 5) % NUM_CORES);
      end
      env.wait_quiet();
      for (int s = 0; s < NUM_SLICES; s++) begin
        bit [31:0] hits;
        bit [31:0] misses;
        env.mon_read(s, 0, s % COLORS_PER_SLICE, 1'b0, hits);
        env.mon_read(s, 1, s % COLORS_PER_SLICE, 1'b0, misses);
        tsp_log::check(hits == env.model.hits[s][s % COLORS_PER_SLICE] &&
                       misses == env.model.misses[s][s % COLORS_PER_SLICE],
                       $sformatf("slice %0d: hit and miss counters %0d %0d, expected %0d %0d", s, hits, misses,
                                 env.model.hits[s][s % COLORS_PER_SLICE], env.model.misses[s][s % COLORS_PER_SLICE]));
      end
    endtask
  endclass

  // ==========================================================================
  // rand_coherence: 16 cores on shared lines, with backpressure
  // ==========================================================================
  class test_rand_coherence extends tsp_test;
    int unsigned cycles = 12000;

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t pool[$];
      void'($value$plusargs("CYCLES=%d", cycles));
      // 18 pages on one set pair per slice, so that sets overflow their 16 ways
      for (int s = 0; s < NUM_SLICES; s++)
        for (int t = 1; t <= 18; t++)
          for (int l = 0; l < 2; l++) pool.push_back(line_at(s, s % 2, t, l * 9));
      env.mesh.hop_latency = 2;
      env.mesh.jitter = 3;
      env.mesh.req_bp_pct = 20;
      env.mesh.dn_bp_pct = 20;
      env.mem.jitter = 20;
      env.mem.ar_bp_pct = 10;
      env.mem.aw_bp_pct = 10;
      env.mem.w_bp_pct = 10;
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].random_on = 1'b1;
        env.cores[c].rate_pct = 30;
        env.cores[c].store_pct = 45;
        env.cores[c].capacity = 24;
        env.cores[c].evict_permille = 20;
        env.cores[c].max_outstanding = 8;
      end
      // traffic in four parts, with the invariants checked at each quiet point
      for (int part = 0; part < 4; part++) begin
        foreach (env.cores[c]) env.cores[c].random_on = 1'b1;
        env.wait_cycles(cycles / 4);
        foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
        env.wait_quiet();
        if (part < 3) invariants();
      end
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        int unsigned colors[$];
        colors.push_back(sl % 2);
        check_counters(sl, colors);
      end
    endtask
  endclass

  // ==========================================================================
  // hit_rate: lookups per cycle and first-data latency of plain hits
  // ==========================================================================
  class test_hit_rate extends tsp_test;
    localparam int unsigned Tag = 1;
    localparam int unsigned FeedDepth = 2;
    int unsigned     window = 2000;
    int unsigned     ramp = 600;
    int unsigned     outstanding;
    tsp_port_monitor mon;
    // Sets from a fresh permutation per slice on every pass over them, in
    // place of independent draws. Their orders can be written out or read
    // back, because the two simulators shuffle differently and a file
    // carries one simulator's orders into the other.
    bit              permuted;
    string           sets_file;
    int              sets_out;
    int              sets_in;
    // independent draws, topped up every cycle
    bit              feeding;
    int unsigned     draw_sets[$];
    int unsigned     draw_step[NUM_CORES];

    function new(tsp_env env);
      super.new(env);
      read_back = 1'b0;
    endfunction

    function tsp_pa_line_t set_line(int unsigned s, int unsigned set, int unsigned t);
      return line_at(s, set / LINES_PER_PAGE, t, set % LINES_PER_PAGE);
    endfunction

    // comment lines at the head of a set order file
    function void skip_comments(int fd);
      forever begin
        int    c;
        string text;
        c = $fgetc(fd);
        if (c != "#") begin
          if (c >= 0) void'($ungetc(c, fd));
          return;
        end
        void'($fgets(text, fd));
      end
    endfunction

    // Every 16th line of the 16,384 read, since a full scan of every name of
    // every line takes longer than the streams.
    virtual task invariants();
      tsp_pa_line_t lines[$];
      int unsigned n;
      if (!backdoor_complete()) return;
      foreach (env.chk.history[k]) if (n++ % 16 == 0) lines.push_back(key_pa(k));
      env.bd.check_invariants(env.cores, lines);
    endtask

    // Two cores read every line of every set, so each line ends with two
    // sharers and no owner, and a later RdShared needs no snoop.
    task share_all();
      foreach (env.cores[c]) begin
        env.cores[c].capacity = 4096;
        env.cores[c].max_outstanding = 64;
        for (int s = 0; s < NUM_SLICES; s++)
          for (int lc = 0; lc < COLORS_PER_SLICE; lc++)
            env.cores[c].prefill_tlb(line_at(s, lc, Tag, 0), tsp_color_t'(s * COLORS_PER_SLICE + lc));
      end
      for (int pass = 0; pass < 2; pass++) begin
        for (int set = 0; set < NUM_SETS; set++)
          for (int s = 0; s < NUM_SLICES; s++)
            env.core_op((s + set + pass) % NUM_CORES, CORE_LOAD, set_line(s, set, Tag));
        foreach (env.cores[c]) env.wait_core(c, 400000);
        env.wait_quiet();
      end
      foreach (env.cores[c]) begin
        u64_t keys[$];
        foreach (env.cores[c].lines[k]) keys.push_back(k);
        foreach (keys[i]) void'(env.cores[c].evict_line(key_pa(keys[i])));
      end
      env.wait_quiet();
    endtask

    // a read of pa open or queued at core c
    function bit core_has(int unsigned c, tsp_pa_line_t pa);
      if (env.cores[c].busy_line.exists(pa_key(pa))) return 1'b1;
      foreach (env.cores[c].ops[i]) if (env.cores[c].ops[i].pa == pa) return 1'b1;
      return 1'b0;
    endfunction

    // Each core's next reads, drawn uniformly and independently over the
    // sets of their slice. A line that the core has open or queued is drawn
    // again, because the core sends no second read of a line it has open.
    function void top_up();
      foreach (env.cores[c])
        while (env.cores[c].ops.size() < FeedDepth) begin
          int unsigned  s;
          tsp_pa_line_t pa;
          s = (c + draw_step[c]) % NUM_SLICES;
          do begin
            pa = set_line(s, draw_sets[$urandom_range(draw_sets.size() - 1)], Tag);
          end while (core_has(c, pa));
          env.core_op(c, CORE_LOAD, pa);
          draw_step[c]++;
        end
    endfunction

    task feed();
      forever begin
        @(negedge env.vif.clk);
        if (!feeding) break;
        top_up();
      end
    endtask

    // Slice s hands out its sets from a fresh random permutation every pass,
    // or from the set order file.
    function void permuted_reads(string name, bit one_bank, int unsigned steps);
      int unsigned perm[NUM_SLICES][$];
      for (int i = 0; i < steps; i++)
        for (int c = 0; c < NUM_CORES; c++) begin
          int unsigned s;
          s = (c + i) % NUM_SLICES;
          if (perm[s].size() == 0) begin
            perm[s] = draw_sets;
            if (sets_in != 0 && !one_bank) begin
              bit seen[int unsigned];
              bit outside;
              seen.delete();
              outside = 1'b0;
              foreach (perm[s][k]) begin
                if ($fscanf(sets_in, "%d", perm[s][k]) != 1)
                  tsp_log::fail($sformatf("%s: set order file ends early", name));
                seen[perm[s][k]] = 1'b1;
                if (perm[s][k] >= NUM_SETS) outside = 1'b1;
              end
              tsp_log::check(seen.num() == draw_sets.size() && !outside,
                             $sformatf("%s: set order of slice %0d in the file is no permutation", name, s));
            end else perm[s].shuffle();
            if (sets_out != 0 && !one_bank) begin
              foreach (perm[s][k]) $fwrite(sets_out, "%0d ", perm[s][k]);
              $fwrite(sets_out, "\n");
            end
          end
          env.core_op(c, CORE_LOAD, set_line(s, perm[s].pop_front(), Tag));
        end
    endfunction

    // Core c sends its i-th read to slice (c + i) mod 16, so every slice is
    // offered exactly one read per step.
    task automatic stream(string name, bit one_bank, int unsigned steps);
      draw_sets.delete();
      for (int set = 0; set < NUM_SETS; set++)
        if (!one_bank || set % NUM_BANKS == 0) draw_sets.push_back(set);
      if (permuted) permuted_reads(name, one_bank, steps);
      else begin
        foreach (draw_step[c]) draw_step[c] = 0;
        top_up();
        feeding = 1'b1;
        fork
          feed();
        join_none
      end
      foreach (env.cores[c]) begin
        env.cores[c].drop_after_load = 1'b1;
        env.cores[c].max_outstanding = outstanding;
      end
      env.wait_cycles(ramp);

      // measured window
      env.sb.plain_hits = 0;
      env.sb.plain_hit_lat_sum = 0;
      env.sb.plain_hit_lat_max = 0;
      env.sb.late_hits = 0;
      env.sb.snoop_hits = 0;
      env.sb.miss_count = 0;
      env.sb.measure = 1'b1;
      mon.clear();
      mon.on = 1'b1;
      env.wait_cycles(window);
      mon.on = 1'b0;
      env.sb.measure = 1'b0;
      feeding = 1'b0;
      foreach (env.cores[c]) tsp_log::check(env.cores[c].ops.size() > 0,
                                            $sformatf("%s: core %0d ran out of reads before the window ended", name, c));
      foreach (env.cores[c]) env.cores[c].ops.delete();
      env.wait_quiet();
    endtask

    // per slice figures of the last window; returns the lowest rate
    function void report(string name, output real worst_rate, output int worst_slice, output int worst_lat,
                         output int lat_slice);
      longint lat_sum;
      longint lat_count;
      longint late;
      worst_rate = 2.0;
      worst_slice = -1;
      worst_lat = -1;
      lat_slice = -1;
      for (int s = 0; s < NUM_SLICES; s++) begin
        real rate;
        rate = real'(mon.req_fire[s]) / mon.cycles;
        tsp_log::info($sformatf("%s slice %2d: %0.3f lookups/cycle, REQ ready low %0.3f, REQ idle %0.3f, DN data %0.3f/cycle, DN idle %0.3f, first data avg %0.2f max %0d, %0d of %0d over 12",
                                name, s, rate, real'(mon.req_stall[s]) / mon.cycles, real'(mon.req_empty[s]) / mon.cycles,
                                real'(mon.dn_data[s]) / mon.cycles, real'(mon.dn_idle[s]) / mon.cycles,
                                mon.lat_count[s] ? real'(mon.lat_sum[s]) / mon.lat_count[s] : 0.0, mon.lat_max[s],
                                mon.lat_late[s], mon.lat_count[s]));
        if (mon.slowest[s].core >= 0)
          tsp_log::info($sformatf("%s slice %2d: slowest read from core %0d, set %0d, line %h, accepted at cycle %0d, first data after %0d",
                                  name, s, mon.slowest[s].core, line_set(mon.slowest[s].line), mon.slowest[s].line,
                                  mon.slowest[s].accept, mon.slowest[s].lat));
        begin
          longint reads[int];
          string  hist;
          reads = mon.lat_hist[s];
          hist = "";
          foreach (reads[lat]) hist = {hist, $sformatf(" %0d:%0d", lat, reads[lat])};
          tsp_log::info($sformatf("%s slice %2d: reads by cycles to first data%s", name, s, hist));
        end
        if (rate < worst_rate) begin
          worst_rate = rate;
          worst_slice = s;
        end
        if (mon.lat_max[s] > worst_lat) begin
          worst_lat = mon.lat_max[s];
          lat_slice = s;
        end
        lat_sum += mon.lat_sum[s];
        lat_count += mon.lat_count[s];
        late += mon.lat_late[s];
      end
      tsp_log::info($sformatf("MEASURED %s: lowest %0.3f lookups per cycle in slice %0d, window %0d cycles, hop latency %0d, %0d reads open per core",
                              name, worst_rate, worst_slice, mon.cycles, env.mesh.hop_latency, outstanding));
      tsp_log::info($sformatf("MEASURED %s: first data after REQ acceptance average %0.2f, most %0d cycles in slice %0d, %0d of %0d later than 12",
                              name, lat_count ? real'(lat_sum) / lat_count : 0.0, worst_lat, lat_slice, late, lat_count));
    endfunction

    virtual task body();
      real worst;
      int  worst_slice;
      int  worst_lat;
      int  lat_slice;
      int unsigned hop = 1;
      int unsigned round_trip;
      string       file;
      string       name;
      void'($value$plusargs("HOP=%d", hop));
      void'($value$plusargs("WINDOW=%d", window));
      env.mesh.hop_latency = hop;
      env.mesh.jitter = 0;
      env.mesh.req_bp_pct = 0;
      env.mesh.dn_bp_pct = 0;
      env.mem.jitter = 0;
      env.watchdog_limit = 400000;
      // two farthest mesh crossings and the 12-cycle budget, twice over for queueing
      round_trip = 2 * (6 * hop + 1) + 12;
      outstanding = 2 * round_trip + 16;
      if (outstanding > 255) outstanding = 255;
      mon = new(env.vif);
      mon.log_late = $test$plusargs("LATE_READS");
      void'($value$plusargs("SETS_IN=%s", sets_file));
      if (sets_file != "") permuted = 1'b1;
      if ($value$plusargs("SETS_OUT=%s", file)) begin
        if (!permuted) tsp_log::fail("+SETS_OUT writes the orders of the permuted stream, which this test does not run");
        else begin
          sets_out = $fopen(file, "w");
          $fwrite(sets_out, "# hit_rate_perm set orders, one slice's permutation a line in draw order, written by +SETS_OUT\n");
        end
      end
      if (sets_file != "") begin
        sets_in = $fopen(sets_file, "r");
        if (sets_in == 0) tsp_log::fail($sformatf("cannot read set order file %s", sets_file));
        else begin
          skip_comments(sets_in);
          tsp_log::info($sformatf("set orders of the permuted stream from %s", sets_file));
        end
      end
      name = permuted ? "permuted" : "uniform";
      fork
        mon.run();
      join_none

      share_all();

      // hits over all sets: the target case
      stream(name, 1'b0, ramp + window + 1000);
      if (sets_out != 0) $fclose(sets_out);
      if (sets_in != 0) $fclose(sets_in);
      report(name, worst, worst_slice, worst_lat, lat_slice);
      tsp_log::check(env.sb.plain_hits > window * NUM_SLICES / 2, $sformatf("only %0d plain hits measured", env.sb.plain_hits));
      tsp_log::check(env.sb.snoop_hits == 0 && env.sb.miss_count == 0,
                     $sformatf("%0d snooping hits and %0d misses in a stream of plain hits", env.sb.snoop_hits,
                               env.sb.miss_count));
      for (int s = 0; s < NUM_SLICES; s++) begin
        real rate;
        rate = real'(mon.req_fire[s]) / mon.cycles;
        tsp_log::check(rate >= 0.9, $sformatf("%s: slice %0d sustained only %0.3f lookups per cycle (target 0.9)", name, s,
                                              rate));
        tsp_log::check(mon.lat_count[s] > 0 && mon.lat_late[s] == 0,
                       $sformatf("%s: %0d of %0d read hits of slice %0d gave first data over 12 cycles after REQ acceptance, most %0d",
                                 name, mon.lat_late[s], mon.lat_count[s], s, mon.lat_max[s]));
      end
      tsp_log::info($sformatf("scoreboard: %0d plain hits answered in the window, first data average %0.2f, most %0d cycles",
                              env.sb.plain_hits, real'(env.sb.plain_hit_lat_sum) / env.sb.plain_hits,
                              env.sb.plain_hit_lat_max));

      // every hit in bank 0: a bank-conflict stream, reported only
      stream({name, " one-bank"}, 1'b1, ramp + window + 1000);
      report({name, " one-bank"}, worst, worst_slice, worst_lat, lat_slice);
      tsp_log::check(env.sb.plain_hits > 0, "no one-bank plain hits measured");

      // single plain hits on an idle cache
      env.sb.plain_hits = 0;
      env.sb.plain_hit_lat_sum = 0;
      env.sb.plain_hit_lat_max = 0;
      env.sb.late_hits = 0;
      env.sb.measure = 1'b1;
      for (int i = 0; i < 32; i++) begin
        env.core_op(i % NUM_CORES, CORE_LOAD, set_line(i % NUM_SLICES, i * 37 % NUM_SETS, Tag));
        env.wait_core(i % NUM_CORES);
        env.wait_quiet();
      end
      env.sb.measure = 1'b0;
      if (env.sb.plain_hits > 0)
        tsp_log::info($sformatf("MEASURED unloaded plain read hit first data: %0d hits, average %0.2f, most %0d cycles",
                                env.sb.plain_hits, real'(env.sb.plain_hit_lat_sum) / env.sb.plain_hits,
                                env.sb.plain_hit_lat_max));
      tsp_log::check(env.sb.plain_hits == 32, $sformatf("%0d unloaded plain hits measured, expected 32", env.sb.plain_hits));
      tsp_log::check(env.sb.plain_hit_lat_max <= 12,
                     $sformatf("unloaded plain hit first data after %0d cycles (target 12)", env.sb.plain_hit_lat_max));

      // hits that must snoop an owner, one at a time, reported only
      foreach (env.cores[c]) env.cores[c].drop_after_load = 1'b0;
      env.sb.snoop_hits = 0;
      env.sb.snoop_hit_lat_sum = 0;
      env.sb.snoop_hit_lat_max = 0;
      env.sb.measure = 1'b1;
      for (int i = 0; i < 64; i++) begin
        tsp_pa_line_t pa;
        int unsigned owner;
        int unsigned reader;
        pa = line_at(i % NUM_SLICES, 5, 2, i / NUM_SLICES);
        owner = $urandom_range(NUM_CORES - 1);
        reader = (owner + 1 + $urandom_range(NUM_CORES - 2)) % NUM_CORES;
        env.core_op(owner, CORE_LOAD, pa);
        env.wait_core(owner);
        if (i % 2 == 1) begin
          env.core_op(owner, CORE_STORE, pa, 1);
          env.wait_core(owner);
        end
        env.core_op(reader, CORE_LOAD, pa);
        env.wait_core(reader);
      end
      env.sb.measure = 1'b0;
      if (env.sb.snoop_hits > 0)
        tsp_log::info($sformatf("MEASURED snooping read hits: %0d, first data average %0.2f, most %0d cycles (hop latency %0d)",
                                env.sb.snoop_hits, real'(env.sb.snoop_hit_lat_sum) / env.sb.snoop_hits,
                                env.sb.snoop_hit_lat_max, env.mesh.hop_latency));
      tsp_log::check(env.sb.snoop_hits == 64, $sformatf("%0d snooping hits measured, expected 64", env.sb.snoop_hits));
    endtask
  endclass

  // ==========================================================================
  // part_viol: Error, fault record, no allocation, mask change with dirty data
  // ==========================================================================
  class test_part_viol extends tsp_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      bit [NUM_COLORS-1:0] mask;
      bit [31:0] value;
      tsp_pa_line_t denied;
      tsp_pa_line_t dirty;
      int unsigned errors_before;

      // partition 3 may use the colors of slices 0 to 7 only
      mask = '0;
      mask[127:0] = '1;
      env.set_part_mask(3, mask);
      env.cores[3].part = 3;
      denied = line_at(12, 4, 7, 9);
      errors_before = env.cores[3].errors.size();
      env.core_op(3, CORE_LOAD, denied);
      env.core_op(3, CORE_STORE, line_at(13, 1, 7, 2), 4);
      env.core_op(3, CORE_LOAD, line_at(2, 1, 7, 2));
      env.wait_core(3);
      tsp_log::check(env.cores[3].errors.size() - errors_before == 2,
                     $sformatf("core 3 saw %0d errors, expected 2", env.cores[3].errors.size() - errors_before));
      check_reg(16'h0020, 2, "VIOL_COUNT");
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[2], "IRQ_STATUS.VIOL not set");
      tsp_log::check(env.vif.irq == 1'b0, "irq_o set with every cause masked");
      env.apb_write(16'h0014, 32'h4);
      env.wait_cycles(2);
      tsp_log::check(env.vif.irq == 1'b1, "irq_o low with VIOL pending and enabled");
      env.apb_write(16'h0010, 32'h4);
      env.apb.rd(16'h0010, value);
      tsp_log::check(!value[2], "IRQ_STATUS.VIOL not cleared by writing one");
      env.wait_cycles(2);
      tsp_log::check(env.vif.irq == 1'b0, "irq_o still set after the cause was cleared");
      env.apb_write(16'h0014, 32'h0);
      env.check_fault_log();

      // no allocation: a permitted core then misses on the denied line
      env.core_op(8, CORE_LOAD, denied);
      env.wait_core(8);

      // a mask cleared while a line is dirty in an L1 loses no data
      dirty = line_at(1, 3, 9, 5);
      env.cores[4].part = 4;
      env.core_op(4, CORE_STORE, dirty, 6);
      env.wait_core(4);
      mask = '1;
      mask[1 * COLORS_PER_SLICE + 3] = 1'b0;
      env.set_part_mask(4, mask);
      env.core_op(4, CORE_EVICT, dirty);
      env.wait_core(4);
      env.core_op(4, CORE_LOAD, dirty);
      env.wait_core(4);
      tsp_log::check(env.cores[4].errors.size() == 1, "core 4's load of a denied color was not refused");
      env.core_op(9, CORE_LOAD, dirty);
      env.wait_core(9);
      env.check_fault_log();
      env.set_part_mask(3, '1);
      env.set_part_mask(4, '1);
    endtask
  endclass

  // ==========================================================================
  // dma: I/O reads and writes coherent with L1 copies, partial writes,
  // same-ID order and refused bursts
  // ==========================================================================
  class test_dma extends tsp_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    function tsp_dma_burst burst(bit write, int unsigned id, tsp_pa_line_t pa, int unsigned beats,
                                 bit partial, int unsigned part = 0);
      tsp_dma_burst b;
      b = new();
      b.write = write;
      b.id = 8'(id);
      b.addr = {pa, 6'd0};
      b.len = 8'(beats - 1);
      b.part = 4'(part);
      if (write)
        for (int i = 0; i < beats; i++) begin
          tsp_line_data_t d;
          tsp_byte_mask_t m;
          for (int w = 0; w < WORDS_PER_LINE; w++) d[w*WORD_BITS +: WORD_BITS] = env.chk.next_value(16);
          m = partial ? {$urandom, $urandom} : '1;
          b.data.push_back(d);
          b.strb.push_back(m);
        end
      return b;
    endfunction

    task expect_resp(tsp_dma_burst b, logic [1:0] resp, string what);
      foreach (b.resp[i])
        tsp_log::check(b.resp[i] == resp, $sformatf("%s: beat %0d response %0d, expected %0d", what, i, b.resp[i], resp));
      tsp_log::check(b.done, $sformatf("%s: burst not completed", what));
    endtask

    virtual task body();
      tsp_pa_line_t lines[$];
      tsp_dma_burst b;
      tsp_dma_burst same[$];
      bit [NUM_COLORS-1:0] mask;

      // copies in S, E and M in the cores
      for (int i = 0; i < 48; i++) begin
        tsp_pa_line_t pa;
        pa = line_at(i % NUM_SLICES, 6, 4 + i / NUM_SLICES, i);
        lines.push_back(pa);
        case (i % 4)
          0: env.core_op(i % NUM_CORES, CORE_LOAD, pa);
          1: env.core_op(i % NUM_CORES, CORE_STORE, pa, i % 8);
          2: begin
            env.core_op(i % NUM_CORES, CORE_LOAD, pa);
            env.core_op((i + 3) % NUM_CORES, CORE_LOAD, pa);
          end
          default: ;
        endcase
      end
      env.wait_quiet();

      // full and partial writes, and reads of M lines
      tsp_log::info("phase: full and partial writes, and reads of M lines");
      foreach (lines[i]) begin
        env.dma.push(burst(1'b1, i % 8, lines[i], 1, i % 3 == 1));
        if (i % 2 == 0) env.dma.push(burst(1'b0, i % 8, lines[(i + 1) % lines.size()], 1, 1'b0));
      end
      env.wait_dma();
      env.wait_quiet();

      // cores read what the I/O wrote
      tsp_log::info("phase: cores read what the I/O wrote");
      foreach (lines[i]) env.core_op((i + 7) % NUM_CORES, i % 2 ? CORE_STORE : CORE_LOAD, lines[i], 3);
      env.wait_quiet();

      // multi-beat bursts within a page, and same-ID writes to one line
      tsp_log::info("phase: multi-beat bursts within a page, and same-ID writes to one line");
      env.dma.push(burst(1'b1, 9, line_at(3, 2, 11, 8), 8, 1'b1));
      env.dma.push(burst(1'b0, 9, line_at(3, 2, 11, 8), 8, 1'b0));
      for (int i = 0; i < 4; i++) begin
        b = burst(1'b1, 5, line_at(6, 9, 12, 1), 1, 1'b1);
        same.push_back(b);
        env.dma.push(b);
      end
      env.dma.push(burst(1'b0, 5, line_at(6, 9, 12, 1), 1, 1'b0));
      env.wait_dma();
      foreach (same[i]) expect_resp(same[i], 2'b00, "same-ID write");

      // refused bursts: size, burst type, page crossing, partition, memory error
      tsp_log::info("phase: refused bursts: size, burst type, page crossing, partition, memory error");
      b = burst(1'b0, 1, line_at(4, 0, 13, 0), 2, 1'b0);
      b.size = 3'd5;
      env.dma.push(b);
      env.model.add_fault(FAULT_IO_BURST, FAULT_SRC_IO, 0, 0, '0, 1'b0);
      env.model.exp_faults[$].check_line = 1'b0;
      env.wait_dma();
      expect_resp(b, 2'b10, "AxSIZE 5 read");
      b = burst(1'b1, 1, line_at(4, 0, 13, 0), 2, 1'b0);
      b.burst = 2'b10;
      tsp_log::info("phase: WRAP write");
      env.dma.push(b);
      env.model.add_fault(FAULT_IO_BURST, FAULT_SRC_IO, 0, 0, '0, 1'b0);
      env.model.exp_faults[$].check_line = 1'b0;
      env.wait_dma();
      expect_resp(b, 2'b10, "WRAP write");
      tsp_log::info("phase: page-crossing read");
      b = burst(1'b0, 2, line_at(4, 0, 13, 62), 4, 1'b0);
      env.dma.push(b);
      env.model.add_fault(FAULT_IO_BURST, FAULT_SRC_IO, 0, 0, '0, 1'b0);
      env.model.exp_faults[$].check_line = 1'b0;
      env.wait_dma();
      expect_resp(b, 2'b10, "page-crossing read");

      mask = '1;
      mask[5 * COLORS_PER_SLICE + 1] = 1'b0;
      env.set_part_mask(6, mask);
      tsp_log::info("phase: denied read");
      b = burst(1'b0, 3, line_at(5, 1, 14, 4), 2, 1'b0, 6);
      env.dma.push(b);
      for (int i = 0; i < 2; i++) begin
        tsp_pa_line_t pa;
        pa = line_at(5, 1, 14, 4 + i);
        env.model.add_fault(FAULT_PART_VIOL, 5, 0, 6, pa_to_line(pa, pa_color(pa)), 1'b0);
      end
      env.wait_dma();
      expect_resp(b, 2'b10, "denied read");
      foreach (b.rdata[i]) tsp_log::check(b.rdata[i] == '0, "denied read beat returned data");
      b = burst(1'b1, 3, line_at(5, 1, 14, 4), 1, 1'b0, 6);
      env.dma.push(b);
      begin
        tsp_pa_line_t pa;
        pa = line_at(5, 1, 14, 4);
        env.model.add_fault(FAULT_PART_VIOL, 5, 0, 6, pa_to_line(pa, pa_color(pa)), 1'b0);
      end
      env.wait_dma();
      expect_resp(b, 2'b10, "denied write");
      env.set_part_mask(6, '1);

      begin
        tsp_pa_line_t pa;
        pa = line_at(7, 3, 15, 2);
        env.mem.rd_err[pa_key(pa)] = 1;
        env.model.add_fault(FAULT_MEM_RD_ERR, 7, 0, 0, pa_to_line(pa, pa_color(pa)), 1'b0);
        b = burst(1'b0, 4, pa, 1, 1'b0);
        env.dma.push(b);
        env.wait_dma();
        expect_resp(b, 2'b10, "read with a memory error");
      end
      env.wait_quiet();
      env.check_fault_log();
    endtask
  endclass

  // ==========================================================================
  // ecc: single and double errors placed in the tag and data arrays
  // ==========================================================================
  class test_ecc extends tsp_test;
    localparam int unsigned S = 2;

    function new(tsp_env env);
      super.new(env);
    endfunction

    // the line resident in the cache and in no L1
    task make_resident(int unsigned c, tsp_pa_line_t pa);
      env.core_op(c, CORE_LOAD, pa);
      env.core_op(c, CORE_EVICT, pa);
      env.wait_core(c);
      env.wait_quiet();
    endtask

    task data_row(tsp_pa_line_t pa, output int row);
      tsp_version_t v;
      v = env.chk.current(pa);
      env.bd.find_data_row(env.model.name_of(pa), v.data, v.poison, row);
      tsp_log::check(row >= 0, $sformatf("data row of PA line %h not found in the array", pa));
    endtask

    task dma_read(tsp_pa_line_t pa, output tsp_dma_burst b);
      b = new();
      b.write = 1'b0;
      b.id = 8'h11;
      b.addr = {pa, 6'd0};
      b.len = 0;
      env.dma.push(b);
      env.wait_dma();
    endtask

    task dma_write_bytes(tsp_pa_line_t pa, tsp_byte_mask_t strb);
      tsp_dma_burst b;
      tsp_line_data_t d;
      b = new();
      b.write = 1'b1;
      b.id = 8'h12;
      b.addr = {pa, 6'd0};
      b.len = 0;
      for (int w = 0; w < WORDS_PER_LINE; w++) d[w*WORD_BITS +: WORD_BITS] = env.chk.next_value(17);
      b.data.push_back(d);
      b.strb.push_back(strb);
      env.dma.push(b);
      env.wait_dma();
    endtask

    virtual task body();
      tsp_pa_line_t pa;
      tsp_pa_line_t poisoned;
      tsp_dma_burst b;
      bit [31:0] value;
      bit [31:0] ce_before;
      int row;
      int way;

      if (!backdoor_complete()) return;

      // corrected data error
      pa = line_at(S, 0, 20, 1);
      make_resident(2, pa);
      data_row(pa, row);
      if (row >= 0) env.bd.flip_data(env.model.name_of(pa), row, 2, 5);
      env.model.add_fault(FAULT_DATA_CE, S, 2, 0, env.model.name_of(pa), 1'b0);
      env.core_op(2, CORE_LOAD, pa);
      env.wait_core(2);
      check_reg(16'h0018, 1, "CE_COUNT after one data error");
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[6], "IRQ_STATUS.CE not set");

      // uncorrectable data word, then poison through writeback, memory and refill
      poisoned = line_at(S, 0, 21, 1);
      make_resident(3, poisoned);
      data_row(poisoned, row);
      if (row >= 0) env.bd.flip_data(env.model.name_of(poisoned), row, 5, 3, 9);
      env.chk.poison_word(poisoned, 5);
      env.model.add_fault(FAULT_DATA_UE, S, 3, 0, env.model.name_of(poisoned), 1'b0);
      env.core_op(3, CORE_LOAD, poisoned);
      env.core_op(3, CORE_STORE, poisoned, 1);
      env.core_op(3, CORE_EVICT, poisoned);
      env.wait_core(3);
      env.wait_quiet();
      check_reg(16'h001C, 1, "UE_COUNT after one uncorrectable word");
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[0], "IRQ_STATUS.UE not set");
      for (int t = 30; t < 120 && !env.mem.mem.exists(pa_key(poisoned)); t++) make_resident(4, line_at(S, 0, t, 1));
      env.wait_quiet();
      begin
        tsp_poison_t mp;
        void'(env.mem.peek(poisoned, mp));
        tsp_log::check(mp == 8'h20, $sformatf("memory holds poison %b for the written-back line, expected word 5", mp));
      end
      env.core_op(5, CORE_LOAD, poisoned);
      env.core_op(5, CORE_EVICT, poisoned);
      env.wait_core(5);
      env.wait_quiet();

      // a partial I/O write keeps the word poisoned; a full-word write clears it
      dma_write_bytes(poisoned, 64'h0000_0F00_0000_0000);
      dma_read(poisoned, b);
      tsp_log::check(b.resp[0] == 2'b10 && b.ruser[0] == 8'h20,
                     $sformatf("read after a partial write of the poisoned word: resp %0d poison %b", b.resp[0], b.ruser[0]));
      dma_write_bytes(poisoned, 64'h0000_FF00_0000_0000);
      dma_read(poisoned, b);
      tsp_log::check(b.resp[0] == 2'b00 && b.ruser[0] == 8'h00,
                     $sformatf("read after a full write of the poisoned word: resp %0d poison %b", b.resp[0], b.ruser[0]));
      env.check_fault_log(1'b1, 8'h10);

      // corrected tag error
      pa = line_at(S, 1, 22, 3);
      make_resident(6, pa);
      env.bd.find_way(env.model.name_of(pa), way);
      tsp_log::check(way >= 0, "way of a resident line not found in the tag array");
      if (way >= 0) env.bd.flip_tag(env.model.name_of(pa), way, 40);
      env.model.add_fault(FAULT_TAG_CE, S, 6, 0, env.model.name_of(pa), 1'b0);
      env.model.exp_faults[$].check_line = 1'b0;
      env.core_op(6, CORE_LOAD, pa);
      env.core_op(6, CORE_EVICT, pa);
      env.wait_core(6);
      env.wait_quiet();

      // uncorrectable tag error: the way is lost and the request refused
      pa = line_at(S, 2, 23, 3);
      make_resident(7, pa);
      env.bd.find_way(env.model.name_of(pa), way);
      if (way >= 0) env.bd.flip_tag(env.model.name_of(pa), way, 40, 45);
      env.model.tag_ue_plan[u64_t'(S) * NUM_SETS + u64_t'(line_set(env.model.name_of(pa)))] = 1'b1;
      env.core_op(7, CORE_LOAD, pa);
      env.wait_core(7);
      tsp_log::check(env.cores[7].errors.size() == 1, "request meeting an uncorrectable tag error was not refused");
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[1], "IRQ_STATUS.FATAL not set");
      env.core_op(7, CORE_LOAD, pa);
      env.core_op(7, CORE_EVICT, pa);
      env.wait_core(7);
      env.wait_quiet();
      env.check_fault_log();

      // a stuck bit logs at most half the log; a later uncorrectable word still gets in
      env.apb.rd(16'h0018, ce_before);
      pa = line_at(S, 3, 24, 5);
      make_resident(8, pa);
      data_row(pa, row);
      if (row >= 0) env.bd.flip_data(env.model.name_of(pa), row, 0, 7);
      for (int i = 0; i < 20; i++) begin
        dma_read(pa, b);
        if (i < 16) env.model.add_fault(FAULT_DATA_CE, S, 0, 0, env.model.name_of(pa), 1'b0);
      end
      poisoned = line_at(S, 3, 25, 6);
      make_resident(9, poisoned);
      data_row(poisoned, row);
      if (row >= 0) env.bd.flip_data(env.model.name_of(poisoned), row, 7, 1, 2);
      env.chk.poison_word(poisoned, 7);
      dma_read(poisoned, b);
      tsp_log::check(b.resp[0] == 2'b10 && b.ruser[0] == 8'h80, "uncorrectable word not returned with SLVERR and poison");
      env.model.add_fault(FAULT_DATA_UE, S, 0, 0, env.model.name_of(poisoned), 1'b0);
      env.wait_quiet();
      check_reg(16'h0050, 17, "FAULT_COUNT after 20 correctable errors and one uncorrectable");
      check_reg(16'h0024, 4, "FAULT_LOST after 20 correctable errors");
      env.apb.rd(16'h0018, value);
      tsp_log::check(value - ce_before == 20, $sformatf("CE_COUNT grew by %0d, expected 20", value - ce_before));
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[5], "IRQ_STATUS.LOST not set");
      env.check_fault_log();
    endtask
  endclass

  // ==========================================================================
  // ecc_snoop: a poisoned word in an M copy reaches a reader through the
  // owner's snoop answer, and memory through the later writeback
  // ==========================================================================
  class test_ecc_snoop extends test_ecc;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t   pa;
      tsp_version_t   v;
      tsp_l1_line     copy;
      tsp_line_data_t data;
      tsp_poison_t    poison;
      bit [31:0]      value;
      longint         answers;
      int             row;

      if (!backdoor_complete()) return;

      // word 5 uncorrectable in the array, granted to core 3 and made M by a store to word 1
      pa = line_at(S, 1, 26, 4);
      make_resident(3, pa);
      data_row(pa, row);
      if (row >= 0) env.bd.flip_data(env.model.name_of(pa), row, 5, 3, 9);
      env.chk.poison_word(pa, 5);
      env.model.add_fault(FAULT_DATA_UE, S, 3, 0, env.model.name_of(pa), 1'b0);
      env.core_op(3, CORE_LOAD, pa);
      env.core_op(3, CORE_STORE, pa, 1);
      env.wait_core(3);
      env.wait_quiet();
      v = env.chk.current(pa);
      tsp_log::check(v.poison == 8'h20, $sformatf("model poison %b after a store to word 1, expected word 5 only", v.poison));
      copy = env.cores[3].lines.exists(pa_key(pa)) ? env.cores[3].lines[pa_key(pa)] : null;
      tsp_log::check(copy != null && copy.state == GRANT_M && copy.poison == v.poison,
                     "core 3 does not hold the line in M with its poisoned word");

      // core 6 reads it: the owner answers the snoop with the poisoned word
      answers = env.sb.snoop_data;
      env.core_op(6, CORE_LOAD, pa);
      env.wait_core(6);
      env.wait_quiet();
      tsp_log::check(env.sb.snoop_data == answers + 1,
                     $sformatf("%0d snoop answers with data for the read, expected 1", env.sb.snoop_data - answers));
      copy = env.cores[6].lines.exists(pa_key(pa)) ? env.cores[6].lines[pa_key(pa)] : null;
      tsp_log::check(copy != null && line_equal(copy.data, copy.poison, v.data, v.poison),
                     copy == null ? "core 6 holds no copy after its read" :
                                    $sformatf("core 6 read: %s", env.chk.describe(copy.data, copy.poison, v)));

      // replacement in the set writes the dirty line to memory with its poison
      for (int t = 30; t < 120 && !env.mem.mem.exists(pa_key(pa)); t++) make_resident(4, line_at(S, 1, t, 4));
      env.wait_quiet();
      data = env.mem.peek(pa, poison);
      tsp_log::check(env.mem.mem.exists(pa_key(pa)) && line_equal(data, poison, v.data, v.poison),
                     $sformatf("memory image of PA line %h: %s", pa, env.chk.describe(data, poison, v)));

      env.apb.rd(16'h0010, value);
      tsp_log::check(value[0], "IRQ_STATUS.UE not set");
      env.check_fault_log(1'b1, 8'h10);
    endtask
  endclass

  // ==========================================================================
  // reset_mid: reset under traffic, an access presented from the first cycle
  // after reset and accepted in the first cycle after initialization
  // ==========================================================================
  class test_reset_mid extends tsp_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    task traffic(int unsigned cycles);
      tsp_pa_line_t pool[$];
      for (int s = 0; s < NUM_SLICES; s++)
        for (int t = 1; t <= 6; t++) pool.push_back(line_at(s, 3, t, 7));
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].random_on = 1'b1;
        env.cores[c].rate_pct = 40;
        env.cores[c].store_pct = 50;
        env.cores[c].capacity = 8;
      end
      env.mesh.req_bp_pct = 10;
      env.mesh.dn_bp_pct = 10;
      env.wait_cycles(cycles);
    endtask

    virtual task body();
      longint accepted_before;
      longint accepted_at;
      longint last_busy;
      longint first_done;
      bit [31:0] status;
      tsp_pa_line_t held;
      bit held_seen;
      int unsigned reads;
      int unsigned writes;
      int unsigned requests;
      int unsigned dropped;

      traffic(3000);

      // a memory read held unanswered across the reset, so that its MSHR's ID
      // is in flight when the reset falls
      held = line_at(0, 4, 9, 0);
      env.mem.rd_hold[pa_key(held)] = 1'b1;
      env.core_op(1, CORE_LOAD, held);
      held_seen = 1'b0;
      for (int i = 0; i < 2000 && !held_seen; i++) begin
        env.wait_cycles(1);
        foreach (env.mem.rd_q[p, k]) if (env.mem.rd_q[p][k].pa == held) held_seen = 1'b1;
      end
      tsp_log::check(held_seen, $sformatf("core 1's read of %h never reached the memory port", held));

      // reset in mid-traffic, with core 0's TtLookup waiting at slice 0
      @(negedge env.vif.clk);
      env.in_reset = 1'b1;
      env.vif.rst_n = 1'b0;
      reads = 0;
      writes = 0;
      foreach (env.mem.rd_q[p]) begin
        reads += env.mem.rd_q[p].size();
        writes += env.mem.aw_q[p].size() + env.mem.b_q[p].size();
      end
      foreach (env.cores[c]) requests += env.cores[c].outstanding();
      tsp_log::info($sformatf("at the reset: %0d memory reads and %0d memory writes without a response, %0d core requests open",
                              reads, writes, requests));
      env.drive_idle();
      env.reset_state();
      env.rebase_on_memory();

      // every agent on the ports forgets its transactions with the block
      dropped = 0;
      foreach (env.mem.rd_q[p]) dropped += env.mem.rd_q[p].size() + env.mem.aw_q[p].size() + env.mem.b_q[p].size();
      foreach (env.cores[c]) dropped += env.cores[c].outstanding() + env.cores[c].tlb.num() + env.cores[c].lines.num();
      tsp_log::check(dropped == 0 && env.dma.idle() && env.mesh.idle(),
                     $sformatf("%0d transactions, TLB entries and lines left in the agents after the reset", dropped));
      env.mem.rd_hold.delete(pa_key(held));
      repeat (4) @(negedge env.vif.clk);
      env.mesh.hop_latency = 0;
      env.vif.rst_n = 1'b1;
      env.in_reset = 1'b0;
      env.core_op(0, CORE_LOAD, line_at(0, 3, 1, 7));
      env.cores[0].tick();
      env.mesh.collect();
      env.mesh.req_q[0][0][0].at = 0;
      env.mesh.drive();
      env.reset_release_cycle = tsp_log::cycle;
      accepted_before = env.mesh.req_accepted[0];

      // STATUS is polled until INIT_DONE; the request waits until then
      last_busy = -1;
      first_done = -1;
      accepted_at = -1;
      fork
        begin
          while (accepted_at < 0) begin
            @(negedge env.vif.clk);
            if (env.mesh.req_accepted[0] != accepted_before) accepted_at = tsp_log::cycle;
            if (tsp_log::cycle - env.reset_release_cycle > 30000) break;
          end
        end
        begin
          forever begin
            env.apb.rd(16'h0004, status);
            if (status[0]) begin
              first_done = tsp_log::cycle;
              break;
            end
            last_busy = tsp_log::cycle;
            if (tsp_log::cycle - env.reset_release_cycle > 30000) break;
          end
        end
      join
      env.init_done = 1'b1;
      env.bd.build();
      tsp_log::info($sformatf("reset released at %0d, STATUS busy until %0d, done at %0d, request accepted at %0d",
                              env.reset_release_cycle, last_busy, first_done, accepted_at));
      tsp_log::check(first_done > 0, "INIT_DONE never set after the reset");
      tsp_log::check(accepted_at > last_busy, "request accepted while STATUS showed initialization in progress");
      tsp_log::check(accepted_at >= 0 && accepted_at <= first_done + 2,
                     "request waiting since the first cycle after reset was not accepted when initialization ended");
      tsp_log::check(env.early_valids == 0, $sformatf("%0d cycles with a valid raised during initialization", env.early_valids));
      env.mesh.hop_latency = 1;
      // Every core's random traffic goes on from the release, so core 0 is
      // seldom idle: only the load above is waited for.
      env.wait_test_ops(0);

      // the line whose read was dropped is read again through the MSHRs that reset freed
      env.core_op(1, CORE_LOAD, held);
      traffic(3000);
    endtask
  endclass

  // ==========================================================================
  // reset_wr_open: reset in mid-traffic with memory writes waiting for their
  // B, then reads of the lines written before and after it
  // ==========================================================================
  class test_reset_wr_open extends test_reset_mid;
    localparam int unsigned TAGS          = 20;
    localparam int unsigned MIN_OPEN_PORT = 2;

    // one slice per memory port, one set per slice, TAGS lines of it
    tsp_pa_line_t lines[$];

    function new(tsp_env env);
      super.new(env);
    endfunction

    // Stores and L1 evictions of every line. The set has 16 ways, so the
    // LLC writes its dirty victims to memory.
    task dirty_all();
      foreach (lines[i]) begin
        int unsigned c;
        c = (i * 5) % NUM_CORES;
        env.core_op(c, CORE_STORE, lines[i], i % WORDS_PER_LINE);
        env.core_op(c, CORE_EVICT, lines[i]);
      end
    endtask

    function void open_writes(output tsp_pa_line_t open[$], output int unsigned per_port[NUM_MEM_PORTS]);
      open.delete();
      foreach (env.mem.b_q[p]) begin
        per_port[p] = env.mem.b_q[p].size();
        foreach (env.mem.b_q[p][i]) open.push_back(env.mem.b_q[p][i].pa);
      end
    endfunction

    function int unsigned fewest(int unsigned per_port[NUM_MEM_PORTS]);
      int unsigned least;
      least = per_port[0];
      foreach (per_port[p]) if (per_port[p] < least) least = per_port[p];
      return least;
    endfunction

    task wait_open_writes(string when, output tsp_pa_line_t open[$]);
      int unsigned per_port[NUM_MEM_PORTS];
      longint      start;
      start = tsp_log::cycle;
      do begin
        env.wait_cycles(1);
        open_writes(open, per_port);
      end while (fewest(per_port) < MIN_OPEN_PORT && tsp_log::cycle - start < 5000);
      tsp_log::check(fewest(per_port) >= MIN_OPEN_PORT,
                     $sformatf("%s: %0d memory writes without B, at least %0d needed on every port", when, open.size(),
                               MIN_OPEN_PORT));
      tsp_log::info($sformatf("%s: %0d memory writes without B, %0d %0d %0d %0d on ports 0 to 3", when, open.size(),
                              per_port[0], per_port[1], per_port[2], per_port[3]));
    endtask

    // Each load is followed by the L1 eviction of its line, so that every
    // read reaches the LLC and its grant is checked.
    task read_lines(tsp_pa_line_t pas[$], string what);
      longint unsigned checked;
      checked = env.chk.checked_loads;
      foreach (pas[i]) begin
        env.core_op((i * 5 + 3) % NUM_CORES, CORE_LOAD, pas[i]);
        env.core_op((i * 5 + 3) % NUM_CORES, CORE_EVICT, pas[i]);
      end
      env.wait_quiet();
      tsp_log::check(env.chk.checked_loads - checked >= pas.size(),
                     $sformatf("%s: %0d of %0d loads checked", what, env.chk.checked_loads - checked, pas.size()));
    endtask

    virtual task body();
      tsp_pa_line_t open_before[$];
      tsp_pa_line_t open_after[$];
      tsp_pa_line_t open_reset[$];
      int unsigned  per_port[NUM_MEM_PORTS];
      int unsigned  slices[NUM_MEM_PORTS] = '{1, 6, 11, 12};
      int unsigned  dropped;

      foreach (slices[p])
        for (int t = 1; t <= TAGS; t++) lines.push_back(line_at(slices[p], 5, 40 + t, 3));
      traffic(2000);

      // writes to memory whose B is held, under traffic
      env.mem.b_hold = 1'b1;
      dirty_all();
      wait_open_writes("before the reset", open_before);
      env.wait_cycles(100);

      @(negedge env.vif.clk);
      env.in_reset = 1'b1;
      env.vif.rst_n = 1'b0;
      open_writes(open_reset, per_port);
      tsp_log::info($sformatf("at the reset: %0d memory writes without B, %0d %0d %0d %0d on ports 0 to 3", open_reset.size(),
                              per_port[0], per_port[1], per_port[2], per_port[3]));
      tsp_log::check(fewest(per_port) >= MIN_OPEN_PORT,
                     $sformatf("%0d memory writes without B at the reset, at least %0d needed on every port",
                               open_reset.size(), MIN_OPEN_PORT));
      env.drive_idle();
      env.reset_state();
      env.rebase_on_memory();
      env.mem.b_hold = 1'b0;
      dropped = 0;
      foreach (env.mem.b_q[p])
        dropped += env.mem.rd_q[p].size() + env.mem.aw_q[p].size() + env.mem.w_q[p].size() + env.mem.b_q[p].size();
      tsp_log::check(dropped == 0, $sformatf("%0d memory transfers left in the memory model after the reset", dropped));
      repeat (4) @(negedge env.vif.clk);
      env.vif.rst_n = 1'b1;
      env.in_reset = 1'b0;
      env.reset_release_cycle = tsp_log::cycle;
      env.wait_init();

      // The cache is empty after the reset, so memory, which took the writes
      // still waiting for their B, gives every line.
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      read_lines(open_reset, "lines whose write waited for B at the reset");
      read_lines(lines, "every line after the reset");

      // written again after the reset, read while and after their writes wait for B
      env.mem.b_hold = 1'b1;
      dirty_all();
      wait_open_writes("after the reset", open_after);
      foreach (open_after[i]) env.core_op((i * 5 + 7) % NUM_CORES, CORE_LOAD, open_after[i]);
      env.wait_cycles(300);
      env.mem.b_hold = 1'b0;
      env.wait_quiet();
      read_lines(lines, "every line written after the reset");
      read_lines(open_reset, "lines whose write waited for B at the reset, after new writes");
      traffic(2000);
    endtask
  endclass

  // ==========================================================================
  // isolation: the victim's hits and misses do not depend on aggressors on
  // their own colors; with a shared color its occupancy counters are exact
  // ==========================================================================
  class test_isolation extends tsp_test;
    localparam int unsigned S = 5;
    int unsigned     accesses = 2000;
    tsp_port_monitor mon;

    function new(tsp_env env);
      super.new(env);
    endfunction

    // 8 sets of the two victim colors, 24 tags each over 16 ways; half the
    // accesses go to 10 hot tags so that hits and misses both occur
    function void victim_sequence(output tsp_pa_line_t seq[$]);
      int unsigned x;
      x = 32'h1234_5678;
      seq.delete();
      for (int i = 0; i < accesses; i++) begin
        int unsigned tag;
        x = x * 1103515245 + 12345;
        tag = (x >> 24) % 2 ? 1 + (x >> 12) % 10 : 1 + (x >> 12) % 24;
        seq.push_back(line_at(S, (x >> 8) % 2, tag, 16 * ((x >> 20) % 4) + (x >> 9) % 4));
      end
    endfunction

    task setup_masks();
      bit [NUM_COLORS-1:0] mask;
      mask = '0;
      mask[S * COLORS_PER_SLICE + 0] = 1'b1;
      mask[S * COLORS_PER_SLICE + 1] = 1'b1;
      mask[S * COLORS_PER_SLICE + 2] = 1'b1;
      env.set_part_mask(0, mask);
      mask = '1;
      mask[S * COLORS_PER_SLICE + 0] = 1'b0;
      mask[S * COLORS_PER_SLICE + 1] = 1'b0;
      for (int p = 1; p < NUM_PARTS; p++) env.set_part_mask(p, mask);
      foreach (env.cores[c]) env.cores[c].part = c;
    endtask

    // Each aggressor streams 48 tags through one set of its own color in
    // every slice and two in slice S, half stores, so most reads miss and L1
    // and LLC evictions write dirty lines back. Slice S lines are listed four
    // times, which gives them about a third of the accesses.
    task aggressors_on(bit shared);
      for (int c = 1; c < NUM_CORES; c++) begin
        tsp_pa_line_t pool[$];
        int unsigned lc;
        lc = 3 + c % (COLORS_PER_SLICE - 3);
        for (int t = 0; t < 48; t++) begin
          for (int k = 0; k < 8; k++) pool.push_back(line_at(S, lc, 40 + c * 48 + t, 8 * (k % 2) + c % 4));
          for (int s = 0; s < NUM_SLICES; s++)
            if (s != S) pool.push_back(line_at(s, lc, 40 + c * 48 + t, 32 + c % 4));
        end
        if (shared && c == 1)
          for (int k = 0; k < 20; k++)
            for (int t = 1; t <= 20; t++) pool.push_back(line_at(S, 2, 60 + t, 3));
        env.cores[c].pool = pool;
        env.cores[c].random_on = 1'b1;
        env.cores[c].rate_pct = 70;
        env.cores[c].store_pct = 50;
        env.cores[c].capacity = 16;
        env.cores[c].evict_permille = 20;
        env.cores[c].max_outstanding = 12;
      end
    endtask

    // The victim's reads in order of acceptance, each a hit unless memory
    // was read for its line while it was open.
    task victim_run(output bit seen[$], output int unsigned reads);
      tsp_pa_line_t seq[$];
      victim_sequence(seq);
      env.cores[0].max_outstanding = 8;
      env.cores[0].drop_after_load = 1'b1;
      env.cores[0].capacity = 64;
      mon.watched.delete();
      mon.watch_core = 0;
      seen.delete();
      foreach (seq[i]) env.core_op(0, CORE_LOAD, seq[i]);
      env.wait_core(0, 1000000);
      mon.watch_core = -1;
      reads = 0;
      foreach (mon.watched[i]) begin
        tsp_log::check(mon.watched[i].done >= 0 && mon.watched[i].reads <= 1 && mon.watched[i].pa == seq[i],
                       $sformatf("victim access %0d of %h: answered at %0d with %0d memory reads, sequence line %h",
                                 i, mon.watched[i].pa, mon.watched[i].done, mon.watched[i].reads, seq[i]));
        seen.push_back(mon.watched[i].reads == 0);
        reads += mon.watched[i].reads;
      end
    endtask

    // the victim colors' epoch counters against its own sequence
    task check_victim_counters(bit seen[$], string what);
      tsp_pa_line_t seq[$];
      int unsigned hits[2];
      int unsigned misses[2];
      bit [31:0] value;
      victim_sequence(seq);
      foreach (seen[i]) begin
        int unsigned lc;
        lc = line_local_color(pa_to_line(seq[i], pa_color(seq[i])));
        if (seen[i]) hits[lc]++;
        else misses[lc]++;
      end
      for (int lc = 0; lc < 2; lc++) begin
        env.mon_read(S, 0, lc, 1'b0, value);
        tsp_log::check(value == hits[lc] && value == env.model.hits[S][lc],
                       $sformatf("%s: color %0d hit counter %0d, sequence %0d, model %0d", what, lc, value, hits[lc],
                                 env.model.hits[S][lc]));
        env.mon_read(S, 1, lc, 1'b0, value);
        tsp_log::check(value == misses[lc] && value == env.model.misses[S][lc],
                       $sformatf("%s: color %0d miss counter %0d, sequence %0d, model %0d", what, lc, value, misses[lc],
                                 env.model.misses[S][lc]));
      end
    endtask

    task fresh_start();
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      env.wait_quiet(400000);
      env.apply_reset();
      env.rebase_on_memory();
      env.wait_init();
      setup_masks();
    endtask

    function int unsigned count_hits(bit seq[$]);
      int unsigned n;
      foreach (seq[i]) n += seq[i];
      return n;
    endfunction

    function void report_ports(string what);
      for (int p = 0; p < NUM_MEM_PORTS; p++)
        tsp_log::info($sformatf("MEASURED %s, port %0d: %0.3f reads and %0.3f writes per cycle, %0.1f reads in flight on average",
                                what, p, real'(mon.ar_fire[p]) / mon.cycles, real'(mon.aw_fire[p]) / mon.cycles,
                                real'(mon.rd_open_sum[p]) / mon.cycles));
      tsp_log::info($sformatf("MEASURED %s, slice %0d: %0.3f requests accepted per cycle, REQ ready low %0.3f",
                              what, S, real'(mon.req_fire[S]) / mon.cycles, real'(mon.req_stall[S]) / mon.cycles));
    endfunction

    // shared color: occupancy counters of slice S against the model at a quiet point
    task check_shared(int unsigned point);
      bit [31:0] value;
      for (int p = 0; p < NUM_PARTS; p++) begin
        env.mon_read(S, 4, p, 1'b0, value);
        tsp_log::check(value == env.model.occ_part[S][p],
                       $sformatf("point %0d: partition %0d occupancy %0d, model %0d", point, p, value,
                                 env.model.occ_part[S][p]));
      end
      for (int lc = 0; lc < COLORS_PER_SLICE; lc++) begin
        env.mon_read(S, 3, lc, 1'b0, value);
        tsp_log::check(value == env.model.occ_color[S][lc],
                       $sformatf("point %0d: color %0d occupancy %0d, model %0d", point, lc, value,
                                 env.model.occ_color[S][lc]));
      end
      env.mon_read(S, 0, 2, 1'b0, value);
      tsp_log::check(value == env.model.hits[S][2], $sformatf("point %0d: shared color hits %0d, model %0d", point, value,
                                                              env.model.hits[S][2]));
      env.mon_read(S, 1, 2, 1'b0, value);
      tsp_log::check(value == env.model.misses[S][2], $sformatf("point %0d: shared color misses %0d, model %0d", point,
                                                                value, env.model.misses[S][2]));
      tsp_log::info($sformatf("MEASURED shared color, point %0d: victim occupancy %0d, aggressor 1 occupancy %0d, color 2 occupancy %0d",
                              point, env.model.occ_part[S][0], env.model.occ_part[S][1], env.model.occ_color[S][2]));
    endtask

    virtual task body();
      bit alone[$];
      bit loaded[$];
      bit model_alone[$];
      bit model_loaded[$];
      int unsigned reads_alone;
      int unsigned reads_loaded;
      int unsigned differ;
      int first_differ;
      void'($value$plusargs("ACCESSES=%d", accesses));
      env.watchdog_limit = 2000000;
      mon = new(env.vif);
      fork
        mon.run();
      join_none

      setup_masks();
      victim_run(alone, reads_alone);
      model_alone = env.model.hit_log[S][0];
      check_victim_counters(alone, "victim alone");

      fresh_start();
      aggressors_on(1'b0);
      env.wait_cycles(500);
      mon.clear();
      mon.on = 1'b1;
      victim_run(loaded, reads_loaded);
      mon.on = 1'b0;
      report_ports("isolation load");
      model_loaded = env.model.hit_log[S][0];
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      env.wait_quiet(400000);
      check_victim_counters(loaded, "victim with aggressors");

      differ = 0;
      first_differ = -1;
      foreach (alone[i])
        if (i >= loaded.size() || alone[i] != loaded[i]) begin
          differ++;
          if (first_differ < 0) first_differ = i;
        end
      tsp_log::info($sformatf("MEASURED victim alone: %0d hits of %0d; with 15 aggressors: %0d hits of %0d; %0d accesses differ",
                              count_hits(alone), alone.size(), count_hits(loaded), loaded.size(), differ));
      tsp_log::check(alone.size() == accesses && loaded.size() == accesses && differ == 0,
                     $sformatf("victim hit and miss sequence changed under aggressor traffic, first at access %0d", first_differ));
      tsp_log::check(count_hits(alone) > accesses / 10 && count_hits(alone) < accesses * 9 / 10,
                     $sformatf("victim sequence has %0d hits of %0d, too few of one kind to show replacement", count_hits(alone),
                               accesses));
      tsp_log::check(model_alone == alone, "victim sequence alone differs from the model's replacement");
      tsp_log::check(model_loaded == loaded, "victim sequence under load differs from the model's replacement");

      // shared color: the victim and aggressor 1 both allocate in local color 2
      fresh_start();
      aggressors_on(1'b1);
      begin
        tsp_pa_line_t pool[$];
        for (int t = 1; t <= 20; t++) pool.push_back(line_at(S, 2, 80 + t, 3));
        env.cores[0].pool = pool;
        env.cores[0].max_outstanding = 4;
        env.cores[0].drop_after_load = 1'b1;
        env.cores[0].store_pct = 30;
        env.cores[0].rate_pct = 50;
      end
      for (int point = 0; point < 4; point++) begin
        foreach (env.cores[c]) env.cores[c].random_on = 1'b1;
        env.wait_cycles(1500);
        foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
        env.wait_quiet(400000);
        check_shared(point);
      end
      setup_masks_open();
    endtask

    task setup_masks_open();
      for (int p = 0; p < NUM_PARTS; p++) env.set_part_mask(p, '1);
    endtask
  endclass

  // ==========================================================================
  // mem_stream: read data rate and reads in flight per memory port, also
  // with dirty victims
  // ==========================================================================
  class test_mem_stream extends tsp_test;
    int unsigned     window = 2500;
    int unsigned     ramp = 1000;
    int unsigned     next_line[NUM_SLICES];
    tsp_port_monitor mon;

    function new(tsp_env env);
      super.new(env);
    endfunction

    // The n-th new line of slice s, spread over the first `colors` local
    // colors of the slice; tags grow once every set of those colors is used.
    function tsp_pa_line_t new_line(int unsigned s, int unsigned base_tag, int unsigned colors);
      int unsigned n;
      n = next_line[s]++;
      return line_at(s, (n / LINES_PER_PAGE) % colors, base_tag + n / (LINES_PER_PAGE * colors), n % LINES_PER_PAGE);
    endfunction

    // Core c sends its i-th access to slice (c + i) mod 16, every access to a
    // line not used before, so every slice is offered misses at the same rate.
    // The TLBs are filled ahead, because a core waits for each TtLookup and
    // the stream would change page every few accesses.
    task plan(bit stores, int unsigned per_core, int unsigned base_tag, int unsigned colors);
      foreach (next_line[s]) next_line[s] = 0;
      for (int i = 0; i < per_core; i++)
        foreach (env.cores[c]) begin
          tsp_pa_line_t pa;
          pa = new_line((c + i) % NUM_SLICES, base_tag, colors);
          env.cores[c].prefill_tlb(pa, pa_color(pa));
          env.core_op(c, stores ? CORE_STORE : CORE_LOAD, pa, i % 8);
        end
      foreach (env.cores[c]) begin
        env.cores[c].capacity = stores ? 8 : 16384;
        env.cores[c].max_outstanding = 64;
      end
    endtask

    task measure(string name, bit stores, int unsigned base_tag, int unsigned colors);
      plan(stores, (ramp + window) / 2, base_tag, colors);
      env.wait_cycles(ramp);
      mon.clear();
      mon.on = 1'b1;
      env.wait_cycles(window);
      mon.on = 1'b0;
      foreach (env.cores[c]) tsp_log::check(env.cores[c].ops.size() > 0,
                                            $sformatf("%s: core %0d ran out of accesses in the window", name, c));
      foreach (env.cores[c]) env.cores[c].ops.delete();
      env.wait_quiet(400000);
      report(name);
    endtask

    function void report(string what);
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        real average;
        longint req;
        longint stall;
        longint idle;
        average = real'(mon.rd_open_sum[p]) / mon.cycles;
        req = 0;
        stall = 0;
        idle = 0;
        for (int s = p * SLICES_PER_PORT; s < (p + 1) * SLICES_PER_PORT; s++) begin
          req += mon.req_fire[s];
          stall += mon.req_stall[s];
          idle += mon.req_empty[s];
        end
        tsp_log::info($sformatf("MEASURED %s port %0d: read data %0.3f lines per cycle, reads in flight average %0.1f, most %0d, AR %0.3f per cycle (ready low %0.3f), W %0.3f per cycle",
                                what, p, real'(mon.r_fire[p]) / mon.cycles, average, mon.rd_open_max[p],
                                real'(mon.ar_fire[p]) / mon.cycles, real'(mon.ar_stall[p]) / mon.cycles,
                                real'(mon.w_fire[p]) / mon.cycles));
        tsp_log::info($sformatf("%s port %0d: its four slices accept %0.3f requests per cycle, REQ ready low %0.3f and REQ idle %0.3f of slice cycles, %0.3f of cycles with all 128 reads open",
                                what, p, real'(req) / mon.cycles, real'(stall) / (mon.cycles * SLICES_PER_PORT),
                                real'(idle) / (mon.cycles * SLICES_PER_PORT), real'(mon.rd_full[p]) / mon.cycles));
        tsp_log::check(average >= 58.0,
                       $sformatf("%s: port %0d kept only %0.1f reads in flight on average (target 58)", what, p, average));
      end
    endfunction

    virtual task body();
      env.watchdog_limit = 600000;
      env.mem.jitter = 0;
      void'($value$plusargs("WINDOW=%d", window));
      mon = new(env.vif);
      fork
        mon.run();
      join_none
      tsp_log::info($sformatf("memory latency %0d cycles, window %0d cycles after %0d cycles of ramp", env.mem.latency,
                              window, ramp));

      measure("clean stream", 1'b0, 1000, COLORS_PER_SLICE);

      // stores into one color per slice fill its 64 sets with dirty lines,
      // then every further miss there evicts a dirty victim
      plan(1'b1, NUM_WAYS * LINES_PER_PAGE, 3000, 1);
      foreach (env.cores[c]) env.wait_core(c, 400000);
      env.wait_quiet(400000);
      measure("dirty-victim stream", 1'b1, 5000, 1);
      read_back = 1'b0;
    endtask
  endclass

  // ==========================================================================
  // busy_victim: a miss chooses a way whose line is being snooped for a hit
  // ==========================================================================
  class test_busy_victim extends tsp_test;
    localparam int unsigned S = 6;

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t lines[$];
      longint accepted;
      for (int t = 1; t <= 17; t++) lines.push_back(line_at(S, 0, t, 5));
      env.cores[0].capacity = 64;
      for (int i = 0; i < 16; i++) begin
        env.core_op(0, CORE_LOAD, lines[i]);
        env.core_op(0, CORE_EVICT, lines[i]);
      end
      for (int i = 0; i < 16; i++) begin
        env.core_op(0, CORE_LOAD, lines[i]);
        env.core_op(0, CORE_EVICT, lines[i]);
      end
      env.wait_core(0);
      env.core_op(2, CORE_LOAD, lines[0]);
      env.core_op(2, CORE_STORE, lines[0], 4);
      env.core_op(3, CORE_LOAD, lines[16]);
      env.core_op(4, CORE_LOAD, lines[1]);
      env.wait_core(2);
      env.wait_core(3);
      env.wait_core(4);
      env.wait_quiet();

      // the owner's snoop is slow to arrive, and a miss to the set follows
      env.mesh.hop_latency = 8;
      env.mesh.dn_bp_pct = 60;
      accepted = env.mesh.req_accepted[S];
      env.core_op(5, CORE_STORE, lines[0], 6);
      while (env.mesh.req_accepted[S] == accepted) env.wait_cycles(1);
      env.core_op(7, CORE_LOAD, line_at(S, 0, 30, 5));
      env.core_op(9, CORE_LOAD, lines[0]);
      env.wait_quiet();
      env.mesh.dn_bp_pct = 0;
      env.mesh.hop_latency = 1;
    endtask
  endclass

  // ==========================================================================
  // mshr_full: more misses to one slice than it has MSHRs, on few sets
  // ==========================================================================
  class test_mshr_full extends tsp_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t pool[$];
      for (int t = 1; t <= 40; t++)
        for (int l = 0; l < 4; l++) pool.push_back(line_at(0, 0, t, l));
      env.mem.latency = 200;
      env.mem.jitter = 40;
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].random_on = 1'b1;
        env.cores[c].rate_pct = 80;
        env.cores[c].store_pct = 40;
        env.cores[c].capacity = 12;
        env.cores[c].max_outstanding = 8;
        env.cores[c].evict_permille = 30;
      end
      env.wait_cycles(6000);
    endtask
  endclass

  // ==========================================================================
  // mem_err: memory read and write error responses
  // ==========================================================================
  class test_mem_err extends tsp_test;
    localparam int unsigned S = 9;

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t pa;
      tsp_pa_line_t dirty;
      bit [31:0] value;

      // read error: Error to the core, a record, no allocation
      pa = line_at(S, 4, 50, 12);
      env.model.plan_read_error(pa);
      env.mem.rd_err[pa_key(pa)] = 1;
      env.core_op(1, CORE_LOAD, pa);
      env.wait_core(1);
      tsp_log::check(env.cores[1].errors.size() == 1, "memory read error not answered with Error");
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[3], "IRQ_STATUS.MEM_ERR not set by a read error");
      env.core_op(1, CORE_LOAD, pa);
      env.core_op(1, CORE_STORE, pa, 0);
      env.wait_core(1);

      // write error: a dirty victim whose memory write fails
      dirty = line_at(S, 5, 51, 13);
      env.core_op(2, CORE_STORE, dirty, 3);
      env.core_op(2, CORE_EVICT, dirty);
      env.wait_core(2);
      env.wait_quiet();
      env.mem.wr_err[pa_key(dirty)] = 1;
      env.model.add_fault(FAULT_MEM_WR_ERR, S, 0, 0, env.model.name_of(dirty), 1'b0);
      for (int t = 60; t < 140 && env.mem.wr_err[pa_key(dirty)] != 0; t++) begin
        env.core_op(3, CORE_LOAD, line_at(S, 5, t, 13));
        env.core_op(3, CORE_EVICT, line_at(S, 5, t, 13));
        env.wait_core(3);
      end
      env.wait_quiet();
      tsp_log::check(env.mem.wr_err[pa_key(dirty)] == 0, "the dirty line was never written back");
      // the failed write lost the line's data, so memory holds its value now
      begin
        tsp_poison_t poison;
        tsp_line_data_t data;
        data = env.mem.peek(dirty, poison);
        env.chk.set_current(dirty, data, poison);
      end
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[3], "IRQ_STATUS.MEM_ERR not set");
      env.check_fault_log();
    endtask
  endclass

  // ==========================================================================
  // rand_hot: many cores fighting over few lines, long mesh, heavy backpressure
  // ==========================================================================
  class test_rand_hot extends tsp_test;
    int unsigned cycles = 12000;

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t pool[$];
      void'($value$plusargs("CYCLES=%d", cycles));
      for (int s = 0; s < NUM_SLICES; s++)
        for (int t = 1; t <= 2; t++) pool.push_back(line_at(s, 7, t, 33));
      env.mesh.hop_latency = 3;
      env.mesh.jitter = 4;
      env.mesh.req_bp_pct = 30;
      env.mesh.dn_bp_pct = 30;
      env.mem.jitter = 30;
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 50;
        env.cores[c].store_pct = 60;
        env.cores[c].capacity = 4;
        env.cores[c].evict_permille = 50;
        env.cores[c].max_outstanding = 6;
      end
      for (int part = 0; part < 3; part++) begin
        foreach (env.cores[c]) env.cores[c].random_on = 1'b1;
        env.wait_cycles(cycles / 3);
        foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
        env.wait_quiet();
        invariants();
      end
    endtask
  endclass

  // ==========================================================================
  // rand_dma: I/O reads and writes among core traffic on the same lines
  // ==========================================================================
  class test_rand_dma extends tsp_test;
    int unsigned cycles = 12000;

    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t pool[$];
      longint stop;
      void'($value$plusargs("CYCLES=%d", cycles));
      for (int s = 0; s < NUM_SLICES; s++)
        for (int t = 1; t <= 4; t++)
          for (int l = 0; l < 4; l++) pool.push_back(line_at(s, 8, t, l));
      env.mesh.hop_latency = 2;
      env.mesh.req_bp_pct = 15;
      env.mesh.dn_bp_pct = 15;
      env.dma.bp_pct = 20;
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 25;
        env.cores[c].store_pct = 50;
        env.cores[c].capacity = 16;
        env.cores[c].evict_permille = 10;
        env.cores[c].max_outstanding = 6;
        env.cores[c].random_on = 1'b1;
      end
      stop = tsp_log::cycle + cycles;
      while (tsp_log::cycle < stop) begin
        tsp_dma_burst b;
        tsp_pa_line_t first;
        int unsigned beats;
        first = pool[$urandom_range(pool.size() - 1)];
        beats = 1 + $urandom_range(3 - first[1:0] < 3 ? 3 - first[1:0] : 0);
        b = new();
        b.write = $urandom_range(1);
        // writes share one ID, so they take effect in issue order
        b.id = b.write ? 8'h20 : 8'(8'h30 + $urandom_range(3));
        b.addr = {first, 6'd0};
        b.len = 8'(beats - 1);
        b.part = 4'($urandom_range(NUM_PARTS - 1));
        if (b.write)
          for (int i = 0; i < beats; i++) begin
            tsp_line_data_t d;
            for (int w = 0; w < WORDS_PER_LINE; w++) d[w*WORD_BITS +: WORD_BITS] = env.chk.next_value(18);
            b.data.push_back(d);
            b.strb.push_back($urandom_range(1) ? '1 : tsp_byte_mask_t'({$urandom, $urandom}));
          end
        env.dma.push(b);
        while (!env.dma.idle() && env.dma.aw_todo.size() + env.dma.ar_todo.size() + env.dma.b_wait.size() +
               env.dma.r_wait.size() > 4)
          env.wait_cycles(1);
        env.wait_cycles($urandom_range(20));
      end
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      env.wait_quiet();
    endtask
  endclass

  // ==========================================================================
  // regs_cmd: command queue, completions, snapshot and interrupts
  // ==========================================================================
  class test_regs_cmd extends tsp_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      bit refused;
      bit [31:0] value;
      tsp_pa_line_t pa;
      int unsigned colors[$];

      // commands of the present build
      pa = line_at(3, 9, 77, 0);
      push_cmd(2, 8'h21, 32'(pa_page(pa)), 0, 32'(pa_page(pa) >> 32), refused);
      tsp_log::check(!refused, "TT_LOOKUP push refused");
      expect_cpl(2, 8'h21, 0, {23'd0, 1'b0, pa_color(pa)}, 1'b1);
      // a move to the page's own color and advice for a page no tracker holds
      push_cmd(1, 8'h22, 32'(pa_page(pa)), 32'(pa_color(pa)), 32'(pa_page(pa) >> 32), refused);
      expect_cpl(1, 8'h22, 8, 0, 1'b0);
      push_cmd(3, 8'h23, 0, 0, 0, refused);
      expect_cpl(3, 8'h23, 1, 0, 1'b1);
      push_cmd(5, 8'h24, 32'(pa_page(pa)), 1, 32'(pa_page(pa) >> 32), refused);
      expect_cpl(5, 8'h24, 1, 0, 1'b0);
      push_cmd(9, 8'h25, 0, 0, 0, refused);
      expect_cpl(9, 8'h25, 3, 0, 1'b0);
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[4], "IRQ_STATUS.CPL not set");
      env.apb.wr(16'h0010, 32'h10);

      // eight completions fill their queue, eight more commands wait, the next push is refused
      for (int i = 0; i < 16; i++) begin
        push_cmd(2, i, 32'(pa_page(pa)), 0, 0, refused);
        tsp_log::check(!refused, $sformatf("push %0d refused with room in the queues", i));
        env.wait_cycles(20);
      end
      push_cmd(2, 8'h99, 32'(pa_page(pa)), 0, 0, refused);
      tsp_log::check(refused, "push to a full command queue was not refused");
      env.apb.rd(16'h0004, value);
      tsp_log::check(value[1] && value[2], $sformatf("STATUS %h: CMD_FULL and CPL_VALID expected", value));
      for (int i = 0; i < 16; i++) expect_cpl(2, i, 0, 0, 1'b0);
      env.apb.rd(16'h0070, value);
      tsp_log::check(!value[31], "completion queue not empty after every completion was popped");

      // counters, then a snapshot copies and clears them
      for (int i = 0; i < 24; i++) begin
        env.core_op(i % NUM_CORES, CORE_LOAD, line_at(4, 6, 1 + i % 6, i % 3));
        env.wait_core(i % NUM_CORES);
      end
      env.wait_quiet();
      colors.push_back(6);
      check_counters(4, colors);
      push_cmd(4, 8'h40, 0, 0, 0, refused);
      expect_cpl(4, 8'h40, 0, 0, 1'b1);
      env.mon_read(4, 0, 6, 1'b1, value);
      tsp_log::check(value == env.model.hits[4][6], $sformatf("snapshot hits %0d, expected %0d", value, env.model.hits[4][6]));
      env.mon_read(4, 1, 6, 1'b1, value);
      tsp_log::check(value == env.model.misses[4][6], $sformatf("snapshot misses %0d, expected %0d", value, env.model.misses[4][6]));
      env.mon_read(4, 0, 6, 1'b0, value);
      tsp_log::check(value == 0, $sformatf("epoch hits %0d after a snapshot", value));
      env.mon_read(4, 1, 6, 1'b0, value);
      tsp_log::check(value == 0, $sformatf("epoch misses %0d after a snapshot", value));
      env.mon_read(4, 3, 6, 1'b0, value);
      tsp_log::check(value == env.model.occ_color[4][6], "occupancy changed by a snapshot");

      // registers: read-write values, read-only writes refused
      env.apb.wr(16'h0030, 32'h0);
      env.apb.wr(16'h0034, 32'h24);
      check_reg(16'h0034, 32'h24, "TOKEN_RATE");
      env.apb.write(16'h0018, 32'h5, refused);
      tsp_log::check(refused, "write to CE_COUNT not refused");
      check_reg(16'h0018, 0, "CE_COUNT after a refused write");
      env.apb.read(16'h0300 + 16'h100, value, refused);
      tsp_log::check(refused, "read past the mask table not refused");
    endtask
  endclass

  // ==========================================================================
  // epoch: automatic snapshots under traffic lose and double no count
  // ==========================================================================
  class test_epoch extends tsp_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    virtual task body();
      tsp_pa_line_t pool[$];
      longint start;
      for (int s = 0; s < NUM_SLICES; s++)
        for (int t = 1; t <= 24; t++) pool.push_back(line_at(s, 10, t, t % 4));
      foreach (env.cores[c]) begin
        env.cores[c].pool = pool;
        env.cores[c].rate_pct = 60;
        env.cores[c].store_pct = 30;
        env.cores[c].capacity = 6;
        env.cores[c].drop_after_load = 1'b1;
        env.cores[c].max_outstanding = 8;
      end
      // one automatic snapshot falls in the middle of the traffic
      env.apb.wr(16'h0030, 32'd3000);
      start = tsp_log::cycle;
      foreach (env.cores[c]) env.cores[c].random_on = 1'b1;
      env.wait_cycles(4200);
      foreach (env.cores[c]) env.cores[c].random_on = 1'b0;
      env.wait_quiet();
      tsp_log::check(tsp_log::cycle - start < 5800, "traffic did not drain before the second snapshot");
      for (int s = 0; s < NUM_SLICES; s++) begin
        bit [31:0] epoch;
        bit [31:0] snap;
        env.mon_read(s, 0, 10, 1'b0, epoch);
        env.mon_read(s, 0, 10, 1'b1, snap);
        tsp_log::check(epoch + snap == env.model.hits[s][10] && snap != 0 && epoch != 0,
                       $sformatf("slice %0d hits: epoch %0d + snapshot %0d, expected %0d in all", s, epoch, snap,
                                 env.model.hits[s][10]));
        env.mon_read(s, 1, 10, 1'b0, epoch);
        env.mon_read(s, 1, 10, 1'b1, snap);
        tsp_log::check(epoch + snap == env.model.misses[s][10],
                       $sformatf("slice %0d misses: epoch %0d + snapshot %0d, expected %0d in all", s, epoch, snap,
                                 env.model.misses[s][10]));
      end
      env.apb.wr(16'h0030, 32'd0);
    endtask
  endclass

  `include "tsp_adv_tests.svh"

  // ==========================================================================
  // snapshot_edge: SNAPSHOT and automatic snapshots while every slice counts
  // a hit or a miss nearly every cycle; counters read exactly, and read under
  // traffic within the model's range
  // ==========================================================================
  class test_snapshot_edge extends tsp_test;
    localparam int unsigned HitColor = 4;
    localparam int unsigned MissColor = 9;
    localparam int unsigned MissTag = 100;
    // cycles from REQ acceptance to the counter update, at most
    localparam int unsigned Lag = 64;
    int unsigned next_miss[NUM_SLICES];
    int unsigned epoch_start[NUM_SLICES];
    int unsigned hit_perm[NUM_SLICES][$];
    longint      occ_seen[$];
    bit          sampling;

    function new(tsp_env env);
      super.new(env);
      read_back = 1'b0;
    endfunction

    // hits, misses and lines hit of one local color in log entries [from, to)
    function void count(int unsigned s, int unsigned from, int unsigned to, int unsigned lc,
                        output int unsigned hits, output int unsigned misses, output int unsigned usage);
      bit touched[tsp_line_t];
      hits = 0;
      misses = 0;
      usage = 0;
      for (int i = from; i < to; i++) begin
        tsp_lookup_rec_t r;
        r = env.model.lookup_log[s][i];
        if (line_local_color(r.line) != lc) continue;
        if (!r.hit) misses++;
        else begin
          hits++;
          if (!touched.exists(r.line)) begin
            touched[r.line] = 1'b1;
            usage++;
          end
        end
      end
    endfunction

    // log entries of slice s accepted before cycle t
    function int unsigned accepted_before(int unsigned s, longint t);
      int unsigned n;
      n = 0;
      while (n < env.model.lookup_log[s].size() && env.model.lookup_log[s][n].cycle < t) n++;
      return n;
    endfunction

    // every line of the hit color shared by two cores, with no owner
    task share_hit_lines();
      for (int pass = 0; pass < 2; pass++) begin
        for (int s = 0; s < NUM_SLICES; s++)
          for (int l = 0; l < LINES_PER_PAGE; l++)
            env.core_op((s + l + pass) % NUM_CORES, CORE_LOAD, line_at(s, HitColor, 1, l));
        env.wait_quiet();
      end
      foreach (env.cores[c]) begin
        u64_t keys[$];
        foreach (env.cores[c].lines[k]) keys.push_back(k);
        foreach (keys[i]) void'(env.cores[c].evict_line(key_pa(keys[i])));
      end
      env.wait_quiet();
    endtask

    // Core c reads slice (c + i) mod 16 at step i; every eighth read is a
    // miss to a new line, the others hit lines handed out from a shuffled
    // list per slice, so no core meets its own open read.
    task plan(int unsigned steps);
      for (int i = 0; i < steps; i++)
        foreach (env.cores[c]) begin
          int unsigned s;
          s = (c + i) % NUM_SLICES;
          if ((i / NUM_SLICES + c) % 8 == 0) begin
            int unsigned n;
            n = next_miss[s]++;
            env.core_op(c, CORE_LOAD, line_at(s, MissColor, MissTag + n / LINES_PER_PAGE, n % LINES_PER_PAGE));
          end else begin
            if (hit_perm[s].size() == 0) begin
              for (int l = 0; l < LINES_PER_PAGE; l++) hit_perm[s].push_back(l);
              hit_perm[s].shuffle();
            end
            env.core_op(c, CORE_LOAD, line_at(s, HitColor, 1, hit_perm[s].pop_front()));
          end
        end
    endtask

    task stop_traffic();
      foreach (env.cores[c]) env.cores[c].ops.delete();
      env.wait_quiet();
    endtask

    // A counter read under traffic lies between the model's values from Lag
    // cycles before the read began until it ended.
    task window_read(int unsigned s, int unsigned kind, int unsigned index);
      bit [31:0] value;
      longint t0;
      longint t1;
      longint low;
      longint high;
      occ_seen.delete();
      sampling = 1'b1;
      fork
        while (sampling) begin
          occ_seen.push_back(kind == 3 ? env.model.occ_color[s][index] : env.model.occ_part[s][index]);
          @(negedge env.vif.clk);
        end
      join_none
      env.wait_cycles(Lag);
      t0 = tsp_log::cycle;
      env.mon_read(s, kind, index, 1'b0, value);
      t1 = tsp_log::cycle;
      sampling = 1'b0;
      env.wait_cycles(2);
      if (kind <= 2) begin
        int unsigned h;
        int unsigned m;
        int unsigned u;
        count(s, epoch_start[s], accepted_before(s, t0 - Lag), index, h, m, u);
        low = kind == 0 ? h : kind == 1 ? m : u;
        count(s, epoch_start[s], accepted_before(s, t1 + 1), index, h, m, u);
        high = kind == 0 ? h : kind == 1 ? m : u;
      end else begin
        low = occ_seen[0];
        high = occ_seen[0];
        foreach (occ_seen[i]) begin
          if (occ_seen[i] < low) low = occ_seen[i];
          if (occ_seen[i] > high) high = occ_seen[i];
        end
      end
      tsp_log::info($sformatf("under traffic: slice %0d kind %0d index %0d reads %0d, model between %0d and %0d",
                              s, kind, index, value, low, high));
      tsp_log::check(value >= low && value <= high,
                     $sformatf("slice %0d counter kind %0d index %0d read %0d under traffic, model between %0d and %0d",
                               s, kind, index, value, low, high));
    endtask

    // Reads both copies after traffic has drained. The snapshot ends the
    // epoch after some lookup k of each slice; k follows from the snapshot's
    // hits and misses, and every counter of both copies must then match.
    task check_cut(string what, longint t0, longint t1);
      int unsigned adjacent;
      adjacent = 0;
      for (int s = 0; s < NUM_SLICES; s++) begin
        bit [31:0] snap[2][3];
        bit [31:0] now[2][3];
        int unsigned lcs[2];
        int unsigned cut;
        int unsigned size;
        lcs[0] = HitColor;
        lcs[1] = MissColor;
        for (int c = 0; c < 2; c++)
          for (int kind = 0; kind < 3; kind++) begin
            env.mon_read(s, kind, lcs[c], 1'b1, snap[c][kind]);
            env.mon_read(s, kind, lcs[c], 1'b0, now[c][kind]);
          end
        size = env.model.lookup_log[s].size();
        cut = epoch_start[s] + snap[0][0] + snap[0][1] + snap[1][0] + snap[1][1];
        if (cut > size) begin
          tsp_log::fail($sformatf("%s, slice %0d: snapshot holds %0d lookups, the model has %0d in the epoch", what, s,
                                  cut - epoch_start[s], size - epoch_start[s]));
          continue;
        end
        for (int c = 0; c < 2; c++) begin
          int unsigned h;
          int unsigned m;
          int unsigned u;
          count(s, epoch_start[s], cut, lcs[c], h, m, u);
          tsp_log::check(snap[c][0] == h && snap[c][1] == m && snap[c][2] == u,
                         $sformatf("%s, slice %0d color %0d snapshot: hits %0d misses %0d usage %0d, model %0d %0d %0d",
                                   what, s, lcs[c], snap[c][0], snap[c][1], snap[c][2], h, m, u));
          count(s, cut, size, lcs[c], h, m, u);
          tsp_log::check(now[c][0] == h && now[c][1] == m && now[c][2] == u,
                         $sformatf("%s, slice %0d color %0d epoch: hits %0d misses %0d usage %0d, model %0d %0d %0d",
                                   what, s, lcs[c], now[c][0], now[c][1], now[c][2], h, m, u));
        end
        tsp_log::check(cut == epoch_start[s] || env.model.lookup_log[s][cut - 1].cycle <= t1,
                       $sformatf("%s, slice %0d: last lookup of the ended epoch accepted at %0d, after the snapshot was seen at %0d",
                                 what, s, env.model.lookup_log[s][cut - 1].cycle, t1));
        tsp_log::check(cut == size || env.model.lookup_log[s][cut].cycle + Lag >= t0,
                       $sformatf("%s, slice %0d: first lookup of the new epoch accepted at %0d, before the snapshot was started at %0d",
                                 what, s, env.model.lookup_log[s][cut].cycle, t0));
        if (cut > epoch_start[s] && cut < size &&
            env.model.lookup_log[s][cut].cycle - env.model.lookup_log[s][cut - 1].cycle <= 1)
          adjacent++;
        epoch_start[s] = cut;
      end
      tsp_log::info($sformatf("MEASURED %s: %0d of 16 slices accepted the lookups on both sides of the cut in one or adjacent cycles",
                              what, adjacent));
    endtask

    virtual task body();
      bit refused;
      longint t0;
      longint t1;
      env.mesh.hop_latency = 1;
      env.mem.jitter = 0;
      env.watchdog_limit = 400000;
      env.model.log_lookups = 1'b1;
      foreach (env.cores[c]) begin
        env.cores[c].capacity = 4096;
        env.cores[c].max_outstanding = 64;
        for (int s = 0; s < NUM_SLICES; s++) begin
          env.cores[c].prefill_tlb(line_at(s, HitColor, 1, 0), tsp_color_t'(s * COLORS_PER_SLICE + HitColor));
          for (int t = 0; t < 16; t++)
            env.cores[c].prefill_tlb(line_at(s, MissColor, MissTag + t, 0), tsp_color_t'(s * COLORS_PER_SLICE + MissColor));
        end
      end
      share_hit_lines();
      foreach (env.cores[c]) env.cores[c].drop_after_load = 1'b1;

      // SNAPSHOT command, with counters read under traffic before it
      plan(2400);
      env.wait_cycles(500);
      window_read(3, 0, HitColor);
      window_read(7, 1, MissColor);
      window_read(11, 2, HitColor);
      window_read(12, 3, MissColor);
      window_read(14, 4, 14);
      t0 = tsp_log::cycle;
      push_cmd(4, 8'h51, 0, 0, 0, refused);
      tsp_log::check(!refused, "SNAPSHOT push refused");
      expect_cpl(4, 8'h51, 0, 0, 1'b1);
      t1 = tsp_log::cycle;
      env.wait_cycles(400);
      stop_traffic();
      check_cut("SNAPSHOT command", t0, t1);

      // automatic snapshot: one falls within the 1,500 cycles of EPOCH_LEN 1,000
      plan(2400);
      env.wait_cycles(300);
      t0 = tsp_log::cycle;
      env.apb.wr(16'h0030, 32'd1000);
      env.wait_cycles(1500);
      env.apb.wr(16'h0030, 32'd0);
      t1 = tsp_log::cycle;
      env.wait_cycles(200);
      stop_traffic();
      check_cut("EPOCH_LEN snapshot", t0, t1);
    endtask
  endclass

  // ==========================================================================
  // reset_cmd: reset with commands queued, reset just after a SNAPSHOT, and
  // an APB access set up in the first cycle after reset
  // ==========================================================================
  class test_reset_cmd extends tsp_test;
    function new(tsp_env env);
      super.new(env);
    endfunction

    // Resets the block and sets up one APB access in the first cycle after
    // the reset input rises.
    task reset_with_access(bit write, bit [15:0] addr, bit [31:0] wdata, output bit [31:0] rdata,
                           output bit slverr, output bit done, input int unsigned delay = 0);
      int unsigned waited;
      @(negedge env.vif.clk);
      env.in_reset = 1'b1;
      env.vif.rst_n = 1'b0;
      env.drive_idle();
      env.reset_state();
      env.rebase_on_memory();
      repeat (4) @(negedge env.vif.clk);
      env.vif.rst_n = 1'b1;
      env.in_reset = 1'b0;
      env.reset_release_cycle = tsp_log::cycle;
      repeat (delay) @(negedge env.vif.clk);
      env.vif.psel = 1'b1;
      env.vif.penable = 1'b0;
      env.vif.pwrite = write;
      env.vif.paddr = addr;
      env.vif.pwdata = wdata;
      @(negedge env.vif.clk);
      env.vif.penable = 1'b1;
      done = 1'b0;
      rdata = '0;
      slverr = 1'b0;
      for (waited = 0; waited < 200 && !done; waited++) begin
        @(posedge env.vif.clk);
        if (env.vif.pready === 1'b1) begin
          rdata = env.vif.prdata;
          slverr = env.vif.pslverr;
          done = 1'b1;
        end
      end
      @(negedge env.vif.clk);
      env.apb.drive_idle();
    endtask

    task expect_counter(int unsigned s, int unsigned kind, int unsigned lc, bit snapshot, string what);
      bit [31:0] value;
      env.mon_read(s, kind, lc, snapshot, value);
      tsp_log::check(value == 0, $sformatf("%s: slice %0d kind %0d color %0d %s reads %0d after reset", what, s, kind, lc,
                                           snapshot ? "snapshot" : "epoch", value));
    endtask

    virtual task body();
      bit refused;
      bit [31:0] value;
      bit slverr;
      bit done;
      tsp_pa_line_t pa;
      pa = line_at(3, 9, 77, 0);

      // eight completions fill their queue and four commands wait behind them
      for (int i = 0; i < 8; i++) push_cmd(2, i, 32'(pa_page(pa)), 0, 0, refused);
      env.wait_cycles(40);
      push_cmd(4, 8'h30, 0, 0, 0, refused);
      for (int i = 0; i < 3; i++) push_cmd(2, 8'h31 + i, 32'(pa_page(pa)), 0, 0, refused);
      env.apb.rd(16'h0004, value);
      tsp_log::check(value[2], $sformatf("STATUS %h: CPL_VALID expected with eight completions", value));

      // reset in mid-command, with a read of ID set up in the first cycle after it
      reset_with_access(1'b0, 16'h0000, 0, value, slverr, done);
      tsp_log::check(done && !slverr && value == 32'h5453_5001,
                     $sformatf("ID read set up in the first cycle after reset: done %0b, PSLVERR %0b, data %h", done, slverr,
                               value));
      env.wait_init();
      check_reg(16'h0004, 32'h0000_0001, "STATUS after a reset with commands queued");
      check_reg(16'h0070, 0, "CPL0 after a reset with commands queued");
      push_cmd(2, 8'h77, 32'(pa_page(pa)), 0, 32'(pa_page(pa) >> 32), refused);
      tsp_log::check(!refused, "TT_LOOKUP push refused after reset");
      expect_cpl(2, 8'h77, 0, {23'd0, 1'b0, pa_color(pa)}, 1'b1);
      check_reg(16'h0070, 0, "CPL0 after the only completion was popped");

      // counts, then SNAPSHOT, then reset while the command may still run
      for (int i = 0; i < 24; i++) begin
        env.core_op(i % NUM_CORES, CORE_LOAD, line_at(4, 6, 1 + i % 6, i % 3));
        env.wait_core(i % NUM_CORES);
      end
      env.wait_quiet();
      env.apb.wr(16'h0060, 0);
      env.apb.wr(16'h0064, 0);
      env.apb.wr(16'h0068, 0);
      env.apb.write(16'h006C, {16'd0, 8'h41, 4'd0, 4'd4}, refused);
      tsp_log::check(!refused, "SNAPSHOT push refused");

      // a write of IRQ_MASK set up in the first cycle after reset
      reset_with_access(1'b1, 16'h0014, 32'h0000_0015, value, slverr, done);
      tsp_log::check(done && !slverr, $sformatf("IRQ_MASK write set up in the first cycle after reset: done %0b, PSLVERR %0b",
                                                done, slverr));
      check_reg(16'h0014, 32'h0000_0015, "IRQ_MASK written in the first cycle after reset");
      env.apb.rd(16'h0004, value);
      tsp_log::check(value[3:1] == 0, $sformatf("STATUS %h during initialization after reset", value));
      env.wait_init();
      check_reg(16'h0070, 0, "CPL0 after a reset just after SNAPSHOT");
      for (int kind = 0; kind < 3; kind++) begin
        expect_counter(4, kind, 6, 1'b0, "reset after SNAPSHOT");
        expect_counter(4, kind, 6, 1'b1, "reset after SNAPSHOT");
      end
      expect_counter(4, 3, 6, 1'b0, "reset after SNAPSHOT");
      expect_counter(4, 4, 0, 1'b0, "reset after SNAPSHOT");
      env.apb.wr(16'h0014, 32'h0);

      // the same write set up one to three cycles later, reported
      for (int delay = 1; delay <= 3; delay++) begin
        reset_with_access(1'b1, 16'h0014, 32'(delay), value, slverr, done, delay);
        env.apb.rd(16'h0014, value);
        tsp_log::info($sformatf("IRQ_MASK write set up %0d cycles after the reset input rose: done %0b, PSLVERR %0b, reads back %h",
                                delay, done, slverr, value));
        env.wait_init();
      end
      env.apb.wr(16'h0014, 32'h0);

      // STATUS read set up in the first cycle after reset, during initialization
      reset_with_access(1'b0, 16'h0004, 0, value, slverr, done);
      tsp_log::check(done && !slverr && value == 0,
                     $sformatf("STATUS read set up in the first cycle after reset: done %0b, PSLVERR %0b, data %h", done,
                               slverr, value));
      env.wait_init();

      // the block works after all this
      for (int i = 0; i < 16; i++) begin
        env.core_op(i, CORE_LOAD, line_at(i, 2, 5, i));
        env.core_op(i, CORE_STORE, line_at(i, 2, 5, i), 1);
      end
      env.wait_quiet();
      begin
        int unsigned colors[$];
        colors.push_back(2);
        check_counters(0, colors);
      end
    endtask
  endclass

  `include "tsp_mig_tests.svh"
  `include "tsp_check_tests.svh"
  `include "tsp_mig_load_tests.svh"
  `include "tsp_mig_rule_tests.svh"
  `include "tsp_stall_tests.svh"
  `include "tsp_edge_tests.svh"
  `include "tsp_race_tests.svh"
  `include "tsp_rrpv_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================
  function automatic tsp_test create_test(string name, tsp_env env);
    case (name)
      "smoke":          begin test_smoke t = new(env);          return t; end
      "rand_coherence": begin test_rand_coherence t = new(env); return t; end
      "hit_rate":       begin test_hit_rate t = new(env);       return t; end
      "hit_rate_perm":  begin
        test_hit_rate t = new(env);
        t.permuted = 1'b1;
        return t;
      end
      "hit_rate_pairs": begin
        test_hit_rate t = new(env);
        t.permuted = 1'b1;
        t.sets_file = "dv/tests/cases/hit_rate_pairs.sets";
        return t;
      end
      "part_viol":      begin test_part_viol t = new(env);      return t; end
      "dma":            begin test_dma t = new(env);            return t; end
      "ecc":            begin test_ecc t = new(env);            return t; end
      "ecc_snoop":      begin test_ecc_snoop t = new(env);      return t; end
      "reset_mid":      begin test_reset_mid t = new(env);      return t; end
      "reset_wr_open":  begin test_reset_wr_open t = new(env);  return t; end
      "isolation":      begin test_isolation t = new(env);      return t; end
      "mem_stream":     begin test_mem_stream t = new(env);     return t; end
      "busy_victim":    begin test_busy_victim t = new(env);    return t; end
      "mshr_full":      begin test_mshr_full t = new(env);      return t; end
      "mem_err":        begin test_mem_err t = new(env);        return t; end
      "rand_hot":       begin test_rand_hot t = new(env);       return t; end
      "rand_dma":       begin test_rand_dma t = new(env);       return t; end
      "regs_cmd":       begin test_regs_cmd t = new(env);       return t; end
      "epoch":          begin test_epoch t = new(env);          return t; end
      "snapshot_edge":  begin test_snapshot_edge t = new(env);  return t; end
      "reset_cmd":      begin test_reset_cmd t = new(env);      return t; end
      default: begin
        tsp_test t;
        t = create_adv_test(name, env);
        if (t == null) t = create_mig_test(name, env);
        if (t == null) t = create_check_test(name, env);
        if (t == null) t = create_load_test(name, env);
        if (t == null) t = create_rule_test(name, env);
        if (t == null) t = create_stall_test(name, env);
        if (t == null) t = create_edge_test(name, env);
        if (t == null) t = create_race_test(name, env);
        if (t == null) t = create_rrpv_test(name, env);
        return t;
      end
    endcase
  endfunction
endpackage
