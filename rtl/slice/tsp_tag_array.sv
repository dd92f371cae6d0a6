// ============================================================================
// tsp_tag_array.sv : banked tag RAM with write queues and SECDED
// ============================================================================

`include "tsp_assert.svh"

module tsp_tag_array
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
#(
    parameter  int unsigned WQ_DEPTH   = 2,
    parameter  int unsigned CMP_TAGS   = NUM_FILTER,
    localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1)
) (
    input  logic                                         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                                         init_done_o,
    // read in T1, corrected row TAG_RD_LATENCY cycles later
    input  logic                                         rd_valid_i,
    input  tsp_set_t                                     rd_set_i,
    output logic                                         rd_valid_o,
    output tsp_tag_row_t                                 rd_row_o,
    output logic         [ NUM_WAYS-1:0]                 rd_ce_o,
    output logic         [ NUM_WAYS-1:0]                 rd_ue_o,
    // tag of the read, and its ways that match without an uncorrectable error
    input  tsp_tag_t                                     rd_tag_i,
    output logic         [ NUM_WAYS-1:0]                 rd_match_o,
    // tags compared with every valid way of the row that is read
    input  tsp_tag_t     [ CMP_TAGS-1:0]                 rd_cmp_tag_i,
    output logic         [ NUM_WAYS-1:0][  CMP_TAGS-1:0] rd_cmp_o,
    // full-row write into the bank queue
    input  logic                                         wr_valid_i,
    input  tsp_set_t                                     wr_set_i,
    input  tsp_tag_row_t                                 wr_row_i,
    // queue state for the hazard and credit checks
    output logic         [NUM_BANKS-1:0][WQ_COUNT_W-1:0] wq_count_o,
    output logic         [NUM_BANKS-1:0][  WQ_DEPTH-1:0] wq_valid_o,
    output tsp_set_t     [NUM_BANKS-1:0][  WQ_DEPTH-1:0] wq_set_o
);

  localparam logic [WQ_COUNT_W-1:0] FULL_COUNT = WQ_COUNT_W'(WQ_DEPTH);
  localparam tsp_row_t LAST_ROW = ROW_W'(ROWS_PER_BANK - 1);

  typedef logic [TAG_ROW_BITS-1:0] ram_word_t;

  tsp_bank_t rd_bank;
  tsp_bank_t wr_bank;
  tsp_row_t  rd_row;
  tsp_row_t  wr_row;

  assign rd_bank = rd_set_i[BANK_W-1:0];
  assign wr_bank = wr_set_i[BANK_W-1:0];
  assign rd_row  = set_row(rd_set_i);
  assign wr_row  = set_row(wr_set_i);

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  // The sweep pushes one all-zero word per cycle into every bank queue, which
  // drains it in the next cycle. Going through the queue keeps the sweep off
  // the macro pins, which see only the read address and the queue head.
  logic     init_active_q;
  logic     init_done_q;
  tsp_row_t init_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_done_q   <= 1'b0;
      init_row_q    <= '0;
    end else begin
      init_done_q <= !init_active_q;
      if (init_active_q) begin
        init_row_q <= init_row_q + 1'b1;
        if (init_row_q == LAST_ROW) begin
          init_active_q <= 1'b0;
        end
      end
    end
  end

  assign init_done_o = init_done_q;

  // ==========================================================================
  // Encoder
  // ==========================================================================

  // Rows are encoded on their way into the queue, so a queued row and an SRAM
  // row pass the same decoder. An all-zero word is the code of an all-zero
  // entry, which is invalid.
  ram_word_t wr_code;
  ram_word_t push_code;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_enc
    tsp_secded_enc #(
        .DATA_W(TAG_ENTRY_W)
    ) u_enc (
        .data_i  (wr_row_i[w]),
        .poison_i(1'b0),
        .code_o  (wr_code[w*TAG_CODE_W+:TAG_CODE_W])
    );
  end

  assign push_code = init_active_q ? '0 : wr_code;

  // ==========================================================================
  // Banks
  // ==========================================================================

  ram_word_t                 bank_rdata    [NUM_BANKS];
  logic      [NUM_BANKS-1:0] bank_fwd_hit;
  ram_word_t [NUM_BANKS-1:0] bank_fwd_word;

  for (genvar b = 0; b < NUM_BANKS; b++) begin : u_bank

    // write queue
    logic                       rd_hit;
    logic                       wr_hit;
    logic                       push;
    logic                       drain;
    tsp_row_t                   push_row;
    logic      [WQ_COUNT_W-1:0] push_slot;
    logic      [  WQ_DEPTH-1:0] slot_valid_q;
    tsp_row_t  [  WQ_DEPTH-1:0] slot_row_q;
    ram_word_t [  WQ_DEPTH-1:0] slot_word_q;
    logic      [WQ_COUNT_W-1:0] count_q;

    assign rd_hit    = rd_valid_i && (rd_bank == BANK_W'(b));
    assign wr_hit    = wr_valid_i && (wr_bank == BANK_W'(b));
    assign push      = wr_hit || init_active_q;
    assign push_row  = init_active_q ? init_row_q : wr_row;
    assign drain     = !rd_hit && (count_q != '0);
    assign push_slot = drain ? count_q - 1'b1 : count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q <= '0;
        count_q      <= '0;
      end else begin
        for (int e = 0; e < WQ_DEPTH; e++) begin
          if (push && push_slot == WQ_COUNT_W'(e)) begin
            slot_valid_q[e] <= 1'b1;
          end else if (drain) begin
            slot_valid_q[e] <= (e < WQ_DEPTH - 1) ? slot_valid_q[(e+1)%WQ_DEPTH] : 1'b0;
          end
        end
        if (push && !drain) begin
          count_q <= count_q + 1'b1;
        end else if (drain && !push) begin
          count_q <= count_q - 1'b1;
        end
      end
    end

    // The queue shifts towards slot 0 on a drain, so the head is always slot
    // 0 and no pointer mux sits in front of the macro pins. A push lands in
    // the first slot left free after the shift.
    for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_slot
      always_ff @(posedge clk_i) begin
        if (push && push_slot == WQ_COUNT_W'(e)) begin
          slot_row_q[e]  <= push_row;
          slot_word_q[e] <= push_code;
        end else if (drain && e < WQ_DEPTH - 1) begin
          slot_row_q[e]  <= slot_row_q[(e+1)%WQ_DEPTH];
          slot_word_q[e] <= slot_word_q[(e+1)%WQ_DEPTH];
        end
      end

      assign wq_set_o[b][e] = {slot_row_q[e], BANK_W'(b)};
    end

    assign wq_count_o[b] = count_q;
    assign wq_valid_o[b] = slot_valid_q;

    // forward of the newest queued row of the read's set
    logic [WQ_DEPTH-1:0] fwd_match;
    logic [WQ_DEPTH-1:0] fwd_newest;
    logic                fwd_later;

    always_comb begin
      fwd_later = 1'b0;
      for (int e = WQ_DEPTH - 1; e >= 0; e--) begin
        fwd_match[e]  = rd_hit && slot_valid_q[e] && (slot_row_q[e] == rd_row);
        fwd_newest[e] = fwd_match[e] && !fwd_later;
        fwd_later |= fwd_match[e];
      end
    end

    always_comb begin
      bank_fwd_word[b] = '0;
      for (int e = 0; e < WQ_DEPTH; e++) begin
        bank_fwd_word[b] |= slot_word_q[e] & {$bits(ram_word_t) {fwd_newest[e]}};
      end
    end

    assign bank_fwd_hit[b] = fwd_later;

    // a read first, then the queue head
    logic      ram_req;
    logic      ram_we;
    tsp_row_t  ram_addr;
    ram_word_t ram_wdata;

    assign ram_req   = rd_hit || drain;
    assign ram_we    = drain;
    assign ram_addr  = rd_hit ? rd_row : slot_row_q[0];
    assign ram_wdata = slot_word_q[0];

    tsp_ram_1p #(
        .DEPTH  (ROWS_PER_BANK),
        .WIDTH  (TAG_ROW_BITS),
        .PIN_REG(RAM_PIN_STAGES != 0)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (ram_req),
        .we_i   (ram_we),
        .addr_i (ram_addr),
        .wdata_i(ram_wdata),
        .rdata_o(bank_rdata[b])
    );

    // ========================================================================
    // Queue assertions
    // ========================================================================

    `TSP_ASSERT(NoReadWhenQueueFull_A, rd_hit |-> (count_q != FULL_COUNT))
    `TSP_ASSERT(NoWriteWhenQueueFull_A, wr_hit |-> (count_q != FULL_COUNT))
    `TSP_ASSERT(CountMatchesSlots_A, 32'(count_q) == $countones(slot_valid_q))
    `TSP_ASSERT(SlotsFromHead_A, slot_valid_q == WQ_DEPTH'((1 << count_q) - 1))
    `TSP_ASSERT_ONEHOT0(OneForwardSlot_A, fwd_newest)
    if ((1 << WQ_COUNT_W) != WQ_DEPTH + 1) begin : g_count_range
      `TSP_ASSERT(CountInRange_A, count_q <= FULL_COUNT)
    end

  end

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  // the macro pins, then the RAM read
  localparam int unsigned RAM_DELAY = 1 + RAM_PIN_STAGES;

  logic                                     fwd_hit;
  ram_word_t                                fwd_word;
  logic      [RAM_DELAY-1:0]                rd_valid_pipe_q;
  logic      [RAM_DELAY-1:0][NUM_BANKS-1:0] rd_bank_pipe_q;
  logic      [RAM_DELAY-1:0]                fwd_pipe_q;
  ram_word_t [RAM_DELAY-1:0]                fwd_word_pipe_q;
  logic                                     rd_valid_q;
  logic      [NUM_BANKS-1:0]                rd_bank_hit_q;
  logic                                     fwd_hit_q;

  // Only the read's bank can match, so the banks' words are simply merged.
  always_comb begin
    fwd_word = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      fwd_word |= bank_fwd_word[b];
    end
  end

  assign fwd_hit = |bank_fwd_hit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_pipe_q <= '0;
      rd_bank_pipe_q  <= '0;
      fwd_pipe_q      <= '0;
    end else begin
      rd_valid_pipe_q[0] <= rd_valid_i;
      fwd_pipe_q[0]      <= fwd_hit;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_bank_pipe_q[0][b] <= rd_valid_i && (rd_bank == BANK_W'(b)) && !fwd_hit;
      end
      for (int s = 1; s < RAM_DELAY; s++) begin
        rd_valid_pipe_q[s] <= rd_valid_pipe_q[s-1];
        rd_bank_pipe_q[s]  <= rd_bank_pipe_q[s-1];
        fwd_pipe_q[s]      <= fwd_pipe_q[s-1];
      end
    end
  end

  // The forwarded word is taken in the cycle of the read, because a drain in
  // the next cycle shifts the queue and a slot number would then name another
  // row. It follows the SRAM read through the stages of the macro pins.
  always_ff @(posedge clk_i) begin
    if (fwd_hit) begin
      fwd_word_pipe_q[0] <= fwd_word;
    end
    for (int s = 1; s < RAM_DELAY; s++) begin
      if (fwd_pipe_q[s-1]) begin
        fwd_word_pipe_q[s] <= fwd_word_pipe_q[s-1];
      end
    end
  end

  assign rd_valid_q    = rd_valid_pipe_q[RAM_DELAY-1];
  assign rd_bank_hit_q = rd_bank_pipe_q[RAM_DELAY-1];
  assign fwd_hit_q     = fwd_pipe_q[RAM_DELAY-1];

  // A row write of the read's set that joins its queue in the read's T1 or
  // later is missed by the queue compare. Its row is kept beside the read and
  // replaces the corrected row in front of the T3 register, so the select
  // comes from a set compare of flops and stays off the decoders' path.
  tsp_set_t     [RAM_DELAY-1:0] rd_set_pipe_q;
  logic         [RAM_DELAY-1:0] late_pipe_q;
  tsp_tag_row_t [RAM_DELAY-1:0] late_row_pipe_q;
  logic                         late_t1;
  logic         [RAM_DELAY-1:0] late_meet;

  assign late_t1 = rd_valid_i && wr_valid_i && (wr_set_i == rd_set_i);

  for (genvar s = 0; s < RAM_DELAY; s++) begin : g_late_meet
    assign late_meet[s] = rd_valid_pipe_q[s] && wr_valid_i && (wr_set_i == rd_set_pipe_q[s]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      late_pipe_q <= '0;
    end else begin
      late_pipe_q[0] <= late_t1;
      for (int s = 1; s < RAM_DELAY; s++) begin
        late_pipe_q[s] <= late_pipe_q[s-1] || late_meet[s-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    rd_set_pipe_q[0] <= rd_set_i;
    if (late_t1) begin
      late_row_pipe_q[0] <= wr_row_i;
    end
    for (int s = 1; s < RAM_DELAY; s++) begin
      rd_set_pipe_q[s] <= rd_set_pipe_q[s-1];
      if (late_meet[s-1]) begin
        late_row_pipe_q[s] <= wr_row_i;
      end else if (late_pipe_q[s-1]) begin
        late_row_pipe_q[s] <= late_row_pipe_q[s-1];
      end
    end
  end

  logic         late_hit;
  tsp_tag_row_t late_row;

  assign late_hit = late_pipe_q[RAM_DELAY-1] || late_meet[RAM_DELAY-1];
  assign late_row = late_meet[RAM_DELAY-1] ? wr_row_i : late_row_pipe_q[RAM_DELAY-1];

  // last cycle: correct every way
  ram_word_t                   read_code;
  tsp_tag_row_t                read_row;
  logic         [NUM_WAYS-1:0] read_ce;
  logic         [NUM_WAYS-1:0] read_ue;

  // One flop per source steers its word, so no decode sits between the
  // select register and its wide fan-out.
  always_comb begin
    read_code = fwd_word_pipe_q[RAM_DELAY-1] & {$bits(ram_word_t) {fwd_hit_q}};
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_code |= bank_rdata[b] & {$bits(ram_word_t) {rd_bank_hit_q[b]}};
    end
  end

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_dec
    tsp_secded_dec #(
        .DATA_W(TAG_ENTRY_W)
    ) u_dec (
        .code_i(read_code[w*TAG_CODE_W+:TAG_CODE_W]),
        .data_o(read_row[w]),
        .ce_o  (read_ce[w]),
        .ue_o  (read_ue[w])
    );
  end

  // The tag of the read and the compare tags are matched against the row on
  // its way into the read register, so that the matches leave at flops beside
  // the row. The queued row and the corrected row are compared apart and
  // picked after.
  typedef logic [NUM_WAYS-1:0][CMP_TAGS-1:0] cmp_t;

  function automatic logic [NUM_WAYS-1:0] row_match(tsp_tag_row_t row, tsp_tag_t tag);
    logic [NUM_WAYS-1:0] hit;
    for (int w = 0; w < NUM_WAYS; w++) begin
      hit[w] = row[w].valid && (row[w].tag == tag);
    end
    return hit;
  endfunction

  function automatic cmp_t row_cmp(tsp_tag_row_t row, tsp_tag_t [CMP_TAGS-1:0] cmp_tag);
    cmp_t hit;
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int c = 0; c < CMP_TAGS; c++) begin
        hit[w][c] = row[w].valid && (row[w].tag == cmp_tag[c]);
      end
    end
    return hit;
  endfunction

  logic [NUM_WAYS-1:0] late_match;
  logic [NUM_WAYS-1:0] read_match;
  cmp_t                late_cmp;
  cmp_t                read_cmp;

  assign late_match = row_match(late_row, rd_tag_i);
  assign read_match = row_match(read_row, rd_tag_i) & ~read_ue;

  assign late_cmp   = row_cmp(late_row, rd_cmp_tag_i);
  assign read_cmp   = row_cmp(read_row, rd_cmp_tag_i);

  logic                        rd_out_valid_q;
  tsp_tag_row_t                rd_row_q;
  logic         [NUM_WAYS-1:0] rd_match_q;
  cmp_t                        rd_cmp_q;
  logic         [NUM_WAYS-1:0] rd_ce_q;
  logic         [NUM_WAYS-1:0] rd_ue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_valid_q <= 1'b0;
      rd_ce_q        <= '0;
      rd_ue_q        <= '0;
    end else begin
      rd_out_valid_q <= rd_valid_q;
      rd_ce_q        <= (rd_valid_q && !late_hit) ? read_ce : '0;
      rd_ue_q        <= (rd_valid_q && !late_hit) ? read_ue : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      rd_row_q   <= late_hit ? late_row : read_row;
      rd_match_q <= late_hit ? late_match : read_match;
      rd_cmp_q   <= late_hit ? late_cmp : read_cmp;
    end
  end

  assign rd_valid_o = rd_out_valid_q;
  assign rd_row_o   = rd_row_q;
  assign rd_ce_o    = rd_ce_q;
  assign rd_ue_o    = rd_ue_q;
  assign rd_match_o = rd_match_q;
  assign rd_cmp_o   = rd_cmp_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(NoReadBeforeInit_A, rd_valid_i |-> init_done_o)
  `TSP_ASSERT(NoWriteBeforeInit_A, wr_valid_i |-> init_done_o)
  `TSP_ASSERT_KNOWN(RdValidKnown_A, rd_valid_i)
  `TSP_ASSERT(OneReadSource_A, rd_valid_q == |{fwd_hit_q, rd_bank_hit_q})
  `TSP_ASSERT_ONEHOT0(ReadSourceOneHot_A, {fwd_hit_q, rd_bank_hit_q})
  `TSP_ASSERT_KNOWN(WrValidKnown_A, wr_valid_i)
  `TSP_ASSERT(RdSetKnown_A, rd_valid_i |-> !$isunknown(rd_set_i))
  `TSP_ASSERT(WrSetKnown_A, wr_valid_i |-> !$isunknown(wr_set_i))
  `TSP_ASSERT(ReadDataKnown_A, rd_valid_o |-> !$isunknown({rd_ce_o, rd_ue_o}))
  `TSP_ASSERT(ReadMatchOfRow_A,
              rd_valid_o |-> rd_match_o == (row_match(rd_row_o, $past(rd_tag_i)) & ~rd_ue_o))
  `TSP_ASSERT(ReadCompareOfRow_A, rd_valid_o |-> rd_cmp_o == row_cmp(rd_row_o, $past(rd_cmp_tag_i)))

endmodule
