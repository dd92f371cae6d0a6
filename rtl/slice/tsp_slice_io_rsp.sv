// ============================================================================
// tsp_slice_io_rsp.sv : slice I/O response FIFO
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_io_rsp
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
#(
    parameter  int unsigned DEPTH   = IO_RSP_FIFO_DEPTH,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic                      clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // responses of the pipeline, the ingress and the page filter
    input  logic                      in_valid_i,
    input  tsp_io_rsp_t               in_data_i,
    // toward the I/O bridge
    output logic                      out_valid_o,
    input  logic                      out_ready_i,
    output tsp_io_rsp_t               out_data_o,
    output logic        [COUNT_W-1:0] count_o
);

  logic in_ready;

  tsp_fifo #(
      .T    (tsp_io_rsp_t),
      .DEPTH(DEPTH)
  ) u_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // writers hold a credit for every response, so the FIFO never refuses one
  `TSP_ASSERT(NeverRefused_A, in_valid_i |-> in_ready)
  `TSP_ASSERT(CountInRange_A, count_o <= COUNT_W'(DEPTH))
  `TSP_ASSERT_HANDSHAKE(Out_A, out_valid_o, out_ready_i, out_data_o)
  `TSP_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
