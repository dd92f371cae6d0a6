// ============================================================================
// tsp_fifo_props_tb.sv : random run of the FIFO properties
// ============================================================================

module tsp_fifo_props_tb;

  localparam int unsigned DEPTH = 3;
  localparam int unsigned DATA_W = 8;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam int unsigned CYCLES = 30000;
  localparam int unsigned NUM_PROPS = 5;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = ~clk;

  // reset falls after time zero so that every flop sees its edge
  initial #1 rst_n = 1'b0;

  logic               in_valid = 1'b0;
  logic [ DATA_W-1:0] in_data;
  logic               out_ready;
  logic               track;
  logic               in_ready;
  logic               out_valid;
  logic [ DATA_W-1:0] out_data;
  logic [COUNT_W-1:0] count;
  logic               in_ready_q;

  tsp_fifo_props #(
      .DEPTH (DEPTH),
      .DATA_W(DATA_W)
  ) u_props (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_data_i  (in_data),
      .out_ready_i(out_ready),
      .track_i    (track),
      .in_ready_o (in_ready),
      .out_valid_o(out_valid),
      .out_data_o (out_data),
      .count_o    (count)
  );

  always @(posedge clk) in_ready_q <= in_ready;

  // pressure changes every 1000 cycles
  always @(negedge clk) begin
    int unsigned rate;
    cycle++;
    rst_n = !(cycle < 3 || cycle == 9000 || cycle == 17000 + ($urandom % 20));
    rate  = ((cycle / 1000) % 3 == 0) ? 20 : ((cycle / 1000) % 3 == 1) ? 80 : 50;
    if (!rst_n || (in_valid && in_ready_q)) in_valid = 1'b0;
    if (rst_n && !in_valid && ($urandom % 100) < rate) begin
      in_valid = 1'b1;
      in_data  = DATA_W'($urandom);
    end
    out_ready = ($urandom % 100) < (100 - rate);
    track     = ($urandom % 100) < 50;
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  int unsigned hit_count[NUM_PROPS];
  string       prop_name[NUM_PROPS] = '{
      "CountExact",
      "ReadyWhenRoom",
      "ValidWhenHeld",
      "InOrder",
      "StillHeld"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_props.push && u_props.pop) hit_count[0]++;
      if (!in_ready) hit_count[1]++;
      if (out_valid && !out_ready) hit_count[2]++;
      if (u_props.tracking_q && u_props.ahead_q == '0 && u_props.pop) hit_count[3]++;
      if (u_props.take && u_props.count_q != '0) hit_count[4]++;
    end
  end

  initial begin
    int passed;
    int failed;
    passed = 0;
    failed = 0;
    wait (cycle == CYCLES);
    for (int p = 0; p < NUM_PROPS; p++) begin
      if (u_props.fail_count[p] == 0 && hit_count[p] != 0) begin
        passed++;
        $display("PASS %s (%0d triggers)", prop_name[p], hit_count[p]);
      end else begin
        failed++;
        $display("FAIL %s (%0d failures, %0d triggers)", prop_name[p], u_props.fail_count[p],
                 hit_count[p]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("FIFO properties failed");
    $finish;
  end

endmodule
