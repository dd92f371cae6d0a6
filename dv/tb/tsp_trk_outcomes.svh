// ============================================================================
// tsp_trk_outcomes.svh : every tracker state the ports allow, top bench
// ============================================================================

// A request is counted at the lookup that classifies it. One that arrives
// while an older request of its set is open can wait behind it, and its lookup
// then falls anywhere up to its own response, so such a request is late and
// every order it allows is kept as one outcome. A quiet read of the tracker
// keeps the outcomes that match it.

typedef enum int unsigned {
  TRK_EV_COUNT,
  TRK_EV_LATE,
  TRK_EV_SNAPSHOT,
  TRK_EV_FREE
} tsp_trk_event_e;

typedef struct {
  tsp_trk_event_e kind;
  tsp_page_t      page;
  int unsigned    core;
  int unsigned    id;
} tsp_trk_event_t;

typedef struct {
  tsp_page_t   page;
  int unsigned core;
  int unsigned set;
} tsp_trk_late_t;

class tsp_trk_outcomes;
  localparam int unsigned ENTRIES      = tsp_trk_model::ENTRIES;
  localparam int unsigned MAX_OUTCOMES = 2048;

  tsp_trk_model  outcomes[$];
  tsp_trk_late_t late[int unsigned];
  int unsigned   next_id;
  int unsigned   slice;
  int unsigned   most_outcomes;
  bit            overflow;

  function new(int unsigned slice);
    this.slice = slice;
    reset();
  endfunction

  function void reset();
    tsp_trk_model m;
    m = new();
    outcomes.delete();
    outcomes.push_back(m);
    late.delete();
    next_id = 0;
    most_outcomes = 1;
    overflow = 1'b0;
  endfunction

  // the first outcome, which is the only one once a read has decided it
  function tsp_trk_model state();
    return outcomes[0];
  endfunction

  function bit decided();
    return outcomes.size() == 1;
  endfunction

  // --------------------------------------------------------------------------
  // Events
  // --------------------------------------------------------------------------
  function void count(tsp_page_t page, int unsigned core);
    tsp_trk_event_t ev;
    ev.kind = TRK_EV_COUNT;
    ev.page = page;
    ev.core = core;
    apply(ev);
  endfunction

  function int unsigned add_late(tsp_page_t page, int unsigned core, int unsigned set);
    int unsigned id;
    id = next_id++;
    late[id].page = page;
    late[id].core = core;
    late[id].set = set;
    foreach (outcomes[i]) outcomes[i].pending.push_back(id);
    return id;
  endfunction

  // the late request's response: it has been counted by now
  function void late_due(int unsigned id);
    tsp_trk_event_t ev;
    if (!late.exists(id)) return;
    ev.kind = TRK_EV_LATE;
    ev.id = id;
    apply(ev);
    late.delete(id);
  endfunction

  function void snapshot();
    tsp_trk_event_t ev;
    ev.kind = TRK_EV_SNAPSHOT;
    apply(ev);
  endfunction

  function void free_page(tsp_page_t page);
    tsp_trk_event_t ev;
    ev.kind = TRK_EV_FREE;
    ev.page = page;
    apply(ev);
  endfunction

  // --------------------------------------------------------------------------
  // Outcome expansion
  // --------------------------------------------------------------------------
  local function void count_late(tsp_trk_model m, int unsigned id);
    foreach (m.pending[i]) begin
      if (m.pending[i] == id) begin
        m.pending.delete(i);
        break;
      end
    end
    m.count(late[id].page, late[id].core);
  endfunction

  // Requests of one set are classified in their order, so a late request can
  // be counted only after the older late ones of its set.
  local function bit eligible(tsp_trk_model m, int unsigned index);
    for (int i = 0; i < index; i++) if (late[m.pending[i]].set == late[m.pending[index]].set) return 1'b0;
    return 1'b1;
  endfunction

  local function void apply_event(tsp_trk_model m, tsp_trk_event_t ev);
    case (ev.kind)
      TRK_EV_COUNT: m.count(ev.page, ev.core);
      TRK_EV_LATE: begin
        int unsigned chain[$];
        bit found;
        found = 1'b0;
        foreach (m.pending[i]) if (m.pending[i] == ev.id) found = 1'b1;
        if (!found) return;
        foreach (m.pending[i]) begin
          if (m.pending[i] == ev.id) break;
          if (late[m.pending[i]].set == late[ev.id].set) chain.push_back(m.pending[i]);
        end
        chain.push_back(ev.id);
        foreach (chain[i]) count_late(m, chain[i]);
      end
      TRK_EV_SNAPSHOT: m.snapshot();
      TRK_EV_FREE: m.free_page(ev.page);
    endcase
  endfunction

  // Increments of pages that hold an entry commute with each other and keep
  // every entry in place, so no order needs to be tried when the event and
  // every uncounted request are such increments.
  local function bit commutes(tsp_trk_model m, tsp_trk_event_t ev);
    if (m.pending.size() == 0) return 1'b1;
    if (ev.kind == TRK_EV_SNAPSHOT || ev.kind == TRK_EV_FREE) return 1'b0;
    if (ev.kind == TRK_EV_COUNT && m.find(ev.page) < 0) return 1'b0;
    foreach (m.pending[i]) if (m.find(late[m.pending[i]].page) < 0) return 1'b0;
    return 1'b1;
  endfunction

  // Once the outcomes pass MAX_OUTCOMES the model stops trying orders and the
  // slice's tracker is undecided, which its next check reports as a failure.
  local function void apply(tsp_trk_event_t ev);
    tsp_trk_model next[$];
    bit           seen[string];
    foreach (outcomes[o]) begin
      tsp_trk_model work[$];
      work.push_back(outcomes[o]);
      while (work.size() > 0) begin
        tsp_trk_model m;
        m = work.pop_front();
        if (seen.num() > MAX_OUTCOMES) overflow = 1'b1;
        if (!overflow && !commutes(m, ev)) begin
          for (int p = 0; p < m.pending.size(); p++) begin
            tsp_trk_model c;
            string k;
            if (!eligible(m, p) || (ev.kind == TRK_EV_LATE && m.pending[p] == ev.id)) continue;
            c = m.clone();
            count_late(c, m.pending[p]);
            k = c.key();
            if (seen.exists(k)) continue;
            seen[k] = 1'b1;
            work.push_back(c);
          end
        end
        apply_event(m, ev);
        next.push_back(m);
      end
    end
    outcomes = next;
    if (outcomes.size() > 1) dedupe();
    if (outcomes.size() > most_outcomes) most_outcomes = outcomes.size();
    if (outcomes.size() > MAX_OUTCOMES) begin
      overflow = 1'b1;
      outcomes = outcomes[0:MAX_OUTCOMES-1];
    end
  endfunction

  local function void dedupe();
    tsp_trk_model kept[$];
    bit           seen[string];
    foreach (outcomes[i]) begin
      string k;
      k = outcomes[i].key();
      if (seen.exists(k)) continue;
      seen[k] = 1'b1;
      kept.push_back(outcomes[i]);
    end
    outcomes = kept;
  endfunction

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  // Keeps the outcomes that give every word of the image, and returns how
  // many remain; with none left every outcome is kept, so the caller reports.
  function int unsigned match(bit [31:0] image[ENTRIES][6]);
    tsp_trk_model kept[$];
    foreach (outcomes[o]) begin
      bit ok;
      ok = 1'b1;
      for (int e = 0; e < ENTRIES && ok; e++) begin
        for (int w = 0; w < 6; w++) begin
          bit [31:0] care;
          bit [31:0] exp;
          exp = outcomes[o].word(e, w, care);
          if (((image[e][w] ^ exp) & care) != '0) begin
            ok = 1'b0;
            break;
          end
        end
      end
      if (ok) kept.push_back(outcomes[o]);
    end
    if (kept.size() == 0) return 0;
    outcomes = kept;
    return kept.size();
  endfunction

  // Every outcome must give the same answer, or the lookup is undecided.
  function bit lookup(tsp_page_t page, output tsp_core_counts_t counts);
    bit found;
    found = outcomes[0].lookup(page, counts);
    if (overflow)
      tsp_log::fail($sformatf("slice %0d tracker: more than %0d orders of late requests, so a lookup is undecided",
                              slice, MAX_OUTCOMES));
    for (int o = 1; o < outcomes.size(); o++) begin
      tsp_core_counts_t other;
      bit other_found;
      other_found = outcomes[o].lookup(page, other);
      if (other_found != found || other != counts)
        tsp_log::fail($sformatf("slice %0d tracker: page %h has %0d possible entries, so a lookup is undecided",
                                slice, page, outcomes.size()));
    end
    return found;
  endfunction

  // the widest count an outcome allows for a page and core, late requests included
  function int unsigned count_bound(int unsigned entry, tsp_page_t page, int unsigned core, output bit holds);
    int unsigned bound;
    bound = 0;
    holds = 1'b0;
    foreach (outcomes[o]) begin
      tsp_trk_model m;
      int unsigned n;
      int unsigned extra;
      m = outcomes[o];
      extra = 0;
      foreach (m.pending[i]) if (late[m.pending[i]].page == page && late[m.pending[i]].core == core) extra++;
      if (m.entries[entry].valid && m.entries[entry].page == page) n = m.entries[entry].counts[core] + extra;
      else if (!m.entries[entry].valid && extra != 0) n = extra;
      else if (!m.entries[entry].valid && pending_page(m, page)) n = 0;
      else continue;
      holds = 1'b1;
      if (n > bound) bound = n;
    end
    return bound;
  endfunction

  local function bit pending_page(tsp_trk_model m, tsp_page_t page);
    foreach (m.pending[i]) if (late[m.pending[i]].page == page) return 1'b1;
    return 1'b0;
  endfunction
endclass
