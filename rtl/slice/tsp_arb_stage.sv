// ============================================================================
// tsp_arb_stage.sv : two-entry candidate stage of the slice arbiter
// ============================================================================

`include "tsp_assert.svh"

module tsp_arb_stage
  import tsp_slice_pkg::*;
(
    input  logic          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          in_valid_i,
    output logic          in_ready_o,
    input  tsp_slice_op_t in_op_i,
    // head, offered to the arbiter, and the entry behind it
    output logic          head_valid_o,
    output tsp_slice_op_t head_o,
    output logic          tail_valid_o,
    output tsp_slice_op_t tail_o,
    input  logic          pop_i
);

  logic          head_valid_q;
  logic          tail_valid_q;
  tsp_slice_op_t head_q;
  tsp_slice_op_t tail_q;
  logic          push;
  logic          head_from_tail;
  logic          head_from_in;
  logic          tail_from_in;

  // room is taken from flops, so the pick upstream never waits for a grant
  assign in_ready_o = !tail_valid_q;
  assign push       = in_valid_i && in_ready_o;

  assign head_from_tail = pop_i && tail_valid_q;
  assign head_from_in   = push && (!head_valid_q || pop_i);
  assign tail_from_in   = push && head_valid_q && !pop_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      tail_valid_q <= 1'b0;
    end else begin
      head_valid_q <= head_from_tail || head_from_in || (head_valid_q && !pop_i);
      tail_valid_q <= tail_from_in || (tail_valid_q && !pop_i);
    end
  end

  // the tail is empty whenever the head takes the input
  always_ff @(posedge clk_i) begin
    if (head_from_tail || head_from_in) begin
      head_q <= head_from_tail ? tail_q : in_op_i;
    end
    if (tail_from_in) begin
      tail_q <= in_op_i;
    end
  end

  assign head_valid_o = head_valid_q;
  assign head_o       = head_q;
  assign tail_valid_o = tail_valid_q;
  assign tail_o       = tail_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(PopWithHead_A, pop_i |-> head_valid_q)
  `TSP_ASSERT(TailBehindHead_A, tail_valid_q |-> head_valid_q)
  `TSP_ASSERT(NoInputAndTail_A, !(head_from_tail && head_from_in))
  `TSP_ASSERT_KNOWN(PopKnown_A, pop_i)

endmodule
