// ============================================================================
// tb_arrays.sv : tag and data array test
// ============================================================================

module tb_arrays;

  import tsp_slice_pkg::TAG_WQ_DEPTH;
  import tsp_slice_pkg::DATA_WQ_DEPTH;

  localparam int unsigned NUM_BUILDS = 2;

  logic clk;
  bit   done  [NUM_BUILDS];
  int   passed[NUM_BUILDS];
  int   failed[NUM_BUILDS];

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // queue depths of the product
  tb_arrays_check #(
      .TAG_DEPTH (TAG_WQ_DEPTH),
      .DATA_DEPTH(DATA_WQ_DEPTH),
      .NAME      ("product queues")
  ) u_product (
      .clk_i   (clk),
      .done_o  (done[0]),
      .passed_o(passed[0]),
      .failed_o(failed[0])
  );

  // two-entry queues, which are full far more often
  tb_arrays_check #(
      .TAG_DEPTH (2),
      .DATA_DEPTH(2),
      .NAME      ("two-entry queues")
  ) u_short (
      .clk_i   (clk),
      .done_o  (done[1]),
      .passed_o(passed[1]),
      .failed_o(failed[1])
  );

  initial begin
    int total_passed;
    int total_failed;
    wait (done[0] && done[1]);
    total_passed = 0;
    total_failed = 0;
    for (int i = 0; i < NUM_BUILDS; i++) begin
      total_passed += passed[i];
      total_failed += failed[i];
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0) $fatal(1, "tb_arrays failed");
    $finish;
  end

endmodule
