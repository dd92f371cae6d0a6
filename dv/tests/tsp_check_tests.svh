// ============================================================================
// tsp_check_tests.svh : directed tests of held requests and tag errors
// ============================================================================

  // ==========================================================================
  // mig_held_early: requests accepted before the MIGRATE push and held by it
  // ==========================================================================
  // Each of five sets of S is blocked as in mig_replay_filter: X's fill is held
  // in memory, Y's victim is X's busy way, and a request for a line of the page
  // waits behind Y. The move is pushed after all five are accepted, so HOLD
  // catches them on their replay and D serves them after the RenameAcks. No
  // other request for these lines is open meanwhile, so the model's outcome at
  // acceptance is the one that D's lookup must give.
  class test_mig_held_early extends tsp_mig_test;
    localparam int unsigned SLICE       = 11;
    localparam int unsigned LOCAL_COLOR = 5;
    localparam int unsigned FIRST_LINE  = 12;
    localparam int unsigned CASES       = 5;

    u64_t         page;
    tsp_pa_line_t target[CASES];
    int unsigned  requester[CASES];
    tsp_exp_kind_e want_kind[CASES];

    function new(tsp_env env);
      super.new(env);
    endfunction

    function tsp_pa_line_t set_line(int unsigned tag, int unsigned index);
      return make_pa(tag, SLICE * COLORS_PER_SLICE + LOCAL_COLOR, FIRST_LINE + index);
    endfunction

    // the open request of a core for a PA line, -1 if none
    function int open_txn(int unsigned core, tsp_pa_line_t pa);
      for (int t = 0; t < 256; t++)
        if (env.sb.exp[core][t].valid && env.sb.exp[core][t].op != REQ_TT_LOOKUP && env.sb.exp[core][t].pa == pa)
          return t;
      return -1;
    endfunction

    task wait_accepted(int unsigned core, tsp_pa_line_t pa, output int txn);
      longint start;
      start = tsp_log::cycle;
      txn = open_txn(core, pa);
      while (txn < 0 && tsp_log::cycle - start < 2000) begin
        env.wait_cycles(1);
        txn = open_txn(core, pa);
      end
      tsp_log::check(txn >= 0, $sformatf("core %0d's request for %h not accepted within 2000 cycles", core, pa));
    endtask

    // Set of case i full at RRPV 2 with the page's line in way 15, then every
    // way but 0 hit, so that X takes way 0 and Y waits for it.
    task fill_set(int unsigned i);
      tsp_pa_line_t line;
      line = target[i];
      for (int f = 0; f < 15; f++) begin
        env.core_op(f, CORE_LOAD, set_line(90 + f, i));
        env.core_op(f, CORE_EVICT, set_line(90 + f, i));
        env.wait_quiet();
      end
      case (i)
        // shared by cores 6 and 7, no owner
        0, 1, 2: begin
          env.core_op(6, CORE_LOAD, line);
          env.wait_quiet();
          env.core_op(7, CORE_LOAD, line);
        end
        // dirty in core 8
        3: begin
          env.core_op(9, CORE_LOAD, line);
          env.wait_quiet();
          env.core_op(8, CORE_STORE, line, 2);
        end
        // clean E in core 10
        default: begin
          env.core_op(9, CORE_LOAD, line);
          env.core_op(9, CORE_EVICT, line);
          env.wait_quiet();
          env.core_op(10, CORE_LOAD, line);
        end
      endcase
      env.wait_quiet();
      for (int f = 1; f < 15; f++) env.core_op(f, CORE_LOAD, set_line(90 + f, i));
      env.wait_quiet();
    endtask

    virtual task mig_body();
      int          tag;
      int          txn;
      longint      held_before;
      longint      as_unique_before;
      tsp_exp_kind_e setup_kind[CASES];
      tsp_core_op_e  op[CASES];
      string       name[CASES];

      page = page_at(SLICE * COLORS_PER_SLICE + LOCAL_COLOR, 80);
      foreach (target[i]) target[i] = pl(page, FIRST_LINE + i);
      requester = '{4, 4, 6, 8, 10};
      op = '{CORE_LOAD, CORE_STORE, CORE_STORE, CORE_EVICT, CORE_EVICT};
      setup_kind = '{EXP_DATA_S, EXP_DATA_E, EXP_ACK, EXP_ACK, EXP_ACK};
      name = '{"RdShared", "RdUnique", "Upgrade", "WriteBack", "Evict"};
      for (int i = 0; i < CASES; i++) fill_set(i);

      // X held in memory, Y behind X's way, the page's request behind Y
      for (int i = 0; i < CASES; i++) env.mem.rd_hold[pa_key(set_line(81, i))] = 1'b1;
      for (int i = 0; i < CASES; i++) env.core_op(1, CORE_LOAD, set_line(81, i));
      for (int i = 0; i < CASES; i++) wait_accepted(1, set_line(81, i), txn);
      for (int i = 0; i < CASES; i++) env.core_op(2, CORE_LOAD, set_line(82, i));
      for (int i = 0; i < CASES; i++) wait_accepted(2, set_line(82, i), txn);
      held_before = env.sb.released_inexact;
      as_unique_before = env.sb.upgrade_as_unique;
      for (int i = 0; i < CASES; i++) begin
        env.core_op(requester[i], op[i], target[i], 3);
        wait_accepted(requester[i], target[i], txn);
        if (txn < 0) return;
        tsp_log::check(env.sb.exp[requester[i]][txn].exact,
                       $sformatf("%s of %h: the model has no exact outcome at acceptance", name[i], target[i]));
        want_kind[i] = env.sb.exp[requester[i]][txn].kind;
        tsp_log::check(want_kind[i] == setup_kind[i],
                       $sformatf("%s of %h: the model expects %s, the setup meant %s", name[i], target[i],
                                 want_kind[i].name(), setup_kind[i].name()));
      end
      env.wait_cycles(20);
      tsp_log::check(env.sb.open_requests() == 3 * CASES,
                     $sformatf("%0d requests open before the push, expected %0d", env.sb.open_requests(), 3 * CASES));

      migrate_push(page, 2 * COLORS_PER_SLICE + 9, tag);
      settle();
      if (stopped) return;
      env.wait_cycles(2000);
      tsp_log::check(!renamed(page), "COMMIT began while requests of the page waited in S's replay queue");
      env.mem.rd_hold.delete();
      wait_tag(tag);
      env.wait_quiet();
      if (stopped) return;

      tsp_log::check(env.sb.released_inexact - held_before == CASES,
                     $sformatf("%0d of %0d requests accepted before the push were answered by D after the RenameAcks",
                               env.sb.released_inexact - held_before, CASES));
      check_outcomes(as_unique_before);

      // the WriteBack's data is read back from D by another core
      env.core_op(11, CORE_LOAD, target[3]);
      env.wait_quiet();
    endtask

    // Grants as the cores recorded them, against the model's outcomes
    task check_outcomes(longint as_unique_before);
      tsp_l1_line l;
      foreach (requester[i])
        tsp_log::check(env.cores[requester[i]].errors.size() == 0,
                       $sformatf("core %0d got Error for a held request", requester[i]));

      l = env.cores[4].lines.exists(pa_key(target[0])) ? env.cores[4].lines[pa_key(target[0])] : null;
      tsp_log::check(l != null && l.state == (want_kind[0] == EXP_DATA_S ? GRANT_S : GRANT_E),
                     $sformatf("held RdShared of %h: core 4 holds it %s, model %s", target[0],
                               l == null ? "not at all" : l.state.name(), want_kind[0].name()));

      l = env.cores[4].lines.exists(pa_key(target[1])) ? env.cores[4].lines[pa_key(target[1])] : null;
      tsp_log::check(want_kind[1] == EXP_DATA_E && l != null && l.state == GRANT_M &&
                     !env.cores[6].lines.exists(pa_key(target[1])) && !env.cores[7].lines.exists(pa_key(target[1])),
                     $sformatf("held RdUnique of %h: core 4 holds it %s, cores 6 and 7 hold it %b%b", target[1],
                               l == null ? "not at all" : l.state.name(), env.cores[6].lines.exists(pa_key(target[1])),
                               env.cores[7].lines.exists(pa_key(target[1]))));

      l = env.cores[6].lines.exists(pa_key(target[2])) ? env.cores[6].lines[pa_key(target[2])] : null;
      tsp_log::check(want_kind[2] == EXP_ACK && env.sb.upgrade_as_unique == as_unique_before &&
                     l != null && l.state == GRANT_M && !env.cores[7].lines.exists(pa_key(target[2])),
                     $sformatf("held Upgrade of %h: %0d Upgrades answered with Data, core 6 holds it %s, core 7 %b",
                               target[2], env.sb.upgrade_as_unique - as_unique_before,
                               l == null ? "not at all" : l.state.name(), env.cores[7].lines.exists(pa_key(target[2]))));

      tsp_log::check(want_kind[3] == EXP_ACK && !env.cores[8].wbuf.exists(pa_key(target[3])) &&
                     !env.cores[8].lines.exists(pa_key(target[3])),
                     $sformatf("held WriteBack of %h not acknowledged, or core 8 still holds the line", target[3]));

      tsp_log::check(want_kind[4] == EXP_ACK && !env.cores[10].lines.exists(pa_key(target[4])),
                     $sformatf("held Evict of %h: core 10 still holds the line", target[4]));
    endtask
  endclass

  // ==========================================================================
  // Base: uncorrectable tag errors placed by the backdoor
  // ==========================================================================
  // The model is told what the interface's rules for the error give: the
  // record, the way's new state, and any outcome that changes.
  class tsp_tag_ue_test extends tsp_test;
    int unsigned slice;
    int unsigned local_color;
    int unsigned injected;

    function new(tsp_env env);
      super.new(env);
    endfunction

    function tsp_pa_line_t line_of(int unsigned tag, int unsigned line);
      return line_at(slice, local_color, tag, line);
    endfunction

    function tsp_ref_way model_way(tsp_pa_line_t pa);
      tsp_line_t  name;
      tsp_ref_set set;
      int         w;
      name = env.model.name_of(pa);
      set = env.model.get_set(slice, line_set(name));
      w = set.find(name);
      return (w >= 0) ? set.ways[w] : null;
    endfunction

    function int model_way_index(tsp_pa_line_t pa);
      tsp_line_t name;
      name = env.model.name_of(pa);
      return env.model.get_set(slice, line_set(name)).find(name);
    endfunction

    function int open_txn(int unsigned core, tsp_pa_line_t pa);
      for (int t = 0; t < 256; t++)
        if (env.sb.exp[core][t].valid && env.sb.exp[core][t].op != REQ_TT_LOOKUP && env.sb.exp[core][t].pa == pa)
          return t;
      return -1;
    endfunction

    task wait_accepted(int unsigned core, tsp_pa_line_t pa, output int txn);
      longint start;
      start = tsp_log::cycle;
      txn = open_txn(core, pa);
      while (txn < 0 && tsp_log::cycle - start < 2000) begin
        env.wait_cycles(1);
        txn = open_txn(core, pa);
      end
      tsp_log::check(txn >= 0, $sformatf("core %0d's request for %h not accepted within 2000 cycles", core, pa));
    endtask

    task wait_snoop(string what);
      longint start;
      start = tsp_log::cycle;
      while (env.sb.open_snoops[slice].num() == 0 && tsp_log::cycle - start < 2000) env.wait_cycles(1);
      tsp_log::check(env.sb.open_snoops[slice].num() != 0, $sformatf("%s: no snoop sent within 2000 cycles", what));
      // the MSHR's tag write reaches the array before the row is changed
      env.wait_cycles(50);
    endtask

    // Two flipped tag bits, away from the valid bit and the partition field.
    task inject(tsp_pa_line_t pa, string what, output int way);
      tsp_line_t name;
      name = env.model.name_of(pa);
      env.bd.find_way(name, way);
      tsp_log::check(way >= 0 && way == model_way_index(pa),
                     $sformatf("%s: line %h in way %0d of the array, way %0d of the model", what, pa, way,
                               model_way_index(pa)));
      if (way < 0) return;
      env.bd.flip_tag(name, way, 40, 45);
      injected++;
    endtask

    function void expect_record(int unsigned core, int unsigned part, tsp_pa_line_t pa);
      env.model.add_fault(FAULT_TAG_UE, slice, core, part, env.model.name_of(pa), 1'b1);
    endfunction

    // the way's entry in the array against the model
    task check_entry(tsp_pa_line_t pa, int way, string what);
      tsp_tag_entry_t e;
      tsp_ref_way     m;
      tsp_line_t      name;
      int             copies;
      name = env.model.name_of(pa);
      m = model_way(pa);
      env.bd.count_ways(name, copies);
      tsp_log::check(copies == 1, $sformatf("%s: line %h in %0d ways", what, pa, copies));
      if (m == null || way < 0) begin
        tsp_log::fail($sformatf("%s: line %h has no way in the model", what, pa));
        return;
      end
      env.bd.tag_entry(slice, line_set(name), way, e);
      tsp_log::check(e.valid && !e.busy && e.tag == line_tag(name) && e.dirty == m.dirty && e.sharers == m.sharers &&
                     e.owner_valid == m.owner_valid && (!m.owner_valid || e.owner == m.owner) &&
                     e.rrpv == m.rrpv && e.part == m.part,
                     $sformatf("%s: way %0d reads valid %b busy %b dirty %b sharers %h owner %b/%0d rrpv %0d part %0d, model dirty %b sharers %h owner %b/%0d rrpv %0d part %0d",
                               what, way, e.valid, e.busy, e.dirty, e.sharers, e.owner_valid, e.owner, e.rrpv, e.part,
                               m.dirty, m.sharers, m.owner_valid, m.owner, m.rrpv, m.part));
    endtask

    // record, interrupt, count and occupancy after each error
    task check_error(string what);
      bit [31:0]   value;
      int unsigned colors[$];
      env.wait_quiet();
      env.apb.rd(16'h0010, value);
      tsp_log::check(value[1], $sformatf("%s: IRQ_STATUS.FATAL not set", what));
      env.apb.wr(16'h0010, 32'h2);
      check_reg(16'h001C, injected, $sformatf("%s: UE_COUNT", what));
      env.check_fault_log();
      colors.push_back(local_color);
      check_counters(slice, colors);
    endtask
  endclass

  // ==========================================================================
  // tag_ue_fill: uncorrectable tag errors on a way with a fill in flight
  // ==========================================================================
  class test_tag_ue_fill extends tsp_tag_ue_test;
    function new(tsp_env env);
      super.new(env);
      slice = 5;
      local_color = 1;
    endfunction

    virtual task body();
      tsp_pa_line_t line;
      tsp_pa_line_t other;
      tsp_ref_way   m;
      int           way;
      int           txn;
      if (!backdoor_complete()) return;

      // The fill's own completion finds its way in error: Data E as without
      // the error, and the line written again at its insertion RRPV, which
      // the model gave it at the miss.
      line = line_of(30, 3);
      env.mem.rd_hold[pa_key(line)] = 1'b1;
      env.core_op(2, CORE_LOAD, line);
      wait_accepted(2, line, txn);
      env.wait_cycles(60);
      inject(line, "fill completion", way);
      expect_record(2, env.cores[2].part, line);
      env.mem.rd_hold.delete();
      check_error("fill completion");
      check_entry(line, way, "fill completion");

      // A second core's read meets the reserved way, waits for the fill and
      // then hits it, so the line never gets a second way. It is classified
      // after the fill, as a hit, which is the model's outcome at acceptance.
      line = line_of(31, 4);
      env.mem.rd_hold[pa_key(line)] = 1'b1;
      env.core_op(3, CORE_LOAD, line);
      wait_accepted(3, line, txn);
      env.wait_cycles(60);
      inject(line, "second reader", way);
      env.core_op(4, CORE_LOAD, line);
      wait_accepted(4, line, txn);
      expect_record(4, env.cores[4].part, line);
      env.wait_cycles(200);
      tsp_log::check(open_txn(3, line) >= 0 && open_txn(4, line) >= 0,
                     "second reader: a read was answered while the fill was held in memory");
      env.mem.rd_hold.delete();
      check_error("second reader");
      check_entry(line, way, "second reader");

      // A way that no MSHR owns is lost beside a hit in its row, and lowers
      // the occupancy of its color and partition.
      line = line_of(32, 5);
      other = line_of(33, 5);
      env.core_op(5, CORE_LOAD, line);
      env.core_op(5, CORE_EVICT, line);
      env.core_op(6, CORE_LOAD, other);
      env.wait_quiet();
      inject(line, "lost way", way);
      m = model_way(line);
      if (m != null) begin
        env.model.occ_color[slice][local_color]--;
        env.model.occ_part[slice][m.part]--;
        m.valid = 1'b0;
        m.rrpv = RRPV_EVICT;
      end
      env.core_op(7, CORE_LOAD, other);
      wait_accepted(7, other, txn);
      expect_record(7, env.cores[7].part, other);
      check_error("lost way");
      begin
        int found;
        env.bd.find_way(env.model.name_of(line), found);
        tsp_log::check(found < 0, $sformatf("lost way: line %h still found in way %0d", line, found));
      end
      check_entry(other, model_way_index(other), "lost way, the line that hit");

      // the lost line is read from memory into its old way
      env.core_op(5, CORE_LOAD, line);
      env.wait_quiet();
      check_entry(line, model_way_index(line), "lost line read again");
      begin
        int unsigned colors[$];
        colors.push_back(local_color);
        check_counters(slice, colors);
      end
    endtask
  endclass

  // ==========================================================================
  // tag_ue_snoop: uncorrectable tag errors on a way with a snoop in flight
  // ==========================================================================
  class test_tag_ue_snoop extends tsp_tag_ue_test;
    function new(tsp_env env);
      super.new(env);
      slice = 9;
      local_color = 4;
    endfunction

    virtual task body();
      tsp_pa_line_t line;
      tsp_ref_way   m;
      longint       as_unique_before;
      int           way;
      int           txn;
      if (!backdoor_complete()) return;

      // SnpShr in flight: the completion keeps the line dirty with the
      // snoop's target as sharer, and the RdShared gets Data S.
      line = line_of(40, 7);
      env.core_op(2, CORE_LOAD, line);
      env.wait_quiet();
      env.mesh.srsp_hold[slice][2] = 1'b1;
      env.core_op(3, CORE_LOAD, line);
      wait_snoop("SnpShr");
      inject(line, "SnpShr", way);
      m = model_way(line);
      if (m != null) m.dirty = 1'b1;
      expect_record(3, m == null ? 0 : m.part, line);
      env.mesh.srsp_hold[slice][2] = 1'b0;
      check_error("SnpShr");
      check_entry(line, way, "SnpShr");

      // SnpInv in flight for an Upgrade: the upgrading core is no longer a
      // sharer after the completion, so it gets Data E.
      line = line_of(41, 8);
      env.core_op(4, CORE_LOAD, line);
      env.wait_quiet();
      env.core_op(5, CORE_LOAD, line);
      env.wait_quiet();
      env.mesh.srsp_hold[slice][5] = 1'b1;
      as_unique_before = env.sb.upgrade_as_unique;
      env.core_op(4, CORE_STORE, line, 6);
      wait_accepted(4, line, txn);
      wait_snoop("SnpInv");
      inject(line, "SnpInv", way);
      if (txn >= 0) env.sb.exp[4][txn].kind = EXP_DATA_E;
      m = model_way(line);
      if (m != null) m.dirty = 1'b1;
      expect_record(4, m == null ? 0 : m.part, line);
      env.mesh.srsp_hold[slice][5] = 1'b0;
      check_error("SnpInv");
      check_entry(line, way, "SnpInv");
      tsp_log::check(env.sb.upgrade_as_unique == as_unique_before + 1, "SnpInv: the Upgrade was not answered with Data E");

      // A third core's read meets the reserved way while the SnpShr is open,
      // waits for the completion and then hits the line, counted as a hit as
      // in the model.
      line = line_of(42, 9);
      env.core_op(2, CORE_LOAD, line);
      env.wait_quiet();
      env.mesh.srsp_hold[slice][2] = 1'b1;
      env.core_op(3, CORE_LOAD, line);
      wait_snoop("third reader");
      inject(line, "third reader", way);
      m = model_way(line);
      if (m != null) m.dirty = 1'b1;
      env.core_op(6, CORE_LOAD, line);
      wait_accepted(6, line, txn);
      expect_record(6, env.cores[6].part, line);
      env.wait_cycles(200);
      tsp_log::check(open_txn(3, line) >= 0 && open_txn(6, line) >= 0,
                     "third reader: a read was answered while the snoop response was held");
      env.mesh.srsp_hold[slice][2] = 1'b0;
      check_error("third reader");
      check_entry(line, way, "third reader");
    endtask
  endclass

  function automatic tsp_test create_check_test(string name, tsp_env env);
    case (name)
      "mig_held_early": begin test_mig_held_early t = new(env); return t; end
      "tag_ue_fill":    begin test_tag_ue_fill t = new(env);    return t; end
      "tag_ue_snoop":   begin test_tag_ue_snoop t = new(env);   return t; end
      default:          return null;
    endcase
  endfunction
