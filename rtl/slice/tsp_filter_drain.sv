// ============================================================================
// tsp_filter_drain.sv : drain and retire poll of the page filter
// ============================================================================

`include "tsp_assert.svh"

module tsp_filter_drain
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    // issue into T1
    input  logic                                              issue_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the pipeline copy keeps the page of the op
    input  tsp_slice_op_t                                     issue_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // poll taken from the engine
    input  logic                                              poll_i,
    input  logic          [ MIG_CTX_W-1:0]                    poll_ctx_i,
    input  tsp_page_t                                         poll_page_i,
    input  logic                                              poll_retire_i,
    // drain sources
    input  logic          [  NUM_MSHR-1:0]                    mshr_valid_i,
    input  tsp_line_t     [  NUM_MSHR-1:0]                    mshr_line_i,
    input  logic          [   NUM_WBB-1:0]                    wbb_busy_i,
    input  tsp_line_t     [   NUM_WBB-1:0]                    wbb_line_i,
    input  logic          [NUM_REPLAY-1:0]                    replay_valid_i,
    input  tsp_line_t     [NUM_REPLAY-1:0]                    replay_line_i,
    input  logic          [ NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0] tag_wq_valid_i,
    input  tsp_set_t      [ NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0] tag_wq_set_i,
    input  logic          [ NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_valid_i,
    input  tsp_set_t      [ NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_set_i,
    // the poll's result, two cycles after it was taken
    output logic                                              busy_o,
    output logic                                              done_valid_o,
    output logic          [ MIG_CTX_W-1:0]                    done_ctx_o,
    output logic                                              done_retire_o,
    output logic                                              found_o,
    output logic                                              exact_o
);

  // T1 .. E with the stages of the macro pins
  localparam int unsigned NUM_STAGES = TAG_RD_LATENCY + DATA_RD_LATENCY + 2;

  /* verilator lint_off UNUSEDSIGNAL */  // field functions read a slice of a whole name
  function automatic logic [SET_COLOR_W-1:0] page_set_color(tsp_page_t page);
    return page[SET_COLOR_W-1:0];
  endfunction

  function automatic logic [SET_COLOR_W-1:0] set_color(tsp_set_t set);
    return set[SET_W-1:LINE_IN_PAGE_W];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Pages in T1..E
  // ==========================================================================

  tsp_page_t [NUM_STAGES-1:0] stage_page_q;
  logic      [NUM_STAGES-1:0] stage_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[NUM_STAGES-2:0], issue_valid_i};
    end
  end

  always_ff @(posedge clk_i) begin
    stage_page_q <= {stage_page_q[NUM_STAGES-2:0], line_page(issue_op_i.line)};
  end

  // ==========================================================================
  // Compare
  // ==========================================================================

  // The poll compares one page, the polled context's, against every source
  // in one cycle, and answers two cycles later.
  logic                 poll1_q;
  logic                 poll2_q;
  logic [MIG_CTX_W-1:0] poll_ctx_q;
  tsp_page_t            poll_page_q;
  logic                 poll_found_q;
  logic                 poll_exact_q;
  logic                 poll_retire_q;
  logic                 poll_exact;
  logic                 poll_queue;

  always_comb begin
    poll_exact = 1'b0;
    poll_queue = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      poll_exact |= stage_valid_q[s] && stage_page_q[s] == poll_page_q;
    end
    for (int i = 0; i < NUM_MSHR; i++) begin
      poll_exact |= mshr_valid_i[i] && line_page(mshr_line_i[i]) == poll_page_q;
    end
    for (int i = 0; i < NUM_WBB; i++) begin
      poll_exact |= wbb_busy_i[i] && line_page(wbb_line_i[i]) == poll_page_q;
    end
    for (int i = 0; i < NUM_REPLAY; i++) begin
      poll_exact |= replay_valid_i[i] && line_page(replay_line_i[i]) == poll_page_q;
    end
    // queued writes name only their set, so every set of the page's color counts
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < TAG_WQ_DEPTH; e++) begin
        poll_queue |= tag_wq_valid_i[b][e] &&
            set_color(tag_wq_set_i[b][e]) == page_set_color(poll_page_q);
      end
      for (int e = 0; e < DATA_WQ_DEPTH; e++) begin
        poll_queue |= data_wq_valid_i[b][e] &&
            set_color(data_wq_set_i[b][e]) == page_set_color(poll_page_q);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poll1_q       <= 1'b0;
      poll2_q       <= 1'b0;
      poll_ctx_q    <= '0;
      poll_page_q   <= '0;
      poll_found_q  <= 1'b0;
      poll_exact_q  <= 1'b0;
      poll_retire_q <= 1'b0;
    end else begin
      poll1_q <= poll_i;
      poll2_q <= poll1_q;
      // after S's release, a poll asks whether the retiring entry has gone
      if (poll_i) begin
        poll_ctx_q    <= poll_ctx_i;
        poll_page_q   <= poll_page_i;
        poll_retire_q <= poll_retire_i;
      end
      poll_found_q <= poll_exact || poll_queue;
      poll_exact_q <= poll_exact;
    end
  end

  assign busy_o        = poll1_q || poll2_q;
  assign done_valid_o  = poll2_q;
  assign done_ctx_o    = poll_ctx_q;
  assign done_retire_o = poll_retire_q;
  assign found_o       = poll_found_q;
  assign exact_o       = poll_exact_q;

  `TSP_ASSERT(OnePollAtATime_A, poll_i |-> !busy_o)
  `TSP_ASSERT_KNOWN(StageValidKnown_A, stage_valid_q)

endmodule
