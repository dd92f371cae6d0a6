// ============================================================================
// tsp_data_array.sv : banked data RAM with write queues and SECDED
// ============================================================================

`include "tsp_assert.svh"

module tsp_data_array
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
#(
    parameter  int unsigned WQ_DEPTH   = 2,
    localparam int unsigned WQ_COUNT_W = $clog2(WQ_DEPTH + 1)
) (
    input  logic                                                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                                                init_done_o,
    // read in D1, corrected line DATA_RD_LATENCY cycles later
    input  logic                                                rd_valid_i,
    input  tsp_set_t                                            rd_set_i,
    input  tsp_way_t                                            rd_way_i,
    output logic                                                rd_valid_o,
    output tsp_line_data_t                                      rd_data_o,
    // per word: uncorrectable, stored poison included
    output tsp_poison_t                                         rd_poison_o,
    output logic           [WORDS_PER_LINE-1:0]                 rd_ce_o,
    // full-line write into the bank queue
    input  logic                                                wr_valid_i,
    input  tsp_set_t                                            wr_set_i,
    input  tsp_way_t                                            wr_way_i,
    input  tsp_line_data_t                                      wr_data_i,
    input  tsp_poison_t                                         wr_poison_i,
    // queue state for the hazard and credit checks
    output logic           [     NUM_BANKS-1:0][WQ_COUNT_W-1:0] wq_count_o,
    output logic           [     NUM_BANKS-1:0][  WQ_DEPTH-1:0] wq_valid_o,
    output tsp_set_t       [     NUM_BANKS-1:0][  WQ_DEPTH-1:0] wq_set_o
);

  // A bank row holds one line, at {set row, way}.
  localparam int unsigned BANK_DEPTH = ROWS_PER_BANK * NUM_WAYS;
  localparam int unsigned INDEX_W = ROW_W + WAY_W;
  localparam logic [WQ_COUNT_W-1:0] FULL_COUNT = WQ_COUNT_W'(WQ_DEPTH);

  typedef logic [DATA_ROW_BITS-1:0] ram_word_t;
  typedef logic [INDEX_W-1:0] bank_index_t;

  tsp_bank_t   rd_bank;
  tsp_bank_t   wr_bank;
  tsp_row_t    rd_row;
  bank_index_t rd_index;
  bank_index_t wr_index;

  assign rd_bank  = rd_set_i[BANK_W-1:0];
  assign wr_bank  = wr_set_i[BANK_W-1:0];
  assign rd_row   = set_row(rd_set_i);
  assign rd_index = {rd_row, rd_way_i};
  assign wr_index = {set_row(wr_set_i), wr_way_i};

  // ==========================================================================
  // Initialization
  // ==========================================================================

  // Data rows are not cleared. A row is read only for a valid line, whose
  // fill or write has always reached the row first.
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= 1'b1;
    end
  end

  assign init_done_o = init_done_q;

  // ==========================================================================
  // Banks
  // ==========================================================================

  ram_word_t bank_rdata[NUM_BANKS];

  for (genvar b = 0; b < NUM_BANKS; b++) begin : u_bank

    // write queue
    logic                            rd_hit;
    logic                            wr_hit;
    logic                            drain;
    logic           [WQ_COUNT_W-1:0] push_slot;
    logic           [  WQ_DEPTH-1:0] slot_valid_q;
    bank_index_t    [  WQ_DEPTH-1:0] slot_index_q;
    tsp_line_data_t [  WQ_DEPTH-1:0] slot_data_q;
    tsp_poison_t    [  WQ_DEPTH-1:0] slot_poison_q;
    logic           [WQ_COUNT_W-1:0] count_q;

    assign rd_hit    = rd_valid_i && (rd_bank == BANK_W'(b));
    assign wr_hit    = wr_valid_i && (wr_bank == BANK_W'(b));
    assign drain     = !rd_hit && (count_q != '0);
    assign push_slot = drain ? count_q - 1'b1 : count_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_valid_q <= '0;
        count_q      <= '0;
      end else begin
        for (int e = 0; e < WQ_DEPTH; e++) begin
          if (wr_hit && push_slot == WQ_COUNT_W'(e)) begin
            slot_valid_q[e] <= 1'b1;
          end else if (drain) begin
            slot_valid_q[e] <= (e < WQ_DEPTH - 1) ? slot_valid_q[(e+1)%WQ_DEPTH] : 1'b0;
          end
        end
        if (wr_hit && !drain) begin
          count_q <= count_q + 1'b1;
        end else if (drain && !wr_hit) begin
          count_q <= count_q - 1'b1;
        end
      end
    end

    // The queue shifts towards slot 0 on a drain, so the head is always slot
    // 0 and no pointer mux sits in front of the encoders and the macro pins.
    // A write lands in the first slot left free after the shift.
    for (genvar e = 0; e < WQ_DEPTH; e++) begin : g_slot
      always_ff @(posedge clk_i) begin
        if (wr_hit && push_slot == WQ_COUNT_W'(e)) begin
          slot_index_q[e]  <= wr_index;
          slot_data_q[e]   <= wr_data_i;
          slot_poison_q[e] <= wr_poison_i;
        end else if (drain && e < WQ_DEPTH - 1) begin
          slot_index_q[e]  <= slot_index_q[(e+1)%WQ_DEPTH];
          slot_data_q[e]   <= slot_data_q[(e+1)%WQ_DEPTH];
          slot_poison_q[e] <= slot_poison_q[(e+1)%WQ_DEPTH];
        end
      end

      assign wq_set_o[b][e] = {slot_index_q[e][INDEX_W-1:WAY_W], BANK_W'(b)};
    end

    assign wq_count_o[b] = count_q;
    assign wq_valid_o[b] = slot_valid_q;

    // encode at the queue head
    tsp_line_data_t head_data;
    tsp_poison_t    head_poison;
    ram_word_t      head_code;

    assign head_data   = slot_data_q[0];
    assign head_poison = slot_poison_q[0];

    for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_enc
      tsp_secded_enc #(
          .DATA_W(WORD_BITS)
      ) u_enc (
          .data_i  (head_data[w*WORD_BITS+:WORD_BITS]),
          .poison_i(head_poison[w]),
          .code_o  (head_code[w*DATA_CODE_W+:DATA_CODE_W])
      );
    end

    // a read first, then the queue head
    logic        ram_req;
    logic        ram_we;
    bank_index_t ram_addr;
    ram_word_t   ram_wdata;

    assign ram_req   = rd_hit || drain;
    assign ram_we    = drain;
    assign ram_addr  = rd_hit ? rd_index : slot_index_q[0];
    assign ram_wdata = head_code;

    tsp_ram_1p #(
        .DEPTH  (BANK_DEPTH),
        .WIDTH  (DATA_ROW_BITS),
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

    logic queued_same_set;
    always_comb begin
      queued_same_set = 1'b0;
      for (int e = 0; e < WQ_DEPTH; e++) begin
        queued_same_set |= slot_valid_q[e] && (slot_index_q[e][INDEX_W-1:WAY_W] == rd_row);
      end
    end

    `TSP_ASSERT(NoReadWhenQueueFull_A, rd_hit |-> (count_q != FULL_COUNT))
    `TSP_ASSERT(NoWriteWhenQueueFull_A, wr_hit |-> (count_q != FULL_COUNT))
    `TSP_ASSERT(NoReadOfQueuedSet_A, rd_hit |-> !queued_same_set)
    `TSP_ASSERT(CountMatchesSlots_A, 32'(count_q) == $countones(slot_valid_q))
    `TSP_ASSERT(SlotsFromHead_A, slot_valid_q == WQ_DEPTH'((1 << count_q) - 1))
    if ((1 << WQ_COUNT_W) != WQ_DEPTH + 1) begin : g_count_range
      `TSP_ASSERT(CountInRange_A, count_q <= FULL_COUNT)
    end

`ifndef SYNTHESIS
    // Rows written since reset. A read of any other row returns whatever the
    // macro powered up with, so it is an error.
    logic [BANK_DEPTH-1:0] written_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        written_q <= '0;
      end else if (ram_req && ram_we) begin
        written_q[ram_addr] <= 1'b1;
      end
    end

    `TSP_ASSERT(NoReadOfUnwrittenRow_A, rd_hit |-> written_q[rd_index])
`endif

  end

  // ==========================================================================
  // Read pipeline
  // ==========================================================================

  // the macro pins, then the RAM read
  localparam int unsigned RAM_DELAY = 1 + RAM_PIN_STAGES;

  logic [RAM_DELAY-1:0]                rd_valid_pipe_q;
  logic [RAM_DELAY-1:0][NUM_BANKS-1:0] rd_bank_pipe_q;
  logic                                rd_valid_q;
  logic [NUM_BANKS-1:0]                rd_bank_hit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_pipe_q <= '0;
      rd_bank_pipe_q  <= '0;
    end else begin
      rd_valid_pipe_q[0] <= rd_valid_i;
      for (int b = 0; b < NUM_BANKS; b++) begin
        rd_bank_pipe_q[0][b] <= rd_valid_i && (rd_bank == BANK_W'(b));
      end
      for (int s = 1; s < RAM_DELAY; s++) begin
        rd_valid_pipe_q[s] <= rd_valid_pipe_q[s-1];
        rd_bank_pipe_q[s]  <= rd_bank_pipe_q[s-1];
      end
    end
  end

  assign rd_valid_q    = rd_valid_pipe_q[RAM_DELAY-1];
  assign rd_bank_hit_q = rd_bank_pipe_q[RAM_DELAY-1];

  // last cycle: correct every word
  ram_word_t                           read_code;
  tsp_line_data_t                      read_data;
  logic           [WORDS_PER_LINE-1:0] read_ce;
  logic           [WORDS_PER_LINE-1:0] read_ue;

  // One flop per bank steers the bank's read word, so no decode sits
  // between the select register and its wide fan-out.
  always_comb begin
    read_code = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      read_code |= bank_rdata[b] & {$bits(ram_word_t) {rd_bank_hit_q[b]}};
    end
  end

  for (genvar w = 0; w < WORDS_PER_LINE; w++) begin : g_dec
    tsp_secded_dec #(
        .DATA_W(WORD_BITS)
    ) u_dec (
        .code_i(read_code[w*DATA_CODE_W+:DATA_CODE_W]),
        .data_o(read_data[w*WORD_BITS+:WORD_BITS]),
        .ce_o  (read_ce[w]),
        .ue_o  (read_ue[w])
    );
  end

  logic                                rd_out_valid_q;
  tsp_line_data_t                      rd_data_q;
  logic           [WORDS_PER_LINE-1:0] rd_ce_q;
  tsp_poison_t                         rd_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_valid_q <= 1'b0;
      rd_ce_q        <= '0;
      rd_poison_q    <= '0;
    end else begin
      rd_out_valid_q <= rd_valid_q;
      rd_ce_q        <= rd_valid_q ? read_ce : '0;
      rd_poison_q    <= rd_valid_q ? read_ue : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rd_valid_q) begin
      rd_data_q <= read_data;
    end
  end

  assign rd_valid_o  = rd_out_valid_q;
  assign rd_data_o   = rd_data_q;
  assign rd_ce_o     = rd_ce_q;
  assign rd_poison_o = rd_poison_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(NoReadBeforeInit_A, rd_valid_i |-> init_done_o)
  `TSP_ASSERT_KNOWN(RdValidKnown_A, rd_valid_i)
  `TSP_ASSERT_ONEHOT0(ReadBankOneHot_A, rd_bank_hit_q)
  `TSP_ASSERT_KNOWN(WrValidKnown_A, wr_valid_i)
  `TSP_ASSERT(RdAddrKnown_A, rd_valid_i |-> !$isunknown({rd_set_i, rd_way_i}))
  `TSP_ASSERT(WrAddrKnown_A, wr_valid_i |-> !$isunknown({wr_set_i, wr_way_i, wr_poison_i}))
  `TSP_ASSERT(ReadFlagsKnown_A, rd_valid_o |-> !$isunknown({rd_ce_o, rd_poison_o}))

endmodule
