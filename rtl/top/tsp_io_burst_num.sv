// ============================================================================
// tsp_io_burst_num.sv : burst numbers of I/O line request slots
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_burst_num
  import tsp_pkg::*;
  import tsp_io_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = IO_RD_SLOTS
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // burst heads, numbered by their burst table entries
    input tsp_io_burst_idx_t split_num_i,
    input logic              split_pop_i,
    input tsp_io_burst_idx_t resp_num_i,
    input logic              resp_pop_i,

    // slot taken by the split head
    input logic         alloc_i,
    input tsp_io_slot_t alloc_slot_i,

    // slots of the response head
    input  tsp_io_slot_e [NUM_SLOTS-1:0] slot_state_i,
    output logic         [NUM_SLOTS-1:0] resp_slots_o
);

  localparam int unsigned AHEAD_W = IO_BURST_IDX_W + 1;

  // ==========================================================================
  // Burst numbers
  // ==========================================================================

  // A burst can turn bad at a fresh lookup after some of its lines were
  // sent, so every slot keeps the number of its burst. The response side
  // then tells the slots of its head from those of the bursts behind it.
  tsp_io_burst_idx_t [NUM_SLOTS-1:0] owner_q;

  always_ff @(posedge clk_i) begin
    if (alloc_i) begin
      owner_q[alloc_slot_i] <= split_num_i;
    end
  end

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_resp_slots
    assign resp_slots_o[i] = (slot_state_i[i] != SLOT_FREE) && (owner_q[i] == resp_num_i);
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(AllocFree_A, alloc_i |-> (slot_state_i[alloc_slot_i] == SLOT_FREE))
  `TSP_ASSERT_KNOWN(PopKnown_A, {split_pop_i, resp_pop_i, alloc_i})

  // The owner match holds only while each number steps exactly with its pop.
  `TSP_ASSERT(SplitNumStep_A, split_pop_i |=> (split_num_i == $past(split_num_i + 1'b1)))
  `TSP_ASSERT(SplitNumHeld_A, !split_pop_i |=> $stable(split_num_i))
  `TSP_ASSERT(RespNumStep_A, resp_pop_i |=> (resp_num_i == $past(resp_num_i + 1'b1)))
  `TSP_ASSERT(RespNumHeld_A, !resp_pop_i |=> $stable(resp_num_i))

`ifndef SYNTHESIS
  // The numbers wrap at the burst table's depth, so the count of bursts
  // split and not yet answered is kept one bit wider for the checks alone.
  logic [AHEAD_W-1:0] ahead_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ahead_q <= '0;
    end else begin
      ahead_q <= ahead_q + AHEAD_W'(split_pop_i) - AHEAD_W'(resp_pop_i);
    end
  end

  `TSP_ASSERT(AheadInRange_A, ahead_q <= AHEAD_W'(IO_BURST_DEPTH))
  `TSP_ASSERT(RespAfterSplit_A, resp_pop_i |-> (ahead_q != '0))

  for (genvar i = 0; i < NUM_SLOTS; i++) begin : g_owner_check
    `TSP_ASSERT(OwnerInFlight_A,
                (slot_state_i[i] != SLOT_FREE) |->
                (AHEAD_W'(tsp_io_burst_idx_t'(owner_q[i] - resp_num_i)) <= ahead_q))
  end
`endif

endmodule
