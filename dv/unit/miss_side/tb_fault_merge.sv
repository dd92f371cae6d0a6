// ============================================================================
// tb_fault_merge.sv : slice fault merge unit test
// ============================================================================

module tb_fault_merge;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  localparam int unsigned NUM_CYCLES = 30000;
  localparam int unsigned DEPTH = 8;
  localparam int unsigned LOST_W = $clog2(NUM_FAULT_SRCS + 1);
  localparam tsp_slice_id_t SLICE_ID = 4'd11;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Device
  // ==========================================================================

  logic       [NUM_FAULT_SRCS-1:0] evt_valid;
  tsp_fault_t [NUM_FAULT_SRCS-1:0] evt;
  logic                            fault_valid;
  logic                            fault_ready;
  tsp_fault_t                      fault;
  logic                            lost;
  logic       [        LOST_W-1:0] lost_count;

  tsp_fault_merge #(
      .DEPTH(DEPTH)
  ) u_merge (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .slice_id_i        (SLICE_ID),
      .evt_valid_i       (evt_valid),
      .evt_i             (evt),
      .fault_valid_o     (fault_valid),
      .fault_ready_i     (fault_ready),
      .fault_o           (fault),
      .fault_lost_o      (lost),
      .fault_lost_count_o(lost_count)
  );

  // ==========================================================================
  // Reference: records in source order, dropped once the FIFO is full, and
  // correctable records dropped once it is half full
  // ==========================================================================

  tsp_fault_t expected      [$];
  int         lost_expected;
  int         dropped_total;
  int         logged_total;
  int         full_drops;
  int         ce_half_drops;
  int         ue_over_half;
  int         resets_done;

  function automatic tsp_fault_t random_record();
    tsp_fault_t f;
    f         = '0;
    f.kind    = tsp_fault_e'($urandom_range(0, 7));
    f.unit    = '1;  // replaced by the slice number
    f.from_io = 1'b0;
    f.core    = tsp_core_id_t'($urandom);
    f.part    = tsp_part_t'($urandom);
    f.line    = {18'($urandom), 32'($urandom)};
    return f;
  endfunction

  initial begin
    int pop_pct;
    int evt_pct;

    passed = 0;
    failed = 0;
    cycle = 0;
    lost_expected = 0;
    dropped_total = 0;
    logged_total = 0;
    full_drops = 0;
    ce_half_drops = 0;
    ue_over_half = 0;
    resets_done = 0;
    evt_valid = '0;
    evt = '0;
    fault_ready = 1'b0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    check(!fault_valid && !lost, "idle after reset");

    for (int c = 0; c < NUM_CYCLES; c++) begin
      int stored;
      int free_slots;
      int dropped;
      bit popped;
      if (c % 1000 == 0) begin
        pop_pct = $urandom_range(0, 100);
        evt_pct = $urandom_range(2, 50);
      end

      // reset with records held, then traffic in the first cycle after it
      if (resets_done == 0 && c >= NUM_CYCLES / 2 && expected.size() != 0) begin
        evt_valid = '0;
        rst_n = 1'b0;
        #1;
        check(!fault_valid && !lost, "outputs idle in reset");
        repeat (2) @(posedge clk);
        #1;
        rst_n = 1'b1;
        expected.delete();
        lost_expected = 0;
        resets_done++;
      end
      if (c >= NUM_CYCLES - 200) evt_pct = 0;

      // this cycle's records and ready
      for (int s = 0; s < NUM_FAULT_SRCS; s++) begin
        evt_valid[s] = ($urandom_range(0, 99) < evt_pct);
        evt[s]       = random_record();
      end
      fault_ready = ($urandom_range(0, 99) < pop_pct) || (c >= NUM_CYCLES - 200);
      #1;

      // the head leaves first in the model, but the slots it frees count only
      // from the next cycle
      stored = expected.size();
      popped = fault_valid && fault_ready;
      check(fault_valid == (stored != 0), "valid while records are held");
      if (fault_valid && stored != 0) begin
        tsp_fault_t e;
        e = expected[0];
        check(fault == e, $sformatf(
              "record out of order or wrong (kind %0d, expected %0d)", fault.kind, e.kind));
      end
      check(lost == (lost_expected != 0) && 32'(lost_count) == lost_expected, $sformatf(
            "lost pulse %0b count %0d, expected %0d", lost, lost_count, lost_expected));
      if (popped) void'(expected.pop_front());

      free_slots = DEPTH - stored;
      dropped = 0;
      for (int s = 0; s < NUM_FAULT_SRCS; s++) begin
        if (evt_valid[s]) begin
          bit ce;
          int held;
          ce   = evt[s].kind inside {FAULT_TAG_CE, FAULT_DATA_CE, FAULT_TT_CE};
          held = DEPTH - free_slots;
          if (ce && free_slots > 0 && held >= DEPTH / 2) begin
            dropped++;
            ce_half_drops++;
          end else if (free_slots > 0) begin
            tsp_fault_t f;
            if (!ce && held >= DEPTH / 2) ue_over_half++;
            f = evt[s];
            f.unit = {1'b0, SLICE_ID};
            expected.push_back(f);
            free_slots--;
            logged_total++;
          end else begin
            dropped++;
          end
        end
      end
      lost_expected = dropped;
      dropped_total += dropped;
      if (dropped != 0) full_drops++;
      @(posedge clk);
      #1;
      cycle++;
    end

    evt_valid = '0;
    repeat (2) @(posedge clk);
    #1;
    check(expected.size() == 0 && !fault_valid, "every record delivered");
    check(full_drops > 0, "records were dropped at least once");
    check(ce_half_drops > 0, "correctable records were dropped at half full");
    check(ue_over_half > 0, "other records were taken at half full or more");
    check(resets_done == 1, "one reset in traffic");
    $display("logged %0d, dropped %0d, correctable dropped at half full %0d, others taken past half %0d",
             logged_total, dropped_total, ce_half_drops, ue_over_half);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_fault_merge failed");
    $finish;
  end

endmodule
