// ============================================================================
// tsp_io_burst_q.sv : I/O burst table with page lookup state
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_burst_q
  import tsp_pkg::*;
  import tsp_io_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // accepted burst
    input  logic          alloc_i,
    input  tsp_io_burst_t alloc_burst_i,
    output logic          full_o,

    // page lookup
    output logic              lookup_want_o,
    output tsp_io_burst_idx_t lookup_idx_o,
    output tsp_pa_page_t      lookup_page_o,
    input  logic              lookup_take_i,
    input  logic              answer_valid_i,
    input  tsp_io_burst_idx_t answer_idx_i,
    input  logic              answer_moving_i,
    // an uncorrectable set marks the burst bad, also after some of its lines were split
    input  logic              answer_err_i,
    input  tsp_color_t        answer_color_i,

    // rename notice: bursts not yet split to that slice look up again
    input logic          renamed_i,
    input tsp_slice_id_t renamed_slice_i,

    // split head
    output logic              split_valid_o,
    output tsp_io_burst_t     split_burst_o,
    output tsp_color_t        split_color_o,
    output tsp_io_burst_idx_t split_idx_o,
    input  logic              split_pop_i,

    // entry behind the split head
    output tsp_pa_page_t     next_page_o,
    output tsp_io_line_idx_t next_first_o,

    // response head
    output logic              resp_valid_o,
    output tsp_io_burst_t     resp_burst_o,
    output logic              resp_split_done_o,
    output tsp_io_burst_idx_t resp_idx_o,
    input  logic              resp_pop_i
);

  localparam int unsigned DEPTH = IO_BURST_DEPTH;
  localparam int unsigned PTR_W = IO_BURST_IDX_W + 1;
  localparam int unsigned GAP_W = $clog2(IO_RETRY_GAP + 1);
  localparam logic [GAP_W-1:0] GAP_START = GAP_W'(IO_RETRY_GAP);

  // ==========================================================================
  // State
  // ==========================================================================

  tsp_io_burst_t                 burst_q      [DEPTH];
  tsp_color_t                    color_q      [DEPTH];
  tsp_io_lookup_e    [DEPTH-1:0] lookup_q;
  logic              [DEPTH-1:0] moved_q;
  logic              [DEPTH-1:0] unsplit_q;
  logic              [DEPTH-1:0] bad_q;
  logic              [PTR_W-1:0] tail_q;
  logic              [PTR_W-1:0] split_q;
  logic              [PTR_W-1:0] resp_q;
  logic              [GAP_W-1:0] gap_q;

  tsp_io_burst_idx_t             tail_idx;
  tsp_io_burst_idx_t             split_idx;
  tsp_io_burst_idx_t             resp_idx;
  logic                          unsplit;
  logic                          occupied;
  logic                          answer_retry;

  assign tail_idx  = tail_q[IO_BURST_IDX_W-1:0];
  assign split_idx = split_q[IO_BURST_IDX_W-1:0];
  assign resp_idx  = resp_q[IO_BURST_IDX_W-1:0];
  assign unsplit   = (split_q != tail_q);
  assign occupied  = (resp_q != tail_q);
  assign full_o    = (tail_q == {~resp_q[PTR_W-1], resp_idx});
  assign answer_retry = answer_moving_i && !answer_err_i;

  // ==========================================================================
  // Lookup choice
  // ==========================================================================

  // Oldest unsplit entry that needs a lookup. A page seen moving waits out the
  // gap. Each entry's need comes from its own flags, with the entries between
  // the split head and the tail marked in unsplit_q, and an entry is chosen
  // when no entry nearer the split head needs a lookup, so the choice is a
  // level deep and not a search along the entries.
  logic              [DEPTH-1:0] need;
  logic              [DEPTH-1:0] choice;
  tsp_io_burst_idx_t [DEPTH-1:0] distance;

  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      distance[e] = tsp_io_burst_idx_t'(e) - split_idx;
      need[e] = unsplit_q[e] && (lookup_q[e] == LOOKUP_NEED) && (!moved_q[e] || (gap_q == '0));
    end
  end

  always_comb begin
    lookup_idx_o = '0;
    for (int e = 0; e < DEPTH; e++) begin
      choice[e] = need[e];
      for (int j = 0; j < DEPTH; j++) begin
        if (need[j] && (distance[j] < distance[e])) begin
          choice[e] = 1'b0;
        end
      end
      if (choice[e]) begin
        lookup_idx_o = tsp_io_burst_idx_t'(e);
      end
    end
  end

  assign lookup_want_o     = |need;
  assign lookup_page_o     = burst_q[lookup_idx_o].page;

  // ==========================================================================
  // Heads
  // ==========================================================================

  assign split_valid_o     = unsplit && (lookup_q[split_idx] == LOOKUP_READY);
  assign split_color_o     = color_q[split_idx];
  assign split_idx_o       = split_idx;
  assign next_page_o       = burst_q[split_idx+1'b1].page;
  assign next_first_o      = burst_q[split_idx+1'b1].first;

  assign resp_valid_o      = occupied && (lookup_q[resp_idx] == LOOKUP_READY);
  assign resp_split_done_o = (resp_q != split_q);
  assign resp_idx_o        = resp_idx;

  // ==========================================================================
  // Rename notice
  // ==========================================================================

  // A burst whose names were formed before the notice could still send a
  // line under the old name after S has let the page go, so every unsplit
  // burst bound for S takes a fresh lookup. The head that splits its last
  // line in this cycle keeps its answer, which the response side still needs.
  logic [DEPTH-1:0] relook;

  always_comb begin
    tsp_io_burst_idx_t idx;
    relook = '0;
    for (int k = 0; k < DEPTH; k++) begin
      idx = split_idx + tsp_io_burst_idx_t'(k);
      if (renamed_i && (PTR_W'(k) < PTR_W'(tail_q - split_q)) &&
          (lookup_q[idx] == LOOKUP_READY) && !bad_q[idx] &&
          (color_q[idx][COLOR_W-1-:SLICE_W] == renamed_slice_i) && !((k == 0) && split_pop_i)) begin
        relook[idx] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Pointers and lookup state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q   <= '0;
      split_q  <= '0;
      resp_q   <= '0;
      gap_q    <= '0;
      lookup_q  <= '{default: LOOKUP_NEED};
      moved_q   <= '0;
      unsplit_q <= '0;
    end else begin
      if (alloc_i) begin
        tail_q              <= tail_q + 1'b1;
        lookup_q[tail_idx]  <= alloc_burst_i.bad ? LOOKUP_READY : LOOKUP_NEED;
        moved_q[tail_idx]   <= 1'b0;
        unsplit_q[tail_idx] <= 1'b1;
      end
      if (split_pop_i) begin
        split_q              <= split_q + 1'b1;
        unsplit_q[split_idx] <= 1'b0;
      end
      if (resp_pop_i) begin
        resp_q <= resp_q + 1'b1;
      end
      if (lookup_take_i) begin
        lookup_q[lookup_idx_o] <= LOOKUP_PENDING;
      end
      if (answer_valid_i) begin
        lookup_q[answer_idx_i] <= answer_retry ? LOOKUP_NEED : LOOKUP_READY;
        moved_q[answer_idx_i]  <= answer_retry;
      end
      for (int k = 0; k < DEPTH; k++) begin
        if (relook[k]) begin
          lookup_q[k] <= LOOKUP_NEED;
        end
      end
      if (answer_valid_i && answer_retry) begin
        gap_q <= GAP_START;
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Payload
  // ==========================================================================

  // A burst that turns bad is marked in bad_q, not in its payload word. A
  // write of one field of a word leaves synthesis an unknown for the others.
  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      burst_q[tail_idx] <= alloc_burst_i;
      bad_q[tail_idx]   <= alloc_burst_i.bad;
    end
    if (answer_valid_i && !answer_moving_i && !answer_err_i) begin
      color_q[answer_idx_i] <= answer_color_i;
    end
    if (answer_valid_i && answer_err_i) begin
      bad_q[answer_idx_i] <= 1'b1;
    end
  end

  always_comb begin
    split_burst_o     = burst_q[split_idx];
    split_burst_o.bad = bad_q[split_idx];
    resp_burst_o      = burst_q[resp_idx];
    resp_burst_o.bad  = bad_q[resp_idx];
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(NoAllocWhenFull_A, alloc_i |-> !full_o)
  `TSP_ASSERT(SplitPopValid_A, split_pop_i |-> split_valid_o)
  `TSP_ASSERT(RespPopValid_A, resp_pop_i |-> resp_valid_o)
  `TSP_ASSERT(SplitBehindTail_A, PTR_W'(tail_q - split_q) <= PTR_W'(DEPTH))
  `TSP_ASSERT(RespBehindSplit_A, PTR_W'(split_q - resp_q) <= PTR_W'(tail_q - resp_q))
  `TSP_ASSERT(TakeWanted_A, lookup_take_i |-> lookup_want_o)
  `TSP_ASSERT_ONEHOT0(OneChoice_A, choice)

  for (genvar i = 0; i < DEPTH; i++) begin : g_unsplit_entry
    `TSP_ASSERT(UnsplitMatches_A, unsplit_q[i] == (PTR_W'(distance[i]) < PTR_W'(tail_q - split_q)))
  end
  `TSP_ASSERT(AnswerPending_A, answer_valid_i |-> (lookup_q[answer_idx_i] == LOOKUP_PENDING))
  `TSP_ASSERT(NoTakeOfAnswered_A,
              (lookup_take_i && answer_valid_i) |-> (lookup_idx_o != answer_idx_i))
  `TSP_ASSERT(RelookNotPending_A, answer_valid_i |-> !relook[answer_idx_i])

  for (genvar i = 0; i < DEPTH; i++) begin : g_err_entry
    `TSP_ASSERT(
        ErrMarksBad_A,
        (answer_valid_i && answer_err_i && (answer_idx_i == tsp_io_burst_idx_t'(i))) |=> bad_q[i])
  end

  `TSP_ASSERT_KNOWN(AllocKnown_A, alloc_i)
  `TSP_ASSERT_KNOWN(AnswerKnown_A, answer_valid_i)

endmodule
