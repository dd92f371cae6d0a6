// ============================================================================
// tb_slice_backdoor.svh : tag and data RAM access for error injection
// ============================================================================

  localparam int unsigned TagRamW  = TAG_ROW_BITS;
  localparam int unsigned DataRamW = DATA_ROW_BITS;

  typedef logic [TagRamW-1:0]  tag_ram_row_t;
  typedef logic [DataRamW-1:0] data_ram_row_t;

  // ==========================================================================
  // Tag rows
  // ==========================================================================

  function automatic tag_ram_row_t tag_ram_get(tsp_bank_t bank, int row);
    case (bank)
      2'd0:    return tag_ram_row_t'(dut.u_tag_array.u_bank[0].u_ram.mem_q[row]);
      2'd1:    return tag_ram_row_t'(dut.u_tag_array.u_bank[1].u_ram.mem_q[row]);
      2'd2:    return tag_ram_row_t'(dut.u_tag_array.u_bank[2].u_ram.mem_q[row]);
      default: return tag_ram_row_t'(dut.u_tag_array.u_bank[3].u_ram.mem_q[row]);
    endcase
  endfunction

  function automatic void tag_ram_put(tsp_bank_t bank, int row, tag_ram_row_t value);
    case (bank)
      2'd0:    dut.u_tag_array.u_bank[0].u_ram.mem_q[row] = value;
      2'd1:    dut.u_tag_array.u_bank[1].u_ram.mem_q[row] = value;
      2'd2:    dut.u_tag_array.u_bank[2].u_ram.mem_q[row] = value;
      default: dut.u_tag_array.u_bank[3].u_ram.mem_q[row] = value;
    endcase
  endfunction

  // way that holds a valid copy of the line, or -1
  function automatic int tag_find_way(tsp_line_t line);
    tag_ram_row_t   row;
    tsp_tag_entry_t entry;
    row = tag_ram_get(line_bank(line), int'(set_row(line_set(line))));
    for (int w = 0; w < NUM_WAYS; w++) begin
      entry = tsp_tag_entry_t'(row[w*TAG_CODE_W+:TAG_ENTRY_W]);
      if (entry.valid && entry.tag == line_tag(line)) return w;
    end
    return -1;
  endfunction

  // flip bits of one way's code word (entry and check bits)
  function automatic void tag_flip(tsp_line_t line, int way, int bit_a, int bit_b = -1);
    tag_ram_row_t row;
    tsp_bank_t    bank = line_bank(line);
    int           index = int'(set_row(line_set(line)));
    row = tag_ram_get(bank, index);
    row[way*TAG_CODE_W+bit_a] = ~row[way*TAG_CODE_W+bit_a];
    if (bit_b >= 0) row[way*TAG_CODE_W+bit_b] = ~row[way*TAG_CODE_W+bit_b];
    tag_ram_put(bank, index, row);
  endfunction

  // ==========================================================================
  // Data rows
  // ==========================================================================

  function automatic int data_ram_depth(tsp_bank_t bank);
    case (bank)
      2'd0:    return $size(dut.u_data_array.u_bank[0].u_ram.mem_q);
      2'd1:    return $size(dut.u_data_array.u_bank[1].u_ram.mem_q);
      2'd2:    return $size(dut.u_data_array.u_bank[2].u_ram.mem_q);
      default: return $size(dut.u_data_array.u_bank[3].u_ram.mem_q);
    endcase
  endfunction

  function automatic data_ram_row_t data_ram_get(tsp_bank_t bank, int row);
    case (bank)
      2'd0:    return data_ram_row_t'(dut.u_data_array.u_bank[0].u_ram.mem_q[row]);
      2'd1:    return data_ram_row_t'(dut.u_data_array.u_bank[1].u_ram.mem_q[row]);
      2'd2:    return data_ram_row_t'(dut.u_data_array.u_bank[2].u_ram.mem_q[row]);
      default: return data_ram_row_t'(dut.u_data_array.u_bank[3].u_ram.mem_q[row]);
    endcase
  endfunction

  function automatic void data_ram_put(tsp_bank_t bank, int row, data_ram_row_t value);
    case (bank)
      2'd0:    dut.u_data_array.u_bank[0].u_ram.mem_q[row] = value;
      2'd1:    dut.u_data_array.u_bank[1].u_ram.mem_q[row] = value;
      2'd2:    dut.u_data_array.u_bank[2].u_ram.mem_q[row] = value;
      default: dut.u_data_array.u_bank[3].u_ram.mem_q[row] = value;
    endcase
  endfunction

  // The row order of ways and sets inside a data bank is the array's own, so
  // the row is found by its contents. Every line of the testbench is unique.
  function automatic int data_find_row(tsp_line_t line, tsp_line_data_t data);
    tsp_bank_t     bank = line_bank(line);
    data_ram_row_t row;
    int            found = -1;
    int            hits = 0;
    for (int r = 0; r < data_ram_depth(bank); r++) begin
      bit same = 1'b1;
      row = data_ram_get(bank, r);
      for (int w = 0; w < WORDS_PER_LINE && same; w++) begin
        if (row[w*DATA_CODE_W+:WORD_BITS] !== data[w*WORD_BITS+:WORD_BITS]) same = 1'b0;
      end
      if (same) begin
        found = r;
        hits++;
      end
    end
    if (hits > 1) fail($sformatf("testbench: line %h found in %0d data rows", line, hits));
    return found;
  endfunction

  function automatic void data_flip(tsp_line_t line, int row_index, int word, int bit_a,
                                    int bit_b = -1);
    data_ram_row_t row;
    tsp_bank_t     bank = line_bank(line);
    row = data_ram_get(bank, row_index);
    row[word*DATA_CODE_W+bit_a] = ~row[word*DATA_CODE_W+bit_a];
    if (bit_b >= 0) row[word*DATA_CODE_W+bit_b] = ~row[word*DATA_CODE_W+bit_b];
    data_ram_put(bank, row_index, row);
  endfunction

  // ==========================================================================
  // Directory against the L1 copies, at a quiet point
  // ==========================================================================

  // sharers are a superset of the L1 copies and the owner is exact
  function automatic void check_directory(tsp_line_t line);
    tag_ram_row_t   row;
    tsp_tag_entry_t entry;
    int             way = tag_find_way(line);
    tsp_core_vec_t  copies = '0;
    int             writer = -1;
    for (int c = 0; c < NUM_CORES; c++) begin
      l1_state_e state = l1_get(c, line);
      if (state != L1_I) copies[c] = 1'b1;
      if (state == L1_E || state == L1_M) writer = c;
    end
    if (way < 0) begin
      check(copies == '0, $sformatf("line %h held by cores %h but not in the directory", line, copies));
      return;
    end
    row   = tag_ram_get(line_bank(line), int'(set_row(line_set(line))));
    entry = tsp_tag_entry_t'(row[way*TAG_CODE_W+:TAG_ENTRY_W]);
    check((entry.sharers & copies) == copies,
          $sformatf("line %h: directory sharers %h miss L1 copies %h", line, entry.sharers, copies));
    check(entry.owner_valid == (writer >= 0) && (writer < 0 || entry.owner == tsp_core_id_t'(writer)),
          $sformatf("line %h: directory owner %0b/%0d, L1 writer %0d", line, entry.owner_valid,
                    entry.owner, writer));
    check(!entry.busy, $sformatf("line %h: way still busy at a quiet point", line));
  endfunction
