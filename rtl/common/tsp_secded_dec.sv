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

  // Must match the column order of tsp_secded_enc.
  function automatic logic [CHECK_W-1:0] hsiao_column(int unsigned index);
    int unsigned found;
    int unsigned ones;
    found = 0;
    for (int unsigned weight = 3; weight <= CHECK_W; weight += 2) begin
      for (int unsigned value = 0; value < (1 << CHECK_W); value++) begin
        ones = 0;
        for (int unsigned bit_index = 0; bit_index < CHECK_W; bit_index++) begin
          ones += (value >> bit_index) & 1;
        end
        if (ones == weight) begin
          if (found == index) return CHECK_W'(value);
          found++;
        end
      end
    end
    return '0;
  endfunction

  function automatic logic [DATA_W-1:0][CHECK_W-1:0] columns();
    logic [DATA_W-1:0][CHECK_W-1:0] table_of_columns;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      table_of_columns[i] = hsiao_column(i);
    end
    return table_of_columns;
  endfunction

  function automatic logic [CHECK_W-1:0][DATA_W-1:0] check_masks();
    logic [CHECK_W-1:0][DATA_W-1:0] masks;
    logic [CHECK_W-1:0]             column;
    masks = '0;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      column = hsiao_column(i);
      for (int unsigned j = 0; j < CHECK_W; j++) begin
        masks[j][i] = column[j];
      end
    end
    return masks;
  endfunction

  localparam logic [DATA_W-1:0][CHECK_W-1:0] COLUMN = columns();
  localparam logic [CHECK_W-1:0][DATA_W-1:0] CHECK_MASK = check_masks();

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

  assign check_bit_error = $onehot(syndrome);
  assign odd_syndrome    = ^syndrome;
  assign data_o          = data ^ flip;
  assign ce_o            = odd_syndrome && (check_bit_error || (|flip));
  assign ue_o            = (syndrome != '0) && !ce_o;

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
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
