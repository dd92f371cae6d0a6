// ============================================================================
// tsp_backdoor.svh : direct access to the tag and data arrays
// ============================================================================

typedef logic [2047:0] tsp_ram_word_t;

typedef struct {
  int unsigned width;
  int unsigned depth;
} tsp_ram_shape_t;

typedef struct {
  string         path;
  bit            write;
  int unsigned   row;
  tsp_ram_word_t value;
} tsp_ram_req_t;

// filled by the probe bound into every RAM wrapper, which serves ram_req
tsp_ram_shape_t ram_registry[string];
tsp_ram_req_t   ram_req;
tsp_ram_word_t  ram_rsp;
event           ram_go;
event           ram_done;

class tsp_backdoor;
  string         tag_ram[NUM_SLICES][NUM_BANKS];
  string         data_ram[NUM_SLICES][NUM_BANKS];
  int unsigned   data_depth;
  tsp_ram_word_t row_cache[u64_t];
  bit            use_cache;
  bit            in_use;
  longint unsigned accesses;
  int unsigned   found_tag;
  int unsigned   found_data;
  tsp_pa_line_t  absent[$];        // lines with no copy in the cache at the last scan

  // first bracketed index after the design instance, and the bank index
  local function bit parse(string path, output int unsigned slice, output int unsigned bank);
    bit banked;
    int n;
    string digits;
    slice = 0;
    bank = 0;
    n = 0;
    for (int i = 0; i < path.len(); i++) begin
      if (path[i] == "[") begin
        digits = "";
        for (int j = i + 1; j < path.len() && path[j] != "]"; j++) digits = {digits, string'(path[j])};
        if (n == 0) slice = digits.atoi();
        if (i >= 6 && path.substr(i - 6, i - 1) == "u_bank") begin
          bank = digits.atoi();
          banked = 1'b1;
        end
        n++;
      end
    end
    return n >= 2 && banked;
  endfunction

  function void build();
    found_tag = 0;
    found_data = 0;
    foreach (ram_registry[path]) begin
      int unsigned s;
      int unsigned b;
      if (!parse(path, s, b) || s >= NUM_SLICES || b >= NUM_BANKS) continue;
      if (ram_registry[path].width == TAG_ROW_BITS && ram_registry[path].depth == ROWS_PER_BANK) begin
        tag_ram[s][b] = path;
        found_tag++;
      end else if (ram_registry[path].width == DATA_ROW_BITS) begin
        data_ram[s][b] = path;
        data_depth = ram_registry[path].depth;
        found_data++;
      end
    end
  endfunction

  // lists what the probes registered, when the arrays were not all found
  function void describe();
    int n;
    tsp_log::info($sformatf("%0d RAM probes registered; tag rows %0d bits, data rows %0d bits",
                            ram_registry.num(), TAG_ROW_BITS, DATA_ROW_BITS));
    foreach (ram_registry[path]) begin
      if (n++ >= 8) break;
      tsp_log::info($sformatf("  %s: %0d x %0d", path, ram_registry[path].depth, ram_registry[path].width));
    end
  endfunction

  function bit ready();
    return found_tag == NUM_SLICES * NUM_BANKS && found_data == NUM_SLICES * NUM_BANKS;
  endfunction

  // --------------------------------------------------------------------------
  // Row access through the probes
  // --------------------------------------------------------------------------
  task automatic access(string path, bit write, int unsigned row, tsp_ram_word_t value,
                        output tsp_ram_word_t result);
    // one request at a time, because the move watcher reads rows too
    while (in_use) #1;
    in_use = 1'b1;
    ram_req.path = path;
    ram_req.write = write;
    ram_req.row = row;
    ram_req.value = value;
    ->ram_go;
    @(ram_done);
    result = ram_rsp;
    in_use = 1'b0;
    // let time pass now and then, so that long scans do not pile up in one step
    accesses++;
    if (accesses % 64 == 0) #1;
  endtask

  task automatic peek(string path, int unsigned row, output tsp_ram_word_t result);
    access(path, 1'b0, row, '0, result);
  endtask

  task automatic poke(string path, int unsigned row, tsp_ram_word_t value);
    tsp_ram_word_t unused;
    access(path, 1'b1, row, value, unused);
  endtask

  // --------------------------------------------------------------------------
  // Tag rows
  // --------------------------------------------------------------------------
  task automatic tag_row(int unsigned slice, tsp_set_t set, output tsp_ram_word_t row);
    u64_t key;
    key = u64_t'(slice) * NUM_SETS + u64_t'(set);
    if (use_cache && row_cache.exists(key)) begin
      row = row_cache[key];
      return;
    end
    peek(tag_ram[slice][line_bank(tsp_line_t'(set))], set_row(set), row);
    if (use_cache) row_cache[key] = row;
  endtask

  task automatic tag_entry(int unsigned slice, tsp_set_t set, int unsigned way, output tsp_tag_entry_t entry);
    tsp_ram_word_t row;
    tag_row(slice, set, row);
    entry = tsp_tag_entry_t'(row[way*TAG_CODE_W +: TAG_ENTRY_W]);
  endtask

  // number of ways holding the line's tag in its set
  task automatic count_ways(tsp_line_t line, output int count);
    tsp_ram_word_t row;
    tag_row(line_slice(line), line_set(line), row);
    count = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      tsp_tag_entry_t e;
      e = tsp_tag_entry_t'(row[w*TAG_CODE_W +: TAG_ENTRY_W]);
      if (e.valid && e.tag == line_tag(line)) count++;
    end
  endtask

  // way holding the line, -1 if none
  task automatic find_way(tsp_line_t line, output int way);
    tsp_ram_word_t row;
    tag_row(line_slice(line), line_set(line), row);
    way = -1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      tsp_tag_entry_t e;
      e = tsp_tag_entry_t'(row[w*TAG_CODE_W +: TAG_ENTRY_W]);
      if (e.valid && e.tag == line_tag(line)) begin
        way = w;
        break;
      end
    end
  endtask

  // flips bits of one way's code word (entry and check bits)
  task automatic flip_tag(tsp_line_t line, int unsigned way, int unsigned bit_a, int bit_b = -1);
    tsp_ram_word_t row;
    tsp_set_t set;
    string path;
    set = line_set(line);
    path = tag_ram[line_slice(line)][line_bank(line)];
    peek(path, set_row(set), row);
    row[way*TAG_CODE_W + bit_a] = ~row[way*TAG_CODE_W + bit_a];
    if (bit_b >= 0) row[way*TAG_CODE_W + bit_b] = ~row[way*TAG_CODE_W + bit_b];
    poke(path, set_row(set), row);
  endtask

  // --------------------------------------------------------------------------
  // Data rows: the row of a line is found by its contents
  // --------------------------------------------------------------------------
  task automatic find_data_row(tsp_line_t line, tsp_line_data_t data, tsp_poison_t poison, output int found);
    string path;
    path = data_ram[line_slice(line)][line_bank(line)];
    found = -1;
    for (int unsigned r = 0; r < data_depth; r++) begin
      tsp_ram_word_t row;
      bit match;
      peek(path, r, row);
      match = 1'b1;
      for (int w = 0; w < WORDS_PER_LINE && match; w++)
        if (!poison[w] && row[w*DATA_CODE_W +: WORD_BITS] !== data[w*WORD_BITS +: WORD_BITS]) match = 1'b0;
      if (match) begin
        found = int'(r);
        break;
      end
    end
  endtask

  task automatic flip_data(tsp_line_t line, int unsigned row_index, int unsigned word, int unsigned bit_a,
                           int bit_b = -1);
    tsp_ram_word_t row;
    string path;
    path = data_ram[line_slice(line)][line_bank(line)];
    peek(path, row_index, row);
    row[word*DATA_CODE_W + bit_a] = ~row[word*DATA_CODE_W + bit_a];
    if (bit_b >= 0) row[word*DATA_CODE_W + bit_b] = ~row[word*DATA_CODE_W + bit_b];
    poke(path, row_index, row);
  endtask

  // --------------------------------------------------------------------------
  // Invariant: each physical line under at most one name in one set, and the
  // directory's sharers a superset of the L1 copies
  // --------------------------------------------------------------------------
  // holders_named: the L1 copies are also checked against the name of the LLC copy
  task automatic check_invariants(tsp_l1_agent cores[NUM_CORES], tsp_pa_line_t lines[$], bit holders_named = 1'b0);
    row_cache.delete();
    use_cache = 1'b1;
    absent.delete();
    foreach (lines[i]) begin
      int copies;
      tsp_core_vec_t holders;
      tsp_core_vec_t sharers;
      tsp_line_t     held_name;
      copies = 0;
      holders = '0;
      sharers = '0;
      held_name = '0;
      for (int c = 0; c < NUM_COLORS; c++) begin
        tsp_line_t name;
        int w;
        int n;
        name = pa_to_line(lines[i], tsp_color_t'(c));
        count_ways(name, n);
        find_way(name, w);
        if (n > 1) begin
          tsp_log::fail($sformatf("PA line %h in %0d ways of one set under color %h", lines[i], n, c));
          copies += n - 1;
        end
        if (w >= 0) begin
          tsp_tag_entry_t e;
          held_name = name;
          copies++;
          tag_entry(line_slice(name), line_set(name), w, e);
          sharers = e.sharers;
          if (e.owner_valid) sharers[e.owner] = 1'b1;
        end
      end
      for (int c = 0; c < NUM_CORES; c++)
        if (cores[c].lines.exists(pa_key(lines[i]))) begin
          holders[c] = 1'b1;
          if (holders_named && copies == 1 && cores[c].lines[pa_key(lines[i])].name != held_name)
            tsp_log::fail($sformatf("core %0d holds PA line %h as %h, the LLC as %h", c, lines[i],
                                    cores[c].lines[pa_key(lines[i])].name, held_name));
        end
      if (copies == 0) absent.push_back(lines[i]);
      tsp_log::check(copies <= 1, $sformatf("PA line %h held under %0d names", lines[i], copies));
      tsp_log::check((holders & ~sharers) == '0,
                     $sformatf("PA line %h held by cores %h, directory sharers %h", lines[i], holders, sharers));
    end
    use_cache = 1'b0;
    row_cache.delete();
  endtask
endclass
