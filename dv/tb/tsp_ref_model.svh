// ============================================================================
// tsp_ref_model.svh : transaction-level model of the cache subsystem
// ============================================================================

// ============================================================================
// Per-set directory, tag and replacement state
// ============================================================================

class tsp_ref_way;
  bit            valid;
  bit            dirty;
  tsp_line_t     line;
  tsp_core_vec_t sharers;
  bit            owner_valid;
  int unsigned   owner;
  int unsigned   rrpv;
  int unsigned   part;
  bit            fill_err;     // holds a failing fill until its Error pass
  longint        alloc_id;
endclass

class tsp_ref_set;
  tsp_ref_way ways[NUM_WAYS];
  bit         exact = 1'b1;

  function new();
    foreach (ways[w]) ways[w] = new();
  endfunction

  function int find(tsp_line_t line);
    foreach (ways[w]) if (ways[w].valid && ways[w].line == line) return w;
    return -1;
  endfunction

  // SRRIP victim: the lowest way at 3 after aging; an invalid way takes part
  // with the RRPV it holds (0 after initialization, 3 after an invalidation)
  function int victim();
    forever begin
      foreach (ways[w]) if (ways[w].rrpv == RRPV_EVICT) return w;
      foreach (ways[w]) ways[w].rrpv++;
    end
  endfunction

  // The victim if no aging is needed, else -1
  function int victim_unaged();
    foreach (ways[w]) if (ways[w].rrpv == RRPV_EVICT) return w;
    return -1;
  endfunction

  // The victim as if every failing fill of the set had already ended
  function int victim_after_errors();
    foreach (ways[w]) if (ways[w].rrpv == RRPV_EVICT || ways[w].fill_err) return w;
    return -1;
  endfunction

  function bit fill_err_pending();
    foreach (ways[w]) if (ways[w].fill_err) return 1'b1;
    return 1'b0;
  endfunction
endclass

// one lookup counted as a hit or a miss
typedef struct {
  tsp_line_t line;
  bit        hit;
  longint    cycle;
} tsp_lookup_rec_t;

// ============================================================================
// One page move, from its MIGRATE push to the completion read by software
// ============================================================================

typedef enum int {
  MIG_OUT_OK        = 0,
  MIG_OUT_VICTIM    = 1,
  MIG_OUT_BUSY      = 2,
  MIG_OUT_BAD_ARG   = 3,
  MIG_OUT_NO_VICTIM = 4
} tsp_mig_outcome_e;

localparam bit [4:0] MIG_REFUSALS = 5'b11100;
localparam longint   NEVER_CYCLE  = 64'h7fff_ffff_ffff_ffff;
localparam int       MAYBE        = 2;


class tsp_ref_move;
  int unsigned   tag;
  u64_t          page;
  tsp_color_t    from;
  tsp_color_t    to;
  bit            victim;
  u64_t          candidates[$];
  tsp_ref_move   owner_move;
  longint        pushed;
  longint        renamed = -1;
  // COMMIT may end once S holds every rename answer (SRSP), and the move may
  // complete once S has every RenameAck (REQ)
  longint        answered = -1;
  longint        fenced = -1;
  longint        done = -1;
  // end of RELEASE seen from outside: the last TtLookup Retry and the first
  // TtResp of the new color, for lookups sent after the SnpRename
  longint        release_after = -1;
  longint        release_by = -1;
  // from this cycle S holds every request of the page: a Retry from S, or a
  // line of the page seen in D, shows that HOLD has set the filter
  longint        held_from = -1;
  int            rename_tag = -1;
  tsp_core_vec_t answers = '0;
  tsp_core_vec_t fences = '0;
  int unsigned   retries;
  int unsigned   forwarded;
  bit            swap;
  // Outcomes the engine may still give, as far as the ports show the state of
  // the TT set when it accepted the MIGRATE (bits indexed by tsp_mig_outcome_e).
  // A victim move is optional while its owner may also complete without one.
  int unsigned   seq;
  bit [4:0]      allowed;
  // outcomes left when the first completion settled an open MIGRATE
  bit [4:0]      settled;
  bit            optional;
  tsp_ref_move   victim_move;
  // After a victim move the engine takes the TT set again for its owner, at
  // some cycle after the victim's last RenameAck. A MIGRATE accepted in between
  // can take the freed entry, and the owner then needs another victim.
  longint        retry_lo = -1;
  tsp_ref_move   done_victim;
  // owner move: its engine context, once a SnpRename shows it
  int            ctx = -1;

  // Victim move: the pages its owner could pick, and whether the owner needed
  // it after an earlier victim move. These go with the owner when a victim
  // move changes hands.
  u64_t          owner_cands[$];
  bit            again;
  // A victim move renamed or retried while another open MIGRATE could own it
  // keeps owner_open until a completion or a context settles it.
  bit            owner_open;
  longint        resolved_at = -1;
  int            rename_ctx = -1;

  // victim move whose page is not known yet, or that may not take place (a
  // rename or Retry of its page shows that it takes place, whoever owns it)
  function bit unsure();
    return victim && (candidates.size() > 1 || optional && resolved_at < 0);
  endfunction

  function int unsigned src_slice();
    return int'(from) / COLORS_PER_SLICE;
  endfunction

  function int unsigned dst_slice();
    return int'(to) / COLORS_PER_SLICE;
  endfunction

  // a victim move whose page is not known yet matches every candidate
  function bit has_page(u64_t p);
    if (page == p && !(victim && candidates.size() > 1)) return 1'b1;
    foreach (candidates[i]) if (candidates[i] == p) return 1'b1;
    return 1'b0;
  endfunction

  function bit open_at(longint first, longint last);
    return pushed <= last && (done < 0 || done >= first);
  endfunction

  function string describe();
    return $sformatf("move of page %h from color %h to %h (tag %h%s)", page, from, to, tag, victim ? ", victim" : "");
  endfunction
endclass

// writeback of a victim that may still receive dirty data from a snoop
typedef struct {
  tsp_pa_line_t pa;
  bit           counted;
  bit           snooped;
  bit           snoop_done;
} tsp_victim_rec_t;

// a TT_PERMIT command that changed an entry, in command order
typedef struct {
  int unsigned seq;
  bit          value;
  longint      cycle;
} tsp_permit_rec_t;

// ============================================================================
// Model
// ============================================================================

