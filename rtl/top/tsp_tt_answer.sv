// ============================================================================
// tsp_tt_answer.sv : translation table core answer FIFOs and credits
// ============================================================================

`include "tsp_assert.svh"

module tsp_tt_answer
  import tsp_pkg::*;
  import tsp_tt_pkg::*;
#(
    parameter int unsigned ANSWER_DEPTH = 4
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // lookups taken into the input registers, one credit each
    input  logic           [NUM_SLICES-1:0] take_i,
    output logic           [NUM_SLICES-1:0] credit_o,
    // answers leaving the compare stage
    input  logic           [NUM_SLICES-1:0] push_i,
    input  tsp_tt_answer_t                  answer_i,
    // answers to the slices
    output logic           [NUM_SLICES-1:0] core_answer_valid_o,
    input  logic           [NUM_SLICES-1:0] core_answer_ready_i,
    output tsp_tt_answer_t [NUM_SLICES-1:0] core_answer_o
);

  localparam int unsigned CREDIT_W = $clog2(ANSWER_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] FULL_CREDIT = CREDIT_W'(ANSWER_DEPTH);

  // A lookup is only taken while its slice's answer FIFO has room for every
  // lookup of that slice from the input register on, so answers never stall
  // the pipeline.
  logic [NUM_SLICES-1:0]               answer_pop;
  logic [NUM_SLICES-1:0]               answer_room;
  logic [NUM_SLICES-1:0][CREDIT_W-1:0] credit_q;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_answer
    logic [CREDIT_W-1:0] count;

    assign answer_pop[k] = core_answer_valid_o[k] && core_answer_ready_i[k];
    assign credit_o[k]   = (credit_q[k] != '0);

    // One select of the new count, so that synthesis builds no select with
    // an unknown default.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[k] <= FULL_CREDIT;
      end else if (take_i[k] != answer_pop[k]) begin
        credit_q[k] <= take_i[k] ? credit_q[k] - 1'b1 : credit_q[k] + 1'b1;
      end
    end

    tsp_fifo #(
        .T    (tsp_tt_answer_t),
        .DEPTH(ANSWER_DEPTH)
    ) u_answer_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (push_i[k]),
        .in_ready_o (answer_room[k]),
        .in_data_i  (answer_i),
        .out_valid_o(core_answer_valid_o[k]),
        .out_ready_i(core_answer_ready_i[k]),
        .out_data_o (core_answer_o[k]),
        .count_o    (count)
    );

    `TSP_ASSERT(AnswerRoom_A, push_i[k] |-> answer_room[k])
    `TSP_ASSERT(CreditCoversFifo_A, 32'(credit_q[k]) + 32'(count) <= ANSWER_DEPTH)
    `TSP_ASSERT(TakeHasCredit_A, take_i[k] |-> credit_o[k])
    `TSP_ASSERT_HANDSHAKE(AnswerHandshake_A, core_answer_valid_o[k], core_answer_ready_i[k],
                          core_answer_o[k])
  end

  `TSP_ASSERT_ONEHOT0(OnePush_A, push_i)

endmodule
