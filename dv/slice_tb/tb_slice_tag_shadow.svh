// ============================================================================
// tb_slice_tag_shadow.svh : tag array shadow, checked at every tag read
// ============================================================================

  typedef logic [TAG_CHECK_W-1:0]  shadow_check_t;
  typedef logic [TAG_ENTRY_W-1:0]  shadow_entry_t;
  typedef logic [TAG_ROW_BITS-1:0] shadow_word_t;

  typedef struct {
    tsp_set_t     set;
    tsp_tag_row_t row;
    shadow_word_t flips;
  } shadow_write_t;

  typedef struct {
    longint       t1_cyc;
    tsp_set_t     set;
    bit           forwarded;
    bit           resolved;
    tsp_tag_row_t row;
    shadow_word_t flips;
  } shadow_read_t;

  shadow_entry_t shadow_mask [TAG_CHECK_W];
  bit            shadow_on;
  int            shadow_edges;
  tsp_tag_row_t  shadow_sram [NUM_SETS];
  shadow_write_t shadow_queue[NUM_BANKS][$];
  shadow_read_t  shadow_reads[$];
  int            shadow_last_fwd_bank;
  int            shadow_last_fwd_slot;
  bit            shadow_last_full [NUM_BANKS];
  bit            shadow_last_drain[NUM_BANKS];
  tsp_set_t      shadow_last_set  [NUM_BANKS];
  longint        shadow_refused_cyc[NUM_BANKS];

  // ==========================================================================
  // Counts of the cases met
  // ==========================================================================

  int shadow_rows;              // rows compared at T3
  int shadow_fwd;               // reads given a queued row
  int shadow_late;              // reads given a row written between their T1 and T2
  int shadow_fwd_two;           // ... while two or more rows of the set were queued
  int shadow_fwd_behind;        // ... from a slot behind the head
  int shadow_fwd_then_drain;    // ... whose bank drained in the next cycle
  int shadow_fwd_shift;         // ... from behind the head, so the slot shifted
  int shadow_read_after_drain;  // reads of a set whose row drained in the cycle before
  int shadow_read_after_full;   // reads of a bank whose queue was full in the cycle before
  int shadow_fwd_ce;            // forwarded rows with a correctable way
  int shadow_fwd_ue;            // forwarded rows with an uncorrectable way
  int shadow_sram_ce;           // SRAM rows with a correctable way
  int shadow_sram_ue;           // SRAM rows with an uncorrectable way
  int shadow_sram_hidden;       // SRAM rows in error under a forwarded row
  int shadow_full_cycles;       // cycles with a full bank queue
  int shadow_most_rows;         // most rows held by one bank queue
  int shadow_refused;           // cycles in which the arbiter counted a bank queue full
  int shadow_fwd_after_refusal; // forwards within four cycles of a refusal of their bank

  // ==========================================================================
  // Code and backdoor
  // ==========================================================================

  // Errors come from the testbench alone: a way whose stored code word differs
  // from the testbench's own code of its row in one bit must read as
  // correctable, in two bits as uncorrectable.

  // Hsiao columns: the odd values of weight 3 and up, by weight, then value
  function automatic void shadow_build_code();
    int unsigned next = 0;
    foreach (shadow_mask[j]) shadow_mask[j] = '0;
    for (int unsigned weight = 3; weight <= TAG_CHECK_W && next < TAG_ENTRY_W; weight += 2) begin
      for (int unsigned value = 1; value < (1 << TAG_CHECK_W) && next < TAG_ENTRY_W; value++) begin
        if ($countones(value) == weight) begin
          for (int j = 0; j < TAG_CHECK_W; j++) shadow_mask[j][next] = value[j];
          next++;
        end
      end
    end
  endfunction

  function automatic shadow_word_t shadow_encode(tsp_tag_row_t row);
    shadow_word_t word;
    for (int w = 0; w < NUM_WAYS; w++) begin
      shadow_check_t check_bits;
      for (int j = 0; j < TAG_CHECK_W; j++) check_bits[j] = ^(row[w] & shadow_mask[j]);
      word[w*TAG_CODE_W+:TAG_CODE_W] = {check_bits, row[w]};
    end
    return word;
  endfunction

  function automatic shadow_word_t shadow_slot_get(tsp_bank_t bank, int slot);
    case (bank)
      2'd0:    return dut.u_tag_array.u_bank[0].slot_word_q[slot];
      2'd1:    return dut.u_tag_array.u_bank[1].slot_word_q[slot];
      2'd2:    return dut.u_tag_array.u_bank[2].slot_word_q[slot];
      default: return dut.u_tag_array.u_bank[3].slot_word_q[slot];
    endcase
  endfunction

  function automatic void shadow_slot_put(tsp_bank_t bank, int slot, shadow_word_t value);
    case (bank)
      2'd0:    dut.u_tag_array.u_bank[0].slot_word_q[slot] = value;
      2'd1:    dut.u_tag_array.u_bank[1].slot_word_q[slot] = value;
      2'd2:    dut.u_tag_array.u_bank[2].slot_word_q[slot] = value;
      default: dut.u_tag_array.u_bank[3].slot_word_q[slot] = value;
    endcase
  endfunction

  // the bank's macro write of this cycle: write enable, row and word
  function automatic void shadow_ram_write(tsp_bank_t bank, output bit we, output tsp_row_t row,
                                           output shadow_word_t word);
    case (bank)
      2'd0: begin
        we   = dut.u_tag_array.u_bank[0].ram_we;
        row  = dut.u_tag_array.u_bank[0].ram_addr;
        word = dut.u_tag_array.u_bank[0].ram_wdata;
      end
      2'd1: begin
        we   = dut.u_tag_array.u_bank[1].ram_we;
        row  = dut.u_tag_array.u_bank[1].ram_addr;
        word = dut.u_tag_array.u_bank[1].ram_wdata;
      end
      2'd2: begin
        we   = dut.u_tag_array.u_bank[2].ram_we;
        row  = dut.u_tag_array.u_bank[2].ram_addr;
        word = dut.u_tag_array.u_bank[2].ram_wdata;
      end
      default: begin
        we   = dut.u_tag_array.u_bank[3].ram_we;
        row  = dut.u_tag_array.u_bank[3].ram_addr;
        word = dut.u_tag_array.u_bank[3].ram_wdata;
      end
    endcase
  endfunction

  // slot of the newest queued row of the set, or -1
  function automatic int shadow_newest(tsp_set_t set);
    int slot = -1;
    foreach (shadow_queue[set[BANK_W-1:0]][i]) begin
      if (shadow_queue[set[BANK_W-1:0]][i].set == set) slot = i;
    end
    return slot;
  endfunction

  function automatic int shadow_queued(tsp_set_t set);
    int count = 0;
    foreach (shadow_queue[set[BANK_W-1:0]][i]) begin
      count += int'(shadow_queue[set[BANK_W-1:0]][i].set == set);
    end
    return count;
  endfunction

  function automatic int shadow_way_flips(shadow_word_t flips, int way);
    return $countones(flips[way*TAG_CODE_W+:TAG_CODE_W]);
  endfunction

  function automatic bit shadow_any_flips(shadow_word_t flips, int count);
    for (int w = 0; w < NUM_WAYS; w++) if (shadow_way_flips(flips, w) == count) return 1'b1;
    return 1'b0;
  endfunction

  // Breaks bits of one way of the newest queued row of the set. It is called
  // at a falling edge, so that neither the queue nor the shadow moves under
  // it, and returns 0 when no row of the set is queued.
  function automatic bit shadow_break_queued(tsp_set_t set, int way, int bit_a, int bit_b);
    tsp_bank_t    bank = set[BANK_W-1:0];
    int           slot = shadow_newest(set);
    shadow_word_t word;
    if (slot < 0) return 1'b0;
    word = shadow_slot_get(bank, slot);
    word[way*TAG_CODE_W+bit_a] = ~word[way*TAG_CODE_W+bit_a];
    shadow_queue[bank][slot].flips[way*TAG_CODE_W+bit_a] ^= 1'b1;
    if (bit_b >= 0) begin
      word[way*TAG_CODE_W+bit_b] = ~word[way*TAG_CODE_W+bit_b];
      shadow_queue[bank][slot].flips[way*TAG_CODE_W+bit_b] ^= 1'b1;
    end
    shadow_slot_put(bank, slot, word);
    return 1'b1;
  endfunction

  // ==========================================================================
  // One edge
  // ==========================================================================

  function automatic void shadow_clear();
    foreach (shadow_queue[b]) shadow_queue[b].delete();
    shadow_reads.delete();
    shadow_on            = 1'b0;
    shadow_edges         = 0;
    shadow_last_fwd_bank = -1;
    shadow_last_fwd_slot = -1;
    foreach (shadow_last_full[b]) begin
      shadow_last_full[b]  = 1'b0;
      shadow_last_drain[b] = 1'b0;
      shadow_last_set[b]   = '0;
      shadow_refused_cyc[b] = -100;
    end
  endfunction

  // The last row of the initialization sweep lands one cycle after the
  // shadow starts, so every row is checked to read as all zero a cycle later.
  function automatic void shadow_check_sweep();
    int dirty = 0;
    for (int s = 0; s < NUM_SETS; s++) begin
      if (tag_ram_get(tsp_bank_t'(s), int'(set_row(tsp_set_t'(s)))) != '0) dirty++;
    end
    check(dirty == 0, $sformatf("tag shadow: %0d rows not cleared by initialization", dirty));
  endfunction

  // Values are sampled as they stood before the edge. The SRAM read of the last
  // cycle's read is taken first, before any drain of this edge can change it.
  function automatic void shadow_edge();
    logic         rd;
    tsp_set_t     rd_set;
    tsp_bank_t    rd_bank;
    logic         wr;
    tsp_set_t     wr_set;
    tsp_tag_row_t wr_row;
    int           fwd_bank;
    int           fwd_slot;

    rd      = dut.u_tag_array.rd_valid_i;
    rd_set  = dut.u_tag_array.rd_set_i;
    rd_bank = rd_set[BANK_W-1:0];
    wr      = dut.u_tag_array.wr_valid_i;
    wr_set  = dut.u_tag_array.wr_set_i;
    wr_row  = dut.u_tag_array.wr_row_i;
    shadow_edges++;
    if (shadow_edges == 2) shadow_check_sweep();

    // SRAM reads, now at the macro
    foreach (shadow_reads[i]) begin
      if (!shadow_reads[i].resolved && shadow_reads[i].t1_cyc == cyc - 1) begin
        tsp_set_t     set = shadow_reads[i].set;
        shadow_word_t stored = tag_ram_get(set[BANK_W-1:0], int'(set_row(set)));
        shadow_reads[i].row      = shadow_sram[set];
        shadow_reads[i].flips    = stored ^ shadow_encode(shadow_sram[set]);
        shadow_reads[i].resolved = 1'b1;
        shadow_sram_ce += int'(shadow_any_flips(shadow_reads[i].flips, 1));
        shadow_sram_ue += int'(shadow_any_flips(shadow_reads[i].flips, 2));
      end
    end

    // rows at T3, in read order
    if (dut.u_tag_array.rd_valid_o === 1'b1) begin
      if (shadow_reads.size() == 0) begin
        fail("tag shadow: row at T3 without a read");
      end else begin
        shadow_read_t item = shadow_reads.pop_front();
        check(item.resolved && item.t1_cyc == cyc - tsp_slice_pkg::TAG_RD_LATENCY,
              $sformatf("tag shadow: row of set %h read at cycle %0d reached T3 at %0d", item.set,
                        item.t1_cyc, cyc));
        for (int w = 0; w < NUM_WAYS; w++) begin
          int flips = shadow_way_flips(item.flips, w);
          if (flips == 2) begin
            check(dut.u_tag_array.rd_ue_o[w] === 1'b1 && dut.u_tag_array.rd_ce_o[w] === 1'b0,
                  $sformatf("tag shadow: set %h way %0d%s not uncorrectable", item.set, w,
                            item.forwarded ? " (forwarded)" : ""));
          end else if (flips < 2) begin
            check(dut.u_tag_array.rd_row_o[w] === item.row[w] &&
                  dut.u_tag_array.rd_ue_o[w] === 1'b0 &&
                  dut.u_tag_array.rd_ce_o[w] === 1'(flips == 1),
                  $sformatf("tag shadow: set %h way %0d%s read %h ce %b ue %b, expected %h ce %b",
                            item.set, w, item.forwarded ? " (forwarded)" : "",
                            dut.u_tag_array.rd_row_o[w], dut.u_tag_array.rd_ce_o[w],
                            dut.u_tag_array.rd_ue_o[w], item.row[w], flips == 1));
          end
        end
        shadow_rows++;
      end
    end

    // queue counts of the cycle
    for (int b = 0; b < NUM_BANKS; b++) begin
      check(int'(dut.u_tag_array.wq_count_o[b]) == shadow_queue[b].size(),
            $sformatf("tag shadow: bank %0d queue holds %0d rows, expected %0d", b,
                      dut.u_tag_array.wq_count_o[b], shadow_queue[b].size()));
    end

    // The arbiter issues no op of a bank whose queue it counts as full, so the
    // queue takes the bank. Read here only to count the case.
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (dut.u_arb.tag_room_now[b] === 1'b0) begin
        shadow_refused++;
        shadow_refused_cyc[b] = cyc;
      end
      if (shadow_queue[b].size() > shadow_most_rows) shadow_most_rows = shadow_queue[b].size();
    end

    // a read at T1 takes the newest queued row of its set
    fwd_bank = -1;
    fwd_slot = -1;
    if (rd === 1'b1) begin
      shadow_read_t item;
      int           slot = shadow_newest(rd_set);
      item.t1_cyc    = cyc;
      item.set       = rd_set;
      item.forwarded = slot >= 0;
      item.resolved  = slot >= 0;
      item.row       = '0;
      item.flips     = '0;
      shadow_read_after_drain += int'(shadow_last_drain[rd_bank] && shadow_last_set[rd_bank] == rd_set);
      shadow_read_after_full += int'(shadow_last_full[rd_bank]);
      if (slot >= 0) begin
        item.row   = shadow_queue[rd_bank][slot].row;
        item.flips = shadow_queue[rd_bank][slot].flips;
        fwd_bank   = int'(rd_bank);
        fwd_slot   = slot;
        shadow_fwd++;
        shadow_fwd_two += int'(shadow_queued(rd_set) >= 2);
        shadow_fwd_after_refusal += int'(cyc - shadow_refused_cyc[rd_bank] <= 4);
        shadow_fwd_behind += int'(slot > 0);
        shadow_fwd_ce += int'(shadow_any_flips(item.flips, 1));
        shadow_fwd_ue += int'(shadow_any_flips(item.flips, 2));
        shadow_sram_hidden += int'(tag_ram_get(rd_bank, int'(set_row(rd_set))) !=
                                   shadow_encode(shadow_sram[rd_set]));
      end
      shadow_reads.push_back(item);
    end

    // drains of banks without a read, checked at the macro pins
    for (int b = 0; b < NUM_BANKS; b++) begin
      bit           read_here = rd === 1'b1 && int'(rd_bank) == b;
      bit           we;
      tsp_row_t     row;
      shadow_word_t word;
      shadow_ram_write(tsp_bank_t'(b), we, row, word);
      shadow_last_full[b]  = shadow_queue[b].size() == tsp_slice_pkg::TAG_WQ_DEPTH;
      shadow_full_cycles += int'(shadow_last_full[b]);
      shadow_last_drain[b] = 1'b0;
      if (b == shadow_last_fwd_bank && !read_here && shadow_queue[b].size() != 0) begin
        shadow_fwd_then_drain++;
        shadow_fwd_shift += int'(shadow_last_fwd_slot > 0);
      end
      if (!read_here && shadow_queue[b].size() != 0) begin
        shadow_write_t head = shadow_queue[b].pop_front();
        check(we === 1'b1 && row == set_row(head.set) && word === (shadow_encode(head.row) ^ head.flips),
              $sformatf("tag shadow: bank %0d drain of set %h: write %b row %h, word %s", b, head.set,
                        we, row, word === (shadow_encode(head.row) ^ head.flips) ? "as queued" : "differs"));
        shadow_sram[head.set] = head.row;
        shadow_last_drain[b]  = 1'b1;
        shadow_last_set[b]    = head.set;
      end else begin
        check(we !== 1'b1, $sformatf("tag shadow: bank %0d writes with no row to drain", b));
      end
    end
    shadow_last_fwd_bank = fwd_bank;
    shadow_last_fwd_slot = fwd_slot;

    // The row write of D1 joins its queue, and a read of its set between T1
    // and T2 takes it as the current row.
    if (wr === 1'b1) begin
      foreach (shadow_reads[i]) begin
        if (shadow_reads[i].set == wr_set) begin
          shadow_reads[i].row       = wr_row;
          shadow_reads[i].flips     = '0;
          shadow_reads[i].resolved  = 1'b1;
          shadow_reads[i].forwarded = 1'b1;
          shadow_late++;
        end
      end
      shadow_queue[wr_set[BANK_W-1:0]].push_back('{wr_set, wr_row, '0});
    end
  endfunction

  // The shadow starts in the first cycle after initialization, when every
  // queue is empty and no read has issued.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_clear();
    end else if (!shadow_on) begin
      if (dut.u_tag_array.init_done_o === 1'b1) begin
        shadow_on = 1'b1;
        foreach (shadow_sram[s]) shadow_sram[s] = '0;
        shadow_edge();
      end
    end else begin
      shadow_edge();
    end
  end

  initial begin
    shadow_build_code();
    shadow_clear();
  end
