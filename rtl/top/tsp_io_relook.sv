// ============================================================================
// tsp_io_relook.sv : retry lookups and resend choice of I/O slots
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_relook
  import tsp_pkg::*;
  import tsp_io_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = IO_RD_SLOTS
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // slot state
    input logic          [NUM_SLOTS-1:0] resend_i,
    input tsp_slice_id_t [NUM_SLOTS-1:0] slot_slice_i,

    // lookup of one retried slot
    output logic         lookup_want_o,
    output tsp_io_slot_t lookup_slot_o,
    input  logic         lookup_take_i,
    input  logic         answer_valid_i,
    input  tsp_io_slot_t answer_slot_i,
    input  logic         answer_moving_i,
    input  logic         answer_err_i,

    // Retry from a slice
    input logic         retry_valid_i,
    input tsp_io_slot_t retry_slot_i,

    // rename notice
    input logic          renamed_i,
    input tsp_slice_id_t renamed_slice_i,

    // slot ready to resend
    output logic         resend_any_o,
    output tsp_io_slot_t resend_slot_o
);

  localparam int unsigned GAP_W = $clog2(IO_RETRY_GAP + 1);
  localparam logic [GAP_W-1:0] GAP_START = GAP_W'(IO_RETRY_GAP);

  // ==========================================================================
  // Retry lookups
  // ==========================================================================

  // A retried request is named again from a fresh lookup before it is resent,
  // and looks up again, after a gap, while the page is moving. A rename notice
  // for its slice sends it back for another lookup, because a name looked up
  // before the move began may be resent only after S has let the page go.
  logic [NUM_SLOTS-1:0] relook_q;
  logic [NUM_SLOTS-1:0] relook_pend_q;
  logic [    GAP_W-1:0] relook_gap_q;
  logic                 answer_retry;

  // an uncorrectable set ends the slot's lookups, moving or not
  assign answer_retry = answer_moving_i && !answer_err_i;

  always_comb begin
    lookup_want_o = 1'b0;
    lookup_slot_o = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (relook_q[i] && !relook_pend_q[i] && (relook_gap_q == '0)) begin
        lookup_want_o = 1'b1;
        lookup_slot_o = tsp_io_slot_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      relook_q      <= '0;
      relook_pend_q <= '0;
      relook_gap_q  <= '0;
    end else begin
      if (lookup_take_i) begin
        relook_pend_q[lookup_slot_o] <= 1'b1;
      end
      if (answer_valid_i) begin
        relook_pend_q[answer_slot_i] <= 1'b0;
        relook_q[answer_slot_i]      <= answer_retry;
      end
      if (retry_valid_i) begin
        relook_q[retry_slot_i] <= 1'b1;
      end
      for (int i = 0; i < NUM_SLOTS; i++) begin
        if (renamed_i && resend_i[i] && !relook_pend_q[i] &&
            (slot_slice_i[i] == renamed_slice_i)) begin
          relook_q[i] <= 1'b1;
        end
      end
      if (answer_valid_i && answer_retry) begin
        relook_gap_q <= GAP_START;
      end else if (relook_gap_q != '0) begin
        relook_gap_q <= relook_gap_q - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Resend choice
  // ==========================================================================

  always_comb begin
    resend_any_o  = 1'b0;
    resend_slot_o = '0;
    for (int i = NUM_SLOTS - 1; i >= 0; i--) begin
      if (resend_i[i] && !relook_q[i] && !relook_pend_q[i]) begin
        resend_any_o  = 1'b1;
        resend_slot_o = tsp_io_slot_t'(i);
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(RelookTaken_A, lookup_take_i |-> lookup_want_o)
  `TSP_ASSERT(RelookAnswered_A, answer_valid_i |-> relook_pend_q[answer_slot_i])
  `TSP_ASSERT(RelookOnlyResend_A, ((relook_q | relook_pend_q) & ~resend_i) == '0)
  `TSP_ASSERT_KNOWN(RelookWantKnown_A, {lookup_want_o, resend_any_o})

endmodule
