// ============================================================================
// tsp_fault_merge.sv : slice fault records into one FIFO
// ============================================================================

`include "tsp_assert.svh"

module tsp_fault_merge
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
#(
    parameter  int unsigned NUM_SOURCES = NUM_FAULT_SRCS,
    parameter  int unsigned DEPTH       = 8,
    localparam int unsigned SRC_CNT_W   = $clog2(NUM_SOURCES + 1)
) (
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tsp_slice_id_t                   slice_id_i,
    // records from the slice units, one per source and cycle
    input  logic          [NUM_SOURCES-1:0] evt_valid_i,
    input  tsp_fault_t    [NUM_SOURCES-1:0] evt_i,
    // toward the fault log
    output logic                            fault_valid_o,
    input  logic                            fault_ready_i,
    output tsp_fault_t                      fault_o,
    output logic                            fault_lost_o,
    output logic          [  SRC_CNT_W-1:0] fault_lost_count_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);
  localparam logic [COUNT_W-1:0] HALF_COUNT = COUNT_W'(DEPTH / 2);

  // ==========================================================================
  // Storage and pointers
  // ==========================================================================

  tsp_fault_t                              entry_q      [DEPTH];
  logic       [      PTR_W-1:0]            wr_ptr_q;
  logic       [      PTR_W-1:0]            rd_ptr_q;
  logic       [    COUNT_W-1:0]            count_q;
  logic       [    COUNT_W-1:0]            free_slots;
  logic       [NUM_SOURCES-1:0]            accept;
  logic       [NUM_SOURCES-1:0][PTR_W-1:0] slot;
  logic       [NUM_SOURCES-1:0][COUNT_W:0] held_before;
  logic       [NUM_SOURCES-1:0]            correctable;
  logic       [NUM_SOURCES-1:0]            ce_room;
  logic       [NUM_SOURCES-1:0]            wanted;
  tsp_fault_t [NUM_SOURCES-1:0]            stamped;
  logic       [  SRC_CNT_W-1:0]            num_valid;
  logic       [  SRC_CNT_W-1:0]            num_accept;
  logic                                    pop;
  logic                                    lost_q;
  logic       [  SRC_CNT_W-1:0]            lost_count_q;

  function automatic logic [PTR_W-1:0] ptr_add(logic [PTR_W-1:0] ptr, int unsigned step);
    int unsigned sum;
    sum = int'(ptr) + step;
    if (sum >= DEPTH) begin
      sum = sum - DEPTH;
    end
    return PTR_W'(sum);
  endfunction

  assign free_slots = FULL_COUNT - count_q;
  assign pop        = fault_valid_o && fault_ready_i;

  // ==========================================================================
  // Slot assignment
  // ==========================================================================

  // Sources never stall. Each accepted record takes the next free slot, and a
  // record that finds no slot is dropped and counted. A correctable record also
  // stops at half full, so a stuck bit cannot crowd out a later uncorrectable
  // error before the fault log sees it.
  //
  // Below half full every earlier record of the cycle was taken, so a
  // correctable record is judged on the count of records seen before it, and
  // no take waits for the takes before it. Once a wanted record finds the
  // buffer full, every later one does too, so the wanted records before a
  // taken one are exactly the taken ones.
  always_comb begin
    logic [SRC_CNT_W-1:0] seen;
    logic [SRC_CNT_W-1:0] wanted_before;
    seen          = '0;
    wanted_before = '0;
    for (int i = 0; i < NUM_SOURCES; i++) begin
      correctable[i] = fault_is_correctable(evt_i[i].kind);
      ce_room[i]     = ((COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(seen)) <
                       (COUNT_W + 1)'(HALF_COUNT);
      wanted[i]      = evt_valid_i[i] && (!correctable[i] || ce_room[i]);
      held_before[i] = (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(wanted_before);
      accept[i]      = wanted[i] && ((COUNT_W + 1)'(wanted_before) < (COUNT_W + 1)'(free_slots));
      slot[i]        = ptr_add(wr_ptr_q, int'(wanted_before));
      if (evt_valid_i[i]) begin
        seen = seen + 1'b1;
      end
      if (wanted[i]) begin
        wanted_before = wanted_before + 1'b1;
      end
    end
    num_valid  = seen;
    num_accept = ((COUNT_W + 1)'(wanted_before) < (COUNT_W + 1)'(free_slots)) ?
                 wanted_before : SRC_CNT_W'(free_slots);
  end

  // The slice number goes into the record before the write. A write of the unit
  // field alone leaves the word's other bits unknown in the equivalence reference.
  always_comb begin
    for (int i = 0; i < NUM_SOURCES; i++) begin
      stamped[i]      = evt_i[i];
      stamped[i].unit = {1'b0, slice_id_i};
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NUM_SOURCES; i++) begin
      if (accept[i]) begin
        entry_q[slot[i]] <= stamped[i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q     <= '0;
      rd_ptr_q     <= '0;
      count_q      <= '0;
      lost_q       <= 1'b0;
      lost_count_q <= '0;
    end else begin
      wr_ptr_q     <= ptr_add(wr_ptr_q, int'(num_accept));
      rd_ptr_q     <= pop ? ptr_add(rd_ptr_q, 1) : rd_ptr_q;
      count_q      <= count_q + COUNT_W'(num_accept) - COUNT_W'(pop);
      lost_q       <= (num_valid != num_accept);
      lost_count_q <= num_valid - num_accept;
    end
  end

  assign fault_valid_o      = (count_q != '0);
  assign fault_o            = entry_q[rd_ptr_q];
  assign fault_lost_o       = lost_q;
  assign fault_lost_count_o = lost_count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(CountInRange_A, count_q <= FULL_COUNT)
  `TSP_ASSERT(PointersAgree_A, (count_q == '0 || count_q == FULL_COUNT) == (wr_ptr_q == rd_ptr_q))
  for (genvar i = 0; i < NUM_SOURCES; i++) begin : g_src_assert
    `TSP_ASSERT(DropOnlyWhenFull_A,
                (evt_valid_i[i] && !accept[i]) |->
                ((held_before[i] >= (COUNT_W + 1)'(FULL_COUNT)) ||
                 (correctable[i] && (held_before[i] >= (COUNT_W + 1)'(HALF_COUNT)))))
    `TSP_ASSERT(CeBelowHalf_A,
                (accept[i] && correctable[i]) |-> (held_before[i] < (COUNT_W + 1)'(HALF_COUNT)))
  end
  `TSP_ASSERT(LostPulse_A, fault_lost_o == (fault_lost_count_o != '0))
  `TSP_ASSERT_HANDSHAKE(FaultOut_A, fault_valid_o, fault_ready_i, fault_o)
  `TSP_ASSERT_KNOWN(EvtValidKnown_A, evt_valid_i)
  `TSP_ASSERT_KNOWN(FaultReadyKnown_A, fault_ready_i)

endmodule
