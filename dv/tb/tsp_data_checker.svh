// ============================================================================
// tsp_data_checker.svh : coherence order of line values
// ============================================================================

// One version of a line: its data and per-word poison.
typedef struct {
  tsp_line_data_t data;
  tsp_poison_t    poison;
  longint         cycle;
} tsp_version_t;

// a DMA write that has not yet been seen to take effect
typedef struct {
  tsp_byte_mask_t strb;
  tsp_line_data_t data;
  int unsigned    id;
} tsp_pending_write_t;

class tsp_data_checker;
  localparam int unsigned HISTORY = 64;

  tsp_version_t       history[u64_t][$];   // newest last
  int unsigned        mem_version[u64_t];  // version count at the last memory write
  int unsigned        versions[u64_t];
  tsp_pending_write_t pending[u64_t][$];
  longint unsigned    store_count;
  longint unsigned    checked_loads;

  function void reset();
    history.delete();
    mem_version.delete();
    versions.delete();
    pending.delete();
  endfunction

  local function void touch(tsp_pa_line_t pa);
    u64_t k;
    tsp_version_t v;
    k = pa_key(pa);
    if (!history.exists(k)) begin
      v.data = initial_line(pa);
      v.poison = '0;
      v.cycle = 0;
      history[k].push_back(v);
      versions[k] = 1;
    end
  endfunction

  // Memory contents become the values after a reset lost the cached copies.
  function void set_current(tsp_pa_line_t pa, tsp_line_data_t data, tsp_poison_t poison);
    u64_t k;
    tsp_version_t v;
    k = pa_key(pa);
    history.delete(k);
    pending.delete(k);
    v.data = data;
    v.poison = poison;
    v.cycle = tsp_log::cycle;
    history[k].push_back(v);
    versions[k] = 1;
    mem_version[k] = 1;
  endfunction

  function tsp_version_t current(tsp_pa_line_t pa);
    touch(pa);
    return history[pa_key(pa)][$];
  endfunction

  local function void push(tsp_pa_line_t pa, tsp_line_data_t data, tsp_poison_t poison);
    u64_t k;
    tsp_version_t v;
    k = pa_key(pa);
    v.data = data;
    v.poison = poison;
    v.cycle = tsp_log::cycle;
    history[k].push_back(v);
    versions[k]++;
    if (history[k].size() > HISTORY) void'(history[k].pop_front());
  endfunction

  // a unique 64-bit value for a store
  function logic [WORD_BITS-1:0] next_value(int unsigned core);
    store_count++;
    return {4'h5, 4'(core), 56'(store_count)};
  endfunction

  // A store by a core that holds the line in E or M.
  function void store(tsp_pa_line_t pa, int unsigned word, logic [WORD_BITS-1:0] value);
    tsp_version_t v;
    touch(pa);
    v = history[pa_key(pa)][$];
    v.data[word*WORD_BITS +: WORD_BITS] = value;
    v.poison[word] = 1'b0;
    push(pa, v.data, v.poison);
  endfunction

  // An uncorrectable error placed in a stored word.
  function void poison_word(tsp_pa_line_t pa, int unsigned word);
    tsp_version_t v;
    touch(pa);
    v = history[pa_key(pa)][$];
    v.poison[word] = 1'b1;
    push(pa, v.data, v.poison);
  endfunction

  // --------------------------------------------------------------------------
  // DMA writes take effect somewhere between acceptance and the B response
  // --------------------------------------------------------------------------
  function void dma_write_issued(tsp_pa_line_t pa, tsp_byte_mask_t strb, tsp_line_data_t data, int unsigned id);
    tsp_pending_write_t p;
    touch(pa);
    p.strb = strb;
    p.data = data;
    p.id = id;
    pending[pa_key(pa)].push_back(p);
  endfunction

  local function void commit_one(tsp_pa_line_t pa);
    tsp_version_t v;
    tsp_pending_write_t p;
    u64_t k;
    k = pa_key(pa);
    p = pending[k].pop_front();
    v = history[k][$];
    v.data = merge_bytes(v.data, p.data, p.strb);
    v.poison = merge_poison(v.poison, p.strb);
    push(pa, v.data, v.poison);
  endfunction

  function void dma_write_done(tsp_pa_line_t pa, int unsigned id, bit ok);
    u64_t k;
    k = pa_key(pa);
    if (!pending.exists(k)) return;
    for (int i = 0; i < pending[k].size(); i++)
      if (pending[k][i].id == id) begin
        // older writes to the line went first
        for (int j = 0; j < i; j++) commit_one(pa);
        if (ok) commit_one(pa);
        else void'(pending[k].pop_front());
        return;
      end
  endfunction

  // --------------------------------------------------------------------------
  // Checks
  // --------------------------------------------------------------------------
  // Data granted to a core must be the newest version, or the newest with
  // pending DMA writes applied in order.
  function bit check_grant(tsp_pa_line_t pa, tsp_line_data_t data, tsp_poison_t poison, output string why);
    tsp_version_t v;
    u64_t k;
    touch(pa);
    k = pa_key(pa);
    checked_loads++;
    v = history[k][$];
    if (line_equal(data, poison, v.data, v.poison)) return 1'b1;
    if (pending.exists(k)) begin
      tsp_version_t c;
      c = v;
      for (int i = 0; i < pending[k].size(); i++) begin
        c.data = merge_bytes(c.data, pending[k][i].data, pending[k][i].strb);
        c.poison = merge_poison(c.poison, pending[k][i].strb);
        if (line_equal(data, poison, c.data, c.poison)) begin
          for (int j = 0; j <= i; j++) commit_one(pa);
          return 1'b1;
        end
      end
    end
    why = describe(data, poison, v);
    return 1'b0;
  endfunction

  // An L1 copy read by a load must equal the newest version.
  function bit check_load(tsp_pa_line_t pa, tsp_line_data_t data, tsp_poison_t poison, output string why);
    tsp_version_t v;
    touch(pa);
    checked_loads++;
    v = history[pa_key(pa)][$];
    if (line_equal(data, poison, v.data, v.poison)) return 1'b1;
    why = describe(data, poison, v);
    return 1'b0;
  endfunction

  // A memory write carries a version no older than the last one written.
  function bit check_mem_write(tsp_pa_line_t pa, tsp_line_data_t data, tsp_poison_t poison, output string why);
    u64_t k;
    int unsigned base;
    touch(pa);
    k = pa_key(pa);
    base = versions[k] - history[k].size();
    for (int i = history[k].size() - 1; i >= 0; i--) begin
      if (line_equal(data, poison, history[k][i].data, history[k][i].poison)) begin
        if (mem_version.exists(k) && base + i + 1 < mem_version[k]) begin
          why = $sformatf("version %0d written after version %0d", base + i + 1, mem_version[k]);
          return 1'b0;
        end
        mem_version[k] = base + i + 1;
        return 1'b1;
      end
    end
    // a DMA write that took effect before anyone read the line
    if (pending.exists(k)) begin
      tsp_version_t c;
      c = history[k][$];
      for (int i = 0; i < pending[k].size(); i++) begin
        c.data = merge_bytes(c.data, pending[k][i].data, pending[k][i].strb);
        c.poison = merge_poison(c.poison, pending[k][i].strb);
        if (line_equal(data, poison, c.data, c.poison)) begin
          for (int j = 0; j <= i; j++) commit_one(pa);
          mem_version[k] = versions[k];
          return 1'b1;
        end
      end
    end
    why = describe(data, poison, history[k][$]);
    return 1'b0;
  endfunction

  // A DMA read returns a version that was current at some time in [issued, now].
  function bit check_dma_read(tsp_pa_line_t pa, tsp_line_data_t data, tsp_poison_t poison, longint issued,
                              output string why);
    u64_t k;
    touch(pa);
    k = pa_key(pa);
    for (int i = history[k].size() - 1; i >= 0; i--) begin
      if (line_equal(data, poison, history[k][i].data, history[k][i].poison)) return 1'b1;
      if (history[k][i].cycle <= issued) break;
    end
    if (pending.exists(k)) begin
      tsp_version_t c;
      c = history[k][$];
      for (int i = 0; i < pending[k].size(); i++) begin
        c.data = merge_bytes(c.data, pending[k][i].data, pending[k][i].strb);
        c.poison = merge_poison(c.poison, pending[k][i].strb);
        if (line_equal(data, poison, c.data, c.poison)) begin
          for (int j = 0; j <= i; j++) commit_one(pa);
          return 1'b1;
        end
      end
    end
    why = describe(data, poison, history[k][$]);
    return 1'b0;
  endfunction

  function string describe(tsp_line_data_t data, tsp_poison_t poison, tsp_version_t v);
    for (int w = 0; w < WORDS_PER_LINE; w++)
      if (poison[w] != v.poison[w] ||
          (!poison[w] && data[w*WORD_BITS +: WORD_BITS] != v.data[w*WORD_BITS +: WORD_BITS]))
        return $sformatf("word %0d is %h (poison %b), expected %h (poison %b)", w,
                         data[w*WORD_BITS +: WORD_BITS], poison[w], v.data[w*WORD_BITS +: WORD_BITS], v.poison[w]);
    return "poison differs";
  endfunction
endclass
