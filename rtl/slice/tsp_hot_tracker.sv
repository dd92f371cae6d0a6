// ============================================================================
// tsp_hot_tracker.sv : per-slice hot-page access counts
// ============================================================================

`include "tsp_assert.svh"

module tsp_hot_tracker
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
#(
    parameter int unsigned NUM_ENTRIES = TRK_ENTRIES
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // counted first lookup of a core request
    input logic         upd_valid_i,
    input tsp_page_t    upd_page_i,
    input tsp_core_id_t upd_core_i,

    // epoch end, same cycle in every slice
    input logic snapshot_i,

    // S-role filter entry set by a move
    input logic      free_valid_i,
    input tsp_page_t free_page_i,

    // advisor lookup, answered two cycles later
    input  logic            lookup_valid_i,
    input  tsp_page_t       lookup_page_i,
    output logic            lookup_rsp_valid_o,
    output logic            lookup_found_o,
    output tsp_trk_counts_t lookup_counts_o,

    // TRK_SEL / TRK_DATA window
    input  logic          rd_valid_i,
    input  tsp_trk_addr_t rd_addr_i,
    output tsp_trk_word_t rd_data_o
);

  localparam tsp_trk_count_t COUNT_MAX = '1;
  localparam int unsigned ODD_W = $clog2(NUM_CORES + 1);

  typedef logic [NUM_ENTRIES-1:0] entry_vec_t;

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic         upd_valid_q;
  tsp_page_t    upd_page_q;
  tsp_core_id_t upd_core_q;
  logic         snapshot_q;
  logic         free_valid_q;
  tsp_page_t    free_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q  <= 1'b0;
      upd_page_q   <= '0;
      upd_core_q   <= '0;
      snapshot_q   <= 1'b0;
      free_valid_q <= 1'b0;
      free_page_q  <= '0;
    end else begin
      upd_valid_q  <= upd_valid_i;
      upd_page_q   <= upd_page_i;
      upd_core_q   <= upd_core_i;
      snapshot_q   <= snapshot_i;
      free_valid_q <= free_valid_i;
      free_page_q  <= free_page_i;
    end
  end

  // ==========================================================================
  // Entries
  // ==========================================================================

  // A free entry holds total 0 and every valid entry at least 1, so the
  // victim is the least total, lowest index first, with no separate search
  // for a free entry.
  entry_vec_t                        valid_q;
  tsp_page_t       [NUM_ENTRIES-1:0] page_q;
  tsp_trk_counts_t [NUM_ENTRIES-1:0] counts_q;
  tsp_trk_total_t  [NUM_ENTRIES-1:0] total_q;
  entry_vec_t                        hit_vec;
  entry_vec_t                        free_vec;
  entry_vec_t                        victim;
  entry_vec_t                        replace_vec;
  logic                              hit;
  logic                              free_new;

  // ==========================================================================
  // Page match
  // ==========================================================================

  // The names are compared in the input cycle and the counts are updated in
  // the next. The entry replaced in the update cycle still holds its old name
  // during the compare, so that entry is matched against the replacing page
  // instead, which also covers back-to-back requests to one page.
  entry_vec_t                        upd_match_d;
  entry_vec_t                        upd_match_q;
  entry_vec_t                        free_match_d;
  entry_vec_t                        free_match_q;
  logic                              free_same_q;

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_match
    assign upd_match_d[i] = replace_vec[i] ? (upd_page_q == upd_page_i) : (page_q[i] == upd_page_i);
    assign free_match_d[i] = replace_vec[i] ? (upd_page_q == free_page_i) :
                                              (page_q[i] == free_page_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_match_q  <= '0;
      free_match_q <= '0;
      free_same_q  <= 1'b0;
    end else begin
      upd_match_q  <= upd_match_d;
      free_match_q <= free_match_d;
      free_same_q  <= free_page_i == upd_page_i;
    end
  end

  assign hit_vec  = valid_q & upd_match_q;
  assign free_vec = valid_q & free_match_q;
  assign hit      = |hit_vec;
  assign free_new = free_valid_q && upd_valid_q && !hit && free_same_q;

  // The totals are compared pairwise in parallel so that the victim is ready
  // early in the cycle that uses it.
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      victim[i] = 1'b1;
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j < i) begin
          victim[i] = victim[i] && (total_q[i] < total_q[j]);
        end else if (j > i) begin
          victim[i] = victim[i] && (total_q[i] <= total_q[j]);
        end
      end
    end
  end

  // A replaced entry starts at a count of one for the requesting core, or
  // empty when it is freed or halved in the same cycle.
  tsp_trk_counts_t counts_fill;
  logic            fill;

  always_comb begin
    counts_fill             = '0;
    counts_fill[upd_core_q] = tsp_trk_count_t'(1);
  end

  assign fill = !snapshot_q && !(free_valid_q && free_new);

  // The victim arrives late, so every entry computes its next state without a
  // replacement first and the replacement is chosen by the last multiplexer.
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
    tsp_trk_count_t              core_count;
    logic                        hit_here;
    logic                        bump;
    logic                        replace;
    logic                        freed;
    tsp_trk_counts_t             counts_inc;
    tsp_trk_counts_t             counts_half;
    logic            [ODD_W-1:0] odd_count;
    tsp_trk_total_t              total_half;
    logic                        keep_half;
    logic                        valid_keep;
    tsp_trk_counts_t             counts_keep;
    tsp_trk_total_t              total_keep;

    assign core_count = counts_q[i][upd_core_q];
    assign hit_here = upd_valid_q && hit_vec[i];
    assign replace = upd_valid_q && !hit && victim[i];
    assign replace_vec[i] = replace;
    assign bump = hit_here && (core_count != COUNT_MAX);
    assign freed = free_valid_q && free_vec[i];

    // counts after this cycle's increment
    always_comb begin
      counts_inc = counts_q[i];
      if (bump) begin
        counts_inc[upd_core_q] = core_count + 1'b1;
      end
    end

    // The halved total is (total - odd counts) / 2 of the counts before the
    // increment, plus one when the increment makes an odd count even.
    always_comb begin
      odd_count = '0;
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        odd_count = odd_count + ODD_W'(counts_q[i][k][0]);
        counts_half[k] = counts_inc[k] >> 1;
      end
    end

    assign total_half = tsp_trk_total_t'((total_q[i] - TRK_TOTAL_W'(odd_count)) >> 1) +
                        tsp_trk_total_t'(bump && core_count[0]);
    assign keep_half = (total_q[i] != TRK_TOTAL_W'(odd_count)) || (bump && core_count[0]);

    // next state without a replacement
    always_comb begin
      if (freed) begin
        valid_keep  = 1'b0;
        counts_keep = '0;
        total_keep  = '0;
      end else if (snapshot_q) begin
        valid_keep  = valid_q[i] && keep_half;
        counts_keep = counts_half;
        total_keep  = total_half;
      end else begin
        valid_keep  = valid_q[i];
        counts_keep = counts_inc;
        total_keep  = total_q[i] + TRK_TOTAL_W'(bump);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i]  <= 1'b0;
        page_q[i]   <= '0;
        counts_q[i] <= '0;
        total_q[i]  <= '0;
      end else if (replace) begin
        valid_q[i]  <= fill;
        page_q[i]   <= upd_page_q;
        counts_q[i] <= fill ? counts_fill : '0;
        total_q[i]  <= fill ? tsp_trk_total_t'(1) : '0;
      end else begin
        valid_q[i]  <= valid_keep;
        counts_q[i] <= counts_keep;
        total_q[i]  <= total_keep;
      end
    end
  end

  // ==========================================================================
  // Advisor lookup
  // ==========================================================================

  logic            lookup_valid_q;
  tsp_page_t       lookup_page_q;
  entry_vec_t      lookup_vec;
  tsp_trk_counts_t lookup_counts;
  logic            lookup_rsp_valid_q;
  logic            lookup_found_q;
  tsp_trk_counts_t lookup_counts_q;

  always_comb begin
    lookup_counts = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      lookup_vec[i] = valid_q[i] && (page_q[i] == lookup_page_q);
      lookup_counts = lookup_counts | (lookup_vec[i] ? counts_q[i] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_valid_q     <= 1'b0;
      lookup_page_q      <= '0;
      lookup_rsp_valid_q <= 1'b0;
      lookup_found_q     <= 1'b0;
      lookup_counts_q    <= '0;
    end else begin
      lookup_valid_q     <= lookup_valid_i;
      lookup_rsp_valid_q <= lookup_valid_q;
      if (lookup_valid_i) begin
        lookup_page_q <= lookup_page_i;
      end
      if (lookup_valid_q) begin
        lookup_found_q  <= |lookup_vec;
        lookup_counts_q <= lookup_counts;
      end
    end
  end

  assign lookup_rsp_valid_o = lookup_rsp_valid_q;
  assign lookup_found_o     = lookup_found_q;
  assign lookup_counts_o    = lookup_counts_q;

  // ==========================================================================
  // Read window
  // ==========================================================================

  localparam int unsigned CORES_PER_WORD = APB_DATA_W / TRK_COUNT_W;

  logic [APB_DATA_W-1:0] rd_word;
  logic [APB_DATA_W-1:0] rd_data_q;

  always_comb begin
    rd_word = '0;
    unique case (rd_addr_i.word)
      3'd0:    rd_word = page_q[rd_addr_i.entry][APB_DATA_W-1:0];
      3'd1: begin
        rd_word[APB_DATA_W-1] = valid_q[rd_addr_i.entry];
        rd_word[PAGE_NAME_W-APB_DATA_W-1:0] = page_q[rd_addr_i.entry][PAGE_NAME_W-1:APB_DATA_W];
      end
      3'd2:    rd_word = counts_q[rd_addr_i.entry][0*CORES_PER_WORD+:CORES_PER_WORD];
      3'd3:    rd_word = counts_q[rd_addr_i.entry][1*CORES_PER_WORD+:CORES_PER_WORD];
      3'd4:    rd_word = counts_q[rd_addr_i.entry][2*CORES_PER_WORD+:CORES_PER_WORD];
      3'd5:    rd_word = counts_q[rd_addr_i.entry][3*CORES_PER_WORD+:CORES_PER_WORD];
      default: rd_word = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
    end else if (rd_valid_i) begin
      rd_data_q <= rd_word;
    end
  end

  assign rd_data_o = rd_data_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [ODD_W+TRK_COUNT_W-1:0] count_sum[NUM_ENTRIES];

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      count_sum[i] = '0;
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        count_sum[i] = count_sum[i] + (ODD_W + TRK_COUNT_W)'(counts_q[i][k]);
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_check
    `TSP_ASSERT(HitMatchesName_A,
                upd_valid_q |-> (hit_vec[i] == (valid_q[i] && (page_q[i] == upd_page_q))))
    `TSP_ASSERT(FreeMatchesName_A,
                free_valid_q |-> (free_vec[i] == (valid_q[i] && (page_q[i] == free_page_q))))
    `TSP_ASSERT(TotalMatchesCounts_A, TRK_TOTAL_W'(count_sum[i]) == total_q[i])
    `TSP_ASSERT(ValidIffCounted_A, valid_q[i] == (total_q[i] != '0))
  end

  `TSP_ASSERT_ONEHOT0(OneHit_A, hit_vec)
  `TSP_ASSERT_ONEHOT0(OneVictim_A, victim)
  `TSP_ASSERT(VictimExists_A, |victim)
  `TSP_ASSERT_ONEHOT0(OneLookupHit_A, lookup_vec)
  `TSP_ASSERT_KNOWN(UpdValidKnown_A, {upd_valid_i, snapshot_i, free_valid_i, lookup_valid_i,
                                      rd_valid_i})
  `TSP_ASSERT(UpdKnown_A, upd_valid_i |-> !$isunknown({upd_page_i, upd_core_i}))
  `TSP_ASSERT(FreeKnown_A, free_valid_i |-> !$isunknown(free_page_i))
  `TSP_ASSERT(LookupKnown_A, lookup_valid_i |-> !$isunknown(lookup_page_i))
  `TSP_ASSERT(RdAddrKnown_A, rd_valid_i |-> !$isunknown(rd_addr_i))

endmodule
