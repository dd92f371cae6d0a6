// ============================================================================
// tsp_rrip.sv : SRRIP victim choice and aging
// ============================================================================

`include "tsp_assert.svh"

module tsp_rrip
  import tsp_pkg::*;
(
    input  logic                     clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // a lookup is in T3, for the checks only
    input  logic                     valid_i,
    input  tsp_rrpv_t [NUM_WAYS-1:0] rrpv_i,
    // ways held by an active page filter entry
    input  logic      [NUM_WAYS-1:0] exclude_i,
    output logic                     victim_valid_o,
    output tsp_way_t                 victim_o,
    output logic      [NUM_WAYS-1:0] victim_onehot_o,
    // every way aged until a candidate reaches RRPV_EVICT
    output tsp_rrpv_t [NUM_WAYS-1:0] rrpv_aged_o
);

  // ==========================================================================
  // Highest RRPV among candidates
  // ==========================================================================

  logic      [NUM_WAYS-1:0] candidate;
  logic      [         3:1] level_seen;
  tsp_rrpv_t                top;
  tsp_rrpv_t                step;

  assign candidate = ~exclude_i;

  always_comb begin
    level_seen = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (candidate[w] && rrpv_i[w] != 2'd0) begin
        level_seen[rrpv_i[w]] = 1'b1;
      end
    end
  end

  always_comb begin
    if (level_seen[3]) begin
      top = 2'd3;
    end else if (level_seen[2]) begin
      top = 2'd2;
    end else if (level_seen[1]) begin
      top = 2'd1;
    end else begin
      top = 2'd0;
    end
  end

  assign step = RRPV_EVICT - top;

  // ==========================================================================
  // Aging and victim
  // ==========================================================================

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      if ({1'b0, rrpv_i[w]} + {1'b0, step} > 3'(RRPV_EVICT)) begin
        rrpv_aged_o[w] = RRPV_EVICT;
      end else begin
        rrpv_aged_o[w] = rrpv_i[w] + step;
      end
    end
  end

  // The first candidate of every level is found beside the search for the
  // top level and picked by it at the end, which keeps the late exclusion
  // mask off the level search. Each way looks at all lower ways at once
  // rather than through a chain.
  logic     [3:0][NUM_WAYS-1:0] at_level;
  logic     [3:0][NUM_WAYS-1:0] first_at;
  tsp_way_t [3:0]               victim_at;

  always_comb begin
    for (int l = 0; l < 4; l++) begin
      for (int w = 0; w < NUM_WAYS; w++) begin
        at_level[l][w] = candidate[w] && rrpv_i[w] == tsp_rrpv_t'(l);
      end
      for (int w = 0; w < NUM_WAYS; w++) begin
        first_at[l][w] = at_level[l][w] && (at_level[l] & ((NUM_WAYS'(1) << w) - 1'b1)) == '0;
      end
      victim_at[l] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        victim_at[l] |= first_at[l][w] ? tsp_way_t'(w) : '0;
      end
    end
  end

  assign victim_o        = victim_at[top];
  assign victim_onehot_o = first_at[top];

  assign victim_valid_o = |candidate;

  // candidates at the top level, and ways below the victim, for the checks
  logic [NUM_WAYS-1:0] at_top;
  logic [NUM_WAYS-1:0] below_victim;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      at_top[w]       = candidate[w] && (rrpv_i[w] == top);
      below_victim[w] = (tsp_way_t'(w) < victim_o);
    end
  end


  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(VictimNotExcluded_A, valid_i && victim_valid_o |-> !exclude_i[victim_o])
  `TSP_ASSERT(VictimAtEvict_A, valid_i && victim_valid_o |-> rrpv_aged_o[victim_o] == RRPV_EVICT)
  `TSP_ASSERT(VictimIsFirst_A, valid_i && victim_valid_o |-> (at_top & below_victim) == '0)
  `TSP_ASSERT(VictimOneHot_A,
              valid_i && victim_valid_o |-> victim_onehot_o == (NUM_WAYS'(1) << victim_o))
  `TSP_ASSERT(FewExcluded_A, valid_i |-> $countones(exclude_i) <= 2 * NUM_MIG_CTX)

endmodule
