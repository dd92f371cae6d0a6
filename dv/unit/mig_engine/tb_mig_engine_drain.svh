// ============================================================================
// tb_mig_engine_drain.svh : drain poll spacing check and test
// ============================================================================

  // ==========================================================================
  // Drain poll spacing
  // ==========================================================================

  localparam int unsigned POLL_GAP_MIN = 8;
  localparam int unsigned POLL_GAP_MAX = 16;

  bit              poll_again[4];
  longint unsigned poll_answer_at[4];
  int              poll_gaps = 0;
  longint unsigned poll_gap_low = '1;
  longint unsigned poll_gap_high = 0;

  // A poll answered with done = 0 opens a wait, and the next poll of the
  // context that the engine offers closes it.
  always @(posedge clk) begin
    if (!rst_n) begin
      poll_again = '{default: 0};
    end else begin
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (op_valid[s] && op[s].op == MIG_DRAIN_POLL && poll_again[op[s].ctx]) begin
          longint unsigned gap;
          gap = cycle - poll_answer_at[op[s].ctx];
          poll_again[op[s].ctx] = 0;
          poll_gaps++;
          if (gap < poll_gap_low) poll_gap_low = gap;
          if (gap > poll_gap_high) poll_gap_high = gap;
          check(gap >= POLL_GAP_MIN,
                $sformatf("context %0d polls the drain again %0d cycles after done = 0", op[s].ctx,
                          gap));
        end
        if (rsp_valid[s] && rsp_ready[s] && rsp[s].op == MIG_DRAIN_POLL && !rsp[s].done) begin
          poll_again[rsp[s].ctx]     = 1;
          poll_answer_at[rsp[s].ctx] = cycle;
        end
      end
    end
  end

  // ==========================================================================
  // Test: one move at a time, each with a fixed number of refused polls
  // ==========================================================================

  // With a single move the operation port is free for its polls, so the
  // upper bound applies as well.
  task automatic test_drain_gap();
    int refused;
    refused      = 0;
    max_retire_polls = 0;
    op_ready_pct = 100;
    for (int k = 0; k < 6; k++) begin
      logic [35:0] page;
      page        = pick_page(40 + k, 8'($urandom));
      polls[page] = 2 + k;
      refused += 2 + k;
      cpls.delete();
      single_move(8'h70 + 8'(k), page, page[7:0] ^ 8'h21, 16, 4);
      wait_cpls(1);
      expect_cpl(8'h70 + 8'(k), CPL_OK, 32'(page[7:0]));
    end
    $display("  %0d polls after done = 0, %0d to %0d cycles after the answer", poll_gaps,
             poll_gap_low, poll_gap_high);
    check(poll_gaps == refused, $sformatf("%0d polls after done = 0, expected %0d", poll_gaps,
                                          refused));
    check(poll_gap_high <= POLL_GAP_MAX,
          $sformatf("a poll came %0d cycles after done = 0 with the port free", poll_gap_high));
  endtask
