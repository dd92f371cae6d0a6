// ============================================================================
// tsp_scoreboard.svh : responses, snoops and memory against the model
// ============================================================================

typedef struct {
  tsp_line_t     line;
  bit            victim;
  longint        alloc_id;
  tsp_core_vec_t open;
} tsp_open_snoop_t;

class tsp_scoreboard;
  tsp_ref_model    model;
  tsp_data_checker chk;

  tsp_expect_t     exp[NUM_CORES][256];
  tsp_open_snoop_t open_snoops[NUM_SLICES][int];

  // cores whose directory bit a line may hold, by PA line: set by Data (or
  // Ack for an Upgrade) to the core, cleared by a SnpInv that targets it
  tsp_core_vec_t   may_share[u64_t];
  // cores that may be the line's owner: set by Data E (or Ack for an
  // Upgrade), cleared by any snoop that targets the core
  tsp_core_vec_t   may_own[u64_t];

  // L1 copies and messages in flight, for snoops without exact tracking
  tsp_l1_agent     cores[NUM_CORES];
  tsp_mesh         mesh;
  longint unsigned bounded_snoops;

  // --------------------------------------------------------------------------
  // Measurements
  // --------------------------------------------------------------------------
  bit              measure;
  longint unsigned plain_hits;
  longint unsigned plain_hit_lat_sum;
  int unsigned     plain_hit_lat_max;
  longint unsigned snoop_hits;
  longint unsigned snoop_hit_lat_sum;
  int unsigned     snoop_hit_lat_max;
  longint unsigned miss_count;
  longint unsigned miss_lat_sum;
  int unsigned     late_hits;
  longint unsigned responses;
  longint unsigned unexpected_retries;
  longint unsigned snoops_seen;
  longint unsigned victim_snoops;
  longint unsigned exact_responses;
  longint unsigned snoop_data;
  longint unsigned upgrade_as_unique;
  longint unsigned stale_writebacks;

  // page moves
  longint unsigned renames;
  longint unsigned rename_answers;
  longint unsigned rename_acks;
  longint unsigned move_retries;
  longint unsigned retire_retries;
  longint unsigned release_retries;
  longint unsigned holds_seen;
  longint unsigned tt_retries;
  longint unsigned forwarded;
  longint unsigned held_answers;
  longint unsigned released_inexact;
  longint unsigned moves_done;
  longint unsigned swap_moves;
  longint unsigned victim_moves;
  longint unsigned one_slice_moves;
  longint unsigned phase_outcomes[3][4];

  // --------------------------------------------------------------------------
  // Functional coverage
  // --------------------------------------------------------------------------
  covergroup cg_req with function sample(int op, int kind, bit hit, bit snooped);
    cp_op      : coverpoint op { bins ops[] = {[0:6]}; }
    cp_kind    : coverpoint kind { bins kinds[] = {[0:4]}; }
    cp_hit     : coverpoint hit;
    cp_snooped : coverpoint snooped;
    x_op_kind  : cross cp_op, cp_kind;
    x_op_hit   : cross cp_op, cp_hit, cp_snooped;
  endgroup

  covergroup cg_dn with function sample(int op, int grant, int ntargets);
    cp_op      : coverpoint op { bins ops[] = {[0:7]}; }
    cp_grant   : coverpoint grant { bins g[] = {[0:3]}; }
    cp_targets : coverpoint ntargets { bins one = {1}; bins few = {[2:4]}; bins many = {[5:16]}; }
    x_op_grant : cross cp_op, cp_grant;
    x_op_tgt   : cross cp_op, cp_targets;
  endgroup

  covergroup cg_srsp with function sample(bit has_data, bit victim, bit poisoned);
    cp_data   : coverpoint has_data;
    cp_victim : coverpoint victim;
    cp_poison : coverpoint poisoned;
    x_all     : cross cp_data, cp_victim;
  endgroup

  // phase: 0 from the push to COMMIT, 1 COMMIT, 2 after the last rename answer;
  // outcome: 0 answered by S, 1 answered by D, 2 Retry, 3 TtResp
  covergroup cg_mig_req with function sample(int phase, int op, int outcome);
    cp_phase   : coverpoint phase { bins hold_move = {0}; bins commit = {1}; bins released = {2}; }
    cp_op      : coverpoint op { bins ops[] = {[0:4], 6}; }
    cp_outcome : coverpoint outcome { bins by_s = {0}; bins by_d = {1}; bins retry = {2}; bins tt_resp = {3}; }
    x_phase_op      : cross cp_phase, cp_op;
    x_phase_outcome : cross cp_phase, cp_outcome;
  endgroup

  covergroup cg_mig_move with function sample(bit victim, bit swap, bit one_slice, bit hold_full, bit forwarded_req);
    cp_victim    : coverpoint victim;
    cp_swap      : coverpoint swap;
    cp_one_slice : coverpoint one_slice;
    cp_hold_full : coverpoint hold_full;
    cp_forwarded : coverpoint forwarded_req;
    x_kind_full  : cross cp_one_slice, cp_hold_full;
  endgroup

  function new(tsp_ref_model model, tsp_data_checker chk);
    this.model = model;
    this.chk = chk;
    cg_req = new();
    cg_dn = new();
    cg_srsp = new();
    cg_mig_req = new();
    cg_mig_move = new();
  endfunction

  // --------------------------------------------------------------------------
  // Page moves
  // --------------------------------------------------------------------------
  function int move_phase(tsp_ref_move m, longint cycle);
    if (m.renamed < 0 || cycle < m.renamed) return 0;
    if (m.answered < 0 || cycle < m.answered) return 1;
    return 2;
  endfunction

  // The earliest evidence counts. Victim moves whose page is not known yet
  // are left out.
  function void hold_seen(tsp_ref_move m, longint cycle);
    if (m.unsure()) return;
    if (m.held_from < 0 || cycle < m.held_from) begin
      if (tsp_log::trace_moves) tsp_log::trace($sformatf("held: %s", m.describe()));
      m.held_from = cycle;
      holds_seen++;
    end
  endfunction

  function void move_done(tsp_ref_move m);
    check_retired(m);
    moves_done++;
    if (m.swap) swap_moves++;
    if (m.victim) victim_moves++;
    if (m.src_slice() == m.dst_slice()) one_slice_moves++;
    cg_mig_move.sample(m.victim, m.swap, m.src_slice() == m.dst_slice(), m.retries != 0, m.forwarded != 0);
  endfunction

  // At the completion no request under the old name may remain anywhere: none
  // waits in a core or on the mesh to S. (A Retry that S has decided but not
  // yet sent is allowed, because its request already met the retiring entry.)
  local function void check_retired(tsp_ref_move m);
    tsp_page_t old_page;
    int unsigned s;
    int unsigned found;
    if (m.from == m.to) return;
    old_page = line_page(pa_to_line(model.page_line(m.page, 0), m.from));
    s = m.src_slice();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (mesh != null)
        foreach (mesh.req_q[s][c][i])
          if (!(mesh.req_q[s][c][i].msg.op inside {REQ_TT_LOOKUP, REQ_RENAME_ACK}) &&
              line_page(mesh.req_q[s][c][i].msg.line) == old_page)
            found++;
      if (cores[c] != null)
        foreach (cores[c].req_out[i])
          if (!(cores[c].req_out[i].msg.op inside {REQ_TT_LOOKUP, REQ_RENAME_ACK}) &&
              line_page(cores[c].req_out[i].msg.line) == old_page)
            found++;
    end
    tsp_log::check(found == 0, $sformatf("%0d requests under the old name still on their way to S at the completion of the %s",
                                         found, m.describe()));
  endfunction

  // A core forms a name only from TtResp or SnpRename, so a request names the
  // page's current color, or during a move its old color, or its new color
  // once the SnpRename has left S.
  // Every open move that may be moving the page is taken into account.
  local function void check_name(int unsigned s, tsp_req_msg_t msg);
    tsp_pa_line_t pa;
    tsp_color_t   color;
    u64_t         page;
    tsp_ref_move  found[$];
    string        moves_text;
    pa = line_to_pa(msg.line);
    page = pa_page(pa);
    color = line_color(msg.line);
    model.open_moves(page, found);
    if (found.size() == 0 && color == model.current_color(pa)) return;
    foreach (found[i]) begin
      tsp_color_t from;
      tsp_color_t to;
      from = model.move_from(found[i], page);
      to = model.move_to(found[i], page);
      if (color == from || color == to && found[i].renamed >= 0) return;
      if (color == model.current_color(pa) && (found[i].renamed < 0 || color == to)) return;
      moves_text = {moves_text, " in a ", found[i].describe()};
    end
    tsp_log::fail($sformatf("slice %0d: core %0d %s under color %h, page %h holds %h%s", s, msg.src, msg.op.name(),
                            color, page, model.current_color(pa), moves_text));
  endfunction


  function void reset();
    foreach (exp[c, t]) exp[c][t].valid = 1'b0;
    foreach (open_snoops[s]) open_snoops[s].delete();
    may_share.delete();
    may_own.delete();
  endfunction

  function int unsigned open_requests();
    int unsigned n;
    foreach (exp[c, t]) if (exp[c][t].valid) n++;
    return n;
  endfunction

  // --------------------------------------------------------------------------
  // REQ accepted at slice s
  // --------------------------------------------------------------------------
  function void req_accepted(int unsigned s, tsp_req_msg_t msg);
    tsp_expect_t e;
    if (msg.op == REQ_RENAME_ACK) begin
      string why;
      why = model.rename_ack(s, msg, tsp_log::cycle);
      if (why != "") tsp_log::fail($sformatf("slice %0d: %s", s, why));
      else rename_acks++;
      return;
    end
    if (msg.op != REQ_TT_LOOKUP) check_name(s, msg);
    e = model.lookup(s, msg, tsp_log::cycle);
    if (!e.valid) return;
    if (exp[msg.src][msg.txn_id].valid)
      tsp_log::fail($sformatf("core %0d reused txn %0d while open", msg.src, msg.txn_id));
    if (msg.op == REQ_TT_LOOKUP) e.pa = tsp_pa_line_t'(msg.line);
    exp[msg.src][msg.txn_id] = e;
    cg_req.sample(int'(msg.op), int'(e.kind), e.hit, e.snooped);
  endfunction

  // --------------------------------------------------------------------------
  // DN accepted at slice s; first offered at cycle first
  // --------------------------------------------------------------------------
  function void dn_accepted(int unsigned s, tsp_dn_msg_t msg, longint first);
    cg_dn.sample(int'(msg.op), int'(msg.grant), $countones(msg.target));
    if (dn_is_snoop(msg.op)) snoop_sent(s, msg);
    else response(s, msg, first);
  endfunction

  local function void snoop_sent(int unsigned s, tsp_dn_msg_t msg);
    bit victim;
    bit found;
    string why;
    longint alloc_id;
    int tag;
    tag = int'(msg.snp_tag);
    if (msg.target == '0) tsp_log::fail($sformatf("slice %0d: %s with no target", s, msg.op.name()));
    if (msg.op == DN_SNP_RENAME) begin
      tsp_ref_move m;
      tsp_snp_tag_t st;
      st = msg.snp_tag;
      m = model.rename_seen(s, msg, tsp_log::cycle);
      if (m == null) begin
        tsp_log::fail($sformatf("slice %0d: SnpRename for %h to color %h with no page move", s, msg.line, msg.color));
        return;
      end
      why = model.review_victims();
      if (why != "") tsp_log::fail($sformatf("slice %0d: SnpRename for %h: %s", s, msg.line, why));
      renames++;
      tsp_log::check(msg.color == m.to && msg.target == '1 && st.owner == SNP_OWNER_RENAME,
                     $sformatf("slice %0d: SnpRename color %h targets %h tag %h for the %s", s, msg.color, msg.target,
                               msg.snp_tag, m.describe()));
      return;
    end
    // no slice snoops a line of the page from COMMIT until S holds every rename answer
    begin
      tsp_ref_move m;
      m = model.move_for(line_to_pa(msg.line), tsp_log::cycle, tsp_log::cycle);
      if (m != null && m.renamed >= 0 && m.answered < 0 && !(m.unsure()))
        tsp_log::fail($sformatf("slice %0d: %s line %h during COMMIT of the %s", s, msg.op.name(), msg.line, m.describe()));
    end
    if (!model.match_snoop(s, msg, victim, why, alloc_id, found))
      tsp_log::fail($sformatf("slice %0d: %s line %h targets %h: %s", s, msg.op.name(), msg.line, msg.target, why));
    else if (!found && !bounded_targets(msg, why))
      tsp_log::fail($sformatf("slice %0d: %s line %h targets %h: %s", s, msg.op.name(), msg.line, msg.target, why));
    else tsp_log::passed++;
    begin
      u64_t k;
      k = pa_key(line_to_pa(msg.line));
      if (msg.op == DN_SNP_INV && may_share.exists(k)) may_share[k] &= ~msg.target;
      if (may_own.exists(k)) may_own[k] &= ~msg.target;
    end
    if (open_snoops[s].exists(tag))
      tsp_log::fail($sformatf("slice %0d: snoop tag %h reused while %h still owes responses", s, tag, open_snoops[s][tag].open));
    snoops_seen++;
    if (victim) victim_snoops++;
    open_snoops[s][tag].line = msg.line;
    open_snoops[s][tag].victim = victim;
    open_snoops[s][tag].alloc_id = alloc_id;
    open_snoops[s][tag].open = msg.target;
  endfunction

  // ==========================================================================
  // Snoop targets of a line without exact tracking
  // ==========================================================================
  // The directory is a superset of the L1 copies, so every core that holds
  // the line under the snooped name must be a target (for SnpShr, every core
  // holding it E or M). A holder is left out when its own request for the
  // line is open, since it may be the requester, or when a snoop that takes
  // its copy away is still on its way to it. Every target must be a core
  // that may still have its directory bit.
  //
  // SnpShr goes only to the owner, so it has exactly one target, and that
  // core must have been granted E since it was last snooped.
  //
  // A SnpInv stays bounded. Cores drop S lines silently, and the order of
  // these lines' requests is not seen at the ports, so which of the possible
  // sharers still have their directory bit is not known, nor which holder
  // with an open request for the line is the requester.
  local function bit bounded_targets(tsp_dn_msg_t msg, output string why);
    tsp_pa_line_t  pa;
    u64_t          k;
    tsp_core_vec_t must;
    tsp_core_vec_t may;
    tsp_core_vec_t owners;
    why = "";
    pa = line_to_pa(msg.line);
    k = pa_key(pa);
    must = '0;
    may = may_share.exists(k) ? may_share[k] : '0;
    owners = may_own.exists(k) ? may_own[k] : '0;
    for (int c = 0; c < NUM_CORES; c++) begin
      tsp_l1_line l;
      if (cores[c] == null || !cores[c].lines.exists(k)) continue;
      l = cores[c].lines[k];
      if (l.name != msg.line || cores[c].busy_line.exists(k)) continue;
      if (msg.op == DN_SNP_SHR && l.state == GRANT_S) continue;
      if (copy_leaving(c, pa, msg.op)) continue;
      must[c] = 1'b1;
    end
    bounded_snoops++;
    if ((must & ~msg.target) != '0)
      why = $sformatf("cores %h hold the line and are not targeted", must & ~msg.target);
    else if ((msg.target & ~may) != '0)
      why = $sformatf("cores %h were never granted the line since their last SnpInv", msg.target & ~may);
    else if (msg.op == DN_SNP_SHR && !$onehot(msg.target))
      why = "a SnpShr goes to the one owner";
    else if (msg.op == DN_SNP_SHR && (msg.target & ~owners) != '0)
      why = $sformatf("core %h was not granted E since it was last snooped", msg.target);
    return why == "";
  endfunction

  // A snoop of the line on its way to core c ends the copy that op needs:
  // any SnpInv, or for SnpShr also a SnpShr.
  local function bit copy_leaving(int unsigned c, tsp_pa_line_t pa, tsp_dn_op_e op);
    if (mesh == null) return 1'b0;
    for (int s = 0; s < NUM_SLICES; s++)
      foreach (mesh.dn_q[c][s][i]) begin
        tsp_dn_msg_t m;
        m = mesh.dn_q[c][s][i].msg;
        if (line_to_pa(m.line) != pa) continue;
        if (m.op == DN_SNP_INV || (op == DN_SNP_SHR && m.op == DN_SNP_SHR)) return 1'b1;
      end
    return 1'b0;
  endfunction

  local function void response(int unsigned s, tsp_dn_msg_t msg, longint first);
    int unsigned core;
    tsp_expect_t e;
    tsp_ref_move mv;
    bit ok;
    string want;
    responses++;
    if (!$onehot(msg.target)) begin
      tsp_log::fail($sformatf("slice %0d: %s with targets %h", s, msg.op.name(), msg.target));
      return;
    end
    core = $clog2(msg.target);
    e = exp[core][msg.txn_id];
    if (!e.valid) begin
      tsp_log::fail($sformatf("slice %0d: %s to core %0d txn %0d, which has no open request", s, msg.op.name(), core, msg.txn_id));
      return;
    end
    if (msg.op == DN_DATA || (msg.op == DN_ACK && e.op == REQ_UPGRADE)) begin
      if (!may_share.exists(pa_key(e.pa))) may_share[pa_key(e.pa)] = '0;
      may_share[pa_key(e.pa)][core] = 1'b1;
    end
    if ((msg.op == DN_DATA && msg.grant == GRANT_E) || (msg.op == DN_ACK && e.op == REQ_UPGRADE)) begin
      if (!may_own.exists(pa_key(e.pa))) may_own[pa_key(e.pa)] = '0;
      may_own[pa_key(e.pa)][core] = 1'b1;
    end
    mv = model.move_for(e.pa, e.accept_cycle, tsp_log::cycle);
    if (mv == null && e.slice != s) tsp_log::fail($sformatf("slice %0d answered a request sent to slice %0d", s, e.slice));
    if (mv != null && !move_response(s, core, e, msg, mv)) begin
      exp[core][msg.txn_id].valid = 1'b0;
      return;
    end

    // A request accepted before its page's move was pushed, and held by the
    // move, is looked up again in D after the RenameAcks. Other cores' held
    // requests for the line may go first, so its exact expectation no longer holds.
    if (mv != null && e.exact && e.kind != EXP_ERROR && mv.pushed >= e.accept_cycle && mv.renamed >= 0 &&
        tsp_log::cycle > mv.renamed) begin
      e.exact = 1'b0;
      e.kind = model.inexact_kind(e.op);
      released_inexact++;
    end

    if (msg.op == DN_RETRY) begin
      // Retry changes nothing, but the model has already applied the request.
      unexpected_retries++;
      tsp_log::fail($sformatf("slice %0d: Retry to core %0d %s of %h with no page move", s, core, e.op.name(), e.pa));
      exp[core][msg.txn_id].valid = 1'b0;
      return;
    end

    if (e.op == REQ_TT_LOOKUP && mv != null) begin
      ok = msg.op == DN_TT_RESP && (msg.color == mv.from || msg.color == mv.to || msg.color == model.current_color(e.pa));
      want = $sformatf("TtResp color %h or %h", mv.from, mv.to);
    end else if (e.op == REQ_TT_LOOKUP) begin
      ok = msg.op == DN_TT_RESP && msg.color == model.current_color(e.pa);
      want = $sformatf("TtResp color %h", model.current_color(e.pa));
    end else begin
      case (e.kind)
        EXP_DATA_E: begin
          ok = msg.op == DN_DATA && msg.grant == GRANT_E;
          want = "Data E";
        end
        EXP_DATA_S: begin
          ok = msg.op == DN_DATA && msg.grant == GRANT_S;
          want = "Data S";
        end
        EXP_ACK: begin
          ok = msg.op == DN_ACK;
          want = "Ack";
        end
        EXP_ERROR: begin
          ok = msg.op == DN_ERROR;
          want = "Error";
        end
        default: begin
          if (e.op == REQ_UPGRADE) ok = msg.op == DN_ACK || (msg.op == DN_DATA && msg.grant == GRANT_E);
          else ok = msg.op == DN_DATA && msg.grant inside {GRANT_S, GRANT_E};
          want = "Data, or Ack for an Upgrade";
        end
      endcase
    end
    if (!ok)
      tsp_log::fail($sformatf("slice %0d: core %0d %s of %h (%s): got %s %s, expected %s", s, core, e.op.name(),
                              e.pa, e.hit ? "hit" : "miss", msg.op.name(), msg.grant.name(), want));
    else tsp_log::passed++;
    if (msg.op == DN_ERROR && e.kind == EXP_ERROR && !e.hit) model.fill_error(s, e.pa);
    if (e.exact) exact_responses++;
    if (e.op == REQ_UPGRADE && msg.op == DN_DATA) upgrade_as_unique++;

    if (measure && msg.op == DN_DATA && e.exact) begin
      int unsigned lat;
      lat = int'(first - e.accept_cycle);
      if (e.hit && !e.snooped) begin
        plain_hits++;
        plain_hit_lat_sum += lat;
        if (lat > plain_hit_lat_max) plain_hit_lat_max = lat;
        if (lat > 12) late_hits++;
      end else if (e.hit) begin
        snoop_hits++;
        snoop_hit_lat_sum += lat;
        if (lat > snoop_hit_lat_max) snoop_hit_lat_max = lat;
      end else begin
        miss_count++;
        miss_lat_sum += lat;
      end
    end
    exp[core][msg.txn_id].valid = 1'b0;
  endfunction

  // Rules for a response to a request whose page was in a move at some time
  // between its acceptance and now. Returns 0 when the response is consumed.
  local function bit move_response(int unsigned s, int unsigned core, tsp_expect_t e, tsp_dn_msg_t msg,
                                   tsp_ref_move m);
    int    phase;
    int    outcome;
    string what;
    // Only the chosen victim has filter entries, so a Retry of a request from
    // the slice of a candidate's current color names the victim.
    if (m.unsure()) begin
      // a TtLookup Retry shows that some candidate moves, not which one
      if (msg.op == DN_RETRY && e.op == REQ_TT_LOOKUP) begin
        tt_retries++;
        tsp_log::passed++;
        return 1'b0;
      end
      if (msg.op != DN_RETRY ||
          s != int'(model.color_after(pa_page(e.pa))) / COLORS_PER_SLICE)
        return 1'b1;
      model.victim_seen(m, pa_page(e.pa), tsp_log::cycle, -1);
      if (!m.owner_open) model.owner_settled(m);
    end
    phase = move_phase(m, e.accept_cycle);
    what = $sformatf("slice %0d: %s to core %0d %s of %h (accepted at %0d by slice %0d) in the %s", s, msg.op.name(),
                     core, e.op.name(), e.pa, e.accept_cycle, e.slice, m.describe());
    if (e.slice != s && msg.op inside {DN_RETRY, DN_TT_RESP}) tsp_log::fail({what, ": answered by another slice"});

    if (msg.op == DN_RETRY) begin
      if (e.op == REQ_TT_LOOKUP) begin
        tt_retries++;
        if (m.renamed >= 0 && e.accept_cycle > m.renamed && tsp_log::cycle > m.release_after)
          m.release_after = tsp_log::cycle;
      end else begin
        move_retries++;
        m.retries++;
        if (s == m.src_slice() && m.renamed < 0) hold_seen(m, tsp_log::cycle);
        if (m.answered >= 0 && tsp_log::cycle > m.answered) begin
          if (s == m.src_slice()) retire_retries++;
          else release_retries++;
        end
      end
      cg_mig_req.sample(phase, int'(e.op), 2);
      phase_outcomes[phase][2]++;
      tsp_log::passed++;
      return 1'b0;
    end

    if (e.op == REQ_TT_LOOKUP) begin
      if (tsp_log::trace_moves)
        tsp_log::trace($sformatf("slice %0d %s color %h to core %0d TtLookup of %h (accepted %0d) in the %s", s, msg.op.name(),
                                 msg.color, core, e.pa, e.accept_cycle, m.describe()));
      cg_mig_req.sample(phase, int'(e.op), 3);
      phase_outcomes[phase][3]++;
      if (msg.op == DN_TT_RESP && m.to != m.from && msg.color == m.to && m.answered < 0)
        tsp_log::fail({what, ": the new color was given before S held every rename answer"});
      if (msg.op == DN_TT_RESP && m.to != m.from && msg.color == m.to && m.renamed >= 0 &&
          e.accept_cycle > m.renamed && (m.release_by < 0 || tsp_log::cycle < m.release_by)) begin
        if (tsp_log::trace_moves) tsp_log::trace($sformatf("released by now: %s", m.describe()));
        m.release_by = tsp_log::cycle;
      end
      if (msg.op == DN_TT_RESP && msg.color == m.from && m.renamed >= 0 && e.accept_cycle > m.renamed)
        tsp_log::fail({what, ": the old color was given for a lookup sent after COMMIT began"});
      return 1'b1;
    end

    // S answers only before its SnpRename, D only after the last rename answer
    if (m.renamed >= 0 && tsp_log::cycle >= m.renamed && m.answered < 0)
      tsp_log::fail({what, ": answered between SnpRename and the last rename answer"});
    else if (m.answered >= 0 && tsp_log::cycle > m.answered) begin
      if (s != m.dst_slice()) tsp_log::fail({what, ": answered after COMMIT by a slice other than D"});
      else begin
        tsp_log::passed++;
        if (e.slice != s) begin
          forwarded++;
          m.forwarded++;
        end
        if (e.accept_cycle < m.answered) held_answers++;
      end
    end else if (m.renamed < 0 || tsp_log::cycle < m.renamed) begin
      if (s != m.src_slice() || (e.slice != s && !model.carried_to(pa_page(e.pa), e.accept_cycle, m, e.slice, s)))
        tsp_log::fail({what, ": answered before COMMIT by a slice other than S"});
      else if (m.held_from >= 0 && e.accept_cycle > m.held_from && !(msg.op == DN_ERROR && e.kind == EXP_ERROR))
        tsp_log::fail($sformatf("%s: answered by S before its release, though S held the page from cycle %0d", what,
                                m.held_from));
      else tsp_log::passed++;
    end
    cg_mig_req.sample(phase, int'(e.op), s == m.dst_slice() && m.answered >= 0 ? 1 : 0);
    phase_outcomes[phase][s == m.dst_slice() && m.answered >= 0 ? 1 : 0]++;
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // SRSP accepted at slice s
  // --------------------------------------------------------------------------
  function void srsp_accepted(int unsigned s, tsp_srsp_msg_t msg);
    int tag;
    tag = int'(msg.snp_tag);
    if (msg.kind == SRSP_RENAME) begin
      string why;
      why = model.rename_answer(s, msg, tsp_log::cycle);
      if (why != "") tsp_log::fail($sformatf("slice %0d: %s", s, why));
      else begin
        rename_answers++;
        tsp_log::passed++;
      end
      return;
    end
    if (!open_snoops[s].exists(tag) || !open_snoops[s][tag].open[msg.src]) begin
      tsp_log::fail($sformatf("slice %0d: snoop response from core %0d for tag %h that it does not owe", s, msg.src, tag));
      return;
    end
    cg_srsp.sample(msg.has_data, open_snoops[s][tag].victim, msg.has_data && msg.poison != '0);
    open_snoops[s][tag].open[msg.src] = 1'b0;
    if (msg.has_data) snoop_data++;
    if (msg.has_data)
      model.snoop_data(s, open_snoops[s][tag].line, open_snoops[s][tag].victim, open_snoops[s][tag].alloc_id);
    if (open_snoops[s][tag].open == '0) begin
      if (open_snoops[s][tag].victim) model.victim_snoop_done(open_snoops[s][tag].line);
      open_snoops[s].delete(tag);
    end
  endfunction

  function void final_checks();
    int unsigned open_rsp;
    int unsigned open_snp;
    open_rsp = open_requests();
    foreach (open_snoops[s]) open_snp += open_snoops[s].num();
    foreach (exp[c, t])
      if (exp[c][t].valid)
        $display("[%0d] open request: core %0d txn %0d %s line %h slice %0d, accepted at cycle %0d",
                 tsp_log::cycle, c, t, exp[c][t].op.name(), exp[c][t].pa, exp[c][t].slice,
                 exp[c][t].accept_cycle);
    tsp_log::check(open_rsp == 0, $sformatf("%0d requests never answered", open_rsp));
    tsp_log::check(open_snp == 0, $sformatf("%0d snoops never fully answered", open_snp));
    model.final_checks();
  endfunction
endclass
