// ============================================================================
// tsp_adv_model.svh : placement advisor and hot-page tracker models
// ============================================================================

typedef int unsigned tsp_core_counts_t[NUM_CORES];

// ============================================================================
// Advisor
// ============================================================================

typedef struct {
  int unsigned     status;
  int unsigned     color;
  longint unsigned cost;
  bit [31:0]       result;
  bit              needs_lookup;
} tsp_adv_answer_t;

class tsp_adv_model;
  localparam int unsigned STATUS_OK           = 0;
  localparam int unsigned STATUS_NO_ENTRY     = 1;
  localparam int unsigned STATUS_NO_CANDIDATE = 7;
  localparam int unsigned USAGE_MAX           = 65535;

  // inputs of one command
  bit [15:0]          alpha_a;
  bit [15:0]          alpha_b;
  bit [NUM_COLORS-1:0] mask;
  longint unsigned    usage[NUM_COLORS];

  function new();
    alpha_a = 16'h1000;
    alpha_b = 16'h1000;
    mask = '1;
    foreach (usage[c]) usage[c] = 0;
  endfunction

  function void set_weights(bit [31:0] weights);
    alpha_a = weights[31:16];
    alpha_b = weights[15:0];
  endfunction

  static function int unsigned hop(int unsigned core, int unsigned slice);
    int dx;
    int dy;
    dx = int'(core % 4) - int'(slice % 4);
    dy = int'(core / 4) - int'(slice / 4);
    if (dx < 0) dx = -dx;
    if (dy < 0) dy = -dy;
    return dx + dy;
  endfunction

  static function longint unsigned distance(tsp_core_counts_t counts, int unsigned slice);
    longint unsigned sum;
    sum = 0;
    for (int k = 0; k < NUM_CORES; k++) sum += longint'(counts[k]) * hop(k, slice);
    return sum;
  endfunction

  function longint unsigned usage_term(int unsigned color);
    return (usage[color] > USAGE_MAX) ? USAGE_MAX : usage[color];
  endfunction

  function longint unsigned cost(tsp_core_counts_t counts, int unsigned color);
    return longint'(alpha_a) * distance(counts, color / COLORS_PER_SLICE) +
           longint'(alpha_b) * usage_term(color);
  endfunction

  static function void core_counts(int unsigned core, output tsp_core_counts_t counts);
    foreach (counts[k]) counts[k] = (k == core) ? 1 : 0;
  endfunction

  // least cost in the mask, lowest color among equals
  function tsp_adv_answer_t choose(tsp_core_counts_t counts);
    tsp_adv_answer_t answer;
    bit found;
    answer = '{default: 0};
    found = 1'b0;
    for (int c = 0; c < NUM_COLORS; c++) begin
      longint unsigned s;
      if (!mask[c]) continue;
      s = cost(counts, c);
      if (!found || s < answer.cost) begin
        answer.cost = s;
        answer.color = c;
        found = 1'b1;
      end
    end
    if (!found) begin
      answer.status = STATUS_NO_CANDIDATE;
      answer.cost = 0;
      answer.color = 0;
      return answer;
    end
    answer.status = STATUS_OK;
    answer.result = {24'(answer.cost >> 12), 8'(answer.color)};
    return answer;
  endfunction

  // The mask is checked first. A page query with tracked = 0 has no entry.
  function tsp_adv_answer_t advise(bit core_query, int unsigned core, bit tracked, tsp_core_counts_t counts);
    tsp_adv_answer_t answer;
    tsp_core_counts_t a;
    if (core_query) core_counts(core, a);
    else a = counts;
    if (mask != '0 && !core_query && !tracked) begin
      answer = '{default: 0};
      answer.status = STATUS_NO_ENTRY;
      answer.needs_lookup = 1'b1;
      return answer;
    end
    answer = choose(a);
    answer.needs_lookup = mask != '0 && !core_query;
    return answer;
  endfunction
endclass

// ============================================================================
// Hot-page tracker of one slice
// ============================================================================

// used: the entry has held a page since reset, so a free one shows its last name
class tsp_trk_entry;
  bit          valid;
  bit          used;
  tsp_page_t   page;
  int unsigned counts[NUM_CORES];
endclass

class tsp_trk_model;
  localparam int unsigned ENTRIES   = 32;
  localparam int unsigned COUNT_MAX = 255;

  tsp_trk_entry entries[ENTRIES];
  longint unsigned increments;
  longint unsigned replacements;
  // late requests not yet counted in this outcome, oldest first
  int unsigned  pending[$];

  function new();
    foreach (entries[i]) entries[i] = new();
    reset();
  endfunction

  function tsp_trk_model clone();
    tsp_trk_model m;
    m = new();
    foreach (entries[i]) begin
      m.entries[i].valid = entries[i].valid;
      m.entries[i].used = entries[i].used;
      m.entries[i].page = entries[i].page;
      m.entries[i].counts = entries[i].counts;
    end
    m.increments = increments;
    m.replacements = replacements;
    m.pending = pending;
    return m;
  endfunction

  // every visible field, and the late requests still to count
  function string key();
    string k;
    k = "";
    foreach (entries[i]) begin
      if (!entries[i].used) continue;
      k = {k, $sformatf("%0d:%0b:%h:", i, entries[i].valid, entries[i].page)};
      foreach (entries[i].counts[c]) k = {k, $sformatf("%0h,", entries[i].counts[c])};
    end
    foreach (pending[i]) k = {k, $sformatf("p%0d", pending[i])};
    return k;
  endfunction

  function void reset();
    foreach (entries[i]) begin
      entries[i].valid = 1'b0;
      entries[i].used = 1'b0;
      entries[i].page = '0;
      foreach (entries[i].counts[k]) entries[i].counts[k] = 0;
    end
    increments = 0;
    replacements = 0;
    pending.delete();
  endfunction

  function int find(tsp_page_t page);
    foreach (entries[i]) if (entries[i].valid && entries[i].page == page) return i;
    return -1;
  endfunction

  local function int unsigned total(int unsigned index);
    int unsigned sum;
    sum = 0;
    foreach (entries[index].counts[k]) sum += entries[index].counts[k];
    return sum;
  endfunction

  // entry that a new page takes: lowest free, else least total, lowest among equals
  local function int unsigned victim();
    int unsigned best;
    foreach (entries[i]) if (!entries[i].valid) return i;
    best = 0;
    for (int i = 1; i < ENTRIES; i++) if (total(i) < total(best)) best = i;
    replacements++;
    return best;
  endfunction

  function void count(tsp_page_t page, int unsigned core);
    int e;
    e = find(page);
    increments++;
    if (e < 0) begin
      e = victim();
      entries[e].valid = 1'b1;
      entries[e].used = 1'b1;
      entries[e].page = page;
      foreach (entries[e].counts[k]) entries[e].counts[k] = 0;
    end
    if (entries[e].counts[core] < COUNT_MAX) entries[e].counts[core]++;
  endfunction

  function void snapshot();
    foreach (entries[i]) begin
      bit live;
      if (!entries[i].valid) continue;
      live = 1'b0;
      foreach (entries[i].counts[k]) begin
        entries[i].counts[k] = entries[i].counts[k] >> 1;
        if (entries[i].counts[k] != 0) live = 1'b1;
      end
      if (!live) entries[i].valid = 1'b0;
    end
  endfunction

  // a move's filter entry in the S role
  function void free_page(tsp_page_t page);
    int e;
    e = find(page);
    if (e < 0) return;
    entries[e].valid = 1'b0;
    foreach (entries[e].counts[k]) entries[e].counts[k] = 0;
  endfunction

  // One cycle: the cycle's increments in order, then its frees, then the snapshot.
  function void step(tsp_page_t pages[$], int unsigned cores[$], tsp_page_t frees[$], bit snap);
    foreach (pages[i]) count(pages[i], cores[i]);
    foreach (frees[i]) free_page(frees[i]);
    if (snap) snapshot();
  endfunction

  function bit lookup(tsp_page_t page, output tsp_core_counts_t counts);
    int e;
    e = find(page);
    foreach (counts[k]) counts[k] = (e >= 0) ? entries[e].counts[k] : 0;
    return e >= 0;
  endfunction

  // TRK_DATA word; care is 0 for bits with no defined value (the name of an
  // entry unused since reset, and word 1 bits [30:12])
  function bit [31:0] word(int unsigned index, int unsigned w, output bit [31:0] care);
    tsp_trk_entry t;
    t = entries[index];
    care = '0;
    case (w)
      0: begin
        care = t.used ? 32'hFFFF_FFFF : 32'h0;
        return t.page[31:0];
      end
      1: begin
        care = t.used ? 32'h8000_0FFF : 32'h8000_0000;
        return {t.valid, 19'd0, t.page[43:32]};
      end
      2, 3, 4, 5: begin
        int unsigned base;
        base = 4 * (w - 2);
        care = 32'hFFFF_FFFF;
        return {8'(t.counts[base + 3]), 8'(t.counts[base + 2]), 8'(t.counts[base + 1]), 8'(t.counts[base])};
      end
      default: return '0;
    endcase
  endfunction
endclass