class tsp_ref_model;

  // --------------------------------------------------------------------------
  // Configuration
  // --------------------------------------------------------------------------
  bit promote_on_writeback = 1'b0;   // WriteBack and Evict leave RRPV alone

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  tsp_ref_set  sets[u64_t];
  bit [NUM_COLORS-1:0] part_mask[NUM_PARTS];

  // memory side expectations, by PA line
  int unsigned exp_mem_rd[u64_t];
  int unsigned exp_mem_wr[u64_t];
  int unsigned rd_err_plan[u64_t];      // reads of a PA that the memory model answers with SLVERR
  bit          tag_ue_plan[u64_t];      // set with an uncorrectable tag error placed by the testbench
  tsp_victim_rec_t victims[u64_t][$];
  bit          inexact_pa[u64_t];
  longint      alloc_count;

  // snoops expected at each slice's DN port
  tsp_exp_snoop_t exp_snoops[NUM_SLICES][$];
  // lookup cycle of the request that sent the snoop last matched, -1 if none
  longint         matched_cycle;

  // counters
  longint unsigned hits[NUM_SLICES][COLORS_PER_SLICE];
  longint unsigned misses[NUM_SLICES][COLORS_PER_SLICE];
  longint unsigned occ_color[NUM_SLICES][COLORS_PER_SLICE];
  longint unsigned occ_part[NUM_SLICES][NUM_PARTS];
  bit              counters_exact[NUM_SLICES];
  longint unsigned viol_count;

  // fault records expected in the log, in no particular order
  tsp_exp_fault_t  exp_faults[$];

  // translation table: pages with an entry, and every move seen
  tsp_color_t      tt_color[u64_t];
  bit              tt_permit[u64_t];
  tsp_ref_move     moves[$];
  int unsigned     cmd_seq;
  tsp_permit_rec_t permits[u64_t][$];
  int unsigned     open_outcomes;
  int unsigned     owner_opens;
  int unsigned     second_victims;

  // hit and miss sequence per (slice, partition), for isolation
  bit              hit_log[NUM_SLICES][NUM_PARTS][$];

  // every counted lookup per slice, in order, while enabled
  bit              log_lookups;
  tsp_lookup_rec_t lookup_log[NUM_SLICES][$];

  function new();
    reset();
  endfunction

  // Control state is cleared; RAM contents, and so memory, are not part of it.
  function void reset();
    sets.delete();
    foreach (part_mask[p]) part_mask[p] = '1;
    exp_mem_rd.delete();
    exp_mem_wr.delete();
    rd_err_plan.delete();
    tag_ue_plan.delete();
    victims.delete();
    inexact_pa.delete();
    alloc_count = 0;
    foreach (exp_snoops[s]) exp_snoops[s].delete();
    foreach (hits[s, c]) begin
      hits[s][c] = 0;
      misses[s][c] = 0;
      occ_color[s][c] = 0;
    end
    foreach (occ_part[s, p]) occ_part[s][p] = 0;
    foreach (counters_exact[s]) counters_exact[s] = 1'b1;
    viol_count = 0;
    exp_faults.delete();
    foreach (hit_log[s, p]) hit_log[s][p].delete();
    foreach (lookup_log[s]) lookup_log[s].delete();

    tt_color.delete();
    tt_permit.delete();
    moves.delete();
    permits.delete();
  endfunction

  // --------------------------------------------------------------------------
  // Lookup helpers
  // --------------------------------------------------------------------------
  function tsp_ref_set get_set(int unsigned slice, tsp_set_t set);
    u64_t key;
    key = u64_t'(slice) * NUM_SETS + u64_t'(set);
    if (!sets.exists(key)) sets[key] = new();
    return sets[key];
  endfunction

  function bit part_allowed(int unsigned part, tsp_color_t color);
    return part_mask[part][color];
  endfunction

  // current color of a page, as of the last completion read
  function tsp_color_t current_color(tsp_pa_line_t pa);
    u64_t page;
    page = pa_page(pa);
    return tt_color.exists(page) ? tt_color[page] : pa_color(pa);
  endfunction

  function tsp_line_t name_of(tsp_pa_line_t pa);
    return pa_to_line(pa, current_color(pa));
  endfunction

  function int unsigned home_slice(tsp_pa_line_t pa);
    return int'(line_slice(name_of(pa)));
  endfunction

  function bit pa_exact(tsp_pa_line_t pa);
    tsp_line_t line;
    line = name_of(pa);
    return get_set(line_slice(line), line_set(line)).exact && !inexact_pa.exists(pa_key(pa));
  endfunction

  function void add_fault(tsp_fault_e kind, int unsigned unit, int unsigned core, int unsigned part,
                          tsp_line_t line, bit check_core);
    tsp_exp_fault_t f;
    f.kind = kind;
    f.unit = unit;
    f.core = core;
    f.part = part;
    f.line = line;
    f.check_core = check_core;
    f.check_line = 1'b1;
    exp_faults.push_back(f);
  endfunction


  // ==========================================================================
  // Page moves
  // ==========================================================================
  function int unsigned tt_set_of(u64_t page);
    return int'(page % 1024);
  endfunction

  function tsp_pa_line_t page_line(u64_t page, int unsigned line);
    return tsp_pa_line_t'((page << LINE_IN_PAGE_W) | u64_t'(line));
  endfunction

  function tsp_color_t page_color(u64_t page);
    return current_color(page_line(page, 0));
  endfunction

  // the move of the page whose window meets [first, last], newest first
  // (a move known to be of the page goes ahead of a victim move that may not
  // be, and a victim move resolved to the page ahead of one that is not)
  function tsp_ref_move move_for(tsp_pa_line_t pa, longint first, longint last);
    u64_t        page;
    tsp_ref_move unsure_move;
    tsp_ref_move resolved_move;
    page = pa_page(pa);
    for (int i = moves.size() - 1; i >= 0; i--)
      if (moves[i].has_page(page) && moves[i].open_at(first, last) && !victim_dead(moves[i])) begin
        if (!moves[i].unsure()) return moves[i];
        if (resolved_move == null && moves[i].page == page && moves[i].candidates.size() == 1)
          resolved_move = moves[i];
        if (unsure_move == null) unsure_move = moves[i];
      end
    return resolved_move != null ? resolved_move : unsure_move;
  endfunction

  // every open move that may be moving the page
  function void open_moves(u64_t page, output tsp_ref_move found[$]);
    found.delete();
    foreach (moves[i]) if (moves[i].done < 0 && moves[i].has_page(page) && !victim_dead(moves[i])) found.push_back(moves[i]);
  endfunction

  // old and new color of a move of the page, also for a victim move whose page is not known yet
  function tsp_color_t move_from(tsp_ref_move m, u64_t page);
    return m.victim && m.candidates.size() > 1 ? color_after(page) : m.from;
  endfunction

  function tsp_color_t move_to(tsp_ref_move m, u64_t page);
    return m.victim && m.candidates.size() > 1 ? tsp_color_t'(page) : m.to;
  endfunction

  // an earlier move of the page, open when the request was accepted by its S,
  // carried the request to slice s as a forward
  function bit carried_to(u64_t page, longint accept, tsp_ref_move cur, int unsigned from_slice,
                          int unsigned s);
    foreach (moves[i])
      if (moves[i] != cur && moves[i].has_page(page) && moves[i].pushed < cur.pushed &&
          moves[i].open_at(accept, cur.pushed) && moves[i].src_slice() == from_slice &&
          moves[i].dst_slice() == s)
        return 1'b1;
    return 1'b0;
  endfunction

  function tsp_ref_move open_move(u64_t page);
    tsp_ref_move found[$];
    open_moves(page, found);
    foreach (found[i]) if (found[i].page == page && !(found[i].victim && found[i].candidates.size() > 1)) return found[i];
    return found.size() > 0 ? found[0] : null;
  endfunction

  function bit ever_moved(tsp_pa_line_t pa);
    u64_t page;
    page = pa_page(pa);
    foreach (moves[i]) if (moves[i].has_page(page)) return 1'b1;
    return 1'b0;
  endfunction

  // every slice that may write or read memory for the line
  function bit home_ok(tsp_pa_line_t pa, int unsigned slice);
    u64_t page;
    if (slice == home_slice(pa)) return 1'b1;
    page = pa_page(pa);
    foreach (moves[i])
      if (moves[i].has_page(page) && (moves[i].src_slice() == slice || moves[i].dst_slice() == slice)) return 1'b1;
    return 1'b0;
  endfunction

  // The sets of the page under both names leave exact tracking: line moves,
  // installs and held requests meet other requests in an order the ports do not show.
  function void page_inexact(u64_t page, tsp_color_t color);
    for (int l = 0; l < LINES_PER_PAGE; l++) begin
      tsp_pa_line_t pa;
      tsp_line_t    line;
      tsp_ref_set   set;
      pa = page_line(page, l);
      line = pa_to_line(pa, color);
      set = get_set(line_slice(line), line_set(line));
      set.exact = 1'b0;
      inexact_pa[pa_key(pa)] = 1'b1;
      counters_exact[line_slice(line)] = 1'b0;
    end
  endfunction

  // ==========================================================================
  // Translation-table state at the engine's acceptance of a MIGRATE
  // ==========================================================================
  // The engine decides BUSY_PAGE, BAD_ARG, NO_VICTIM and the need for a victim
  // move when it accepts the MIGRATE, from the TT set as it stands then. The
  // ports show the events that change the set only as windows: the accept
  // falls between the push and the move's first sign in a slice, RELEASE ends
  // after S has the last rename answer and before the first TtResp of the new
  // color, and a completion is handed to the completion queue after S has the
  // last RenameAck and before software reads it. Where a window overlaps the
  // accept, both outcomes are kept and the completion picks one.
  function int came_before(longint event_lo, longint event_hi, longint accept_lo, longint accept_hi);
    if (event_hi <= accept_lo) return 1;
    if (event_lo >= accept_hi) return 0;
    return MAYBE;
  endfunction

  function int merge3(int a, int b);
    return a == b ? a : MAYBE;
  endfunction

  function int and3(int a, int b);
    if (a == 0 || b == 0) return 0;
    if (a == 1 && b == 1) return 1;
    return MAYBE;
  endfunction

  function int not3(int a);
    return a == MAYBE ? MAYBE : 1 - a;
  endfunction

  function void release_window(tsp_ref_move m, longint now, output longint lo, output longint hi);
    lo = m.answered >= 0 ? m.answered : now;
    hi = m.release_by >= 0 ? m.release_by : m.done >= 0 ? m.done : NEVER_CYCLE;
  endfunction

  function void handover_window(tsp_ref_move m, longint now, output longint lo, output longint hi);
    lo = m.fenced >= 0 ? m.fenced : now;
    hi = m.done >= 0 ? m.done : NEVER_CYCLE;
  endfunction

  // the owner's new take of the TT set after its victim move: after the
  // victim's last RenameAck, before any sign of the owner in a slice
  function void retry_window(tsp_ref_move owner, tsp_ref_move v, longint now, output longint lo, output longint hi);
    lo = v.fenced >= 0 ? v.fenced : now;
    hi = owner.done >= 0 ? owner.done : NEVER_CYCLE;
    if (owner.held_from >= 0 && owner.held_from < hi) hi = owner.held_from;
    if (owner.renamed >= 0 && owner.renamed < hi) hi = owner.renamed;
    if (lo > hi) lo = hi;
  endfunction

  // the accept of a move and of its victim move: after the push, before any sign in a slice
  function void accept_window(tsp_ref_move m, longint now, bit completed, output longint lo, output longint hi);
    lo = m.retry_lo >= 0 ? m.retry_lo : m.pushed;
    hi = completed ? now : NEVER_CYCLE;
    if (m.held_from >= 0 && m.held_from < hi) hi = m.held_from;
    if (m.renamed >= 0 && m.renamed < hi) hi = m.renamed;
    if (m.victim_move != null && m.victim_move.done < 0) begin
      if (m.victim_move.held_from >= 0 && m.victim_move.held_from < hi) hi = m.victim_move.held_from;
      if (m.victim_move.renamed >= 0 && m.victim_move.renamed < hi) hi = m.victim_move.renamed;
    end
  endfunction

  // a move that took place with this page for certain
  function bit sure_move(tsp_ref_move m, u64_t page);
    return m.page == page && !m.unsure() && (m.allowed & MIG_REFUSALS) == '0;
  endfunction

  // the color a page holds once every move seen so far has ended
  function tsp_color_t color_after(u64_t page);
    tsp_color_t color;
    color = page_color(page);
    foreach (moves[i]) if (sure_move(moves[i], page)) color = moves[i].to;
    return color;
  endfunction

  // The states a page's TT entry may be in when the engine accepts the move at
  // index k of moves, as a set over (entry present, moving): bit 2 * present +
  // moving. An entry is created at the accept of a move from the page's own
  // color, or, when that move needs a victim, at the end of the victim's
  // RELEASE, whose freed entry it takes. It is freed at the end of RELEASE of
  // a move back to the page's own color. The moving mark ends with RELEASE.
  // For the retry of an owner, skip holds the owner and its open victim move,
  // and the moves from index late on may have been accepted after the retry.
  function bit [3:0] tt_page_states(u64_t page, int k, longint accept_lo, longint accept_hi, longint now,
                                    output int unsigned created_seq, input tsp_ref_move skip = null,
                                    input int late = -1);
    bit [3:0]   states;
    tsp_color_t home;
    home = tsp_color_t'(page);
    states = 4'b0001;
    created_seq = 0;
    for (int i = 0; i < k; i++) begin
      tsp_ref_move m;
      longint      lo;
      longint      hi;
      int          released;
      int          taken;
      int          accepted;
      bit [3:0]    next;
      m = moves[i];
      if (!m.has_page(page)) continue;
      if (skip != null && (m == skip || m == skip.victim_move && m.done < 0)) continue;
      accepted = 1;
      if (late >= 0 && i >= late) begin
        accept_window(m.victim ? m.owner_move : m, now, 1'b0, lo, hi);
        accepted = came_before(lo, hi, accept_lo, accept_hi);
        if (accepted == 0) continue;
      end
      release_window(m, now, lo, hi);
      released = came_before(lo, hi, accept_lo, accept_hi);
      taken = 1;
      if (!m.victim && m.to != home && m.from == home) begin
        if (m.victim_move != null) begin
          retry_window(m, m.victim_move, now, lo, hi);
          taken = came_before(lo, hi, accept_lo, accept_hi);
          if (m.victim_move.optional) taken = merge3(1, taken);
        end
        created_seq = m.seq;
      end
      next = '0;
      for (int r = 0; r < 2; r++)
        for (int t = 0; t < 2; t++) begin
          bit present;
          if (!(released == MAYBE || released == r) || !(taken == MAYBE || taken == t)) continue;
          // the victim's entry is freed before the page's own RELEASE can end
          if (r == 1 && t == 0) continue;
          if (m.victim || m.to == home) present = (r == 0);
          else if (m.from != home) present = 1'b1;
          else present = (t == 1);
          next[2 * present + (r == 0)] = 1'b1;
        end
      states = sure_move(m, page) && accepted == 1 ? next : states | next;
    end
    return states;
  endfunction

  // what a TT lookup taken in [lo, hi] may find for the page, as a set over
  // (entry present, moving)
  function bit [3:0] tt_states_at(u64_t page, longint lo, longint hi);
    int unsigned created_seq;
    return tt_page_states(page, moves.size(), lo, hi, tsp_log::cycle, created_seq);
  endfunction

  function int present3(bit [3:0] states);
    if (states[1:0] == '0) return 1;
    if (states[3:2] == '0) return 0;
    return MAYBE;
  endfunction

  // present, not moving and return-permitted
  function int spare3(bit [3:0] states, int permit);
    if (permit == 0 || !states[2]) return 0;
    if (states == 4'b0100 && permit == 1) return 1;
    return MAYBE;
  endfunction

  // return-permitted bit of an entry created after command created_seq, before command seq
  // For a retry, a TT_PERMIT command after seq also counts when its completion
  // was read before sure_before, and may count when it was read later.
  function int permitted(u64_t page, int unsigned created_seq, int unsigned seq, longint sure_before = -1);
    int value;
    value = 0;
    if (permits.exists(page))
      foreach (permits[page][i]) begin
        if (permits[page][i].seq <= created_seq) continue;
        if (permits[page][i].seq < seq || permits[page][i].cycle < sure_before) value = permits[page][i].value;
        else if (sure_before >= 0 && value != int'(permits[page][i].value)) value = MAYBE;
      end
    return value;
  endfunction

  // Outcomes of a MIGRATE of page to dest, accepted in [accept_lo, accept_hi]
  // behind the first k moves, with the pages that may serve as its victim.
  function bit [4:0] migrate_outcomes(u64_t page, tsp_color_t dest, int k, int unsigned seq, longint accept_lo,
                                      longint accept_hi, longint now, output u64_t candidates[$],
                                      input tsp_ref_move skip = null, input int late = -1);
    bit [4:0]    out;
    int          busy;
    int          own_exists;
    int          fill;
    int          need;
    int unsigned created_seq;
    int unsigned full_sure;
    int unsigned full_maybe;
    int unsigned free_sure;
    int unsigned free_maybe;
    bit          bad_maybe;
    bit          seen[u64_t];
    tsp_color_t  color;
    out = '0;
    candidates.delete();

    // busy page and current color
    busy = 0;
    bad_maybe = 1'b0;
    color = page_color(page);
    for (int i = 0; i < k; i++) begin
      longint lo;
      longint hi;
      int     busy_now;
      if (!moves[i].has_page(page)) continue;
      if (skip != null && (moves[i] == skip || moves[i] == skip.victim_move && moves[i].done < 0)) continue;
      handover_window(moves[i], now, lo, hi);
      busy_now = not3(came_before(lo, hi, accept_lo, accept_hi));
      if (sure_move(moves[i], page)) begin
        busy = busy_now;
        color = moves[i].to;
      end else begin
        busy = merge3(busy, busy_now);
        if (moves[i].to == dest) bad_maybe = 1'b1;
      end
    end
    if (busy != 0) out[MIG_OUT_BUSY] = 1'b1;
    if (busy == 1) return out;
    if (dest == color) begin
      out[MIG_OUT_BAD_ARG] = 1'b1;
      return out;
    end
    if (bad_maybe) out[MIG_OUT_BAD_ARG] = 1'b1;

    // the set: full, and which entries may return
    own_exists = present3(tt_page_states(page, k, accept_lo, accept_hi, now, created_seq, skip, late));
    for (int i = 0; i < k; i++) begin
      u64_t pages[$];
      if (skip != null && (moves[i] == skip || moves[i] == skip.victim_move && moves[i].done < 0)) continue;
      pages = moves[i].candidates;
      pages.push_back(moves[i].page);
      foreach (pages[j]) begin
        bit [3:0] states;
        int       exists;
        int       spare;
        if (pages[j] == page || tt_set_of(pages[j]) != tt_set_of(page) || seen.exists(pages[j])) continue;
        seen[pages[j]] = 1'b1;
        states = tt_page_states(pages[j], k, accept_lo, accept_hi, now, created_seq, skip, late);
        exists = present3(states);
        spare = spare3(states, permitted(pages[j], created_seq, seq, skip != null ? accept_lo : -1));
        if (exists == 1) full_sure++;
        if (exists == MAYBE) full_maybe++;
        if (spare == 1) free_sure++;
        if (spare == MAYBE) free_maybe++;
        if (spare != 0) candidates.push_back(pages[j]);
        if (tsp_log::trace_moves)
          tsp_log::trace($sformatf("  set page %h states %b exists %0d spare %0d", pages[j], states, exists, spare));
      end
    end
    fill = full_sure >= 8 ? 1 : full_sure + full_maybe >= 8 ? MAYBE : 0;
    need = and3(not3(own_exists), fill);
    if (need != 1) out[MIG_OUT_OK] = 1'b1;
    if (need != 0) begin
      if (free_sure + free_maybe > 0) out[MIG_OUT_VICTIM] = 1'b1;
      if (free_sure == 0) out[MIG_OUT_NO_VICTIM] = 1'b1;
    end
    return out;
  endfunction

  // Outcomes of an owner's new take of the TT set after its victim move. The
  // moves pushed after the owner may have been accepted before it.
  function bit [4:0] retry_outcomes(tsp_ref_move owner, longint lo, longint hi, longint now, output u64_t candidates[$]);
    int late;
    bit [4:0] out;
    late = -1;
    foreach (moves[i]) if (moves[i] == owner) late = i + 1;
    out = migrate_outcomes(owner.page, owner.to, moves.size(), owner.seq, lo, hi, now, candidates, owner, late);
    out &= (5'b1 << MIG_OUT_OK) | (5'b1 << MIG_OUT_VICTIM) | (5'b1 << MIG_OUT_NO_VICTIM);
    if (out == '0) out = 5'b1 << MIG_OUT_OK;
    return out;
  endfunction

  // A victim move has completed: its owner takes the set again, and may need
  // another victim move or complete NO_VICTIM.
  function void owner_retry(tsp_ref_move owner, tsp_ref_move v, longint cycle);
    bit [4:0]    out;
    u64_t        candidates[$];
    longint      lo;
    longint      hi;
    tsp_ref_move v2;
    owner.retry_lo = v.fenced;
    owner.done_victim = v;
    accept_window(owner, cycle, 1'b0, lo, hi);
    out = retry_outcomes(owner, lo, hi, cycle, candidates);
    owner.allowed = out;
    if (tsp_log::trace_moves)
      tsp_log::trace($sformatf("retry tag %h from %0d outcomes %b candidates %p", owner.tag, lo, out, candidates));
    if ($countones(out) > 1) open_outcomes++;
    if (!out[MIG_OUT_VICTIM]) return;
    v2 = new();
    v2.tag = owner.tag;
    v2.victim = 1'b1;
    v2.optional = (out & ~(5'b1 << MIG_OUT_VICTIM)) != '0;
    v2.candidates = candidates;
    v2.owner_cands = candidates;
    v2.again = 1'b1;
    v2.owner_move = owner;
    v2.pushed = owner.retry_lo;
    v2.seq = owner.seq;
    if (candidates.size() == 1) resolve_victim(v2, candidates[0]);
    foreach (candidates[i]) page_inexact(candidates[i], color_after(candidates[i]));
    foreach (candidates[i]) page_inexact(candidates[i], tsp_color_t'(candidates[i]));
    owner.victim_move = v2;
    // ahead of its owner, so that the victim's completion finds it first
    foreach (moves[i])
      if (moves[i] == owner) begin
        moves.insert(i, v2);
        break;
      end
  endfunction

  function tsp_cpl_status_e refusal_status(bit [4:0] out);
    if (out[MIG_OUT_BUSY]) return CPL_BUSY_PAGE;
    if (out[MIG_OUT_BAD_ARG]) return CPL_BAD_ARG;
    return CPL_NO_VICTIM;
  endfunction

  // A MIGRATE pushed by software. Returns its status when the model knows
  // it will be refused, else OK (which also stands for VICTIM_MOVED followed
  // by OK, and for an outcome that the completion decides).
  function tsp_cpl_status_e migrate_pushed(int unsigned tag, u64_t page, tsp_color_t dest, longint cycle);
    bit [4:0]    out;
    u64_t        candidates[$];
    tsp_ref_move m;
    cmd_seq++;
    if (tsp_log::trace_moves) tsp_log::trace($sformatf("push tag %h page %h to %h", tag, page, dest));
    out = migrate_outcomes(page, dest, moves.size(), cmd_seq, cycle, NEVER_CYCLE, cycle, candidates);
    if (tsp_log::trace_moves)
      tsp_log::trace($sformatf("push tag %h outcomes %b candidates %p", tag, out, candidates));
    if ((out & ~MIG_REFUSALS) == '0 && $countones(out) == 1) return refusal_status(out);
    if ($countones(out) > 1) open_outcomes++;
    m = new();
    m.tag = tag;
    m.page = page;
    m.from = color_after(page);
    m.to = dest;
    m.pushed = cycle;
    m.seq = cmd_seq;
    m.allowed = out;
    if ((out & MIG_REFUSALS) == '0)
      foreach (moves[i])
        if (moves[i].done < 0 && moves[i].from == m.to && moves[i].to == m.from) begin
          moves[i].swap = 1'b1;
          m.swap = 1'b1;
        end
    if (out[MIG_OUT_VICTIM]) begin
      tsp_ref_move v;
      v = new();
      v.tag = tag;
      v.victim = 1'b1;
      v.optional = (out & ~(5'b1 << MIG_OUT_VICTIM)) != '0;
      v.candidates = candidates;
      v.owner_cands = candidates;
      v.owner_move = m;
      v.pushed = cycle;
      v.seq = cmd_seq;
      if (candidates.size() == 1) resolve_victim(v, candidates[0]);
      foreach (candidates[i]) page_inexact(candidates[i], color_after(candidates[i]));
      foreach (candidates[i]) page_inexact(candidates[i], tsp_color_t'(candidates[i]));
      m.victim_move = v;
      moves.push_back(v);
    end
    page_inexact(page, m.from);
    page_inexact(page, m.to);
    moves.push_back(m);
    return CPL_OK;
  endfunction

  function void resolve_victim(tsp_ref_move v, u64_t page);
    v.page = page;
    v.from = color_after(page);
    v.to = tsp_color_t'(page);
    v.candidates.delete();
    v.candidates.push_back(page);
  endfunction

  // a victim move seen in a slice takes place, so its owner needs it
  function void victim_certain(tsp_ref_move v);
    if (!v.optional) return;
    v.optional = 1'b0;
    if (v.owner_move != null) v.owner_move.allowed = 5'b1 << MIG_OUT_VICTIM;
  endfunction

  function void drop_move(tsp_ref_move m);
    for (int i = moves.size() - 1; i >= 0; i--) if (moves[i] == m) moves.delete(i);
  endfunction

  // ==========================================================================
  // Owner of a victim move
  // ==========================================================================
  // Open MIGRATE commands of one TT set can have victim moves among the same
  // pages. The ports name the owner of a victim move only by the completion
  // tag and by the context in the SnpRename's snp_tag, so a rename or Retry of
  // such a page stays with any MIGRATE that may own it until one of these
  // settles it. A MIGRATE keeps one context from its accept to its completion.

  // the owner has started its own move, so a victim move of it that no slice
  // has shown yet will not take place
  function bit victim_dead(tsp_ref_move m);
    return m.victim && m.done < 0 && m.renamed < 0 && m.held_from < 0 && m.resolved_at < 0 &&
           m.owner_move != null && (m.owner_move.held_from >= 0 || m.owner_move.renamed >= 0);
  endfunction

  function bit started_before(tsp_ref_move owner, longint cycle);
    return owner.held_from >= 0 && owner.held_from < cycle || owner.renamed >= 0 && owner.renamed < cycle;
  endfunction

  function bit owner_may_take(tsp_ref_move owner, int ctx, longint cycle);
    if (owner == null || owner.done >= 0) return 1'b0;
    if (ctx >= 0 && owner.ctx >= 0 && owner.ctx != ctx) return 1'b0;
    return !started_before(owner, cycle);
  endfunction

  function bit owner_may_pick(tsp_ref_move v, u64_t page);
    foreach (v.owner_cands[i]) if (v.owner_cands[i] == page) return 1'b1;
    return 1'b0;
  endfunction

  // The open victim moves of other MIGRATE commands that may own x's page
  // instead: one not shown in a slice yet, or one shown whose owner is open
  // too and whose page x's owner may own in exchange.
  function void other_owners(tsp_ref_move x, output tsp_ref_move others[$]);
    others.delete();
    foreach (moves[i]) begin
      tsp_ref_move y;
      y = moves[i];
      if (y == x || !y.victim || y.done >= 0 || y.tag == x.tag) continue;
      if (y.pushed > x.resolved_at || !owner_may_take(y.owner_move, x.rename_ctx, x.resolved_at)) continue;
      if (!owner_may_pick(y, x.page)) continue;
      if (y.renamed >= 0 || y.resolved_at >= 0) begin
        if (!y.owner_open || !owner_may_pick(x, y.page) || x.pushed > y.resolved_at) continue;
        if (!owner_may_take(x.owner_move, y.rename_ctx, y.resolved_at)) continue;
      end
      others.push_back(y);
    end
  endfunction

  // Hand the page's move x over to the MIGRATE of y: each takes the other's
  // owner and place in moves, and y again stands for any page of its new owner.
  function void swap_owners(tsp_ref_move x, tsp_ref_move y);
    int unsigned tag;
    tsp_ref_move owner;
    longint      pushed;
    int unsigned seq;
    bit          optional;
    bit          again;
    u64_t        cands[$];
    int          ix;
    int          iy;
    if (tsp_log::trace_moves)
      tsp_log::trace($sformatf("victim page %h passes from tag %h to tag %h", x.page, x.tag, y.tag));
    tag = x.tag;
    owner = x.owner_move;
    pushed = x.pushed;
    seq = x.seq;
    optional = x.optional;
    again = x.again;
    cands = x.owner_cands;
    x.tag = y.tag;
    x.owner_move = y.owner_move;
    x.pushed = y.pushed;
    x.seq = y.seq;
    x.optional = y.optional;
    x.again = y.again;
    x.owner_cands = y.owner_cands;
    y.tag = tag;
    y.owner_move = owner;
    y.pushed = pushed;
    y.seq = seq;
    y.optional = optional;
    y.again = again;
    y.owner_cands = cands;
    x.owner_move.victim_move = x;
    y.owner_move.victim_move = y;
    ix = -1;
    iy = -1;
    foreach (moves[i]) begin
      if (moves[i] == x) ix = i;
      if (moves[i] == y) iy = i;
    end
    moves[ix] = y;
    moves[iy] = x;
    if (y.renamed >= 0 || y.resolved_at >= 0) return;

    // x's page cannot serve y's new owner too, because it loses its entry
    y.candidates.delete();
    foreach (y.owner_cands[i]) if (y.owner_cands[i] != x.page) y.candidates.push_back(y.owner_cands[i]);
    if (y.candidates.size() == 0 && y.optional) begin
      y.owner_move.victim_move = y.owner_move.done_victim;
      if ((y.owner_move.allowed & ~(5'b1 << MIG_OUT_VICTIM)) != '0) y.owner_move.allowed[MIG_OUT_VICTIM] = 1'b0;
      drop_move(y);
      return;
    end
    if (y.candidates.size() == 0) y.candidates = y.owner_cands;
    if (y.candidates.size() == 1) resolve_victim(y, y.candidates[0]);
  endfunction

  function void owner_settled(tsp_ref_move x);
    x.owner_open = 1'b0;
    if (x.rename_ctx >= 0 && x.owner_move.ctx < 0) x.owner_move.ctx = x.rename_ctx;
    victim_certain(x);
    if (tsp_log::trace_moves) tsp_log::trace($sformatf("owner settled: %s", x.describe()));
  endfunction

  // x's page was seen renamed or retried at cycle
  function void victim_seen(tsp_ref_move x, u64_t page, longint cycle, int ctx);
    tsp_ref_move others[$];
    if (x.candidates.size() > 1) resolve_victim(x, page);
    if (x.resolved_at < 0) x.resolved_at = cycle;
    if (ctx >= 0) x.rename_ctx = ctx;
    if (!x.owner_open) begin
      other_owners(x, others);
      if (others.size() > 0) begin
        x.owner_open = 1'b1;
        owner_opens++;
        if (tsp_log::trace_moves)
          tsp_log::trace($sformatf("victim page %h may belong to %0d more MIGRATE commands", page, others.size()));
      end
    end
  endfunction

  // Settle what the ports now decide: an owner that may not own its victim
  // move hands it over, one that is left alone keeps it, and a victim move
  // that can no longer take place is dropped.
  function string review_victims();
    for (int pass = 0; pass < 2; pass++)
      foreach (moves[i]) begin
        tsp_ref_move x;
        tsp_ref_move others[$];
        x = moves[i];
        if (!x.owner_open || x.done >= 0) continue;
        other_owners(x, others);
        if (!owner_may_take(x.owner_move, x.rename_ctx, x.resolved_at)) begin
          if (others.size() == 0) return $sformatf("no open MIGRATE may own the %s", x.describe());
          swap_owners(x, others[0]);
          other_owners(x, others);
        end
        if (others.size() == 0) owner_settled(x);
      end
    for (int i = moves.size() - 1; i >= 0; i--) begin
      tsp_ref_move y;
      bit          partner;
      y = moves[i];
      if (!victim_dead(y) || !y.optional) continue;
      partner = 1'b0;
      foreach (moves[j])
        if (moves[j].owner_open && moves[j].done < 0) begin
          tsp_ref_move others[$];
          other_owners(moves[j], others);
          foreach (others[k]) if (others[k] == y) partner = 1'b1;
        end
      if (partner) continue;
      if (tsp_log::trace_moves) tsp_log::trace($sformatf("dropped, owner started: %s", y.describe()));
      y.owner_move.victim_move = y.owner_move.done_victim;
      if ((y.owner_move.allowed & ~(5'b1 << MIG_OUT_VICTIM)) != '0) y.owner_move.allowed[MIG_OUT_VICTIM] = 1'b0;
      moves.delete(i);
    end
    return "";
  endfunction

  // A completion names the owner of an open victim move: VICTIM_MOVED of its
  // page with the tag of its MIGRATE, or another status of the MIGRATE it was
  // given to, which then never needed it.
  function string claim_victim(int unsigned tag, tsp_cpl_status_e status, bit [31:0] result, bit [31:0] result2);
    tsp_ref_move x;
    tsp_ref_move others[$];
    u64_t        vpage;
    vpage = {u64_t'(result2[3:0]), result};
    foreach (moves[i])
      if (moves[i].victim && moves[i].done < 0 && moves[i].owner_open &&
          (status == CPL_VICTIM_MOVED ? moves[i].page == vpage : moves[i].tag == tag))
        x = moves[i];
    if (x == null) return "";
    other_owners(x, others);
    if (status == CPL_VICTIM_MOVED) begin
      if (x.tag != tag)
        foreach (others[i])
          if (others[i].tag == tag) begin
            swap_owners(x, others[i]);
            break;
          end
      if (x.tag == tag) owner_settled(x);
      return "";
    end
    if (others.size() == 0) return "";
    swap_owners(x, others[0]);
    return review_victims();
  endfunction

  // SnpRename seen at slice s; returns the move it belongs to, or null. A move
  // known to be of the page goes ahead of a victim move that only may be, and
  // a MIGRATE whose context is known takes only renames of that context.
  function tsp_ref_move rename_seen(int unsigned s, tsp_dn_msg_t msg, longint cycle);
    u64_t        page;
    int          ctx;
    tsp_ref_move m;
    page = pa_page(line_to_pa(msg.line));
    ctx = int'(msg.snp_tag.entry[1:0]);
    for (int pass = 0; pass < 2 && m == null; pass++)
      foreach (moves[i]) begin
        tsp_ref_move c;
        tsp_ref_move owner;
        tsp_color_t  from;
        c = moves[i];
        if (c.done >= 0 || c.renamed >= 0 || !c.has_page(page) || victim_dead(c)) continue;
        if ((pass == 0) == (c.victim && c.candidates.size() > 1)) continue;
        owner = c.victim ? c.owner_move : c;
        if (owner != null && owner.ctx >= 0 && owner.ctx != ctx) continue;
        from = move_from(c, page);
        if (line_color(msg.line) != from || s != int'(from) / COLORS_PER_SLICE) continue;
        m = c;
        break;
      end
    if (m == null) return null;
    if (m.victim) begin
      victim_seen(m, page, cycle, ctx);
      if (!m.owner_open) owner_settled(m);
    end else begin
      if (m.ctx < 0) m.ctx = ctx;
      // A MIGRATE that has started is never refused, so one that needs no
      // victim move is settled here and a later MIGRATE of the page starts from its color.
      if (!m.allowed[MIG_OUT_VICTIM] && m.allowed[MIG_OUT_OK]) m.allowed = 5'b1 << MIG_OUT_OK;
    end
    m.renamed = cycle;
    if (tsp_log::trace_moves) tsp_log::trace($sformatf("SnpRename tag %h for the %s", msg.snp_tag, m.describe()));
    m.rename_tag = int'(msg.snp_tag);
    return m;
  endfunction

  // the open rename of slice s with tag snp_tag that core src has not yet
  // answered (fence clear: on SRSP, fence set: on REQ)
  local function tsp_ref_move rename_owed(int unsigned s, tsp_snp_tag_t snp_tag, int unsigned src, bit fence);
    foreach (moves[i]) begin
      tsp_ref_move m;
      m = moves[i];
      if (m.renamed < 0 || m.rename_tag != int'(snp_tag) || m.src_slice() != s) continue;
      if (fence ? m.fences[src] : m.answers[src]) continue;
      return m;
    end
    return null;
  endfunction

  // rename answer accepted on SRSP at slice s; returns an empty string if expected
  function string rename_answer(int unsigned s, tsp_srsp_msg_t msg, longint cycle);
    tsp_ref_move m;
    m = rename_owed(s, msg.snp_tag, msg.src, 1'b0);
    if (m == null)
      return $sformatf("rename answer from core %0d tag %h at slice %0d with no SnpRename owed", msg.src, msg.snp_tag, s);
    if (msg.has_data || msg.poison != '0 || msg.data != '0)
      return $sformatf("rename answer from core %0d for the %s carries data", msg.src, m.describe());
    m.answers[msg.src] = 1'b1;
    if (m.answers == '1) begin
      m.answered = cycle;
      if (tsp_log::trace_moves) tsp_log::trace($sformatf("answered: %s", m.describe()));
    end
    return "";
  endfunction

  // RenameAck (fence) accepted on REQ at slice s; returns an empty string if expected
  function string rename_ack(int unsigned s, tsp_req_msg_t req, longint cycle);
    tsp_ref_move m;
    m = rename_owed(s, req.snp_tag, req.src, 1'b1);
    if (m == null)
      return $sformatf("RenameAck from core %0d tag %h at slice %0d with no SnpRename owed", req.src, req.snp_tag, s);
    if (line_page(req.line) != line_page(pa_to_line(page_line(m.page, 0), m.from)))
      return $sformatf("RenameAck from core %0d names line %h, not the old name of the %s", req.src, req.line, m.describe());
    m.fences[req.src] = 1'b1;
    if (m.fences == '1) begin
      m.fenced = cycle;
      if (tsp_log::trace_moves) tsp_log::trace($sformatf("fenced: %s", m.describe()));
    end
    return "";
  endfunction

  // The first completion of a MIGRATE whose outcome the push left open: the
  // outcomes are taken again with the accept window the completion closes.
  // A refusal drops the move; done_move is then null.
  function string migrate_settle(tsp_ref_move owner, tsp_cpl_status_e status, bit [31:0] result,
                                 bit [31:0] result2, longint cycle, output bit refused);
    bit [4:0]    out;
    u64_t        candidates[$];
    longint      lo;
    longint      hi;
    int          k;
    tsp_ref_move v;
    refused = 1'b0;
    v = owner.victim_move;
    if (v != null && v.done >= 0) v = null;
    accept_window(owner, cycle, 1'b1, lo, hi);
    if (owner.retry_lo >= 0) out = retry_outcomes(owner, lo, hi, cycle, candidates);
    else begin
      k = -1;
      foreach (moves[i]) if (k < 0 && (moves[i] == owner || moves[i] == v)) k = i;
      out = migrate_outcomes(owner.page, owner.to, k, owner.seq, lo, hi, cycle, candidates);
    end
    if (tsp_log::trace_moves)
      tsp_log::trace($sformatf("settle tag %h %s accept [%0d, %0d] outcomes %b candidates %p", owner.tag, status.name(),
                               lo, hi, out, candidates));
    owner.settled = out;
    case (status)
      CPL_VICTIM_MOVED: begin
        u64_t vpage;
        bit   found;
        vpage = {u64_t'(result2[3:0]), result};
        if (!out[MIG_OUT_VICTIM] || v == null)
          return $sformatf("%s completed VICTIM_MOVED (page %h), model outcomes %b", owner.describe(), vpage, out);
        found = 1'b0;
        foreach (candidates[i]) if (candidates[i] == vpage) found = 1'b1;
        if (!found)
          return $sformatf("victim page %h of the %s was not a permitted entry of the set that is not moving",
                           vpage, owner.describe());
        victim_certain(v);
      end
      CPL_OK: begin
        if (!out[MIG_OUT_OK])
          return $sformatf("%s completed OK without a victim move, model outcomes %b", owner.describe(), out);
        if (v != null) begin
          if (v.renamed >= 0) return $sformatf("%s completed OK before its victim move", owner.describe());
          drop_move(v);
          owner.victim_move = owner.done_victim;
        end
        owner.allowed = 5'b1 << MIG_OUT_OK;
      end
      CPL_BUSY_PAGE, CPL_BAD_ARG, CPL_NO_VICTIM: begin
        if (!(status == CPL_BUSY_PAGE && out[MIG_OUT_BUSY] || status == CPL_BAD_ARG && out[MIG_OUT_BAD_ARG] ||
              status == CPL_NO_VICTIM && out[MIG_OUT_NO_VICTIM]))
          return $sformatf("MIGRATE of page %h to color %h completed %s, model outcomes %b", owner.page, owner.to,
                           status.name(), out);
        if (owner.renamed >= 0 || v != null && v.renamed >= 0)
          return $sformatf("%s completed %s after it had started", owner.describe(), status.name());
        if (v != null) drop_move(v);
        drop_move(owner);
        refused = 1'b1;
      end
      default: return $sformatf("%s completed %s", owner.describe(), status.name());
    endcase
    return "";
  endfunction

  // A completion read by software. Returns an empty string if it was expected.
  function string migrate_done(int unsigned tag, tsp_cpl_status_e status, bit [31:0] result, bit [31:0] result2,
                               longint cycle, output tsp_ref_move done_move);
    string why;
    done_move = null;
    if (tsp_log::trace_moves)
      tsp_log::trace($sformatf("completion tag %h %s result %h %h", tag, status.name(), result, result2));
    why = claim_victim(tag, status, result, result2);
    if (why != "") return why;
    foreach (moves[i])
      if (moves[i].done < 0 && moves[i].tag == tag) begin
        tsp_ref_move owner;
        bit          refused;
        owner = moves[i].victim ? moves[i].owner_move : moves[i];
        if ($countones(owner.allowed) <= 1) break;
        why = migrate_settle(owner, status, result, result2, cycle, refused);
        if (why != "" || refused) return why;
        break;
      end
    foreach (moves[i]) begin
      tsp_ref_move m;
      m = moves[i];
      if (m.done >= 0 || m.tag != tag) continue;
      done_move = m;
      if (m.victim) begin
        u64_t vpage;
        if (status != CPL_VICTIM_MOVED)
          return $sformatf("MIGRATE tag %h completed %s before its victim move", tag, status.name());
        vpage = {u64_t'(result2[3:0]), result};
        if (!m.has_page(vpage)) return $sformatf("victim page %h was not a permitted entry of the set", vpage);
        if (m.candidates.size() > 1) resolve_victim(m, vpage);
        if (result2[15:8] != m.from)
          return $sformatf("victim page %h left color %h, model %h", vpage, result2[15:8], m.from);
        if (m.renamed < 0 || m.answered < 0 || m.fenced < 0)
          return $sformatf("victim move of page %h completed without its rename answers and RenameAcks", vpage);
        if (m.owner_open) return $sformatf("victim move of page %h completed with tag %h, which may not own it", vpage, tag);
        m.done = cycle;
        if (m.again) second_victims++;
        drop_page_snoops(vpage);
        tt_color.delete(vpage);
        tt_permit.delete(vpage);
        owner_retry(m.owner_move, m, cycle);
        return review_victims();
      end
      if (status != CPL_OK) return $sformatf("%s completed %s, expected OK", m.describe(), status.name());
      if (result[7:0] != m.from) return $sformatf("%s: result %h, expected the color it left", m.describe(), result);
      if (m.renamed < 0 || m.answered < 0)
        return $sformatf("%s completed without SnpRename and every rename answer", m.describe());
      if (m.fenced < 0)
        return $sformatf("%s completed before S had the RenameAck of cores %h", m.describe(), ~m.fences);
      m.done = cycle;
      drop_page_snoops(m.page);
      if (m.to == tsp_color_t'(m.page)) begin
        tt_color.delete(m.page);
        tt_permit.delete(m.page);
      end else begin
        if (!tt_color.exists(m.page)) tt_permit[m.page] = 1'b0;
        tt_color[m.page] = m.to;
      end
      return review_victims();
    end
    done_move = null;
    return $sformatf("completion tag %h status %s matches no move", tag, status.name());
  endfunction

  // A snoop expected for a request accepted before the move was pushed is not
  // sent when S holds the request and D serves it under the new name. Such an
  // expectation is dropped once the move has ended, so that it cannot be
  // matched after the page has returned to the old name.
  function void drop_page_snoops(u64_t page);
    foreach (exp_snoops[s])
      for (int i = exp_snoops[s].size() - 1; i >= 0; i--)
        if (pa_page(line_to_pa(exp_snoops[s][i].line)) == page) exp_snoops[s].delete(i);
  endfunction

  // A move that software gave up on (the design answered without moving).
  function void migrate_abandon(int unsigned tag, longint cycle);
    foreach (moves[i]) if (moves[i].done < 0 && moves[i].tag == tag) moves[i].done = cycle;
  endfunction

  function void permit(u64_t page, bit value);
    if (tsp_log::trace_moves) tsp_log::trace($sformatf("TT_PERMIT page %h %b, entry %b", page, value, tt_color.exists(page)));
    if (!tt_color.exists(page)) return;
    tt_permit[page] = value;
    cmd_seq++;
    permits[page].push_back('{seq: cmd_seq, value: value, cycle: tsp_log::cycle});
  endfunction

  // --------------------------------------------------------------------------
  // Allocation and eviction
  // --------------------------------------------------------------------------
  local function void evict(int unsigned slice, tsp_ref_way way);
    tsp_victim_rec_t rec;
    tsp_pa_line_t    pa;
    tsp_core_vec_t   targets;
    pa = line_to_pa(way.line);
    rec.pa = pa;
    rec.counted = way.dirty;
    targets = way.sharers;
    if (way.owner_valid) targets[way.owner] = 1'b1;
    rec.snooped = (targets != '0);
    if (way.dirty) exp_mem_wr[pa_key(pa)]++;
    if (targets != '0) begin
      tsp_exp_snoop_t s;
      s.op = DN_SNP_INV;
      s.line = way.line;
      s.targets = targets;
      s.victim = 1'b1;
      s.alloc_id = way.alloc_id;
      s.cycle = tsp_log::cycle;
      exp_snoops[slice].push_back(s);
    end
    rec.snoop_done = 1'b0;
    if (rec.counted || rec.snooped) victims[pa_key(pa)].push_back(rec);
    if (occ_color[slice][line_local_color(way.line)] > 0) occ_color[slice][line_local_color(way.line)]--;
    if (occ_part[slice][way.part] > 0) occ_part[slice][way.part]--;
    way.valid = 1'b0;
  endfunction

  // --------------------------------------------------------------------------
  // One request at its lookup in the home slice, in REQ arrival order
  // --------------------------------------------------------------------------
  // the response a request may get when its order against other requests is not known
  function tsp_exp_kind_e inexact_kind(tsp_req_op_e op);
    case (op)
      REQ_RD_SHARED: return EXP_ANY;
      REQ_RD_UNIQUE: return EXP_DATA_E;
      REQ_UPGRADE:   return EXP_ANY;
      default:       return EXP_ACK;
    endcase
  endfunction

  function tsp_expect_t lookup(int unsigned slice, tsp_req_msg_t req, longint cycle);
    tsp_expect_t   e;
    tsp_ref_set    set;
    tsp_ref_way    way;
    tsp_core_vec_t others;
    int            w;
    int unsigned   src;
    int unsigned   lcolor;
    tsp_req_op_e   op;

    e.valid = 1'b1;
    e.op = req.op;
    e.slice = slice;
    e.accept_cycle = cycle;
    e.exact = 1'b1;
    e.pa = line_to_pa(req.line);
    src = int'(req.src);
    op = req.op;

    if (op == REQ_RENAME_ACK) begin
      e.valid = 1'b0;
      return e;
    end
    if (op == REQ_TT_LOOKUP) begin
      e.kind = EXP_ANY;
      return e;
    end

    // partition check at ingress
    if (req_is_checked(op) && !part_allowed(req.part, line_color(req.line))) begin
      e.kind = EXP_ERROR;
      viol_count++;
      add_fault(FAULT_PART_VIOL, slice, src, req.part, req.line, 1'b1);
      return e;
    end

    if (int'(line_slice(req.line)) != slice)
      tsp_log::fail($sformatf("request for line %h reached slice %0d, not its home", req.line, slice));

    set = get_set(slice, line_set(req.line));
    lcolor = line_local_color(req.line);
    w = set.find(req.line);

    // the first lookup of a set with a broken way invalidates it and fails
    if (tag_ue_plan.exists(u64_t'(slice) * NUM_SETS + u64_t'(line_set(req.line)))) begin
      tag_ue_plan.delete(u64_t'(slice) * NUM_SETS + u64_t'(line_set(req.line)));
      if (w >= 0) begin
        if (occ_color[slice][lcolor] > 0) occ_color[slice][lcolor]--;
        if (occ_part[slice][set.ways[w].part] > 0) occ_part[slice][set.ways[w].part]--;
        set.ways[w].valid = 1'b0;
        set.ways[w].rrpv = RRPV_EVICT;
      end
      add_fault(FAULT_TAG_UE, slice, src, req.part, req.line, 1'b0);
      exp_faults[$].check_line = 1'b0;
      e.kind = EXP_ERROR;
      return e;
    end

    if (!set.exact || inexact_pa.exists(pa_key(e.pa))) begin
      e.exact = 1'b0;
      e.kind = inexact_kind(op);
      // a planned read error may or may not meet this request
      if (req_is_checked(op) && rd_err_plan.exists(pa_key(e.pa)) && rd_err_plan[pa_key(e.pa)] > 0) e.kind = EXP_ANY;
      return e;
    end

    // WriteBack and Evict
    if (op == REQ_WRITEBACK || op == REQ_EVICT) begin
      e.kind = EXP_ACK;
      e.hit = (w >= 0);
      if (w >= 0) begin
        way = set.ways[w];
        if (way.owner_valid && way.owner == src) begin
          if (op == REQ_WRITEBACK) way.dirty = 1'b1;
          way.owner_valid = 1'b0;
          way.sharers[src] = 1'b0;
        end
        if (promote_on_writeback) way.rrpv = RRPV_HIT;
      end
      return e;
    end

    // RdShared, RdUnique, Upgrade
    if (op == REQ_UPGRADE && !(w >= 0 && set.ways[w].sharers[src])) op = REQ_RD_UNIQUE;

    // A hit on a failing fill, or a miss whose victim depends on whether a
    // failing fill of the set has ended, depends on memory timing.
    if (set.fill_err_pending() && (w >= 0 ? set.ways[w].fill_err : set.victim_unaged() != set.victim_after_errors())) begin
      leave_exact(slice, set);
      return lookup(slice, req, cycle);
    end

    if (w >= 0) begin
      e.hit = 1'b1;
      hits[slice][lcolor]++;
      hit_log[slice][req.part].push_back(1'b1);
      if (log_lookups) lookup_log[slice].push_back('{req.line, 1'b1, cycle});
      way = set.ways[w];
      way.rrpv = RRPV_HIT;
      others = way.sharers;
      others[src] = 1'b0;
      if (way.owner_valid && way.owner != src) others[way.owner] = 1'b1;
      case (op)
        REQ_RD_SHARED: begin
          if (way.owner_valid && way.owner != src) begin
            tsp_core_vec_t t;
            t = '0;
            t[way.owner] = 1'b1;
            push_snoop(slice, DN_SNP_SHR, req.line, t, way.alloc_id);
            e.snooped = 1'b1;
            e.kind = EXP_DATA_S;
            way.owner_valid = 1'b0;
            way.sharers[src] = 1'b1;
          end else if (others == '0) begin
            e.kind = EXP_DATA_E;
            way.owner_valid = 1'b1;
            way.owner = src;
            way.sharers = '0;
            way.sharers[src] = 1'b1;
          end else begin
            e.kind = EXP_DATA_S;
            way.sharers[src] = 1'b1;
          end
        end
        default: begin
          if (others != '0) begin
            push_snoop(slice, DN_SNP_INV, req.line, others, way.alloc_id);
            e.snooped = 1'b1;
          end
          e.kind = (op == REQ_UPGRADE) ? EXP_ACK : EXP_DATA_E;
          way.owner_valid = 1'b1;
          way.owner = src;
          way.sharers = '0;
          way.sharers[src] = 1'b1;
        end
      endcase
      return e;
    end

    // miss: victim, memory read, Data E
    e.hit = 1'b0;
    misses[slice][lcolor]++;
    hit_log[slice][req.part].push_back(1'b0);
    if (log_lookups) lookup_log[slice].push_back('{req.line, 1'b0, cycle});
    w = set.victim();
    way = set.ways[w];
    if (way.fill_err) end_fill(slice, way);
    if (way.valid) evict(slice, way);
    exp_mem_rd[pa_key(e.pa)]++;
    way.valid = 1'b1;
    way.dirty = 1'b0;
    way.line = req.line;
    way.sharers = '0;
    way.sharers[src] = 1'b1;
    way.owner_valid = 1'b1;
    way.owner = src;
    way.rrpv = RRPV_INSERT;
    way.part = req.part;
    way.fill_err = 1'b0;
    way.alloc_id = ++alloc_count;
    occ_color[slice][lcolor]++;
    occ_part[slice][req.part]++;
    e.kind = EXP_DATA_E;

    // a failing fill holds its way, valid and busy, until the Error pass
    if (rd_err_plan.exists(pa_key(e.pa)) && rd_err_plan[pa_key(e.pa)] > 0) begin
      rd_err_plan[pa_key(e.pa)]--;
      e.kind = EXP_ERROR;
      add_fault(FAULT_MEM_RD_ERR, slice, src, req.part, req.line, 1'b0);
      way.sharers = '0;
      way.owner_valid = 1'b0;
      way.fill_err = 1'b1;
    end
    return e;
  endfunction

  // --------------------------------------------------------------------------
  // Failing fills
  // --------------------------------------------------------------------------
  local function void end_fill(int unsigned slice, tsp_ref_way way);
    if (occ_color[slice][line_local_color(way.line)] > 0) occ_color[slice][line_local_color(way.line)]--;
    if (occ_part[slice][way.part] > 0) occ_part[slice][way.part]--;
    way.valid = 1'b0;
    way.fill_err = 1'b0;
    way.rrpv = RRPV_EVICT;
  endfunction

  // The pass that sends the Error response of a failing fill frees its way.
  function void fill_error(int unsigned slice, tsp_pa_line_t pa);
    tsp_line_t  line;
    tsp_ref_set set;
    int         w;
    line = name_of(pa);
    set = get_set(slice, line_set(line));
    w = set.find(line);
    if (w >= 0 && set.ways[w].fill_err) end_fill(slice, set.ways[w]);
  endfunction

  local function void leave_exact(int unsigned slice, tsp_ref_set set);
    set.exact = 1'b0;
    counters_exact[slice] = 1'b0;
  endfunction

  local function void push_snoop(int unsigned slice, tsp_dn_op_e op, tsp_line_t line,
                                 tsp_core_vec_t targets, longint alloc_id);
    tsp_exp_snoop_t s;
    s.op = op;
    s.line = line;
    s.targets = targets;
    s.victim = 1'b0;
    s.alloc_id = alloc_id;
    s.cycle = tsp_log::cycle;
    exp_snoops[slice].push_back(s);
  endfunction

  // --------------------------------------------------------------------------
  // I/O requests: their order against mesh requests is not visible at the
  // ports, so the set leaves exact tracking
  // --------------------------------------------------------------------------
  function void io_access(tsp_pa_line_t pa);
    tsp_line_t line;
    tsp_ref_set set;
    line = name_of(pa);
    set = get_set(line_slice(line), line_set(line));
    set.exact = 1'b0;
    inexact_pa[pa_key(pa)] = 1'b1;
    counters_exact[line_slice(line)] = 1'b0;
  endfunction

  // An I/O line request that the test has ordered against every other request
  // of its set, looked up when its burst is accepted. A partial write that
  // misses is filled at RRPV 2 and keeps that value when it merges on its
  // replay. Anything the model cannot order falls back to io_access.
  function void io_lookup(tsp_pa_line_t pa, bit write, tsp_byte_mask_t strb, int unsigned part);
    tsp_line_t     line;
    tsp_ref_set    set;
    tsp_ref_way    way;
    tsp_core_vec_t targets;
    int unsigned   slice;
    int unsigned   lcolor;
    u64_t          set_key;
    int            w;

    line = name_of(pa);
    slice = line_slice(line);
    set_key = u64_t'(slice) * NUM_SETS + u64_t'(line_set(line));
    set = get_set(slice, line_set(line));
    if (!pa_exact(pa) || !part_allowed(part, line_color(line)) || tag_ue_plan.exists(set_key) ||
        set.fill_err_pending() || (rd_err_plan.exists(pa_key(pa)) && rd_err_plan[pa_key(pa)] > 0) || ever_moved(pa)) begin
      io_access(pa);
      return;
    end
    lcolor = line_local_color(line);
    w = set.find(line);

    // hit
    if (w >= 0) begin
      hits[slice][lcolor]++;
      hit_log[slice][part].push_back(1'b1);
      if (log_lookups) lookup_log[slice].push_back('{line, 1'b1, tsp_log::cycle});
      way = set.ways[w];
      way.rrpv = RRPV_HIT;
      targets = way.sharers;
      if (way.owner_valid) targets[way.owner] = 1'b1;
      if (write) begin
        if (targets != '0) push_snoop(slice, DN_SNP_INV, line, targets, way.alloc_id);
        way.sharers = '0;
        way.owner_valid = 1'b0;
        way.dirty = 1'b1;
      end else if (way.owner_valid) begin
        targets = '0;
        targets[way.owner] = 1'b1;
        push_snoop(slice, DN_SNP_SHR, line, targets, way.alloc_id);
        way.sharers[way.owner] = 1'b1;
        way.owner_valid = 1'b0;
      end
      return;
    end

    // miss: a full write needs no fetch
    misses[slice][lcolor]++;
    hit_log[slice][part].push_back(1'b0);
    if (log_lookups) lookup_log[slice].push_back('{line, 1'b0, tsp_log::cycle});
    w = set.victim();
    way = set.ways[w];
    if (way.valid) evict(slice, way);
    if (!(write && strb == '1)) exp_mem_rd[pa_key(pa)]++;
    way.valid = 1'b1;
    way.dirty = write;
    way.line = line;
    way.sharers = '0;
    way.owner_valid = 1'b0;
    way.rrpv = RRPV_INSERT;
    way.part = part;
    way.fill_err = 1'b0;
    way.alloc_id = ++alloc_count;
    occ_color[slice][lcolor]++;
    occ_part[slice][part]++;
  endfunction

  // --------------------------------------------------------------------------
  // Snoops at DN and their responses
  // --------------------------------------------------------------------------
  // Finds the expected snoop for a DN snoop message; returns 0 if none matched.
  // alloc_id is the allocation the snoop was sent for, -1 if no snoop matched.
  // found is clear when a snoop of a line without exact tracking matched
  // nothing, so that the caller checks its targets against bounds.
  function bit match_snoop(int unsigned slice, tsp_dn_msg_t msg, output bit victim, output string why,
                           output longint alloc_id, output bit found);
    victim = 1'b0;
    why = "";
    alloc_id = -1;
    found = 1'b0;
    matched_cycle = -1;
    for (int i = 0; i < exp_snoops[slice].size(); i++) begin
      if (exp_snoops[slice][i].line == msg.line && exp_snoops[slice][i].op == msg.op) begin
        if (exp_snoops[slice][i].targets != msg.target)
          why = $sformatf("targets %h, expected %h", msg.target, exp_snoops[slice][i].targets);
        victim = exp_snoops[slice][i].victim;
        alloc_id = exp_snoops[slice][i].alloc_id;
        matched_cycle = exp_snoops[slice][i].cycle;
        exp_snoops[slice].delete(i);
        found = 1'b1;
        return (why == "");
      end
    end
    if (!pa_exact(line_to_pa(msg.line))) return 1'b1;
    why = "no such snoop expected";
    return 1'b0;
  endfunction

  // dirty data returned by a core for a snoop sent for allocation alloc_id (-1 if not known)
  function void snoop_data(int unsigned slice, tsp_line_t line, bit victim, longint alloc_id);
    tsp_pa_line_t pa;
    tsp_ref_set   set;
    int           w;
    pa = line_to_pa(line);
    set = get_set(slice, line_set(line));
    w = set.find(line);
    // the data belongs to the copy the snoop was sent for, which may have been
    // evicted, and the line allocated again and snooped again, before the answer
    if (!victim && w >= 0 && (alloc_id < 0 || alloc_id == set.ways[w].alloc_id)) begin
      set.ways[w].dirty = 1'b1;
      return;
    end
    // a victim, or a line the model has already evicted, writes memory once
    if (victims.exists(pa_key(pa)) && victims[pa_key(pa)].size() > 0) begin
      int i;
      i = -1;
      if (victim) begin
        for (int j = 0; j < victims[pa_key(pa)].size(); j++)
          if (victims[pa_key(pa)][j].snooped && !victims[pa_key(pa)][j].snoop_done) begin
            i = j;
            break;
          end
      end else i = victims[pa_key(pa)].size() - 1;
      if (i >= 0 && !victims[pa_key(pa)][i].counted) begin
        victims[pa_key(pa)][i].counted = 1'b1;
        exp_mem_wr[pa_key(pa)]++;
      end
      return;
    end
    if (pa_exact(pa))
      tsp_log::fail($sformatf("slice %0d: snoop data for line %h that the model does not hold", slice, line));
  endfunction

  // every core answered a victim's back-invalidation
  function void victim_snoop_done(tsp_line_t line);
    u64_t k;
    k = pa_key(line_to_pa(line));
    if (!victims.exists(k)) return;
    for (int j = 0; j < victims[k].size(); j++)
      if (victims[k][j].snooped && !victims[k][j].snoop_done) begin
        victims[k][j].snoop_done = 1'b1;
        if (!victims[k][j].counted) victims[k].delete(j);
        return;
      end
  endfunction

  // --------------------------------------------------------------------------
  // Memory side
  // --------------------------------------------------------------------------
  function void plan_read_error(tsp_pa_line_t pa, int unsigned count = 1);
    rd_err_plan[pa_key(pa)] += count;
  endfunction

  // returns 0 if the read was not expected
  function bit mem_read(tsp_pa_line_t pa);
    u64_t k;
    k = pa_key(pa);
    if (exp_mem_rd.exists(k) && exp_mem_rd[k] > 0) begin
      exp_mem_rd[k]--;
      return 1'b1;
    end
    return !pa_exact(pa);
  endfunction

  function bit mem_write(tsp_pa_line_t pa);
    u64_t k;
    k = pa_key(pa);
    if (victims.exists(k))
      for (int j = 0; j < victims[k].size(); j++)
        if (victims[k][j].counted) begin
          victims[k].delete(j);
          break;
        end
    if (exp_mem_wr.exists(k) && exp_mem_wr[k] > 0) begin
      exp_mem_wr[k]--;
      return 1'b1;
    end
    return !pa_exact(pa);
  endfunction

  // --------------------------------------------------------------------------
  // End of test: every expected memory access and snoop was seen
  // --------------------------------------------------------------------------
  function void final_checks();
    int missing_rd;
    int missing_wr;
    int missing_snp;
    foreach (exp_mem_rd[k]) if (exp_mem_rd[k] != 0 && pa_exact(key_pa(k))) missing_rd += exp_mem_rd[k];
    foreach (exp_mem_wr[k]) if (exp_mem_wr[k] != 0 && pa_exact(key_pa(k))) missing_wr += exp_mem_wr[k];
    foreach (exp_snoops[s]) for (int i = 0; i < exp_snoops[s].size(); i++)
      if (pa_exact(line_to_pa(exp_snoops[s][i].line))) missing_snp++;
    tsp_log::check(missing_rd == 0, $sformatf("%0d expected memory reads never issued", missing_rd));
    tsp_log::check(missing_wr == 0, $sformatf("%0d expected memory writes never issued", missing_wr));
    tsp_log::check(missing_snp == 0, $sformatf("%0d expected snoops never sent", missing_snp));
    if (missing_snp != 0)
      foreach (exp_snoops[s]) for (int i = 0; i < exp_snoops[s].size(); i++)
        tsp_log::info($sformatf("  slice %0d missing %s line %h targets %h", s, exp_snoops[s][i].op.name(),
                               exp_snoops[s][i].line, exp_snoops[s][i].targets));
  endfunction

  // --------------------------------------------------------------------------
  // Registers
  // --------------------------------------------------------------------------
  function bit [31:0] reset_value(bit [15:0] addr, output bit mapped, output bit writable);
    mapped = 1'b1;
    writable = 1'b0;
    if ((addr >= 16'h0200 && addr < 16'h0200 + NUM_PARTS * 32) || (addr >= 16'h0100 && addr < 16'h0120)) begin
      writable = 1'b1;
      return '1;
    end
    case (addr)
      16'h0000: return 32'h5453_5001;
      16'h0004: return 32'h0000_0001;       // INIT_DONE once initialization has ended
      16'h0010, 16'h0014, 16'h0030, 16'h0060, 16'h0064, 16'h0068, 16'h0080, 16'h0088: begin
        writable = 1'b1;
        return 0;
      end
      16'h0034: begin
        writable = 1'b1;
        return 32'h2d;
      end
      16'h0038: begin
        writable = 1'b1;
        return 32'h10;
      end
      16'h003C: begin
        writable = 1'b1;
        return 32'h1000_1000;
      end
      16'h0018, 16'h001C, 16'h0020, 16'h0024, 16'h0040, 16'h0044, 16'h0048, 16'h0050,
      16'h0070, 16'h0074, 16'h007C, 16'h0084, 16'h008C:
        return 0;
      16'h004C, 16'h006C, 16'h0078: begin
        writable = 1'b1;
        return 0;
      end
      default: begin
        mapped = 1'b0;
        return 0;
      end
    endcase
  endfunction

endclass
