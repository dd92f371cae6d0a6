// ============================================================================
// tb_secded.sv : SECDED encoder and decoder test
// ============================================================================

module tb_secded;

  import tsp_pkg::*;

  localparam int unsigned NUM_WIDTHS = 2;

  bit start;
  bit done  [NUM_WIDTHS];
  int passed[NUM_WIDTHS];
  int failed[NUM_WIDTHS];

  // data words
  tb_secded_check #(
      .DATA_W (WORD_BITS),
      .CHECK_W(DATA_CHECK_W)
  ) u_data_word (
      .start_i (start),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  // tag ways
  tb_secded_check #(
      .DATA_W (TAG_ENTRY_W),
      .CHECK_W(TAG_CHECK_W)
  ) u_tag_way (
      .start_i (start),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  initial begin
    int total_passed;
    int total_failed;
    start = 1'b0;
    #10 start = 1'b1;
    wait (done[0] && done[1]);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < NUM_WIDTHS; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    // the decoder tests must have run: every pair of a 72-bit word alone is 2556 checks
    if (total_passed < 5000) begin
      total_failed++;
      $display("FAIL: only %0d checks ran", total_passed);
    end
    $display("SECDED (%0d,%0d) and (%0d,%0d)", DATA_CODE_W, WORD_BITS, TAG_CODE_W, TAG_ENTRY_W);
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_secded failed");
    $finish;
  end

endmodule
