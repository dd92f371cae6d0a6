// ============================================================================
// tb_common.sv : FIFO, arbiter, reset synchronizer and RAM tests
// ============================================================================

module tb_common;

  localparam int unsigned FIFO_DEPTH = 3;
  localparam int unsigned ARB_N = 5;
  localparam int unsigned NUM_CYCLES = 20000;

  // RAM shapes that reach flops and every macro choice of the wrapper, with and
  // without the flops at the pins
  localparam int unsigned NUM_RAMS = 11;
  localparam int unsigned RAM_DEPTHS[NUM_RAMS] = '{
      300,
      64,
      64,
      256,
      256,
      16,
      4096,
      256,
      4096,
      256,
      16
  };
  localparam int unsigned RAM_WIDTHS[NUM_RAMS] = '{
      70,
      600,
      1232,
      1200,
      576,
      32,
      16,
      32,
      576,
      1200,
      32
  };
  localparam bit RAM_PIN_REGS[NUM_RAMS] = '{0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1};

  typedef struct packed {
    logic [7:0]  tag;
    logic [15:0] value;
  } item_t;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // ==========================================================================
  // Devices
  // ==========================================================================

  logic fifo_in_valid, fifo_in_ready, fifo_out_valid, fifo_out_ready;
  item_t fifo_in_data, fifo_out_data;
  logic [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;

  tsp_fifo #(
      .T    (item_t),
      .DEPTH(FIFO_DEPTH)
  ) u_fifo (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (fifo_in_valid),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (fifo_in_data),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(fifo_out_ready),
      .out_data_o (fifo_out_data),
      .count_o    (fifo_count)
  );

  logic [ARB_N-1:0] arb_req, arb_grant;
  logic arb_accept;
  logic [$clog2(ARB_N)-1:0] arb_idx;

  tsp_rr_arb #(
      .N(ARB_N)
  ) u_arb (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .req_i      (arb_req),
      .accept_i   (arb_accept),
      .grant_o    (arb_grant),
      .grant_idx_o(arb_idx)
  );

  logic async_rst_n, sync_rst_n;

  tsp_rst_sync u_rst_sync (
      .clk_i (clk),
      .rst_ni(async_rst_n),
      .rst_no(sync_rst_n)
  );

  // two-port shapes: flops, and each register-file macro with more than one column
  localparam int unsigned NUM_RAMS_2P = 4;
  localparam int unsigned RAM_2P_DEPTHS[NUM_RAMS_2P] = '{16, 32, 64, 128};
  localparam int unsigned RAM_2P_WIDTHS[NUM_RAMS_2P] = '{64, 520, 100, 70};

  bit ram_run;
  int ram_passed[NUM_RAMS];
  int ram_failed[NUM_RAMS];
  int ram_2p_passed[NUM_RAMS_2P];
  int ram_2p_failed[NUM_RAMS_2P];

  for (genvar i = 0; i < NUM_RAMS; i++) begin : g_ram
    tb_common_ram #(
        .DEPTH  (RAM_DEPTHS[i]),
        .WIDTH  (RAM_WIDTHS[i]),
        .PIN_REG(RAM_PIN_REGS[i])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .run_i   (ram_run),
        .passed_o(ram_passed[i]),
        .failed_o(ram_failed[i])
    );
  end

  for (genvar i = 0; i < NUM_RAMS_2P; i++) begin : g_ram_2p
    tb_common_ram2p #(
        .DEPTH(RAM_2P_DEPTHS[i]),
        .WIDTH(RAM_2P_WIDTHS[i])
    ) u_check (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .run_i   (ram_run),
        .passed_o(ram_2p_passed[i]),
        .failed_o(ram_2p_failed[i])
    );
  end

  // ==========================================================================
  // Reference models
  // ==========================================================================

  item_t       fifo_model[$];
  int unsigned arb_last;

  // expected grant: first requester after the last accepted one
  function automatic int unsigned expected_grant(logic [ARB_N-1:0] req, int unsigned last);
    for (int unsigned k = 1; k <= ARB_N; k++) begin
      if (req[(last+k)%ARB_N]) return (last + k) % ARB_N;
    end
    return ARB_N;
  endfunction

  // ==========================================================================
  // Stimulus and checks
  // ==========================================================================

  initial begin
    int unsigned expect_grant;
    int unsigned sync_cycles;
    bit          fifo_stalled;

    passed = 0;
    failed = 0;
    rst_n = 1'b0;
    async_rst_n = 1'b0;
    fifo_in_valid = 1'b0;
    fifo_in_data = '0;
    fifo_out_ready = 1'b0;
    arb_req = '0;
    arb_accept = 1'b0;
    arb_last = ARB_N - 1;
    fifo_stalled = 1'b0;
    ram_run = 1'b0;
    repeat (3) @(posedge clk);
    #5 rst_n = 1'b1;

    // reset synchronizer: released on the second edge, asserted without a clock
    #2 async_rst_n = 1'b1;
    sync_cycles = 0;
    while (!sync_rst_n && sync_cycles < 10) begin
      @(posedge clk);
      #1 sync_cycles++;
    end
    check(sync_cycles == 2, $sformatf("reset released after %0d edges", sync_cycles));
    #3 async_rst_n = 1'b0;
    #1 check(!sync_rst_n, "reset asserted without a clock");
    @(posedge clk);
    #1 async_rst_n = 1'b1;

    ram_run = 1'b1;
    for (int cycle = 0; cycle < NUM_CYCLES; cycle++) begin
      @(negedge clk);
      if (!fifo_stalled) begin
        fifo_in_valid = ($urandom_range(0, 2) != 0);
        fifo_in_data  = item_t'($urandom);
      end
      fifo_out_ready = ($urandom_range(0, 2) != 0);
      arb_req = ARB_N'($urandom) & ARB_N'($urandom);
      arb_accept = (|arb_req) && ($urandom_range(0, 3) != 0);

      #1;
      check(int'(fifo_count) == fifo_model.size(), "fifo count");
      check(fifo_in_ready == (fifo_model.size() < FIFO_DEPTH), "fifo ready");
      check(fifo_out_valid == (fifo_model.size() != 0), "fifo valid");
      if (fifo_out_valid && fifo_model.size() != 0) begin
        check(fifo_out_data == fifo_model[0], "fifo data");
      end
      expect_grant = expected_grant(arb_req, arb_last);
      if (expect_grant == ARB_N) check(arb_grant == '0, "arb idle");
      else begin
        check(arb_grant == (ARB_N'(1) << expect_grant), "arb grant");
        check(32'(arb_idx) == expect_grant, "arb grant index");
      end

      @(posedge clk);
      fifo_stalled = fifo_in_valid && !fifo_in_ready;
      if (fifo_out_valid && fifo_out_ready) void'(fifo_model.pop_front());
      if (fifo_in_valid && fifo_in_ready) fifo_model.push_back(fifo_in_data);
      if (arb_accept && expect_grant != ARB_N) arb_last = expect_grant;
    end

    ram_run = 1'b0;
    repeat (2) @(posedge clk);
    for (int i = 0; i < NUM_RAMS; i++) begin
      check(ram_passed[i] > 1000, $sformatf("RAM %0d made only %0d reads", i, ram_passed[i]));
      passed += ram_passed[i];
      failed += ram_failed[i];
    end
    for (int i = 0; i < NUM_RAMS_2P; i++) begin
      check(ram_2p_passed[i] > 1000, $sformatf(
            "two-port RAM %0d made only %0d reads", i, ram_2p_passed[i]));
      passed += ram_2p_passed[i];
      failed += ram_2p_failed[i];
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_common failed");
    $finish;
  end

endmodule
