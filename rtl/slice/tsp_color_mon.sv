// ============================================================================
// tsp_color_mon.sv : per-color and per-partition slice counters
// ============================================================================

`include "tsp_assert.svh"

module tsp_color_mon
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_adv_pkg::*;
#(
    parameter int unsigned EPOCH_W = EPOCH_CNT_W,
    parameter int unsigned OCC_W   = OCC_CNT_W
) (
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // T3 event of a request-class or completion op
    input  logic                              evt_valid_i,
    input  tsp_mon_evt_t                      evt_i,
    // T3: ways lost to an uncorrectable tag error, with their entries as read
    input  logic                              lost_valid_i,
    input  tsp_local_color_t                  lost_color_i,
    input  logic             [  NUM_WAYS-1:0] lost_ways_i,
    input  tsp_part_t        [  NUM_WAYS-1:0] lost_part_i,
    // epoch-valid flops: read in T2, set in T3 for the set read one cycle earlier
    input  tsp_set_t                          epoch_set_i,
    output logic                              epoch_valid_o,
    input  logic                              epoch_set_valid_i,
    // epoch end, same cycle in every slice
    input  logic                              snapshot_i,
    // read port
    input  logic                              rd_valid_i,
    input  tsp_mon_addr_t                     rd_addr_i,
    output logic             [APB_DATA_W-1:0] rd_data_o,
    // snapshot usage for the placement advisor
    output tsp_usage_row_t                    snap_usage_o
);

  typedef logic [EPOCH_W-1:0] epoch_cnt_t;
  typedef logic [OCC_W-1:0] occ_cnt_t;

  localparam epoch_cnt_t EPOCH_MAX = '1;
  localparam occ_cnt_t OCC_MAX = '1;

  // ==========================================================================
  // Epoch-valid flops
  // ==========================================================================

  // The snapshot cycle itself already reads as invalid, because the op that
  // reads in T2 during a snapshot counts its usage in the new epoch.
  logic     [NUM_SETS-1:0] epoch_valid_q;
  tsp_set_t                epoch_wr_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_valid_q  <= '0;
      epoch_wr_set_q <= '0;
    end else begin
      epoch_wr_set_q <= epoch_set_i;
      if (snapshot_i) begin
        epoch_valid_q <= '0;
      end else if (epoch_set_valid_i) begin
        epoch_valid_q[epoch_wr_set_q] <= 1'b1;
      end
    end
  end

  assign epoch_valid_o = epoch_valid_q[epoch_set_i] && !snapshot_i;

  // ==========================================================================
  // Event register
  // ==========================================================================

  // Event and snapshot are delayed together, so an increment in the snapshot
  // cycle still lands in the epoch that ends.
  logic         evt_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the requester partition is not counted here
  tsp_mon_evt_t evt_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic         snapshot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q       <= '0;
      snapshot_q  <= 1'b0;
    end else begin
      evt_valid_q <= evt_valid_i;
      evt_q       <= evt_i;
      snapshot_q  <= snapshot_i;
    end
  end

  // ==========================================================================
  // Epoch counters
  // ==========================================================================

  epoch_cnt_t [COLORS_PER_SLICE-1:0] hits_q;
  epoch_cnt_t [COLORS_PER_SLICE-1:0] misses_q;
  epoch_cnt_t [COLORS_PER_SLICE-1:0] usage_q;
  epoch_cnt_t [COLORS_PER_SLICE-1:0] snap_hits_q;
  epoch_cnt_t [COLORS_PER_SLICE-1:0] snap_misses_q;
  epoch_cnt_t [COLORS_PER_SLICE-1:0] snap_usage_q;

  // Two half-width increments keep the carry chain short at the slow corner.
  localparam int unsigned EPOCH_LOW_W = EPOCH_W / 2;

  function automatic epoch_cnt_t epoch_step(epoch_cnt_t count, logic inc);
    epoch_cnt_t next;
    next = count;
    if (inc && (count != EPOCH_MAX)) begin
      next[EPOCH_LOW_W-1:0] = count[EPOCH_LOW_W-1:0] + 1'b1;
      if (&count[EPOCH_LOW_W-1:0]) begin
        next[EPOCH_W-1:EPOCH_LOW_W] = count[EPOCH_W-1:EPOCH_LOW_W] + 1'b1;
      end
    end
    return next;
  endfunction

  for (genvar c = 0; c < COLORS_PER_SLICE; c++) begin : g_color
    logic       color_match;
    epoch_cnt_t hits_next;
    epoch_cnt_t misses_next;
    epoch_cnt_t usage_next;

    assign color_match = evt_valid_q && (evt_q.color == tsp_local_color_t'(c));
    assign hits_next   = epoch_step(hits_q[c], color_match && evt_q.hit);
    assign misses_next = epoch_step(misses_q[c], color_match && evt_q.miss);
    assign usage_next  = epoch_step(usage_q[c], color_match && evt_q.first_touch);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        hits_q[c]        <= '0;
        misses_q[c]      <= '0;
        usage_q[c]       <= '0;
        snap_hits_q[c]   <= '0;
        snap_misses_q[c] <= '0;
        snap_usage_q[c]  <= '0;
      end else if (snapshot_q) begin
        hits_q[c]        <= '0;
        misses_q[c]      <= '0;
        usage_q[c]       <= '0;
        snap_hits_q[c]   <= hits_next;
        snap_misses_q[c] <= misses_next;
        snap_usage_q[c]  <= usage_next;
      end else begin
        hits_q[c]   <= hits_next;
        misses_q[c] <= misses_next;
        usage_q[c]  <= usage_next;
      end
    end
  end

  // ==========================================================================
  // Lost ways
  // ==========================================================================

  // Lost ways are counted over two registered stages, the popcounts in the
  // second, so the tag read reaches no counter adder in one cycle. The
  // lowering therefore lands one cycle after the event of the same pass.
  localparam int unsigned LOST_W = $clog2(NUM_WAYS + 1);
  localparam int unsigned PART_SUM_W = $clog2(NUM_PARTS);

  typedef logic [LOST_W-1:0] lost_cnt_t;

  tsp_local_color_t                 lost_color_q;
  logic             [ NUM_WAYS-1:0] lost_ways_q;
  tsp_part_t        [ NUM_WAYS-1:0] lost_part_q;
  lost_cnt_t                        lost_color_cnt_d;
  lost_cnt_t        [NUM_PARTS-1:0] lost_part_cnt_d;
  tsp_local_color_t                 lost_cnt_color_q;
  lost_cnt_t                        lost_color_cnt_q;
  lost_cnt_t        [NUM_PARTS-1:0] lost_part_cnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_color_q <= '0;
      lost_ways_q  <= '0;
      lost_part_q  <= '0;
    end else begin
      lost_color_q <= lost_color_i;
      lost_ways_q  <= lost_valid_i ? lost_ways_i : '0;
      lost_part_q  <= lost_part_i;
    end
  end

  always_comb begin
    lost_color_cnt_d = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      lost_color_cnt_d += lost_cnt_t'(lost_ways_q[w]);
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_lost_part
    always_comb begin
      lost_part_cnt_d[p] = '0;
      for (int w = 0; w < NUM_WAYS; w++) begin
        lost_part_cnt_d[p] += lost_cnt_t'(lost_ways_q[w] && lost_part_q[w] == tsp_part_t'(p));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_cnt_color_q <= '0;
      lost_color_cnt_q <= '0;
      lost_part_cnt_q  <= '0;
    end else begin
      lost_cnt_color_q <= lost_color_q;
      lost_color_cnt_q <= lost_color_cnt_d;
      lost_part_cnt_q  <= lost_part_cnt_d;
    end
  end

  // ==========================================================================
  // Occupancy levels
  // ==========================================================================

  occ_cnt_t [COLORS_PER_SLICE-1:0] occ_color_q;
  occ_cnt_t [       NUM_PARTS-1:0] occ_part_q;

  // A lowering for lost ways stops at 0, because the entry read after a
  // double error may claim a line that was never counted.
  function automatic occ_cnt_t occ_lower(occ_cnt_t count, lost_cnt_t amount);
    if (count < occ_cnt_t'(amount)) begin
      return '0;
    end
    return count - occ_cnt_t'(amount);
  endfunction

  function automatic occ_cnt_t occ_step(occ_cnt_t count, logic up, logic down);
    occ_cnt_t next;
    next = count;
    if (up && !down && (count != OCC_MAX)) begin
      next = count + 1'b1;
    end else if (down && !up && (count != '0)) begin
      next = count - 1'b1;
    end
    return next;
  endfunction

  for (genvar c = 0; c < COLORS_PER_SLICE; c++) begin : g_occ_color
    logic up;
    logic down;

    assign up   = evt_valid_q && evt_q.alloc && (evt_q.alloc_color == tsp_local_color_t'(c));
    assign down = evt_valid_q && evt_q.evict && (evt_q.evict_color == tsp_local_color_t'(c));

    logic      lost_match;
    lost_cnt_t lost_amount;

    assign lost_match  = lost_cnt_color_q == tsp_local_color_t'(c);
    assign lost_amount = lost_match ? lost_color_cnt_q : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occ_color_q[c] <= '0;
      end else begin
        occ_color_q[c] <= occ_lower(occ_step(occ_color_q[c], up, down), lost_amount);
      end
    end
  end

  for (genvar p = 0; p < NUM_PARTS; p++) begin : g_occ_part
    logic up;
    logic down;

    assign up   = evt_valid_q && evt_q.alloc && (evt_q.alloc_part == tsp_part_t'(p));
    assign down = evt_valid_q && evt_q.evict && (evt_q.evict_part == tsp_part_t'(p));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        occ_part_q[p] <= '0;
      end else begin
        occ_part_q[p] <= occ_lower(occ_step(occ_part_q[p], up, down), lost_part_cnt_q[p]);
      end
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================

  logic [APB_DATA_W-1:0] rd_data_d;
  logic [APB_DATA_W-1:0] rd_data_q;

  epoch_cnt_t hits_sel;
  epoch_cnt_t misses_sel;
  epoch_cnt_t usage_sel;

  assign hits_sel = rd_addr_i.snapshot ? snap_hits_q[rd_addr_i.index] : hits_q[rd_addr_i.index];
  assign misses_sel = rd_addr_i.snapshot ? snap_misses_q[rd_addr_i.index] :
      misses_q[rd_addr_i.index];
  assign usage_sel = rd_addr_i.snapshot ? snap_usage_q[rd_addr_i.index] : usage_q[rd_addr_i.index];

  always_comb begin
    unique case (rd_addr_i.kind)
      MON_HITS:      rd_data_d = APB_DATA_W'(hits_sel);
      MON_MISSES:    rd_data_d = APB_DATA_W'(misses_sel);
      MON_USAGE:     rd_data_d = APB_DATA_W'(usage_sel);
      MON_OCC_COLOR: rd_data_d = APB_DATA_W'(occ_color_q[rd_addr_i.index]);
      MON_OCC_PART:  rd_data_d = APB_DATA_W'(occ_part_q[tsp_part_t'(rd_addr_i.index)]);
      default:       rd_data_d = '0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_data_q <= '0;
    end else if (rd_valid_i) begin
      rd_data_q <= rd_data_d;
    end
  end

  assign rd_data_o = rd_data_q;

  // ==========================================================================
  // Snapshot usage
  // ==========================================================================

  function automatic tsp_usage_t usage_sat(epoch_cnt_t count);
    if (EPOCH_W > USAGE_W) begin
      return (count > epoch_cnt_t'({USAGE_W{1'b1}})) ? '1 : tsp_usage_t'(count);
    end
    return tsp_usage_t'(count);
  endfunction

  for (genvar c = 0; c < COLORS_PER_SLICE; c++) begin : g_snap_usage
    assign snap_usage_o[c] = usage_sat(snap_usage_q[c]);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(HitOrMiss_A, evt_valid_i |-> !(evt_i.hit && evt_i.miss))
  `TSP_ASSERT(FirstTouchIsHit_A, (evt_valid_i && evt_i.first_touch) |-> evt_i.hit)
  logic color_down_only;
  logic part_down_only;

  assign color_down_only = evt_valid_q && evt_q.evict &&
      !(evt_q.alloc && evt_q.alloc_color == evt_q.evict_color);
  assign part_down_only = evt_valid_q && evt_q.evict &&
      !(evt_q.alloc && evt_q.alloc_part == evt_q.evict_part);

  `TSP_ASSERT(NoColorUnderflow_A, color_down_only |-> (occ_color_q[evt_q.evict_color] != '0))
  `TSP_ASSERT(NoPartUnderflow_A, part_down_only |-> (occ_part_q[evt_q.evict_part] != '0))
  `TSP_ASSERT(SnapshotClearsEpoch_A, snapshot_i |=> (epoch_valid_q == '0))
  `TSP_ASSERT(SnapshotClearsCounters_A, snapshot_q |=> (hits_q == '0 && misses_q == '0))
  // every lost way is lowered in exactly one partition
  logic [LOST_W+PART_SUM_W-1:0] lost_part_sum;

  always_comb begin
    lost_part_sum = '0;
    for (int p = 0; p < NUM_PARTS; p++) begin
      lost_part_sum += (LOST_W + PART_SUM_W)'(lost_part_cnt_d[p]);
    end
  end

  `TSP_ASSERT(LostPartSumIsColorCount_A, lost_part_sum == (LOST_W + PART_SUM_W)'(lost_color_cnt_d))
  `TSP_ASSERT_KNOWN(EvtValidKnown_A, evt_valid_i)
  `TSP_ASSERT_KNOWN(LostValidKnown_A, lost_valid_i)
  `TSP_ASSERT_KNOWN(SnapshotKnown_A, snapshot_i)
  `TSP_ASSERT_KNOWN(EpochSetValidKnown_A, epoch_set_valid_i)
  `TSP_ASSERT_KNOWN(RdValidKnown_A, rd_valid_i)
  `TSP_ASSERT(RdAddrKnown_A, rd_valid_i |-> !$isunknown(rd_addr_i))

endmodule
