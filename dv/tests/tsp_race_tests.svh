// ============================================================================
// tsp_race_tests.svh : WriteBack against the eviction of its line
// ============================================================================

  // ==========================================================================
  // Port events of one slice
  // ==========================================================================
  typedef enum int { RACE_REQ, RACE_DN, RACE_SRSP, RACE_AW } tsp_race_kind_e;

  typedef struct {
    longint         cycle;
    tsp_race_kind_e kind;
    int unsigned    op;
    int unsigned    core;
    tsp_core_vec_t  target;
    int unsigned    txn;
    int unsigned    tag;
    bit             has_data;
    tsp_line_t      line;
    tsp_pa_line_t   pa;
  } tsp_race_event_t;

  class tsp_race_watch;
    virtual tsp_tb_if vif;
    int unsigned      slice;
    bit               on;
    tsp_race_event_t  events[$];

    function new(virtual tsp_tb_if vif, int unsigned slice);
      this.vif = vif;
      this.slice = slice;
    endfunction

    task run();
      forever begin
        @(posedge vif.clk);
        if (on && vif.rst_n === 1'b1) sample();
      end
    endtask

    local function tsp_race_event_t blank(tsp_race_kind_e kind);
      tsp_race_event_t e;
      e.cycle = tsp_log::cycle;
      e.kind = kind;
      e.op = 0;
      e.core = 0;
      e.target = '0;
      e.txn = 0;
      e.tag = 0;
      e.has_data = 1'b0;
      e.line = '0;
      e.pa = '0;
      return e;
    endfunction

    local function void sample();
      int unsigned p;
      p = slice / SLICES_PER_PORT;
      if (vif.mesh_req_valid[slice] && vif.mesh_req_ready[slice]) begin
        tsp_req_msg_t    m;
        tsp_race_event_t e;
        m = vif.mesh_req[slice];
        e = blank(RACE_REQ);
        e.op = int'(m.op);
        e.core = int'(m.src);
        e.txn = int'(m.txn_id);
        e.line = m.line;
        events.push_back(e);
      end
      if (vif.mesh_dn_valid[slice] && vif.mesh_dn_ready[slice]) begin
        tsp_dn_msg_t     m;
        tsp_race_event_t e;
        m = vif.mesh_dn[slice];
        e = blank(RACE_DN);
        e.op = int'(m.op);
        e.target = m.target;
        e.txn = int'(m.txn_id);
        e.tag = int'(m.snp_tag);
        e.line = m.line;
        events.push_back(e);
      end
      if (vif.mesh_srsp_valid[slice] && vif.mesh_srsp_ready[slice]) begin
        tsp_srsp_msg_t   m;
        tsp_race_event_t e;
        m = vif.mesh_srsp[slice];
        e = blank(RACE_SRSP);
        e.core = int'(m.src);
        e.tag = int'(m.snp_tag);
        e.has_data = m.has_data;
        events.push_back(e);
      end
      if (vif.m_awvalid[p] && vif.m_awready[p]) begin
        tsp_race_event_t e;
        e = blank(RACE_AW);
        e.pa = tsp_pa_line_t'(vif.m_awaddr[p] >> LINE_OFFSET_W);
        events.push_back(e);
      end
    endfunction
  endclass

  // ==========================================================================
  // wb_victim_race: an owner's WriteBack of a line and another core's miss
  // that evicts the same line, accepted a few cycles apart, with DN held and
  // the egress filled in some cases
  // ==========================================================================
  // Each case starts from a fresh set of the slice: the owner's line is filled
  // first into way 0, 15 more lines fill the other ways, and every way then
  // holds RRPV 2, so the next miss of the set ages them all and takes way 0.
  class test_wb_victim_race extends tsp_test;
    localparam int unsigned Slice      = 6;
    localparam int unsigned Owner      = 1;
    localparam int unsigned Evictor    = 4;
    localparam int unsigned Filler     = 11;
    localparam int unsigned Reader     = 13;
    localparam int unsigned SetColors  = 15;
    localparam int unsigned MissPage   = 17;
    localparam int unsigned HitColor   = 15;
    localparam int unsigned HitPage    = 200;
    localparam int unsigned HitLines   = 24;
    localparam int unsigned Lead       = 24;
    localparam int unsigned StoreWord  = 3;
    localparam int unsigned Timelines  = 12;

    typedef struct {
      string       variant;
      int          offset;
      int unsigned background;
      int          hold_from;
      int          hold_to;
    } race_case_t;

    tsp_race_watch watch;
    race_case_t    cases[$];
    int unsigned   hit_cores[$];
    string         failures[$];
    bit            trace;

    // per variant
    int unsigned   ran[string];
    int unsigned   miss_first[string];
    int unsigned   wb_first[string];
    int unsigned   from_buffer[string];
    int unsigned   ack_first[string];
    int unsigned   failed_cases[string];
    // failing offsets, measured from the WriteBack's acceptance, per group of cases
    string         groups[$];
    int unsigned   group_ran[string];
    string         group_failed[string];

    function new(tsp_env env);
      super.new(env);
    endfunction

    // ------------------------------------------------------------------------
    // Lines of one case
    // ------------------------------------------------------------------------
    function tsp_pa_line_t case_line(int unsigned index, int unsigned page);
      return line_at(Slice, index % SetColors, page, index / SetColors);
    endfunction

    function tsp_pa_line_t hit_line(int unsigned i);
      return line_at(Slice, HitColor, HitPage, i);
    endfunction

    function void warm_tlbs();
      foreach (env.cores[c]) begin
        for (int lc = 0; lc < SetColors; lc++)
          for (int t = 1; t <= MissPage; t++) begin
            tsp_pa_line_t pa;
            pa = line_at(Slice, lc, t, 0);
            env.cores[c].prefill_tlb(pa, pa_color(pa));
          end
        env.cores[c].prefill_tlb(hit_line(0), pa_color(hit_line(0)));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Sweep
    // ------------------------------------------------------------------------
    function void add(string variant, int offset, int unsigned background, int hold_from, int hold_to);
      race_case_t c;
      c.variant = variant;
      c.offset = offset;
      c.background = background;
      c.hold_from = hold_from;
      c.hold_to = hold_to;
      cases.push_back(c);
      if (!ran.exists(variant)) begin
        ran[variant] = 0;
        miss_first[variant] = 0;
        wb_first[variant] = 0;
        from_buffer[variant] = 0;
        ack_first[variant] = 0;
        failed_cases[variant] = 0;
      end
      if (!group_ran.exists(group_of(c))) begin
        groups.push_back(group_of(c));
        group_ran[group_of(c)] = 0;
        group_failed[group_of(c)] = "";
      end
    endfunction

    function string signed_text(int value);
      return value < 0 ? $sformatf("%0d", value) : $sformatf("+%0d", value);
    endfunction

    function string group_of(race_case_t c);
      if (c.background != 0) return $sformatf("%s, %0d hits ahead, DN held to %s", c.variant, c.background, signed_text(c.hold_to));
      if (c.hold_from < c.hold_to) return $sformatf("%s, DN held over [%0d,%0d)", c.variant, c.hold_from, c.hold_to);
      return c.variant;
    endfunction

    // The whole sweep (+RACE_FULL) takes about 500,000 cycles, over half an
    // hour in the bench's Verilator build, so by default the stall and
    // egress groups keep a subset of about 135,000 cycles.
    function void build_cases();
      int early[] = '{-32, -24, -16, -12, -8, -6, -5};
      int hold_full[5][2] = '{'{-4, 12}, '{0, 8}, '{2, 16}, '{4, 30}, '{8, 40}};
      int unsigned fill_full[9] = '{4, 6, 8, 10, 12, 14, 15, 16, 20};
      int release_full[3] = '{0, 8, 16};
      int hold[][2];
      int unsigned fill[];
      int release_at[];

      if ($test$plusargs("RACE_FULL")) begin
        hold = new[5];
        foreach (hold_full[h]) hold[h] = hold_full[h];
        fill = fill_full;
        release_at = release_full;
      end else begin
        hold = new[2];
        hold[0] = hold_full[0];
        hold[1] = hold_full[3];
        fill = '{6, 10, 15};
        release_at = '{0, 8};
      end

      // no stall, and the SnpInv crossing a WriteBack held on the mesh
      foreach (early[i]) add("plain", early[i], 0, 0, 0);
      for (int d = -4; d <= 16; d++) add("plain", d, 0, 0, 0);

      // DN held around the Ack
      foreach (hold[h])
        for (int d = -4; d <= 16; d++) add("dn_hold", d, 0, hold[h][0], hold[h][1]);

      // hits queued in the held egress ahead of the pair
      foreach (fill[f])
        foreach (release_at[r]) begin
          for (int i = 2; i < early.size(); i++) add("egress_full", early[i], fill[f], -int'(Lead), release_at[r]);
          for (int d = -4; d <= 16; d++) add("egress_full", d, fill[f], -int'(Lead), release_at[r]);
        end
    endfunction

    // ------------------------------------------------------------------------
    // One case
    // ------------------------------------------------------------------------
    function bit parked(int unsigned background);
      int unsigned queued;
      foreach (hit_cores[i]) queued += env.mesh.req_q[Slice][hit_cores[i]].size();
      for (int c = 0; c < NUM_CORES; c++)
        for (int i = 0; i < env.mesh.req_q[Slice][c].size(); i++)
          if (env.mesh.req_q[Slice][c][i].at > tsp_log::cycle) return 1'b0;
      return queued == background && env.mesh.req_q[Slice][Owner].size() == 1 &&
             env.mesh.req_q[Slice][Evictor].size() == 1;
    endfunction

    function void hold_requests(bit on);
      env.mesh.req_hold[Slice][Owner] = on;
      env.mesh.req_hold[Slice][Evictor] = on;
      foreach (hit_cores[i]) env.mesh.req_hold[Slice][hit_cores[i]] = on;
    endfunction

    function string event_text(tsp_race_event_t e, longint base, tsp_line_t owned, tsp_line_t missing);
      string       what;
      string       name;
      tsp_req_op_e req_op;
      tsp_dn_op_e  dn_op;
      req_op = tsp_req_op_e'(e.op);
      dn_op = tsp_dn_op_e'(e.op);
      name = e.line == owned ? "L" : e.line == missing ? "M" : $sformatf("%h", e.line);
      case (e.kind)
        RACE_REQ:  what = $sformatf("REQ %s core %0d txn %0d line %s", req_op.name(), e.core, e.txn, name);
        RACE_DN:   what = dn_is_snoop(dn_op) ?
                          $sformatf("DN %s line %s targets %h tag %h", dn_op.name(), name, e.target, e.tag) :
                          $sformatf("DN %s to cores %h txn %0d", dn_op.name(), e.target, e.txn);
        RACE_SRSP: what = $sformatf("SRSP core %0d tag %h %s", e.core, e.tag, e.has_data ? "with data" : "without data");
        default:   what = $sformatf("AW PA line %h", e.pa);
      endcase
      return $sformatf("%s %s", signed_text(int'(e.cycle - base)), what);
    endfunction

    task run_case(int unsigned index, race_case_t c);
      tsp_pa_line_t pa;
      tsp_pa_line_t miss_pa;
      tsp_line_t    owned;
      tsp_line_t    missing;
      tsp_ref_set   set;
      int unsigned  failed_before;
      int           first;
      int           last;
      longint       wait_start;
      int           wb;
      int           miss;
      int           ack;
      int           inv;
      int           answer;
      int           aw;
      bit           in_order;
      int           measured;
      string        what;

      pa = case_line(index, 1);
      miss_pa = case_line(index, MissPage);
      owned = env.model.name_of(pa);
      missing = env.model.name_of(miss_pa);
      what = $sformatf("%s case %0d (miss %s, %0d hits ahead, DN held [%0d,%0d))", c.variant, index, signed_text(c.offset),
                       c.background, c.hold_from, c.hold_to);
      failed_before = tsp_log::failed;

      // owner's line in way 0, fillers in ways 1 to 15
      env.core_op(Owner, CORE_STORE, pa, StoreWord);
      env.wait_core(Owner);
      for (int t = 2; t <= 16; t++) env.core_op(Filler, CORE_LOAD, case_line(index, t));
      env.wait_quiet();
      set = env.model.get_set(Slice, line_set(owned));
      begin
        bit ready;
        ready = set.exact && set.find(owned) == 0;
        foreach (set.ways[w]) if (!set.ways[w].valid || set.ways[w].rrpv != RRPV_INSERT) ready = 1'b0;
        tsp_log::check(ready, $sformatf("%s: the set is not full at RRPV 2 with L in way 0", what));
      end

      // every request of the race parked on the mesh
      hold_requests(1'b1);
      for (int i = 0; i < c.background; i++) env.core_op(hit_cores[i % hit_cores.size()], CORE_LOAD, hit_line(i));
      env.core_op(Owner, CORE_EVICT, pa);
      env.core_op(Evictor, CORE_LOAD, miss_pa);
      wait_start = tsp_log::cycle;
      while (!parked(c.background) && tsp_log::cycle - wait_start < 200) env.wait_cycles(1);
      tsp_log::check(parked(c.background), $sformatf("%s: requests not parked on the mesh", what));

      // release by the cycle, counted from the WriteBack's release
      watch.events.delete();
      watch.on = 1'b1;
      first = c.offset < 0 ? c.offset : 0;
      if (c.background != 0 && -int'(Lead) < first) first = -int'(Lead);
      if (c.hold_from < c.hold_to && c.hold_from < first) first = c.hold_from;
      last = c.offset > c.hold_to ? c.offset : c.hold_to;
      for (int t = first; t <= last; t++) begin
        if (t == -int'(Lead))
          foreach (hit_cores[i]) env.mesh.req_hold[Slice][hit_cores[i]] = 1'b0;
        if (t == 0) env.mesh.req_hold[Slice][Owner] = 1'b0;
        if (t == c.offset) env.mesh.req_hold[Slice][Evictor] = 1'b0;
        env.mesh.dn_port_hold[Slice] = t >= c.hold_from && t < c.hold_to;
        env.wait_cycles(1);
      end
      env.mesh.dn_port_hold[Slice] = 1'b0;
      hold_requests(1'b0);
      env.wait_quiet();
      watch.on = 1'b0;

      // the pair and its messages at the slice's ports
      wb = -1;
      miss = -1;
      ack = -1;
      inv = -1;
      answer = -1;
      aw = -1;
      foreach (watch.events[i]) begin
        tsp_race_event_t e;
        e = watch.events[i];
        if (e.kind == RACE_REQ && e.core == Owner && e.op == REQ_WRITEBACK && e.line == owned && wb < 0) wb = i;
        if (e.kind == RACE_REQ && e.core == Evictor && e.op == REQ_RD_SHARED && e.line == missing && miss < 0) miss = i;
        if (e.kind == RACE_DN && e.op == DN_ACK && e.target == tsp_core_vec_t'(1 << Owner) && wb >= 0 &&
            e.txn == watch.events[wb].txn && ack < 0)
          ack = i;
        if (e.kind == RACE_DN && e.op == DN_SNP_INV && e.line == owned && e.target[Owner] && inv < 0) inv = i;
        if (e.kind == RACE_SRSP && e.core == Owner && inv >= 0 && e.tag == watch.events[inv].tag && answer < 0) answer = i;
        if (e.kind == RACE_AW && e.pa == pa && aw < 0) aw = i;
      end
      tsp_log::check(wb >= 0 && miss >= 0 && ack >= 0, $sformatf("%s: WriteBack, miss or Ack not seen", what));
      ran[c.variant]++;
      group_ran[group_of(c)]++;
      in_order = 1'b0;
      measured = c.offset;
      if (wb >= 0 && miss >= 0 && ack >= 0) begin
        measured = int'(watch.events[miss].cycle - watch.events[wb].cycle);
        in_order = measured < 0;
        if (in_order) begin
          miss_first[c.variant]++;
          // the back-invalidation crosses the WriteBack and must reach the owner first
          tsp_log::check(inv >= 0 && inv < ack,
                         $sformatf("%s: Ack of the WriteBack of %h at DN before the victim's SnpInv of it", what, owned));
          if (inv >= 0 && inv > ack) ack_first[c.variant]++;
          if (answer >= 0 && watch.events[answer].has_data) from_buffer[c.variant]++;
        end else wb_first[c.variant]++;
      end

      // the line left the cache, so memory holds its newest data
      tsp_log::check(set.find(owned) < 0, $sformatf("%s: the model still holds %h after the miss", what, owned));
      tsp_log::check(aw >= 0, $sformatf("%s: no memory write of PA line %h after its eviction", what, pa));
      begin
        tsp_version_t   v;
        tsp_poison_t    poison;
        tsp_line_data_t data;
        v = env.chk.current(pa);
        data = env.mem.peek(pa, poison);
        tsp_log::check(line_equal(data, poison, v.data, v.poison),
                       $sformatf("%s: memory image of %h: %s", what, pa, env.chk.describe(data, poison, v)));
      end

      // another core reads the line back
      env.core_op(Reader, CORE_LOAD, pa);
      env.core_op(Reader, CORE_EVICT, pa);
      env.wait_core(Reader);
      for (int i = 0; i < c.background; i++) env.core_op(hit_cores[i % hit_cores.size()], CORE_EVICT, hit_line(i));
      env.wait_quiet();

      if (tsp_log::failed != failed_before) begin
        failed_cases[c.variant]++;
        group_failed[group_of(c)] = {group_failed[group_of(c)], $sformatf(" %0d", measured)};
        failures.push_back(what);
      end
      if (tsp_log::failed != failed_before && failures.size() <= Timelines || trace && in_order) begin
        longint base;
        base = wb >= 0 ? watch.events[wb].cycle : 0;
        tsp_log::info($sformatf("%s %s, L = %h, M = %h, cycles from the WriteBack's acceptance at %0d:", what,
                                tsp_log::failed != failed_before ? "failed" : "passed", owned, missing, base));
        foreach (watch.events[i]) begin
          tsp_race_event_t e;
          e = watch.events[i];
          if (e.kind == RACE_REQ && !(e.core inside {Owner, Evictor})) continue;
          if (e.kind == RACE_DN && !dn_is_snoop(tsp_dn_op_e'(e.op)) &&
              (e.target & ~tsp_core_vec_t'((1 << Owner) | (1 << Evictor))) != '0)
            continue;
          if (e.kind == RACE_DN && dn_is_snoop(tsp_dn_op_e'(e.op)) && e.line != owned && e.line != missing) continue;
          if (e.kind == RACE_AW && e.pa != pa && e.pa != miss_pa) continue;
          tsp_log::info({"    ", event_text(e, base, owned, missing)});
        end
      end
    endtask

    // ------------------------------------------------------------------------
    // Body
    // ------------------------------------------------------------------------
    virtual task body();
      int unsigned total;
      trace = $test$plusargs("RACE_TRACE");
      build_cases();
      tsp_log::check(cases.size() <= SetColors * LINES_PER_PAGE, $sformatf("%0d cases, more than the sets", cases.size()));
      env.watchdog_limit = 4000000;
      env.mem.jitter = 0;
      for (int c = 0; c < NUM_CORES; c++)
        if (!(c inside {Owner, Evictor, Filler, Reader, Slice})) hit_cores.push_back(c);
      foreach (env.cores[c]) env.cores[c].capacity = 1 << 20;
      warm_tlbs();
      watch = new(env.vif, Slice);
      fork
        watch.run();
      join_none

      // hit lines for the egress, resident with no owner
      for (int i = 0; i < HitLines; i++) begin
        env.core_op(Reader, CORE_LOAD, hit_line(i));
        env.core_op(Reader, CORE_EVICT, hit_line(i));
      end
      env.wait_quiet();

      foreach (cases[i]) run_case(i, cases[i]);

      foreach (ran[v]) begin
        tsp_log::info($sformatf("MEASURED wb_victim_race %s: %0d cases, miss accepted first in %0d (SnpInv answered from the writeback buffer in %0d, Ack ahead of the SnpInv in %0d), WriteBack first in %0d, %0d cases failed",
                                v, ran[v], miss_first[v], from_buffer[v], ack_first[v], wb_first[v], failed_cases[v]));
        total += failed_cases[v];
      end
      foreach (groups[i])
        if (group_failed[groups[i]] != "")
          tsp_log::info($sformatf("MEASURED wb_victim_race %s: %0d cases, failed with the miss accepted at%s",
                                  groups[i], group_ran[groups[i]], group_failed[groups[i]]));
      tsp_log::info($sformatf("MEASURED wb_victim_race: %0d cases on slice %0d, %0d failed", cases.size(), Slice, total));
    endtask
  endclass

  function automatic tsp_test create_race_test(string name, tsp_env env);
    case (name)
      "wb_victim_race": begin test_wb_victim_race t = new(env); return t; end
      default:          return null;
    endcase
  endfunction
