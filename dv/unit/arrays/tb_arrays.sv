// ============================================================================
// tb_arrays.sv : tag and data array test
// ============================================================================

module tb_arrays;

  import tsp_pkg::*;
  import tsp_slice_pkg::TAG_RD_LATENCY;
  import tsp_slice_pkg::DATA_RD_LATENCY;

  localparam int unsigned WQ_DEPTH = 2;
  localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1);
  localparam int unsigned DATA_BANK_DEPTH = ROWS_PER_BANK * NUM_WAYS;
  localparam int unsigned NUM_RANDOM_CYCLES = 30000;
  localparam int unsigned HOT_SETS = 48;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned RD_LATENCY = TAG_RD_LATENCY;

  typedef logic [TAG_ROW_BITS-1:0] tag_word_t;
  typedef logic [DATA_ROW_BITS-1:0] data_word_t;
  typedef logic [ROW_W+WAY_W-1:0] data_index_t;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;
  int   data_reads;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Devices
  // ==========================================================================

  logic                                                rd_valid;
  logic                                                data_rd;
  tsp_set_t                                            rd_set;
  tsp_way_t                                            rd_way;
  logic                                                wr_valid;
  tsp_set_t                                            wr_set;
  tsp_way_t                                            wr_way;
  tsp_tag_row_t                                        wr_row;
  tsp_line_data_t                                      wr_data;
  tsp_poison_t                                         wr_poison;

  logic                                                tag_init_done;
  logic                                                tag_rd_valid;
  tsp_tag_row_t                                        tag_rd_row;
  logic           [      NUM_WAYS-1:0]                 tag_rd_ce;
  logic           [      NUM_WAYS-1:0]                 tag_rd_ue;
  logic           [     NUM_BANKS-1:0][WQ_COUNT_W-1:0] tag_wq_count;
  logic           [     NUM_BANKS-1:0][  WQ_DEPTH-1:0] tag_wq_valid;
  tsp_set_t       [     NUM_BANKS-1:0][  WQ_DEPTH-1:0] tag_wq_set;

  logic                                                data_init_done;
  logic                                                data_rd_valid;
  tsp_line_data_t                                      data_rd_data;
  tsp_poison_t                                         data_rd_poison;
  logic           [WORDS_PER_LINE-1:0]                 data_rd_ce;
  logic           [     NUM_BANKS-1:0][WQ_COUNT_W-1:0] data_wq_count;
  logic           [     NUM_BANKS-1:0][  WQ_DEPTH-1:0] data_wq_valid;
  tsp_set_t       [     NUM_BANKS-1:0][  WQ_DEPTH-1:0] data_wq_set;

  tsp_tag_array #(
      .WQ_DEPTH(WQ_DEPTH)
  ) u_tag (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .init_done_o(tag_init_done),
      .rd_valid_i (rd_valid),
      .rd_set_i   (rd_set),
      .rd_valid_o (tag_rd_valid),
      .rd_row_o   (tag_rd_row),
      .rd_ce_o    (tag_rd_ce),
      .rd_ue_o    (tag_rd_ue),
      .wr_valid_i (wr_valid),
      .wr_set_i   (wr_set),
      .wr_row_i   (wr_row),
      .wq_count_o (tag_wq_count),
      .wq_valid_o (tag_wq_valid),
      .wq_set_o   (tag_wq_set)
  );

  tsp_data_array #(
      .WQ_DEPTH(WQ_DEPTH)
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
      .wr_valid_i (wr_valid),
      .wr_set_i   (wr_set),
      .wr_way_i   (wr_way),
      .wr_data_i  (wr_data),
      .wr_poison_i(wr_poison),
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

  tsp_tag_row_t                        tag_model       [ NUM_SETS];
  logic           [      NUM_WAYS-1:0] tag_err_ce      [ NUM_SETS];
  logic           [      NUM_WAYS-1:0] tag_err_ue      [ NUM_SETS];
  tsp_line_data_t                      data_model      [ NUM_SETS] [NUM_WAYS];
  tsp_poison_t                         poison_model    [ NUM_SETS] [NUM_WAYS];
  logic           [WORDS_PER_LINE-1:0] data_err_ce     [ NUM_SETS] [NUM_WAYS];
  logic           [WORDS_PER_LINE-1:0] data_err_ue     [ NUM_SETS] [NUM_WAYS];
  // data rows are not cleared at reset, so only written lines are read
  bit                                  data_written    [ NUM_SETS] [NUM_WAYS];

  // sets waiting in each bank queue, oldest first
  tsp_set_t                            queue_model     [NUM_BANKS] [       $];
  // the data queue drains separately, when its bank has no data read
  tsp_set_t                            data_queue_model[NUM_BANKS] [       $];

  typedef struct {
    bit                        valid;
    bit                        data_valid;
    tsp_tag_row_t              row;
    logic [NUM_WAYS-1:0]       tag_ce;
    logic [NUM_WAYS-1:0]       tag_ue;
    tsp_line_data_t            data;
    tsp_poison_t               poison;
    logic [WORDS_PER_LINE-1:0] data_ce;
    logic [WORDS_PER_LINE-1:0] data_ue;
  } expect_t;

  // reads in flight after their first edge, the newest first
  expect_t  expect_pipe[RD_LATENCY-1];
  expect_t  expect_out;
  // sets read or drained in the last cycle, still in the flops of the pins
  tsp_set_t pin_sets   [$];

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

  function automatic bit set_queued(tsp_set_t set);
    foreach (queue_model[set[BANK_W-1:0]][i]) begin
      if (queue_model[set[BANK_W-1:0]][i] == set) return 1'b1;
    end
    foreach (data_queue_model[set[BANK_W-1:0]][i]) begin
      if (data_queue_model[set[BANK_W-1:0]][i] == set) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit bank_has_room(tsp_bank_t bank);
    return queue_model[bank].size() < WQ_DEPTH && data_queue_model[bank].size() < WQ_DEPTH;
  endfunction

  function automatic expect_t expected_read(tsp_set_t set, tsp_way_t way);
    expect_t item;
    item.valid      = 1'b1;
    item.data_valid = data_written[set][way];
    item.row        = tag_model[set];
    item.tag_ce     = tag_err_ce[set];
    item.tag_ue     = tag_err_ue[set];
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
        end else begin
          check(tag_rd_row[w] == expect_out.row[w], $sformatf(
                "tag way %0d read %h expected %h", w, tag_rd_row[w], expect_out.row[w]));
          check(tag_rd_ce[w] == expect_out.tag_ce[w] && !tag_rd_ue[w], $sformatf(
                "tag way %0d flags ce %b ue %b", w, tag_rd_ce[w], tag_rd_ue[w]));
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

  task automatic check_queues();
    for (int b = 0; b < NUM_BANKS; b++) begin
      tsp_set_t model_sets[$];
      tsp_set_t data_model_sets[$];
      tsp_set_t tag_sets[$];
      tsp_set_t data_sets[$];
      model_sets = queue_model[b];
      data_model_sets = data_queue_model[b];
      for (int e = 0; e < WQ_DEPTH; e++) begin
        if (tag_wq_valid[b][e]) tag_sets.push_back(tag_wq_set[b][e]);
        if (data_wq_valid[b][e]) data_sets.push_back(data_wq_set[b][e]);
      end
      model_sets.sort();
      data_model_sets.sort();
      tag_sets.sort();
      data_sets.sort();
      check(int'(tag_wq_count[b]) == queue_model[b].size(), $sformatf(
            "tag queue %0d count %0d expected %0d", b, tag_wq_count[b], queue_model[b].size()));
      check(int'(data_wq_count[b]) == data_queue_model[b].size(), $sformatf(
            "data queue %0d count %0d expected %0d", b, data_wq_count[b], data_queue_model[b].size()
            ));
      check(tag_sets == model_sets, $sformatf("tag queue %0d sets", b));
      check(data_sets == data_model_sets, $sformatf("data queue %0d sets", b));
    end
  endtask

  // ==========================================================================
  // One cycle
  // ==========================================================================

  // Drives the requests chosen for this cycle, then takes the edge and
  // moves the model along with it.
  task automatic step(input bit do_read, input tsp_set_t read_set, input tsp_way_t read_way,
                      input bit do_write, input tsp_set_t write_set, input tsp_way_t write_way);
    tsp_bank_t read_bank;
    tsp_bank_t write_bank;
    expect_t   issued;

    read_bank  = read_set[BANK_W-1:0];
    write_bank = write_set[BANK_W-1:0];
    issued     = '{default: '0};

    if (do_read) begin
      check(bank_has_room(read_bank) && !set_queued(read_set), "testbench: illegal read chosen");
      issued = expected_read(read_set, read_way);
    end
    if (do_write) begin
      check(bank_has_room(write_bank), "testbench: illegal write chosen");
    end

    rd_valid = do_read;
    data_rd  = issued.data_valid;
    data_reads += int'(issued.data_valid);
    rd_set    = read_set;
    rd_way    = read_way;
    wr_valid  = do_write;
    wr_set    = write_set;
    wr_way    = write_way;
    wr_row    = random_tag_row();
    wr_data   = random_line();
    wr_poison = ($urandom_range(0, 3) == 0) ? WORDS_PER_LINE'($urandom) : '0;

    @(posedge clk);
    cycle++;

    // queues drain in a bank that is not read, before the new write lands
    pin_sets.delete();
    if (do_read) pin_sets.push_back(read_set);
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!(do_read && int'(read_bank) == b) && queue_model[b].size() != 0) begin
        pin_sets.push_back(queue_model[b].pop_front());
      end
      if (!(issued.data_valid && int'(read_bank) == b) && data_queue_model[b].size() != 0) begin
        pin_sets.push_back(data_queue_model[b].pop_front());
      end
    end
    if (do_write) begin
      queue_model[write_bank].push_back(write_set);
      data_queue_model[write_bank].push_back(write_set);
      tag_model[write_set]               = wr_row;
      tag_err_ce[write_set]              = '0;
      tag_err_ue[write_set]              = '0;
      data_model[write_set][write_way]   = wr_data;
      poison_model[write_set][write_way] = wr_poison;
      data_err_ce[write_set][write_way]  = '0;
      data_err_ue[write_set][write_way]  = '0;
      data_written[write_set][write_way] = 1'b1;
    end
    expect_out = expect_pipe[RD_LATENCY-2];
    for (int i = RD_LATENCY - 2; i > 0; i--) expect_pipe[i] = expect_pipe[i-1];
    expect_pipe[0] = issued;

    @(negedge clk);
    check_outputs();
    check_queues();
  endtask

  // ==========================================================================
  // Error injection
  // ==========================================================================

  // Flips one or two bits of one tag way and one data word of a set with no
  // queued write; the set keeps its error until it is written again.
  task automatic inject(input tsp_set_t set, input tsp_way_t way, input bit double_error);
    tag_word_t  tag_word;
    data_word_t data_word;
    int         bank;
    int         tag_way;
    int         word;
    int         bit_a;
    int         bit_b;

    bank = int'(set[BANK_W-1:0]);
    tag_way = $urandom_range(0, NUM_WAYS - 1);
    if (!tag_err_ce[set][tag_way] && !tag_err_ue[set][tag_way]) begin
      bit_a = $urandom_range(0, TAG_CODE_W - 1);
      do bit_b = $urandom_range(0, TAG_CODE_W - 1); while (bit_b == bit_a);
      tag_word = tag_get(bank, set_row(set));
      tag_word[tag_way*TAG_CODE_W+bit_a] = ~tag_word[tag_way*TAG_CODE_W+bit_a];
      if (double_error) tag_word[tag_way*TAG_CODE_W+bit_b] = ~tag_word[tag_way*TAG_CODE_W+bit_b];
      tag_put(bank, set_row(set), tag_word);
      if (double_error) tag_err_ue[set][tag_way] = 1'b1;
      else tag_err_ce[set][tag_way] = 1'b1;
    end

    // a poisoned word already reads as uncorrectable, so it takes no more errors
    word = $urandom_range(0, WORDS_PER_LINE - 1);
    if (data_written[set][way] && !poison_model[set][way][word] && !data_err_ce[set][way][word] &&
        !data_err_ue[set][way][word]) begin
      bit_a = $urandom_range(0, DATA_CODE_W - 1);
      do bit_b = $urandom_range(0, DATA_CODE_W - 1); while (bit_b == bit_a);
      data_word = data_get(bank, data_row_of(set, way));
      data_word[word*DATA_CODE_W+bit_a] = ~data_word[word*DATA_CODE_W+bit_a];
      if (double_error) data_word[word*DATA_CODE_W+bit_b] = ~data_word[word*DATA_CODE_W+bit_b];
      data_put(bank, data_row_of(set, way), data_word);
      if (double_error) data_err_ue[set][way][word] = 1'b1;
      else data_err_ce[set][way][word] = 1'b1;
    end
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
    passed = 0;
    failed = 0;
    cycle = 0;
    data_reads = 0;
    rst_n = 1'b0;
    rd_valid = 1'b0;
    data_rd = 1'b0;
    rd_set = '0;
    rd_way = '0;
    wr_valid = 1'b0;
    wr_set = '0;
    wr_way = '0;
    wr_row = '0;
    wr_data = '0;
    wr_poison = '0;
    foreach (expect_pipe[i]) expect_pipe[i] = '{default: '0};
    expect_out = '{default: '0};
    for (int s = 0; s < NUM_SETS; s++) begin
      tag_model[s]  = '0;
      tag_err_ce[s] = '0;
      tag_err_ue[s] = '0;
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
    for (int s = 0; s < NUM_SETS; s++) begin
      step(1'b1, tsp_set_t'(s), tsp_way_t'($urandom), 1'b0, '0, '0);
    end

    // ------------------------------------------------------------------------
    // Queue drain while another bank is read in every cycle
    // ------------------------------------------------------------------------

    // lines of bank 1 that the next reads find written
    for (int k = 8; k <= 40; k++) begin
      step(1'b0, '0, '0, 1'b1, tsp_set_t'(1 + 4 * k), '0);
      step(1'b0, '0, '0, 1'b0, '0, '0);
    end
    repeat (4) step(1'b0, '0, '0, 1'b0, '0, '0);
    // a queued write waits while its own bank is read
    step(1'b0, '0, '0, 1'b1, tsp_set_t'(1 + 4 * 7), '0);
    repeat (10) begin
      step(1'b1, tsp_set_t'(1 + 4 * $urandom_range(8, 40)), '0, 1'b0, '0, '0);
      check(tag_wq_count[1] == 1 && data_wq_count[1] == 1, "queue drained under its own reads");
    end
    // it drains in the first cycle its bank is free
    step(1'b1, tsp_set_t'(4 * $urandom_range(0, 50)), '0, 1'b0, '0, '0);
    check(tag_wq_count[1] == 0 && data_wq_count[1] == 0, "queue did not drain");
    // writes to three banks drain while bank 0 is read in every cycle
    drained_checks = 0;
    for (int c = 0; c < 60; c++) begin
      tsp_set_t write_set;
      write_set = tsp_set_t'(4 * $urandom_range(0, NUM_SETS / 4 - 1) + 1 + (c % 3));
      step(1'b1, tsp_set_t'(4 * $urandom_range(0, NUM_SETS / 4 - 1)), tsp_way_t'($urandom), 1'b1,
           write_set, tsp_way_t'($urandom));
      for (int b = 1; b < NUM_BANKS; b++) begin
        check(tag_wq_count[b] <= 1, $sformatf("bank %0d queue grew while free", b));
        drained_checks++;
      end
    end
    check(drained_checks == 180, "drain checks");

    // ------------------------------------------------------------------------
    // Random traffic with injected errors
    // ------------------------------------------------------------------------

    for (int i = 0; i < HOT_SETS; i++) hot[i] = tsp_set_t'($urandom);
    count_ce = 0;
    count_ue = 0;
    for (int c = 0; c < NUM_RANDOM_CYCLES; c++) begin
      bit       do_read;
      bit       do_write;
      tsp_set_t read_set;
      tsp_set_t write_set;
      tsp_way_t read_way;
      tsp_way_t write_way;

      read_set = ($urandom_range(0, 7) == 0) ? tsp_set_t'($urandom) :
          hot[$urandom_range(0, HOT_SETS-1)];
      write_set = ($urandom_range(0, 7) == 0) ? tsp_set_t'($urandom) :
          hot[$urandom_range(0, HOT_SETS-1)];
      read_way = tsp_way_t'($urandom_range(0, 3));
      write_way = tsp_way_t'($urandom_range(0, 3));
      do_read = ($urandom_range(0, 9) < 7) && bank_has_room(read_set[BANK_W-1:0]) &&
          !set_queued(read_set);
      do_write = ($urandom_range(0, 9) < 5) && bank_has_room(write_set[BANK_W-1:0]);

      if ($urandom_range(0, 19) == 0) begin
        tsp_set_t target;
        target = hot[$urandom_range(0, HOT_SETS-1)];
        // a set in the flops of the pins is read or written after the flip
        if (!set_queued(target) && !(target inside {pin_sets})) begin
          bit double_error;
          double_error = ($urandom_range(0, 2) == 0);
          inject(target, tsp_way_t'($urandom_range(0, 3)), double_error);
          if (double_error) count_ue++;
          else count_ce++;
        end
      end

      step(do_read, read_set, read_way, do_write, write_set, write_way);
      if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog: %0d cycles", cycle);
    end
    repeat (4) step(1'b0, '0, '0, 1'b0, '0, '0);

    check(count_ce > 100 && count_ue > 50, $sformatf(
          "too few injected errors: %0d single, %0d double", count_ce, count_ue));
    check(data_reads > NUM_RANDOM_CYCLES / 4, $sformatf("too few data reads: %0d", data_reads));
    $display("injected %0d single and %0d double errors", count_ce, count_ue);
    $display("%0d data reads", data_reads);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_arrays failed");
    $finish;
  end

endmodule
