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
  typedef logic [TRK_TOTAL_W-2:0] half_total_t;

  // ==========================================================================
  // Input register
  // ==========================================================================

  logic          upd_valid_q;
  tsp_page_t     upd_page_q;
  tsp_core_id_t  upd_core_q;
  tsp_core_vec_t core_dec_q;
  logic          snapshot_q;
  logic          free_valid_q;
  tsp_page_t     free_page_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_valid_q  <= 1'b0;
      upd_page_q   <= '0;
      upd_core_q   <= '0;
      core_dec_q   <= tsp_core_vec_t'(1);
      snapshot_q   <= 1'b0;
      free_valid_q <= 1'b0;
      free_page_q  <= '0;
    end else begin
      upd_valid_q  <= upd_valid_i;
      upd_page_q   <= upd_page_i;
      upd_core_q   <= upd_core_i;
      core_dec_q   <= tsp_core_vec_t'(1) << upd_core_i;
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
  half_total_t     [NUM_ENTRIES-1:0] half_q;
  entry_vec_t                        hit_vec;
  entry_vec_t                        free_vec;
  entry_vec_t                        victim;
  entry_vec_t                        replace_vec;
  entry_vec_t                        step_vec;
  tsp_trk_total_t  [NUM_ENTRIES-1:0] total_base;
  entry_vec_t                        valid_next;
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
  logic                              upd_miss_d;
  logic                              upd_miss_q;

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_match
    assign upd_match_d[i] = replace_vec[i] ? (upd_page_q == upd_page_i) : (page_q[i] == upd_page_i);
    assign free_match_d[i] = replace_vec[i] ? (upd_page_q == free_page_i) :
                                              (page_q[i] == free_page_i);
  end

  // The miss of an update is registered with the match, because it selects
  // the replacement of every bit of the victim and would otherwise wait for
  // the OR of every entry's hit.
  assign upd_miss_d = upd_valid_i && !(|(upd_match_d & valid_next));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      upd_match_q  <= '0;
      free_match_q <= '0;
      free_same_q  <= 1'b0;
      upd_miss_q   <= 1'b0;
    end else begin
      upd_match_q  <= upd_match_d;
      free_match_q <= free_match_d;
      free_same_q  <= free_page_i == upd_page_i;
      upd_miss_q   <= upd_miss_d;
    end
  end

  assign hit_vec  = valid_q & upd_match_q;
  assign free_vec = valid_q & free_match_q;
  assign hit      = |hit_vec;
  assign free_new = free_valid_q && upd_miss_q && free_same_q;

  // A replaced entry starts at a count of one for the requesting core, or
  // empty when it is freed or halved in the same cycle.
  tsp_trk_counts_t counts_fill;
  logic            fill;

  always_comb begin
    counts_fill             = '0;
    counts_fill[upd_core_q] = tsp_trk_count_t'(1);
  end

  assign fill = !snapshot_q && !(free_valid_q && free_new);

  // base total of the hit entry
  tsp_trk_total_t hit_total;
  half_total_t    hit_half;
  tsp_trk_total_t hit_base;

  always_comb begin
    hit_total = '0;
    hit_half  = '0;
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      hit_total = hit_total | (hit_vec[i] ? total_q[i] : '0);
      hit_half  = hit_half | (hit_vec[i] ? half_q[i] : '0);
    end
  end

  assign hit_base = snapshot_q ? tsp_trk_total_t'(hit_half) : hit_total;

  // The replace select drives every bit of an entry, so every entry computes
  // its next state without a replacement first and the replacement is chosen
  // by the last multiplexer.
  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_entry
    tsp_trk_count_t              core_count;
    tsp_core_vec_t               core_full;
    tsp_core_vec_t               core_odd;
    tsp_core_vec_t               core_three;
    logic                        count_full;
    logic                        count_odd;
    logic                        count_three;
    logic                        hit_here;
    logic                        bump;
    logic                        replace;
    logic                        freed;
    tsp_trk_counts_t             counts_inc;
    tsp_trk_counts_t             counts_half;
    logic            [ODD_W-1:0] bit1_count;
    logic                        half_step;
    half_total_t                 half_inc;
    half_total_t                 quarter;
    half_total_t                 quarter_inc;
    tsp_trk_total_t              total_inc;
    logic                        keep_half;
    logic                        valid_keep;
    tsp_trk_counts_t             counts_keep;
    tsp_trk_total_t              total_keep;
    half_total_t                 half_keep;

    // The low bits of the request's count are picked one bit per entry with
    // the registered decoded core, to keep the bump early.
    always_comb begin
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        core_full[k]  = counts_q[i][k] == COUNT_MAX;
        core_odd[k]   = counts_q[i][k][0];
        core_three[k] = counts_q[i][k][1:0] == 2'b11;
      end
    end

    assign core_count  = counts_q[i][upd_core_q];
    assign count_full  = |(core_dec_q & core_full);
    assign count_odd   = |(core_dec_q & core_odd);
    assign count_three = |(core_dec_q & core_three);
    assign hit_here    = upd_valid_q && hit_vec[i];
    assign replace = upd_miss_q && victim[i];
    assign replace_vec[i] = replace;
    assign bump = hit_here && !count_full;
    assign freed = free_valid_q && free_vec[i];
    assign step_vec[i] = bump && !freed && (!snapshot_q || count_odd);
    assign valid_next[i] = replace ? fill : valid_keep;

    // counts after this cycle's increment
    always_comb begin
      counts_inc = counts_q[i];
      if (bump) begin
        counts_inc[upd_core_q] = core_count + 1'b1;
      end
    end

    // The halved total after the increment is the registered half total plus
    // one when the increment makes an odd count even. The half total of the
    // halved counts is (half total - counts with bit 1 set) / 2 of the counts
    // before the increment, plus one when the increment carries into bit 2.
    always_comb begin
      bit1_count = '0;
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        bit1_count = bit1_count + ODD_W'(counts_q[i][k][1]);
        counts_half[k] = counts_inc[k] >> 1;
      end
    end

    // The bump is late, so it selects between sums formed without it.
    assign half_step   = bump && count_odd;
    assign quarter     = (half_q[i] - half_total_t'(bit1_count)) >> 1;
    assign half_inc    = half_step ? half_q[i] + 1'b1 : half_q[i];
    assign quarter_inc = (bump && count_three) ? quarter + 1'b1 : quarter;
    assign total_inc   = bump ? total_q[i] + 1'b1 : total_q[i];
    assign keep_half   = (half_q[i] != '0) || half_step;

    // next state without a replacement
    always_comb begin
      if (freed) begin
        valid_keep  = 1'b0;
        counts_keep = '0;
        total_keep  = '0;
        half_keep   = '0;
      end else if (snapshot_q) begin
        valid_keep  = valid_q[i] && keep_half;
        counts_keep = counts_half;
        total_keep  = tsp_trk_total_t'(half_inc);
        half_keep   = quarter_inc;
      end else begin
        valid_keep  = valid_q[i];
        counts_keep = counts_inc;
        total_keep  = total_inc;
        half_keep   = half_inc;
      end
    end

    // next total without a replacement or a bump
    always_comb begin
      if (freed) begin
        total_base[i] = '0;
      end else if (snapshot_q) begin
        total_base[i] = tsp_trk_total_t'(half_q[i]);
      end else begin
        total_base[i] = total_q[i];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[i]  <= 1'b0;
        page_q[i]   <= '0;
        counts_q[i] <= '0;
        total_q[i]  <= '0;
        half_q[i]   <= '0;
      end else if (replace) begin
        valid_q[i]  <= fill;
        page_q[i]   <= upd_page_q;
        counts_q[i] <= fill ? counts_fill : '0;
        total_q[i]  <= fill ? tsp_trk_total_t'(1) : '0;
        half_q[i]   <= '0;
      end else begin
        valid_q[i]  <= valid_keep;
        counts_q[i] <= counts_keep;
        total_q[i]  <= total_keep;
        half_q[i]   <= half_keep;
      end
    end
  end

  // ==========================================================================
  // Victim
  // ==========================================================================

  // The order of every pair of totals is kept in a register, so the victim
  // is a single AND of registered terms ahead of the replace select. The next
  // order compares the totals without a replacement or a bump, and the late
  // replacement and bump only select the answer at the register.
  localparam int unsigned NUM_PAIRS = NUM_ENTRIES * (NUM_ENTRIES - 1) / 2;

  typedef logic [NUM_PAIRS-1:0] pair_vec_t;

  // place of the pair a < b
  function automatic int unsigned pair_index(int unsigned a, int unsigned b);
    return a * NUM_ENTRIES - a * (a + 1) / 2 + b - a - 1;
  endfunction

  pair_vec_t  order_q;
  pair_vec_t  order_d;
  entry_vec_t base_zero;
  entry_vec_t base_one_or_less;
  entry_vec_t base_at_hit;
  entry_vec_t base_above_hit;

  // least total first, lowest index on a tie
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      victim[i] = 1'b1;
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j < i) begin
          victim[i] = victim[i] && !order_q[pair_index(j, i)];
        end else if (j > i) begin
          victim[i] = victim[i] && order_q[pair_index(i, j)];
        end
      end
    end
  end

  // base against 0, 1 and the hit entry's step
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      base_zero[i]        = total_base[i] == '0;
      base_one_or_less[i] = total_base[i] <= tsp_trk_total_t'(1);
      base_at_hit[i]      = total_base[i] == hit_base;
      base_above_hit[i]   = (total_base[i] - 1'b1) == hit_base;
    end
  end

  // next order, a replaced entry at 0 or 1 and a bumped entry one step up
  always_comb begin
    for (int unsigned a = 0; a < NUM_ENTRIES; a++) begin
      for (int unsigned b = a + 1; b < NUM_ENTRIES; b++) begin
        if (replace_vec[a]) begin
          order_d[pair_index(a, b)] = !fill || !base_zero[b];
        end else if (replace_vec[b]) begin
          order_d[pair_index(a, b)] = fill ? base_one_or_less[a] : base_zero[a];
        end else if (step_vec[a]) begin
          order_d[pair_index(a, b)] = (total_base[a] <= total_base[b]) && !base_at_hit[b];
        end else if (step_vec[b]) begin
          order_d[pair_index(a, b)] = (total_base[a] <= total_base[b]) || base_above_hit[a];
        end else begin
          order_d[pair_index(a, b)] = total_base[a] <= total_base[b];
        end
      end
    end
  end

  // every total is 0 after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_q <= '1;
    end else begin
      order_q <= order_d;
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

  logic       [ODD_W+TRK_COUNT_W-1:0] count_sum   [NUM_ENTRIES];
  logic       [ODD_W+TRK_COUNT_W-1:0] half_sum    [NUM_ENTRIES];
  entry_vec_t                         least_total;

  // least total of the registers, lowest index first
  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      least_total[i] = 1'b1;
      for (int unsigned j = 0; j < NUM_ENTRIES; j++) begin
        if (j < i) begin
          least_total[i] = least_total[i] && (total_q[i] < total_q[j]);
        end else if (j > i) begin
          least_total[i] = least_total[i] && (total_q[i] <= total_q[j]);
        end
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < NUM_ENTRIES; i++) begin
      count_sum[i] = '0;
      half_sum[i]  = '0;
      for (int unsigned k = 0; k < NUM_CORES; k++) begin
        count_sum[i] = count_sum[i] + (ODD_W + TRK_COUNT_W)'(counts_q[i][k]);
        half_sum[i]  = half_sum[i] + (ODD_W + TRK_COUNT_W)'(counts_q[i][k] >> 1);
      end
    end
  end

  for (genvar i = 0; i < NUM_ENTRIES; i++) begin : g_check
    `TSP_ASSERT(HitMatchesName_A,
                upd_valid_q |-> (hit_vec[i] == (valid_q[i] && (page_q[i] == upd_page_q))))
    `TSP_ASSERT(FreeMatchesName_A,
                free_valid_q |-> (free_vec[i] == (valid_q[i] && (page_q[i] == free_page_q))))
    `TSP_ASSERT(TotalMatchesCounts_A, TRK_TOTAL_W'(count_sum[i]) == total_q[i])
    `TSP_ASSERT(HalfMatchesCounts_A, half_sum[i] == (ODD_W + TRK_COUNT_W)'(half_q[i]))
    `TSP_ASSERT(ValidIffCounted_A, valid_q[i] == (total_q[i] != '0))
  end

  for (genvar a = 0; a < NUM_ENTRIES; a++) begin : g_check_order
    for (genvar b = a + 1; b < NUM_ENTRIES; b++) begin : g_pair
      `TSP_ASSERT(OrderMatchesTotals_A, order_q[pair_index(a, b)] == (total_q[a] <= total_q[b]))
    end
  end

  `TSP_ASSERT(MissIsNoHit_A, upd_miss_q == (upd_valid_q && !hit))
  `TSP_ASSERT(CoreDecoded_A, core_dec_q == (tsp_core_vec_t'(1) << upd_core_q))
  `TSP_ASSERT_ONEHOT0(OneHit_A, hit_vec)
  `TSP_ASSERT(VictimIsLeast_A, victim == least_total)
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
