// ============================================================================
// tsp_filter_answers.sv : answer queue of the page filter
// ============================================================================

`include "tsp_assert.svh"

module tsp_filter_answers
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
#(
    parameter  int unsigned DEPTH = 6,
    localparam int unsigned CNT_W = $clog2(DEPTH + 1)
) (
    input  logic         clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // an accepted operation that will answer
    input  logic         reserve_i,
    output logic         room_o,
    // line move answers from E
    input  logic         pipe_valid_i,
    input  tsp_mig_rsp_t pipe_i,
    // answers of other operations
    input  logic         pend_valid_i,
    input  tsp_mig_rsp_t pend_i,
    output logic         pend_push_o,
    // forwards of S's release
    input  logic         fwd_valid_i,
    input  tsp_mig_rsp_t fwd_i,
    output logic         fwd_push_o,
    // to the engine
    output logic         rsp_valid_o,
    input  logic         rsp_ready_i,
    output tsp_mig_rsp_t rsp_o
);

  logic [CNT_W-1:0] rsp_count;
  logic [CNT_W-1:0] resv_count;
  logic             rsp_push;
  tsp_mig_rsp_t     rsp_in;

  // Answers are pushed one per cycle. A line move answers at E and always
  // finds room, because every accepted operation that answers holds a slot.
  // A forward leaves one slot free, because an operation accepted in the same
  // cycle reserves a slot against the same count.
  assign pend_push_o = !pipe_valid_i && pend_valid_i;
  assign fwd_push_o = fwd_valid_i && !pipe_valid_i && !pend_valid_i &&
      ({1'b0, rsp_count} + {1'b0, resv_count}) < (CNT_W + 1)'(DEPTH - 1);
  assign rsp_push = pipe_valid_i || pend_push_o || fwd_push_o;

  always_comb begin
    if (pipe_valid_i) begin
      rsp_in = pipe_i;
    end else if (pend_push_o) begin
      rsp_in = pend_i;
    end else begin
      rsp_in = fwd_i;
    end
  end

  tsp_fifo #(
      .T    (tsp_mig_rsp_t),
      .DEPTH(DEPTH)
  ) u_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rsp_push),
      /* verilator lint_off PINCONNECTEMPTY */  // reservations keep a slot for every answer
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (rsp_in),
      .out_valid_o(rsp_valid_o),
      .out_ready_i(rsp_ready_i),
      .out_data_o (rsp_o),
      .count_o    (rsp_count)
  );

  // a slot is held from acceptance until the answer is pushed
  logic resv_down;

  assign resv_down = pipe_valid_i || pend_push_o;
  assign room_o    = ({1'b0, rsp_count} + {1'b0, resv_count}) < (CNT_W + 1)'(DEPTH);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_count <= '0;
    end else begin
      resv_count <= resv_count + CNT_W'(reserve_i) - CNT_W'(resv_down);
    end
  end

  `TSP_ASSERT_HANDSHAKE(Rsp_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `TSP_ASSERT(RspNeverOver_A, rsp_push |-> rsp_count < CNT_W'(DEPTH))
  `TSP_ASSERT(ReserveCovers_A, resv_count <= CNT_W'(DEPTH))
  `TSP_ASSERT(SlotsCover_A, 32'(rsp_count) + 32'(resv_count) <= DEPTH)
  `TSP_ASSERT(ReserveWithRoom_A, reserve_i |-> room_o)

endmodule
