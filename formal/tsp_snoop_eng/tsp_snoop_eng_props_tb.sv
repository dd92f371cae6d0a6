// ============================================================================
// tsp_snoop_eng_props_tb.sv : random run of the snoop engine properties
// ============================================================================

module tsp_snoop_eng_props_tb;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned NUM_PROPS = 5;
  localparam int unsigned NUM_ENTRIES = 2 * NUM_MSHR;
  localparam int unsigned ENTRY_W = $clog2(NUM_ENTRIES);

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = ~clk;

  // reset falls after time zero so that every flop sees its edge
  initial #1 rst_n = 1'b0;

  // ==========================================================================
  // Wrapper
  // ==========================================================================

  logic          mshr_snp_valid = 1'b0;
  tsp_snp_req_t  mshr_snp;
  logic          wbb_snp_valid = 1'b0;
  tsp_snp_req_t  wbb_snp;
  logic          srsp_valid;
  tsp_srsp_msg_t srsp;
  logic          snp_ready;
  logic          mshr_snp_ready;
  logic          wbb_snp_ready;
  logic          snp_valid;
  tsp_dn_msg_t   snp;
  logic          mshr_done_valid;
  logic          wbb_done_valid;
  tsp_snp_done_t done;

  tsp_snoop_eng_props u_props (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mshr_snp_valid_i (mshr_snp_valid),
      .mshr_snp_i       (mshr_snp),
      .wbb_snp_valid_i  (wbb_snp_valid),
      .wbb_snp_i        (wbb_snp),
      .srsp_valid_i     (srsp_valid),
      .srsp_i           (srsp),
      .snp_ready_i      (snp_ready),
      .mshr_snp_ready_o (mshr_snp_ready),
      .wbb_snp_ready_o  (wbb_snp_ready),
      .snp_valid_o      (snp_valid),
      .snp_o            (snp),
      .mshr_done_valid_o(mshr_done_valid),
      .wbb_done_valid_o (wbb_done_valid),
      .done_o           (done)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  logic mshr_ready_q;
  logic wbb_ready_q;

  always @(posedge clk) begin
    mshr_ready_q <= mshr_snp_ready;
    wbb_ready_q  <= wbb_snp_ready;
  end

  function automatic logic idle(int unsigned idx);
    return !u_props.open_q[idx] &&
        !(u_props.expect_q[0] && u_props.expect_idx_q[0] == ENTRY_W'(idx)) &&
        !(u_props.expect_q[1] && u_props.expect_idx_q[1] == ENTRY_W'(idx));
  endfunction

  function automatic tsp_snp_req_t random_req(tsp_snp_owner_e owner, int unsigned entry);
    tsp_snp_req_t req;
    req.tag.owner = owner;
    req.tag.entry = MSHR_ID_W'(entry);
    req.op        = ($urandom % 2) ? DN_SNP_INV : DN_SNP_SHR;
    // mostly one or two targets, sometimes many
    req.targets   = ($urandom % 4 == 0) ? tsp_core_vec_t'($urandom) :
        tsp_core_vec_t'(1 << ($urandom % NUM_CORES)) | tsp_core_vec_t'(1 << ($urandom % NUM_CORES));
    if (req.targets == '0) req.targets = 1;
    req.line = {$urandom, $urandom};
    return req;
  endfunction

  // a free-running stall lets requests pile up in the intake
  always @(negedge clk) begin
    int unsigned entry;
    int unsigned pick;
    cycle++;
    rst_n = !(cycle < 3 || cycle == 12000 || cycle == 21000 + ($urandom % 30));

    if (!rst_n || (mshr_snp_valid && mshr_ready_q)) mshr_snp_valid = 1'b0;
    if (!rst_n || (wbb_snp_valid && wbb_ready_q)) wbb_snp_valid = 1'b0;
    entry = $urandom % NUM_MSHR;
    if (rst_n && !mshr_snp_valid && ($urandom % 100) < 40 && idle(entry)) begin
      mshr_snp_valid = 1'b1;
      mshr_snp       = random_req(SNP_OWNER_MSHR, entry);
    end
    entry = $urandom % NUM_MSHR;
    if (rst_n && !wbb_snp_valid && ($urandom % 100) < 30 && idle(NUM_MSHR + entry)) begin
      wbb_snp_valid = 1'b1;
      wbb_snp       = random_req(SNP_OWNER_WBB, entry);
    end

    snp_ready  = ($urandom % 100) < 70;
    srsp_valid = 1'b0;
    srsp       = '0;
    pick       = $urandom % NUM_ENTRIES;
    if (rst_n && ($urandom % 100) < 80) begin
      for (int k = 0; k < NUM_ENTRIES; k++) begin
        int unsigned e;
        e = (pick + k) % NUM_ENTRIES;
        if (u_props.sent_q[e] && u_props.pending_q[e] != '0) begin
          int unsigned core;
          core = $urandom % NUM_CORES;
          while (!u_props.pending_q[e][core]) core = (core + 1) % NUM_CORES;
          srsp_valid            = 1'b1;
          srsp.src              = tsp_core_id_t'(core);
          srsp.snp_tag.owner    = (e >= NUM_MSHR) ? SNP_OWNER_WBB : SNP_OWNER_MSHR;
          srsp.snp_tag.entry    = MSHR_ID_W'(e % NUM_MSHR);
          srsp.has_data         = !u_props.dirty_q[e] && ($urandom % 100) < 30;
          srsp.poison           = tsp_poison_t'($urandom);
          srsp.data[63:0]       = {$urandom, $urandom};
          break;
        end
      end
    end
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  int unsigned hit_count[NUM_PROPS];
  string       prop_name[NUM_PROPS] = '{
      "SendOnce",
      "DoneAfterLastAck",
      "DoneEntry",
      "DoneOneOwner",
      "DoneHasData"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_props.send) hit_count[0]++;
      if (u_props.ack_last) hit_count[1]++;
      if (u_props.ack_last && $countones(u_props.req_q[u_props.ack_idx].targets) > 1) hit_count[2]++;
      if (wbb_done_valid) hit_count[3]++;
      if ((mshr_done_valid || wbb_done_valid) && done.has_data) hit_count[4]++;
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
    if (failed != 0) $error("snoop engine properties failed");
    $finish;
  end

endmodule
