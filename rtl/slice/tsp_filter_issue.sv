// ============================================================================
// tsp_filter_issue.sv : migration-class candidate of the page filter
// ============================================================================

`include "tsp_assert.svh"

module tsp_filter_issue
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
#(
    parameter int unsigned MOVE_DEPTH = 4,
    parameter int unsigned FWD_DEPTH  = 2
) (
    input  logic          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // accepted line moves
    input  logic          move_valid_i,
    output logic          move_room_o,
    input  tsp_slice_op_t move_i,
    output logic          move_pop_o,
    // forwards from S, under D's name
    input  logic          fwd_valid_i,
    output logic          fwd_ready_o,
    input  tsp_slice_op_t fwd_i,
    output logic          fwd_queued_o,
    // D's held requests from the release register
    input  logic          held_valid_i,
    input  tsp_slice_op_t held_i,
    output logic          held_pop_o,
    output logic          held_pop_free_o,
    // to the slice arbiter: the offer, and the op that replaces it when it leaves
    output logic          op_valid_o,
    input  logic          op_ready_i,
    output tsp_slice_op_t op_o,
    output logic          next_valid_o,
    output tsp_slice_op_t next_o,
    output logic          offer_held_o
);

  logic          move_valid;
  tsp_slice_op_t move_head;
  logic          fwd_valid;
  tsp_slice_op_t fwd_head;
  logic          fwd_pop;
  logic [2:0]    src_valid;
  logic [2:0]    src_grant;
  logic [1:0]    src_idx;
  logic          load;
  logic          offer_valid_q;
  logic          offer_held_q;
  tsp_slice_op_t offer_q;

  // accepted line moves, oldest first
  tsp_fifo #(
      .T    (tsp_slice_op_t),
      .DEPTH(MOVE_DEPTH)
  ) u_move_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (move_valid_i),
      .in_ready_o (move_room_o),
      .in_data_i  (move_i),
      .out_valid_o(move_valid),
      .out_ready_i(move_pop_o),
      .out_data_o (move_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, ready covers it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // A forward is taken on its own port with no answer and no wait for its
  // context, because S and D can be one slice and S's RELEASE waits for D to
  // drain.
  tsp_fifo #(
      .T    (tsp_slice_op_t),
      .DEPTH(FWD_DEPTH)
  ) u_fwd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fwd_valid_i),
      .in_ready_o (fwd_ready_o),
      .in_data_i  (fwd_i),
      .out_valid_o(fwd_valid),
      .out_ready_i(fwd_pop),
      .out_data_o (fwd_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, ready covers it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign fwd_queued_o = fwd_valid;

  // ==========================================================================
  // Source round robin
  // ==========================================================================

  assign src_valid = {held_valid_i, fwd_valid, move_valid};

  tsp_rr_arb #(
      .N(3)
  ) u_src_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_valid),
      .accept_i   (load && |src_valid),
      .grant_o    (src_grant),
      .grant_idx_o(src_idx)
  );

  always_comb begin
    unique case (src_idx)
      2'd1:    next_o = fwd_head;
      2'd2:    next_o = held_i;
      default: next_o = move_head;
    endcase
  end

  assign next_valid_o = |src_valid;

  // ==========================================================================
  // Offer register
  // ==========================================================================

  // The offer sits in a register, so the slice arbiter checks it one cycle
  // ahead, and it takes the next source's head as it leaves.
  assign load = !offer_valid_q || op_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_valid_q <= 1'b0;
      offer_held_q  <= 1'b0;
    end else if (load) begin
      offer_valid_q <= next_valid_o;
      offer_held_q  <= src_grant[2];
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      offer_q <= next_o;
    end
  end

  assign op_valid_o   = offer_valid_q;
  assign op_o         = offer_q;
  assign offer_held_o = offer_valid_q && offer_held_q;

  assign move_pop_o = load && src_grant[0];
  assign fwd_pop    = load && src_grant[1];
  assign held_pop_o = load && src_grant[2];
  // a pop of the held source that waits for no grant
  assign held_pop_free_o = !offer_valid_q && src_grant[2];

  `TSP_ASSERT_HANDSHAKE(Fwd_A, fwd_valid_i, fwd_ready_o, fwd_i)
  `TSP_ASSERT_HANDSHAKE(Op_A, op_valid_o, op_ready_i, op_o)
  `TSP_ASSERT(OfferFromOneSource_A, $onehot0(src_grant) && (|src_valid == |src_grant))
  `TSP_ASSERT(MoveWithRoom_A, move_valid_i |-> move_room_o)

endmodule
