// ============================================================================
// tsp_victim_watch.svh : L1 dirty lines renamed by victim moves
// ============================================================================

// A line that a core holds in M when a translation-table victim move renames
// its page is followed from the SnpRename to the core's WriteBack under the
// new name, whose data must be the line's newest version. A request of the
// core for the line, or a snoop of it, ends the watch, because the copy may
// then have been given up or taken by another core.
class tsp_victim_watch;
  virtual tsp_tb_if vif;
  tsp_ref_model     model;
  tsp_data_checker  chk;
  tsp_l1_agent      cores[NUM_CORES];

  tsp_line_t        renamed[NUM_CORES][u64_t];
  longint unsigned  writebacks;

  function new(virtual tsp_tb_if vif, tsp_ref_model model, tsp_data_checker chk);
    this.vif = vif;
    this.model = model;
    this.chk = chk;
  endfunction

  function void reset();
    foreach (renamed[c]) renamed[c].delete();
  endfunction

  // DN accepted, after the scoreboard has matched it to its move
  function void dn_accepted(tsp_dn_msg_t msg);
    u64_t k;
    if (!dn_is_snoop(msg.op)) return;
    if (msg.op == DN_SNP_RENAME) begin
      rename_sent(msg);
      return;
    end
    k = pa_key(line_to_pa(msg.line));
    for (int c = 0; c < NUM_CORES; c++)
      if (msg.target[c]) renamed[c].delete(k);
  endfunction

  local function void rename_sent(tsp_dn_msg_t msg);
    tsp_ref_move m;
    tsp_page_t   old_page;
    u64_t        page;
    old_page = line_page(msg.line);
    page = pa_page(line_to_pa(msg.line));
    m = null;
    foreach (model.moves[i])
      if (model.moves[i].victim && model.moves[i].done < 0 && model.moves[i].renamed >= 0 &&
          model.moves[i].page == page && model.moves[i].to == msg.color)
        m = model.moves[i];
    if (m == null) return;
    foreach (cores[c])
      foreach (cores[c].lines[k])
        if (cores[c].lines[k].state == GRANT_M && line_page(cores[c].lines[k].name) == old_page)
          renamed[c][k] = pa_to_line(key_pa(k), m.to);
  endfunction

  // REQ accepted
  function void req_accepted(tsp_req_msg_t msg);
    u64_t         k;
    int unsigned  c;
    tsp_version_t v;
    if (msg.op inside {REQ_TT_LOOKUP, REQ_RENAME_ACK}) return;
    c = int'(msg.src);
    k = pa_key(line_to_pa(msg.line));
    if (!renamed[c].exists(k)) return;
    if (msg.op == REQ_WRITEBACK && msg.line == renamed[c][k]) begin
      v = chk.current(key_pa(k));
      writebacks++;
      vif.victim_l1_writebacks = writebacks;
      tsp_log::check(line_equal(msg.data, msg.poison, v.data, v.poison),
                     $sformatf("core %0d WriteBack of %h after its victim move: %s", c, msg.line,
                               chk.describe(msg.data, msg.poison, v)));
    end
    renamed[c].delete(k);
  endfunction
endclass
