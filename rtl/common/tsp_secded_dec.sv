// ============================================================================
// tsp_secded_dec.sv : Hsiao SECDED decoder and corrector
// ============================================================================

`include "tsp_assert.svh"

module tsp_secded_dec #(
    parameter  int unsigned DATA_W  = 64,
    localparam int unsigned CHECK_W = tsp_pkg::secded_check_bits(DATA_W),
    localparam int unsigned CODE_W  = DATA_W + CHECK_W
) (
    // check bits above the data bits
    input  logic [CODE_W-1:0] code_i,
    output logic [DATA_W-1:0] data_o,
    // one bit corrected
    output logic              ce_o,
    // two bits, or a syndrome that names no bit; data_o is then the stored data
    output logic              ue_o
);

  // ==========================================================================
  // Parity-check matrix
  // ==========================================================================

  localparam logic [DATA_W-1:0][CHECK_W-1:0] COLUMN =
      (DATA_W * CHECK_W)'(tsp_pkg::secded_matrix(DATA_W, CHECK_W, 1'b0));
  localparam logic [CHECK_W-1:0][DATA_W-1:0] CHECK_MASK =
      (CHECK_W * DATA_W)'(tsp_pkg::secded_matrix(DATA_W, CHECK_W, 1'b1));

  // ==========================================================================
  // Syndrome
  // ==========================================================================

  logic [ DATA_W-1:0] data;
  logic [CHECK_W-1:0] check;
  logic [CHECK_W-1:0] syndrome;
  logic [ DATA_W-1:0] flip;
  logic               check_bit_error;
  logic               odd_syndrome;

  assign data  = code_i[DATA_W-1:0];
  assign check = code_i[CODE_W-1:DATA_W];

  always_comb begin
    for (int unsigned j = 0; j < CHECK_W; j++) begin
      syndrome[j] = check[j] ^ (^(data & CHECK_MASK[j]));
    end
  end

  // ==========================================================================
  // Correction
  // ==========================================================================

  always_comb begin
    for (int unsigned i = 0; i < DATA_W; i++) begin
      flip[i] = (syndrome == COLUMN[i]);
    end
  end

  // A syndrome of weight one names a check bit. It is compared with each
  // weight-one value instead of taken from $onehot, whose two-state result
  // reads an unknown word (a RAM output in a cycle without a read) as 0 in
  // simulation, where the netlist may give either value.
  always_comb begin
    check_bit_error = 1'b0;
    for (int unsigned j = 0; j < CHECK_W; j++) begin
      check_bit_error |= (syndrome == CHECK_W'(1) << j);
    end
  end

  assign odd_syndrome = ^syndrome;
  assign data_o       = data ^ flip;
  assign ce_o         = odd_syndrome && (check_bit_error || (|flip));
  assign ue_o         = (syndrome != '0) && !ce_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  if (DATA_W > tsp_pkg::SECDED_MAX_DATA_W) begin : g_above_table
    $error("tsp_secded_dec: %0d data bits exceed the code table", DATA_W);
  end

  // This block has no clock, so its invariant is a deferred immediate check.
  always_comb begin
    if (!$isunknown(code_i)) begin
      FlagsExclusive_A :
      assert final (!(ce_o && ue_o))
      else $error("%m: ce and ue both set");
      OneFlip_A :
      assert final ($onehot0(flip))
      else $error("%m: more than one data bit flipped");
    end
  end
`endif

endmodule
