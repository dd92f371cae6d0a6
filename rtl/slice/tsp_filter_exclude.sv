// ============================================================================
// tsp_filter_exclude.sv : victim exclusion of filtered pages at T3
// ============================================================================

`include "tsp_assert.svh"

module tsp_filter_exclude
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // filter entries
    input  logic         [NUM_FILTER-1:0] ent_valid_i,
    input  logic         [NUM_FILTER-1:0] ent_retire_i,
    input  tsp_page_t    [NUM_FILTER-1:0] ent_page_i,
    // op entering T1
    /* verilator lint_off UNUSEDSIGNAL */  // the marks read the set of the op
    input  tsp_slice_op_t                  issue_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // entry tags for the tag array's compare of the row entering T3, its
    // matches in T3, and the ways that hold lines of filtered pages
    output tsp_tag_t     [NUM_FILTER-1:0] cmp_tag_o,
    input  logic         [  NUM_WAYS-1:0][NUM_FILTER-1:0] t3_cmp_i,
    output logic         [  NUM_WAYS-1:0] exclude_o
);

  /* verilator lint_off UNUSEDSIGNAL */  // field functions read a slice of a whole name
  function automatic logic [SET_COLOR_W-1:0] page_set_color(tsp_page_t page);
    return page[SET_COLOR_W-1:0];
  endfunction

  function automatic logic [SET_COLOR_W-1:0] set_color(tsp_set_t set);
    return set[SET_W-1:LINE_IN_PAGE_W];
  endfunction

  function automatic tsp_tag_t page_tag(tsp_page_t page);
    return line_tag({page, LINE_IN_PAGE_W'(0)});
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Marks
  // ==========================================================================

  // At issue, the entries whose page has lines in the op's set are marked, and
  // the marks follow the op through T1, TP and T2. Only the marked entries
  // exclude the ways whose tag matched theirs.
  localparam int unsigned T3_STAGE = TAG_RD_LATENCY;
  localparam int unsigned T2_STAGE = T3_STAGE - 1;

  logic [T3_STAGE:0][NUM_FILTER-1:0] near_q;
  logic [NUM_FILTER-1:0]             near_t3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      near_q <= '0;
    end else begin
      for (int e = 0; e < NUM_FILTER; e++) begin
        near_q[0][e] <= ent_valid_i[e] && !ent_retire_i[e] &&
            page_set_color(ent_page_i[e]) == set_color(line_set(issue_op_i.line));
      end
      for (int s = 1; s <= T3_STAGE; s++) begin
        near_q[s] <= near_q[s-1] & ent_valid_i;
      end
    end
  end

  assign near_t3 = near_q[T3_STAGE];

  // ==========================================================================
  // Compare of the row entering T3
  // ==========================================================================

  // The tags are copied every cycle into flops of their own, which feed only
  // the tag array's compare, made in T2 on the row that enters its read
  // register. An entry stays valid from its mark to T3 and a page is only
  // written into a free entry, so a marked entry's copy is its tag in T2.
  tsp_tag_t [NUM_FILTER-1:0] tag_q;

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NUM_FILTER; e++) begin
      tag_q[e] <= page_tag(ent_page_i[e]);
    end
  end

  assign cmp_tag_o = tag_q;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      exclude_o[w] = |(t3_cmp_i[w] & near_t3 & ~ent_retire_i);
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar e = 0; e < NUM_FILTER; e++) begin : g_entry_check
    `TSP_ASSERT(MarkedTagCurrent_A,
                near_q[T2_STAGE][e] && ent_valid_i[e] |-> tag_q[e] == page_tag(ent_page_i[e]))
  end

endmodule
