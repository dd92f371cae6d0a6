// ============================================================================
// tsp_secded_enc.sv : Hsiao SECDED encoder with poison
// ============================================================================

`include "tsp_assert.svh"

module tsp_secded_enc #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = tsp_pkg::secded_check_bits(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data_i,
    // store the word so that it reads back as uncorrectable
    input  logic              poison_i,
    // check bits above the data bits
    output logic [CODE_W-1:0] code_o
);

  // ==========================================================================
  // Parity-check matrix
  // ==========================================================================

  localparam logic [CHECK_W-1:0][DATA_W-1:0] CHECK_MASK =
      (CHECK_W * DATA_W)'(tsp_pkg::secded_matrix(DATA_W, CHECK_W, 1'b1));

  // Two flipped check bits give an even syndrome, which always decodes as uncorrectable.
  localparam logic [CHECK_W-1:0] POISON_FLIP = CHECK_W'(2'b11);

  // ==========================================================================
  // Check bits
  // ==========================================================================

  logic [CHECK_W-1:0] check;

  always_comb begin
    for (int unsigned j = 0; j < CHECK_W; j++) begin
      check[j] = ^(data_i & CHECK_MASK[j]);
    end
  end

  assign code_o = {check ^ (poison_i ? POISON_FLIP : '0), data_i};

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // The code needs 2^(CHECK_W-1) - CHECK_W odd columns of weight 3 or more.
  if ((1 << (CHECK_W - 1)) - CHECK_W < DATA_W) begin : g_too_wide
    $error("tsp_secded_enc: %0d check bits cannot cover %0d data bits", CHECK_W, DATA_W);
  end
  if (DATA_W > tsp_pkg::SECDED_MAX_DATA_W) begin : g_above_table
    $error("tsp_secded_enc: %0d data bits exceed the code table", DATA_W);
  end
`endif

endmodule
