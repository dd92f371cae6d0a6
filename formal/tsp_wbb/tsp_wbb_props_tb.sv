// ============================================================================
// tsp_wbb_props_tb.sv : random run of the writeback buffer properties
// ============================================================================

module tsp_wbb_props_tb;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned NUM_PROPS = 8;
  // few lines, so that a line comes back while its old entry drains
  localparam int unsigned NUM_TEST_LINES = 12;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = ~clk;

  // reset falls after time zero so that every flop sees its edge
  initial #1 rst_n = 1'b0;

  // ==========================================================================
  // Wrapper
  // ==========================================================================

  logic            alloc_valid;
  tsp_wbb_alloc_t  alloc;
  logic            data_valid;
  tsp_wbb_id_t     data_id;
  tsp_line_data_t  data;
  tsp_poison_t     poison;
  tsp_line_t       lookup_line;
  logic            snp_ready;
  logic            snp_done_valid;
  tsp_snp_done_t   snp_done;
  logic            mem_wr_ready;
  logic            mem_wr_rsp_valid;
  tsp_mem_wr_rsp_t mem_wr_rsp;
  logic            free_valid;
  tsp_wbb_id_t     free_id;
  logic            lookup_hit;
  tsp_wbb_id_t     lookup_id;
  logic            retire_valid;
  tsp_wbb_id_t     retire_id;
  logic            snp_valid;
  tsp_snp_req_t    snp;
  logic            mem_wr_valid;
  tsp_mem_wr_req_t mem_wr;

  tsp_wbb_props u_props (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .alloc_valid_i     (alloc_valid),
      .alloc_i           (alloc),
      .data_valid_i      (data_valid),
      .data_id_i         (data_id),
      .data_i            (data),
      .poison_i          (poison),
      .lookup_line_i     (lookup_line),
      .snp_ready_i       (snp_ready),
      .snp_done_valid_i  (snp_done_valid),
      .snp_done_i        (snp_done),
      .mem_wr_ready_i    (mem_wr_ready),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid),
      .mem_wr_rsp_i      (mem_wr_rsp),
      .free_valid_o      (free_valid),
      .free_id_o         (free_id),
      .lookup_hit_o      (lookup_hit),
      .lookup_id_o       (lookup_id),
      .retire_valid_o    (retire_valid),
      .retire_id_o       (retire_id),
      .snp_valid_o       (snp_valid),
      .snp_o             (snp),
      .mem_wr_valid_o    (mem_wr_valid),
      .mem_wr_o          (mem_wr)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  // T2 looks up a line, T3 allocates it one cycle later if it missed.
  logic      looked_hit;
  tsp_line_t looked_line;

  always @(posedge clk) begin
    looked_hit  <= lookup_hit;
    looked_line <= lookup_line;
  end

  function automatic int unsigned pick_entry(logic [NUM_WBB-1:0] candidates);
    int unsigned start;
    start = $urandom % NUM_WBB;
    for (int k = 0; k < NUM_WBB; k++) begin
      if (candidates[(start + k) % NUM_WBB]) return (start + k) % NUM_WBB;
    end
    return NUM_WBB;
  endfunction

  always @(negedge clk) begin
    int unsigned e;
    logic [NUM_WBB-1:0] candidates;
    cycle++;
    rst_n = !(cycle < 3 || cycle == 11000 || cycle == 20000 + ($urandom % 30));

    alloc_valid = rst_n && free_valid && !looked_hit && !alloc_valid && ($urandom % 100) < 60;
    alloc       = '0;
    alloc.line  = looked_line;
    alloc.dirty = $urandom % 2;
    alloc.sharers = ($urandom % 3 == 0) ? '0 : tsp_core_vec_t'($urandom);
    alloc.owner_valid = $urandom % 2;
    alloc.owner = tsp_core_id_t'($urandom);
    alloc.part  = tsp_part_t'($urandom);
    lookup_line = tsp_line_t'(100 + $urandom % NUM_TEST_LINES);

    // victim data
    for (int i = 0; i < NUM_WBB; i++) candidates[i] = u_props.held_q[i] && u_props.data_wait_q[i];
    e          = pick_entry(candidates);
    data_valid = rst_n && e != NUM_WBB && ($urandom % 100) < 50;
    data_id    = tsp_wbb_id_t'(e);
    data       = {16{$urandom}};
    poison     = '0;

    // snoop completions
    for (int i = 0; i < NUM_WBB; i++) begin
      candidates[i] = u_props.held_q[i] && u_props.snp_sent_q[i] && u_props.snp_wait_q[i];
    end
    e              = pick_entry(candidates);
    snp_done_valid = rst_n && e != NUM_WBB && ($urandom % 100) < 40;
    snp_done       = '0;
    snp_done.id    = tsp_mshr_id_t'(e);
    snp_done.has_data = ($urandom % 100) < 30;
    snp_done.data  = {16{$urandom}};

    // write responses
    for (int i = 0; i < NUM_WBB; i++) begin
      candidates[i] = u_props.held_q[i] && u_props.write_sent_q[i] && !u_props.write_done_q[i];
    end
    e                = pick_entry(candidates);
    mem_wr_rsp_valid = rst_n && e != NUM_WBB && ($urandom % 100) < 40;
    mem_wr_rsp.id    = tsp_wbb_id_t'(e);
    mem_wr_rsp.err   = ($urandom % 100) < 5;

    snp_ready    = ($urandom % 100) < 60;
    mem_wr_ready = ($urandom % 100) < 60;
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  logic [NUM_WBB-1:0] line_held;

  always_comb begin
    for (int i = 0; i < NUM_WBB; i++) line_held[i] = u_props.line_q[i] == alloc.line;
  end

  int unsigned hit_count[NUM_PROPS];
  string       prop_name[NUM_PROPS] = '{
      "AllocFree",
      "LookupFinds",
      "LookupExact",
      "SnoopOnce",
      "WriteOnce",
      "RetireSettled",
      "OneEntryPerLine",
      "AllocUniqueLine"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_props.alloc_take && u_props.held_q != '0) hit_count[0]++;
      if (u_props.must_hit_line) hit_count[1]++;
      if (lookup_hit) hit_count[2]++;
      if (u_props.snp_send) hit_count[3]++;
      if (u_props.write_send) hit_count[4]++;
      if (retire_valid && u_props.dirty_q[retire_id]) hit_count[5]++;
      if ($countones(u_props.must_hit) > 1) hit_count[6]++;
      // a line allocated again while its old entry is still held
      if (alloc_valid && (u_props.held_q & line_held) != '0) hit_count[7]++;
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
    if (failed != 0) $error("writeback buffer properties failed");
    $finish;
  end

endmodule
