// ============================================================================
// tb_arrays_check.sv : tag and data arrays against a queue model
// ============================================================================

module tb_arrays_check #(
    parameter int unsigned TAG_DEPTH  = 12,
    parameter int unsigned DATA_DEPTH = 3,
    parameter string       NAME       = "product queues"
) (
    input  logic clk_i,
    output bit   done_o,
    output int   passed_o,
    output int   failed_o
);

  import tsp_pkg::*;
  import tsp_slice_pkg::TAG_RD_LATENCY;
  import tsp_slice_pkg::DATA_RD_LATENCY;
  import tsp_slice_pkg::NUM_FILTER;

  localparam int unsigned TAG_COUNT_W = $clog2(TAG_DEPTH + 1);
  localparam int unsigned DATA_COUNT_W = $clog2(DATA_DEPTH + 1);
  localparam int unsigned DATA_BANK_DEPTH = ROWS_PER_BANK * NUM_WAYS;
  localparam int unsigned NUM_RANDOM_CYCLES = 30000;
  localparam int unsigned FOCUS_CYCLES = 400;
  localparam int unsigned HOT_SETS = 48;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RD_LATENCY = TAG_RD_LATENCY;
  // bank of the directed forward cases
  localparam int unsigned CASE_BANK = 2;

  typedef logic [TAG_ROW_BITS-1:0] tag_word_t;
  typedef logic [DATA_ROW_BITS-1:0] data_word_t;
  typedef logic [ROW_W+WAY_W-1:0] data_index_t;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;
  int   data_reads;

  assign clk      = clk_i;
  assign passed_o = passed;
  assign failed_o = failed;

  function automatic void check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %s, cycle %0d: %s", NAME, cycle, what);
    end
  endfunction

  // ==========================================================================
  // Devices
  // ==========================================================================

  logic                                                   tag_rd;
  logic                                                   data_rd;
  tsp_set_t                                               rd_set;
  tsp_way_t                                               rd_way;
  logic                                                   tag_wr;
  tsp_set_t                                               tag_wr_set;
  tsp_tag_row_t                                           tag_wr_row;
  logic                                                   data_wr;
  tsp_set_t                                               data_wr_set;
  tsp_way_t                                               data_wr_way;
  tsp_line_data_t                                         data_wr_data;
  tsp_poison_t                                            data_wr_poison;

  tsp_tag_t                                               tag_lookup;
  logic           [      NUM_WAYS-1:0]                    tag_match;
  tsp_tag_t       [    NUM_FILTER-1:0]                    tag_cmp_tag;
  logic           [      NUM_WAYS-1:0][   NUM_FILTER-1:0] tag_cmp;
  logic                                                   tag_init_done;
  logic                                                   tag_rd_valid;
  tsp_tag_row_t                                           tag_rd_row;
  logic           [      NUM_WAYS-1:0]                    tag_rd_ce;
  logic           [      NUM_WAYS-1:0]                    tag_rd_ue;
  logic           [     NUM_BANKS-1:0][ TAG_COUNT_W-1:0] tag_wq_count;
  logic           [     NUM_BANKS-1:0][   TAG_DEPTH-1:0] tag_wq_valid;
  tsp_set_t       [     NUM_BANKS-1:0][   TAG_DEPTH-1:0] tag_wq_set;

  logic                                                   data_init_done;
  logic                                                   data_rd_valid;
  tsp_line_data_t                                         data_rd_data;
  tsp_poison_t                                            data_rd_poison;
  logic           [WORDS_PER_LINE-1:0]                    data_rd_ce;
  logic           [     NUM_BANKS-1:0][DATA_COUNT_W-1:0] data_wq_count;
  logic           [     NUM_BANKS-1:0][  DATA_DEPTH-1:0] data_wq_valid;
  tsp_set_t       [     NUM_BANKS-1:0][  DATA_DEPTH-1:0] data_wq_set;

  tsp_tag_array #(
      .WQ_DEPTH(TAG_DEPTH)
  ) u_tag (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_o(tag_init_done),
      .rd_valid_i (tag_rd),
      .rd_set_i   (rd_set),
      .rd_valid_o (tag_rd_valid),
      .rd_row_o   (tag_rd_row),
      .rd_ce_o    (tag_rd_ce),
      .rd_ue_o    (tag_rd_ue),
      .rd_tag_i   (tag_lookup),
      .rd_match_o (tag_match),
      .rd_cmp_tag_i(tag_cmp_tag),
      .rd_cmp_o   (tag_cmp),
      .wr_valid_i (tag_wr),
      .wr_set_i   (tag_wr_set),
      .wr_row_i   (tag_wr_row),
      .wq_count_o (tag_wq_count),
      .wq_valid_o (tag_wq_valid),
      .wq_set_o   (tag_wq_set)
  );

  tsp_data_array #(
      .WQ_DEPTH(DATA_DEPTH)
  ) u_data (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_o(data_init_done),
      .rd_valid_i (data_rd),
      .rd_set_i   (rd_set),
      .rd_way_i   (rd_way),
      .rd_valid_o (data_rd_valid),
      .rd_data_o  (data_rd_data),
      .rd_poison_o(data_rd_poison),
      .rd_ce_o    (data_rd_ce),
      .wr_valid_i (data_wr),
      .wr_set_i   (data_wr_set),
      .wr_way_i   (data_wr_way),
      .wr_data_i  (data_wr_data),
      .wr_poison_i(data_wr_poison),
      .wq_count_o (data_wq_count),
      .wq_valid_o (data_wq_valid),
      .wq_set_o   (data_wq_set)
  );

  // ==========================================================================
  // Backdoor
  // ==========================================================================

  function automatic tag_word_t tag_get(int bank, tsp_row_t row);
    case (bank)
      0:       return u_tag.u_bank[0].u_ram.mem_q[row];
      1:       return u_tag.u_bank[1].u_ram.mem_q[row];
      2:       return u_tag.u_bank[2].u_ram.mem_q[row];
      default: return u_tag.u_bank[3].u_ram.mem_q[row];
    endcase
  endfunction

  function automatic void tag_put(int bank, tsp_row_t row, tag_word_t value);
    case (bank)
      0:       u_tag.u_bank[0].u_ram.mem_q[row] = value;
      1:       u_tag.u_bank[1].u_ram.mem_q[row] = value;
      2:       u_tag.u_bank[2].u_ram.mem_q[row] = value;
      default: u_tag.u_bank[3].u_ram.mem_q[row] = value;
    endcase
  endfunction

  // code word of a queued row; slot 0 is the oldest
  function automatic tag_word_t slot_get(int bank, int slot);
    case (bank)
      0:       return u_tag.u_bank[0].slot_word_q[slot];
      1:       return u_tag.u_bank[1].slot_word_q[slot];
      2:       return u_tag.u_bank[2].slot_word_q[slot];
      default: return u_tag.u_bank[3].slot_word_q[slot];
    endcase
  endfunction

  function automatic void slot_put(int bank, int slot, tag_word_t value);
    case (bank)
      0:       u_tag.u_bank[0].slot_word_q[slot] = value;
      1:       u_tag.u_bank[1].slot_word_q[slot] = value;
      2:       u_tag.u_bank[2].slot_word_q[slot] = value;
      default: u_tag.u_bank[3].slot_word_q[slot] = value;
    endcase
  endfunction

  function automatic data_word_t data_get(int bank, data_index_t row);
    case (bank)
      0:       return u_data.u_bank[0].u_ram.mem_q[row];
      1:       return u_data.u_bank[1].u_ram.mem_q[row];
      2:       return u_data.u_bank[2].u_ram.mem_q[row];
      default: return u_data.u_bank[3].u_ram.mem_q[row];
    endcase
  endfunction

  function automatic void data_put(int bank, data_index_t row, data_word_t value);
    case (bank)
      0:       u_data.u_bank[0].u_ram.mem_q[row] = value;
      1:       u_data.u_bank[1].u_ram.mem_q[row] = value;
      2:       u_data.u_bank[2].u_ram.mem_q[row] = value;
      default: u_data.u_bank[3].u_ram.mem_q[row] = value;
    endcase
  endfunction

  // data rows sit at {set row, way}
  function automatic data_index_t data_row_of(tsp_set_t set, tsp_way_t way);
    return data_index_t'(int'(set_row(set)) * NUM_WAYS + int'(way));
  endfunction

  // ==========================================================================
  // Reference model
  // ==========================================================================

  // A tag row with the ways whose stored code word the testbench has broken.
  typedef struct {
    tsp_set_t            set;
    tsp_tag_row_t        row;
    logic [NUM_WAYS-1:0] ce;
    logic [NUM_WAYS-1:0] ue;
  } tag_copy_t;

  // the SRAM's rows, and the rows waiting in each bank queue, oldest first
  tag_copy_t                           tag_sram        [ NUM_SETS];
  tag_copy_t                           tag_queue       [NUM_BANKS] [       $];
  tsp_line_data_t                      data_model      [ NUM_SETS] [NUM_WAYS];
  tsp_poison_t                         poison_model    [ NUM_SETS] [NUM_WAYS];
  logic           [WORDS_PER_LINE-1:0] data_err_ce     [ NUM_SETS] [NUM_WAYS];
  logic           [WORDS_PER_LINE-1:0] data_err_ue     [ NUM_SETS] [NUM_WAYS];
  // data rows are not cleared at reset, so only written lines are read
  bit                                  data_written    [ NUM_SETS] [NUM_WAYS];
  // the data queue drains separately, when its bank has no data read
  tsp_set_t                            data_queue_model[NUM_BANKS] [       $];

  typedef struct {
    bit                        valid;
    bit                        data_valid;
    tsp_set_t                  set;
    tsp_tag_row_t              row;
    logic [NUM_WAYS-1:0]       tag_ce;
    logic [NUM_WAYS-1:0]       tag_ue;
    tsp_line_data_t            data;
    tsp_poison_t               poison;
    logic [WORDS_PER_LINE-1:0] data_ce;
    logic [WORDS_PER_LINE-1:0] data_ue;
  } expect_t;

  // one cycle's requests
  typedef struct {
    bit             read;
    tsp_set_t       read_set;
    tsp_way_t       read_way;
    bit             tag_write;
    tsp_set_t       tag_set;
    tsp_tag_row_t   tag_row;
    bit             data_write;
    tsp_set_t       data_set;
    tsp_way_t       data_way;
    tsp_line_data_t data;
    tsp_poison_t    poison;
  } cycle_req_t;

  // reads in flight after their first edge, the newest first
  expect_t  expect_pipe   [RD_LATENCY-1];
  expect_t  expect_out;
  // sets read or drained in the last cycle, still in the flops of the pins
  tsp_set_t tag_pin_sets  [$];
  tsp_set_t data_pin_sets [$];

  // ==========================================================================
  // Forward cases met
  // ==========================================================================

  int fwd_reads;           // read that takes a queued row
  int late_rows;           // read that takes a row written in its T1..T2
  int cmp_hits;            // way of a read row that matches a compare tag
  int match_hits;          // way of a read row that matches the tag of the read
  int fwd_two_rows;        // ... while the queue holds two or more rows of the set
  int fwd_from_later_slot; // ... from a slot other than the head
  int fwd_then_drain;      // ... and its bank drains in the next cycle
  int read_after_drain;    // read of a set whose row drained in the cycle before
  int read_after_full;     // read of a queued set in the cycle after its queue was full
  int fwd_ce;              // forwarded row with a correctable way
  int fwd_ue;              // forwarded row with an uncorrectable way
  int sram_error_hidden;   // SRAM row in error under a newer queued row

  int        last_fwd_bank;
  tsp_set_t  last_drained[NUM_BANKS];
  bit        last_drain_valid[NUM_BANKS];
  bit        last_full[NUM_BANKS];

  function automatic tsp_line_data_t random_line();
    tsp_line_data_t line;
    for (int i = 0; i < LINE_BITS; i += 32) line[i+:32] = $urandom;
    return line;
  endfunction

  function automatic tsp_tag_row_t random_tag_row();
    tsp_tag_row_t row;
    for (int i = 0; i < $bits(tsp_tag_row_t); i++) row[i/TAG_ENTRY_W][i%TAG_ENTRY_W] = 1'($urandom);
    return row;
  endfunction

  function automatic cycle_req_t idle_req();
    cycle_req_t req;
    req         = '{default: '0};
    req.tag_row = random_tag_row();
    req.data    = random_line();
    return req;
  endfunction

  function automatic int tag_queued_count(tsp_set_t set);
    int count;
    count = 0;
    foreach (tag_queue[set[BANK_W-1:0]][i]) count += int'(tag_queue[set[BANK_W-1:0]][i].set == set);
    return count;
  endfunction

  // slot of the newest queued row of the set, or -1
  function automatic int tag_newest_slot(tsp_set_t set);
    int slot;
    slot = -1;
    foreach (tag_queue[set[BANK_W-1:0]][i]) begin
      if (tag_queue[set[BANK_W-1:0]][i].set == set) slot = i;
    end
    return slot;
  endfunction

  function automatic bit data_set_queued(tsp_set_t set);
    foreach (data_queue_model[set[BANK_W-1:0]][i]) begin
      if (data_queue_model[set[BANK_W-1:0]][i] == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit tag_room(tsp_bank_t bank);
    return tag_queue[bank].size() < TAG_DEPTH;
  endfunction

  function automatic bit data_room(tsp_bank_t bank);
    return data_queue_model[bank].size() < DATA_DEPTH;
  endfunction

  // A read takes the newest queued row of its set, else the SRAM's row, and
  // a row of its set written up to its T2 replaces either. Data has no
  // forward, so a set with a queued data write is not read for data.
  function automatic expect_t expected_read(tsp_set_t set, tsp_way_t way);
    expect_t   item;
    tag_copy_t copy;
    int        slot;
    slot            = tag_newest_slot(set);
    copy            = (slot >= 0) ? tag_queue[set[BANK_W-1:0]][slot] : tag_sram[set];
    item.valid      = 1'b1;
    item.set        = set;
    item.data_valid = data_written[set][way] && !data_set_queued(set) &&
        data_room(set[BANK_W-1:0]);
    item.row        = copy.row;
    item.tag_ce     = copy.ce;
    item.tag_ue     = copy.ue;
    item.data       = data_model[set][way];
    item.poison     = poison_model[set][way];
    item.data_ce    = data_err_ce[set][way];
    item.data_ue    = data_err_ue[set][way];
    return item;
  endfunction

  // ==========================================================================
  // Output checks
  // ==========================================================================

  task automatic check_outputs();
    check(tag_rd_valid == expect_out.valid, "tag read valid");
    check(data_rd_valid == expect_out.data_valid, "data read valid");
    if (expect_out.valid) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (expect_out.tag_ue[w]) begin
          check(tag_rd_ue[w] && !tag_rd_ce[w], $sformatf("tag way %0d uncorrectable", w));
          check(!tag_match[w], $sformatf("uncorrectable tag way %0d matches", w));
        end else begin
          bit hit;
          hit = expect_out.row[w].valid && expect_out.row[w].tag == tag_lookup;
          check(tag_match[w] == hit, $sformatf(
                "tag way %0d match %b, expected %b", w, tag_match[w], hit));
          match_hits += int'(hit);
          check(tag_rd_row[w] == expect_out.row[w], $sformatf(
                "tag way %0d read %h expected %h", w, tag_rd_row[w], expect_out.row[w]));
          check(tag_rd_ce[w] == expect_out.tag_ce[w] && !tag_rd_ue[w], $sformatf(
                "tag way %0d flags ce %b ue %b", w, tag_rd_ce[w], tag_rd_ue[w]));
          for (int c = 0; c < NUM_FILTER; c++) begin
            bit same;
            same = expect_out.row[w].valid && expect_out.row[w].tag == tag_cmp_tag[c];
            check(tag_cmp[w][c] == same, $sformatf(
                  "tag way %0d compare with tag %0d gives %b, expected %b", w, c, tag_cmp[w][c],
                  same));
            cmp_hits += int'(same);
          end
        end
      end
    end
    if (expect_out.data_valid) begin
      for (int w = 0; w < WORDS_PER_LINE; w++) begin
        if (expect_out.data_ue[w]) begin
          check(data_rd_poison[w] && !data_rd_ce[w], $sformatf("data word %0d uncorrectable", w));
        end else if (expect_out.poison[w]) begin
          check(data_rd_poison[w] && !data_rd_ce[w], $sformatf("data word %0d poison", w));
          check(data_rd_data[w*WORD_BITS+:WORD_BITS] == expect_out.data[w*WORD_BITS+:WORD_BITS],
                $sformatf("poisoned data word %0d keeps its data", w));
        end else begin
          check(data_rd_data[w*WORD_BITS+:WORD_BITS] == expect_out.data[w*WORD_BITS+:WORD_BITS],
                $sformatf(
                "data word %0d read %h expected %h",
                w,
                data_rd_data[w*WORD_BITS+:WORD_BITS],
                expect_out.data[w*WORD_BITS+:WORD_BITS]
                ));
          check(data_rd_ce[w] == expect_out.data_ce[w] && !data_rd_poison[w], $sformatf(
                "data word %0d flags ce %b poison %b", w, data_rd_ce[w], data_rd_poison[w]));
        end
      end
    end
  endtask

  // both queues keep their order, oldest in slot 0
  task automatic check_queues();
    for (int b = 0; b < NUM_BANKS; b++) begin
      check(int'(tag_wq_count[b]) == tag_queue[b].size(), $sformatf(
            "tag queue %0d count %0d expected %0d", b, tag_wq_count[b], tag_queue[b].size()));
      check(int'(data_wq_count[b]) == data_queue_model[b].size(), $sformatf(
            "data queue %0d count %0d expected %0d", b, data_wq_count[b],
            data_queue_model[b].size()));
      for (int e = 0; e < TAG_DEPTH; e++) begin
        bit held;
        held = e < tag_queue[b].size();
        check(tag_wq_valid[b][e] == held && (!held || tag_wq_set[b][e] == tag_queue[b][e].set),
              $sformatf("tag queue %0d slot %0d", b, e));
      end
      for (int e = 0; e < DATA_DEPTH; e++) begin
        bit held;
        held = e < data_queue_model[b].size();
        check(data_wq_valid[b][e] == held && (!held || data_wq_set[b][e] == data_queue_model[b][e]),
              $sformatf("data queue %0d slot %0d", b, e));
      end
    end
  endtask

  // ==========================================================================
  // One cycle
  // ==========================================================================

  // Drives the requests chosen for this cycle, then takes the edge and
  // moves the model along with it.
  task automatic step(input cycle_req_t req);
    tsp_bank_t read_bank;
    tsp_bank_t tag_bank;
    tsp_bank_t data_bank;
    expect_t   issued;
    int        slot;
    bit        fwd_drain_watch;
    int        fwd_bank;

    read_bank = req.read_set[BANK_W-1:0];
    tag_bank  = req.tag_set[BANK_W-1:0];
    data_bank = req.data_set[BANK_W-1:0];
    issued    = '{default: '0};
    fwd_bank  = -1;

    if (req.read) begin
      check(tag_room(read_bank), "testbench: read of a bank with a full tag queue");
      issued = expected_read(req.read_set, req.read_way);
      slot   = tag_newest_slot(req.read_set);
      if (slot >= 0) begin
        fwd_reads++;
        fwd_bank = int'(read_bank);
        fwd_two_rows += int'(tag_queued_count(req.read_set) >= 2);
        fwd_from_later_slot += int'(slot > 0);
        fwd_ce += int'(issued.tag_ce != '0);
        fwd_ue += int'(issued.tag_ue != '0);
        sram_error_hidden += int'((tag_sram[req.read_set].ce | tag_sram[req.read_set].ue) != '0);
        read_after_full += int'(last_full[read_bank]);
      end
      read_after_drain += int'(last_drain_valid[read_bank] && last_drained[read_bank] == req.read_set);
    end
    if (req.tag_write) check(tag_room(tag_bank), "testbench: tag write to a full queue");
    if (req.data_write) check(data_room(data_bank), "testbench: data write to a full queue");

    // read and compare tags: the tags of the row that leaves at this edge, of
    // the row written now, or any
    unique case ($urandom_range(3))
      0: tag_lookup = tsp_tag_t'({$urandom, $urandom});
      1: tag_lookup = req.tag_row[$urandom_range(NUM_WAYS-1)].tag;
      default: tag_lookup = expect_pipe[RD_LATENCY-2].row[$urandom_range(NUM_WAYS-1)].tag;
    endcase
    for (int c = 0; c < NUM_FILTER; c++) begin
      unique case ($urandom_range(3))
        0: tag_cmp_tag[c] = tsp_tag_t'({$urandom, $urandom});
        1: tag_cmp_tag[c] = req.tag_row[$urandom_range(NUM_WAYS-1)].tag;
        default: tag_cmp_tag[c] = expect_pipe[RD_LATENCY-2].row[$urandom_range(NUM_WAYS-1)].tag;
      endcase
    end
    tag_rd         = req.read;
    data_rd        = issued.data_valid;
    data_reads += int'(issued.data_valid);
    rd_set         = req.read_set;
    rd_way         = req.read_way;
    tag_wr         = req.tag_write;
    tag_wr_set     = req.tag_set;
    tag_wr_row     = req.tag_row;
    data_wr        = req.data_write;
    data_wr_set    = req.data_set;
    data_wr_way    = req.data_way;
    data_wr_data   = req.data;
    data_wr_poison = req.poison;

    @(posedge clk);
    cycle++;

    // a forward of the last cycle whose bank drains now
    fwd_then_drain += int'(last_fwd_bank >= 0 && !(req.read && int'(read_bank) == last_fwd_bank) &&
                           tag_queue[last_fwd_bank].size() != 0);
    last_fwd_bank = fwd_bank;

    // queues drain in a bank that is not read, before the new write lands
    tag_pin_sets.delete();
    data_pin_sets.delete();
    if (req.read) tag_pin_sets.push_back(req.read_set);
    if (issued.data_valid) data_pin_sets.push_back(req.read_set);
    for (int b = 0; b < NUM_BANKS; b++) begin
      last_full[b] = tag_queue[b].size() == TAG_DEPTH;
      last_drain_valid[b] = 1'b0;
      if (!(req.read && int'(read_bank) == b) && tag_queue[b].size() != 0) begin
        tag_copy_t copy;
        copy = tag_queue[b].pop_front();
        tag_sram[copy.set] = copy;
        tag_pin_sets.push_back(copy.set);
        last_drained[b] = copy.set;
        last_drain_valid[b] = 1'b1;
      end
      if (!(issued.data_valid && int'(read_bank) == b) && data_queue_model[b].size() != 0) begin
        data_pin_sets.push_back(data_queue_model[b].pop_front());
      end
    end
    if (req.tag_write) begin
      tag_copy_t copy;
      copy.set = req.tag_set;
      copy.row = req.tag_row;
      copy.ce  = '0;
      copy.ue  = '0;
      tag_queue[tag_bank].push_back(copy);
    end
    if (req.data_write) begin
      data_queue_model[data_bank].push_back(req.data_set);
      data_model[req.data_set][req.data_way]   = req.data;
      poison_model[req.data_set][req.data_way] = req.poison;
      data_err_ce[req.data_set][req.data_way]  = '0;
      data_err_ue[req.data_set][req.data_way]  = '0;
      data_written[req.data_set][req.data_way] = 1'b1;
    end
    // the write of this cycle reaches the reads of its set in T1..T2
    if (req.tag_write) begin
      if (issued.valid && issued.set == req.tag_set) begin
        issued.row    = req.tag_row;
        issued.tag_ce = '0;
        issued.tag_ue = '0;
        late_rows++;
      end
      for (int i = 0; i < RD_LATENCY - 1; i++) begin
        if (expect_pipe[i].valid && expect_pipe[i].set == req.tag_set) begin
          expect_pipe[i].row    = req.tag_row;
          expect_pipe[i].tag_ce = '0;
          expect_pipe[i].tag_ue = '0;
          late_rows++;
        end
      end
    end
    expect_out = expect_pipe[RD_LATENCY-2];
    for (int i = RD_LATENCY - 2; i > 0; i--) expect_pipe[i] = expect_pipe[i-1];
    expect_pipe[0] = issued;

    @(negedge clk);
    check_outputs();
    check_queues();
  endtask

  // a tag and data write of one set and way
  task automatic step_write(tsp_set_t set, tsp_way_t way);
    cycle_req_t req;
    req            = idle_req();
    req.tag_write  = 1'b1;
    req.tag_set    = set;
    req.data_write = 1'b1;
    req.data_set   = set;
    req.data_way   = way;
    step(req);
  endtask

  task automatic step_read(tsp_set_t set, tsp_way_t way = '0);
    cycle_req_t req;
    req          = idle_req();
    req.read     = 1'b1;
    req.read_set = set;
    req.read_way = way;
    step(req);
  endtask

  task automatic step_idle(int cycles = 1);
    repeat (cycles) step(idle_req());
  endtask

  // ==========================================================================
  // Error injection
  // ==========================================================================

  // flips one or two bits of one way's code word, for a way not yet in error
  function automatic bit flip_way(inout tag_word_t word, inout tag_copy_t copy, input bit double_error);
    int way;
    int bit_a;
    int bit_b;
    way = $urandom_range(0, NUM_WAYS - 1);
    if (copy.ce[way] || copy.ue[way]) return 1'b0;
    bit_a = $urandom_range(0, TAG_CODE_W - 1);
    do bit_b = $urandom_range(0, TAG_CODE_W - 1); while (bit_b == bit_a);
    word[way*TAG_CODE_W+bit_a] = ~word[way*TAG_CODE_W+bit_a];
    if (double_error) word[way*TAG_CODE_W+bit_b] = ~word[way*TAG_CODE_W+bit_b];
    if (double_error) copy.ue[way] = 1'b1;
    else copy.ce[way] = 1'b1;
    return 1'b1;
  endfunction

  // An SRAM row that is read or written in the flops of the pins is not
  // touched, because that access would miss or undo the flip. A newer queued
  // row of the set hides the error until it drains over it.
  function automatic bit inject_tag_sram(tsp_set_t set, bit double_error);
    tag_word_t word;
    if (set inside {tag_pin_sets}) return 1'b0;
    word = tag_get(int'(set[BANK_W-1:0]), set_row(set));
    if (!flip_way(word, tag_sram[set], double_error)) return 1'b0;
    tag_put(int'(set[BANK_W-1:0]), set_row(set), word);
    return 1'b1;
  endfunction

  // any queued row of the set, which keeps its error through the drain
  function automatic bit inject_tag_queue(tsp_set_t set, bit double_error);
    tsp_bank_t bank;
    int        slots[$];
    int        slot;
    tag_word_t word;
    bank = set[BANK_W-1:0];
    foreach (tag_queue[bank][i]) if (tag_queue[bank][i].set == set) slots.push_back(i);
    if (slots.size() == 0) return 1'b0;
    slot = slots[$urandom_range(0, slots.size() - 1)];
    check(tag_wq_valid[bank][slot] && tag_wq_set[bank][slot] == set,
          "testbench: queued row not in its slot");
    word = slot_get(int'(bank), slot);
    if (!flip_way(word, tag_queue[bank][slot], double_error)) return 1'b0;
    slot_put(int'(bank), slot, word);
    return 1'b1;
  endfunction

  // a poisoned word already reads as uncorrectable, so it takes no more errors
  function automatic bit inject_data(tsp_set_t set, tsp_way_t way, bit double_error);
    data_word_t data_word;
    int         bank;
    int         word;
    int         bit_a;
    int         bit_b;
    bank = int'(set[BANK_W-1:0]);
    word = $urandom_range(0, WORDS_PER_LINE - 1);
    if (data_set_queued(set) || (set inside {data_pin_sets}) || !data_written[set][way] ||
        poison_model[set][way][word] || data_err_ce[set][way][word] ||
        data_err_ue[set][way][word]) begin
      return 1'b0;
    end
    bit_a = $urandom_range(0, DATA_CODE_W - 1);
    do bit_b = $urandom_range(0, DATA_CODE_W - 1); while (bit_b == bit_a);
    data_word = data_get(bank, data_row_of(set, way));
    data_word[word*DATA_CODE_W+bit_a] = ~data_word[word*DATA_CODE_W+bit_a];
    if (double_error) data_word[word*DATA_CODE_W+bit_b] = ~data_word[word*DATA_CODE_W+bit_b];
    data_put(bank, data_row_of(set, way), data_word);
    if (double_error) data_err_ue[set][way][word] = 1'b1;
    else data_err_ce[set][way][word] = 1'b1;
    return 1'b1;
  endfunction

  // ==========================================================================
  // Directed forward cases
  // ==========================================================================

  // Sets of the case bank: the cases write sets 0..7 of it, and the reads
  // that keep the bank from draining take sets 32 and up, which are never
  // queued there.
  function automatic tsp_set_t case_set(int index);
    return tsp_set_t'(NUM_BANKS * index + CASE_BANK);
  endfunction

  function automatic tsp_set_t filler_set();
    return case_set($urandom_range(32, ROWS_PER_BANK - 1));
  endfunction

  // a tag write of the case bank while the bank is read, so nothing drains
  task automatic queue_row(tsp_set_t set);
    cycle_req_t req;
    req           = idle_req();
    req.read      = 1'b1;
    req.read_set  = filler_set();
    req.tag_write = 1'b1;
    req.tag_set   = set;
    step(req);
  endtask

  // a cycle without a read of the case bank, so its queue drains one row
  task automatic drain_one();
    step_read(tsp_set_t'(CASE_BANK ^ 1));
  endtask

  task automatic drain_case_bank();
    while (tag_queue[CASE_BANK].size() != 0) drain_one();
    step_idle(RD_LATENCY);
  endtask

  task automatic forward_cases();
    tsp_set_t s;
    tsp_set_t x;
    tsp_set_t y;
    s = case_set(1);
    x = case_set(2);
    y = case_set(3);
    drain_case_bank();

    // two rows of one set, the newest wins
    if (TAG_DEPTH >= 3) begin
      queue_row(s);
      queue_row(x);
      queue_row(s);
      step_read(s);
      drain_case_bank();
    end

    // forward from slot 1, then a drain shifts the slot towards the head
    if (TAG_DEPTH >= 3) begin
      queue_row(x);
      queue_row(s);
      step_read(s);
      drain_one();
      step_read(s);
      drain_case_bank();
    end

    // forward from the head, which drains in the next cycle
    queue_row(s);
    if (TAG_DEPTH >= 3) queue_row(y);
    step_read(s);
    drain_one();
    step_read(s);
    drain_case_bank();

    // the row drained in the cycle before the read and reaches the SRAM in the read's cycle
    queue_row(s);
    drain_one();
    step_read(s);
    drain_case_bank();

    // a full queue takes the bank: no read of it can issue until a row drains
    for (int i = 0; i < int'(TAG_DEPTH); i++) queue_row((i == 0 || i == int'(TAG_DEPTH) - 1) ? s : case_set(4 + i % 4));
    check(tag_queue[CASE_BANK].size() == TAG_DEPTH, "testbench: case queue not full");
    drain_one();
    step_read(s);
    drain_case_bank();

    // errors in a queued row read as they do after the drain
    for (int double_error = 0; double_error < 2; double_error++) begin
      queue_row(s);
      check(inject_tag_queue(s, 1'(double_error)), "testbench: queued row not broken");
      step_read(s);
      drain_case_bank();
      step_read(s);
      step_idle(RD_LATENCY);
    end

    // an SRAM row in error under a newer queued row reads clean
    queue_row(s);
    drain_case_bank();
    check(inject_tag_sram(s, 1'b1), "testbench: SRAM row not broken");
    queue_row(s);
    step_read(s);
    drain_case_bank();
    step_read(s);
    step_idle(RD_LATENCY);
  endtask

  // ==========================================================================
  // Test sequence
  // ==========================================================================

  initial begin
    int tag_init_cycles;
    int data_init_cycles;
    int count_ce;
    int count_ue;
    int drained_checks;
    tsp_set_t hot[HOT_SETS];
    data_word_t data_junk[NUM_BANKS][DATA_BANK_DEPTH];

    // one chain of expected reads serves both arrays
    if (TAG_RD_LATENCY != DATA_RD_LATENCY) $fatal(1, "tag and data read latencies differ");
    done_o = 1'b0;
    passed = 0;
    failed = 0;
    cycle = 0;
    data_reads = 0;
    rst_n = 1'b0;
    tag_rd = 1'b0;
    tag_cmp_tag = '0;
    tag_lookup = '0;
    data_rd = 1'b0;
    rd_set = '0;
    rd_way = '0;
    tag_wr = 1'b0;
    tag_wr_set = '0;
    tag_wr_row = '0;
    data_wr = 1'b0;
    data_wr_set = '0;
    data_wr_way = '0;
    data_wr_data = '0;
    data_wr_poison = '0;
    fwd_reads = 0;
    late_rows = 0;
    cmp_hits = 0;
    match_hits = 0;
    fwd_two_rows = 0;
    fwd_from_later_slot = 0;
    fwd_then_drain = 0;
    read_after_drain = 0;
    read_after_full = 0;
    fwd_ce = 0;
    fwd_ue = 0;
    sram_error_hidden = 0;
    last_fwd_bank = -1;
    foreach (last_drain_valid[b]) begin
      last_drain_valid[b] = 1'b0;
      last_drained[b] = '0;
      last_full[b] = 1'b0;
    end
    foreach (expect_pipe[i]) expect_pipe[i] = '{default: '0};
    expect_out = '{default: '0};
    for (int s = 0; s < NUM_SETS; s++) begin
      tag_sram[s] = '{set: tsp_set_t'(s), row: '0, ce: '0, ue: '0};
      for (int w = 0; w < NUM_WAYS; w++) begin
        data_model[s][w]   = '0;
        poison_model[s][w] = '0;
        data_err_ce[s][w]  = '0;
        data_err_ue[s][w]  = '0;
        data_written[s][w] = 1'b0;
      end
    end

    // RAMs hold garbage once reset is in, which the sweep must clear from
    // every tag row. The first edge comes before the fill because the
    // simulator sees no reset edge at time zero.
    @(posedge clk);
    @(negedge clk);
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int r = 0; r < ROWS_PER_BANK; r++) begin
        tag_word_t junk;
        for (int i = 0; i < TAG_ROW_BITS; i++) junk[i] = 1'($urandom);
        tag_put(b, tsp_row_t'(r), junk);
      end
      for (int r = 0; r < DATA_BANK_DEPTH; r++) begin
        data_word_t junk;
        for (int i = 0; i < DATA_ROW_BITS; i += 32) junk[i+:32] = $urandom;
        data_put(b, data_index_t'(r), junk);
        data_junk[b][r] = junk;
      end
    end

    // ------------------------------------------------------------------------
    // Initialization sweep
    // ------------------------------------------------------------------------

    repeat (3) @(posedge clk);
    @(negedge clk);
    check(!tag_init_done && !data_init_done, "init done during reset");
    rst_n = 1'b1;
    tag_init_cycles = -1;
    data_init_cycles = -1;
    for (int c = 1; c <= ROWS_PER_BANK + 10; c++) begin
      @(negedge clk);
      if (tag_init_done && tag_init_cycles < 0) tag_init_cycles = c;
      if (data_init_done && data_init_cycles < 0) data_init_cycles = c;
    end
    // one row per cycle through the queue, plus the drain of the last row
    check(tag_init_cycles == ROWS_PER_BANK + 1, $sformatf(
          "tag sweep took %0d cycles, expected %0d", tag_init_cycles, ROWS_PER_BANK + 1));
    check(data_init_cycles == 1, $sformatf(
          "data array ready after %0d cycles, expected 1", data_init_cycles));
    for (int b = 0; b < NUM_BANKS; b++) begin
      int dirty_rows;
      int changed_rows;
      dirty_rows   = 0;
      changed_rows = 0;
      for (int r = 0; r < ROWS_PER_BANK; r++) dirty_rows += (tag_get(b, tsp_row_t'(r)) != '0);
      for (int r = 0; r < DATA_BANK_DEPTH; r++) begin
        changed_rows += (data_get(b, data_index_t'(r)) != data_junk[b][r]);
      end
      check(dirty_rows == 0, $sformatf("tag bank %0d has %0d rows not cleared", b, dirty_rows));
      check(changed_rows == 0, $sformatf(
            "data bank %0d has %0d rows written at reset", b, changed_rows));
    end
    check_queues();

    // every set reads back empty and clean, with no data read
    for (int s = 0; s < NUM_SETS; s++) step_read(tsp_set_t'(s), tsp_way_t'($urandom));

    // ------------------------------------------------------------------------
    // Queue drain while another bank is read in every cycle
    // ------------------------------------------------------------------------

    // lines of bank 1 that the next reads find written
    for (int k = 8; k <= 40; k++) begin
      step_write(tsp_set_t'(1 + 4 * k), '0);
      step_idle();
    end
    step_idle(4);
    // a queued write waits while its own bank is read
    step_write(tsp_set_t'(1 + 4 * 7), '0);
    repeat (10) begin
      step_read(tsp_set_t'(1 + 4 * $urandom_range(8, 40)));
      check(tag_wq_count[1] == 1 && data_wq_count[1] == 1, "queue drained under its own reads");
    end
    // it drains in the first cycle its bank is free
    step_read(tsp_set_t'(4 * $urandom_range(0, 50)));
    check(tag_wq_count[1] == 0 && data_wq_count[1] == 0, "queue did not drain");
    // writes to three banks drain while bank 0 is read in every cycle
    drained_checks = 0;
    for (int c = 0; c < 60; c++) begin
      cycle_req_t req;
      tsp_set_t   write_set;
      write_set = tsp_set_t'(4 * $urandom_range(0, NUM_SETS / 4 - 1) + 1 + (c % 3));
      req            = idle_req();
      req.read       = 1'b1;
      req.read_set   = tsp_set_t'(4 * $urandom_range(0, NUM_SETS / 4 - 1));
      req.read_way   = tsp_way_t'($urandom);
      req.tag_write  = 1'b1;
      req.tag_set    = write_set;
      req.data_write = 1'b1;
      req.data_set   = write_set;
      req.data_way   = tsp_way_t'($urandom);
      step(req);
      for (int b = 1; b < NUM_BANKS; b++) begin
        check(tag_wq_count[b] <= 1, $sformatf("bank %0d queue grew while free", b));
        drained_checks++;
      end
    end
    check(drained_checks == 180, "drain checks");

    // ------------------------------------------------------------------------
    // Forward of queued tag rows
    // ------------------------------------------------------------------------

    forward_cases();

    // ------------------------------------------------------------------------
    // Random traffic with injected errors
    // ------------------------------------------------------------------------

    // Each period reads mostly one bank, which then drains rarely, so its
    // queue fills and reads of its hot sets take queued rows.
    for (int i = 0; i < HOT_SETS; i++) hot[i] = tsp_set_t'($urandom);
    count_ce = 0;
    count_ue = 0;
    for (int c = 0; c < NUM_RANDOM_CYCLES; c++) begin
      cycle_req_t req;
      tsp_bank_t  focus;
      bit         double_error;
      tsp_set_t   target;

      focus = tsp_bank_t'((c / FOCUS_CYCLES) % NUM_BANKS);
      req = idle_req();
      req.read_set = ($urandom_range(0, 7) == 0) ? tsp_set_t'($urandom) :
          hot[$urandom_range(0, HOT_SETS-1)];
      if ($urandom_range(0, 9) < 6) req.read_set[BANK_W-1:0] = focus;
      req.tag_set = ($urandom_range(0, 7) == 0) ? tsp_set_t'($urandom) :
          hot[$urandom_range(0, HOT_SETS-1)];
      if ($urandom_range(0, 9) < 5) req.tag_set[BANK_W-1:0] = focus;
      req.data_set = ($urandom_range(0, 7) == 0) ? tsp_set_t'($urandom) :
          hot[$urandom_range(0, HOT_SETS-1)];
      // reads and errors also aim at rows waiting in the focus bank
      if (tag_queue[focus].size() != 0 && $urandom_range(0, 9) < 3) begin
        req.read_set = tag_queue[focus][$urandom_range(0, tag_queue[focus].size() - 1)].set;
      end
      req.read_way = tsp_way_t'($urandom_range(0, 3));
      req.data_way = tsp_way_t'($urandom_range(0, 3));
      req.poison = ($urandom_range(0, 3) == 0) ? WORDS_PER_LINE'($urandom) : '0;
      req.read = ($urandom_range(0, 9) < 8) && tag_room(req.read_set[BANK_W-1:0]);
      req.tag_write = ($urandom_range(0, 9) < 5) && tag_room(req.tag_set[BANK_W-1:0]);
      req.data_write = ($urandom_range(0, 9) < 3) && data_room(req.data_set[BANK_W-1:0]);

      // errors in SRAM rows, queued rows and data words of hot sets
      double_error = ($urandom_range(0, 2) == 0);
      target = hot[$urandom_range(0, HOT_SETS-1)];
      if (tag_queue[focus].size() != 0 && $urandom_range(0, 1) == 0) begin
        target = tag_queue[focus][$urandom_range(0, tag_queue[focus].size() - 1)].set;
      end
      case ($urandom_range(0, 59))
        0: begin
          if (inject_tag_sram(target, double_error)) begin
            count_ce += int'(!double_error);
            count_ue += int'(double_error);
          end
        end
        1, 2: begin
          if (inject_tag_queue(target, double_error)) begin
            count_ce += int'(!double_error);
            count_ue += int'(double_error);
          end
        end
        3: begin
          if (inject_data(target, tsp_way_t'($urandom_range(0, 3)), double_error)) begin
            count_ce += int'(!double_error);
            count_ue += int'(double_error);
          end
        end
        default: begin
        end
      endcase

      step(req);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
    step_idle(TAG_DEPTH + 4);

    check(count_ce > 100 && count_ue > 50, $sformatf(
          "too few injected errors: %0d single, %0d double", count_ce, count_ue));
    check(data_reads > NUM_RANDOM_CYCLES / 8, $sformatf("too few data reads: %0d", data_reads));

    // every forward case was met
    check(fwd_reads > 1000, $sformatf("%0d forwarded reads", fwd_reads));
    check(TAG_DEPTH < 3 || fwd_two_rows > 0, "no forward with two rows of the set queued");
    check(TAG_DEPTH < 3 || fwd_from_later_slot > 0, "no forward from a slot behind the head");
    check(fwd_then_drain > 0, "no forward followed by a drain");
    check(read_after_drain > 0, "no read just after its row drained");
    check(read_after_full > 0, "no forward just after a full queue");
    check(fwd_ce > 0 && fwd_ue > 0, "no forwarded row with an error");
    check(sram_error_hidden > 0, "no SRAM error under a queued row");
    check(late_rows > 0, "no row written during a read of its set");
    check(cmp_hits > 1000, $sformatf("%0d ways matched a compare tag", cmp_hits));
    check(match_hits > 1000, $sformatf("%0d ways matched the tag of the read", match_hits));
    $display("%s: %0d single and %0d double errors, %0d data reads", NAME, count_ce, count_ue,
             data_reads);
    $display("%s: %0d forwards, %0d with two rows of the set, %0d behind the head, %0d before a drain",
             NAME, fwd_reads, fwd_two_rows, fwd_from_later_slot, fwd_then_drain);
    $display("%s: %0d reads just after a drain, %0d forwards after a full queue, %0d rows written during a read",
             NAME, read_after_drain, read_after_full, late_rows);
    $display("%s: %0d forwards with a correctable and %0d with an uncorrectable way, %0d over an SRAM error",
             NAME, fwd_ce, fwd_ue, sram_error_hidden);
    $display("%s: %0d passed, %0d failed", NAME, passed, failed);
    done_o = 1'b1;
  end

endmodule
