// ============================================================================
// tsp_replay_q_props_tb.sv : random run of the replay queue properties
// ============================================================================

module tsp_replay_q_props_tb;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  localparam int unsigned CYCLES = 30000;
  localparam int unsigned NUM_PROPS = 8;
  // few sets, so that requests meet on one
  localparam int unsigned NUM_TEST_SETS = 4;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  int   cycle = 0;

  always #5 clk = ~clk;

  // reset falls after time zero so that every flop sees its edge
  initial #1 rst_n = 1'b0;

  // ==========================================================================
  // Wrapper
  // ==========================================================================

  logic             enq_load;
  logic             enq_valid;
  tsp_slice_op_t    enq_op;
  tsp_dep_t         enq_dep;
  logic             done_valid;
  tsp_replay_id_t   done_id;
  tsp_set_t         cam_set;
  logic             mshr_retire_valid;
  tsp_mshr_retire_t mshr_retire;
  logic             wbb_retire_valid;
  tsp_wbb_id_t      wbb_retire_id;
  logic             wbb_snoop_done_valid;
  tsp_wbb_id_t      wbb_snoop_done_id;
  logic             out_ready;
  tsp_replay_id_t   free_id;
  logic             out_valid;
  tsp_slice_op_t    out_op;

  tsp_replay_q_props u_props (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .enq_load_i         (enq_load),
      .enq_valid_i        (enq_valid),
      .enq_op_i           (enq_op),
      .enq_dep_i          (enq_dep),
      .done_valid_i       (done_valid),
      .done_id_i          (done_id),
      .cam_set_i          (cam_set),
      .mshr_retire_valid_i(mshr_retire_valid),
      .mshr_retire_i      (mshr_retire),
      .wbb_retire_valid_i (wbb_retire_valid),
      .wbb_retire_id_i    (wbb_retire_id),
      .wbb_snoop_done_valid_i(wbb_snoop_done_valid),
      .wbb_snoop_done_id_i(wbb_snoop_done_id),
      .out_ready_i        (out_ready),
      .free_id_o          (free_id),
      .out_valid_o        (out_valid),
      .out_op_o           (out_op)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================

  function automatic tsp_slice_op_t random_op();
    tsp_slice_op_t op;
    op        = '0;
    op.kind   = tsp_op_kind_e'($urandom % 3);
    op.dest   = tsp_rsp_dest_e'(1 + $urandom % 2);
    op.src    = tsp_core_id_t'($urandom);
    op.txn_id = tsp_txn_id_t'($urandom);
    op.part   = tsp_part_t'($urandom);
    op.line   = {$urandom, $urandom};
    op.line[SET_W-1:0] = tsp_set_t'($urandom % NUM_TEST_SETS);
    op.strb   = {$urandom, $urandom};
    op.data[31:0] = $urandom;
    return op;
  endfunction

  function automatic tsp_dep_t random_dep(logic again);
    tsp_dep_t dep;
    dep.kind = tsp_dep_kind_e'(again ? 1 + $urandom % 3 : $urandom % 4);
    dep.id   = MSHR_ID_W'($urandom % 4);
    dep.met  = ($urandom % 100) < 10;
    return dep;
  endfunction

  // ops picked from the queue wait a few cycles before they finish or wait again
  int unsigned pipe_wait[NUM_REPLAY];

  always @(negedge clk) begin
    int unsigned pick;
    int unsigned again_slot;
    int unsigned done_slot;
    cycle++;
    rst_n = !(cycle < 3 || cycle == 11000 || cycle == 20000 + ($urandom % 40));

    enq_valid         = 1'b0;
    enq_op            = random_op();
    enq_dep           = random_dep(1'b0);
    done_valid        = 1'b0;
    done_id           = '0;
    cam_set           = tsp_set_t'($urandom % NUM_TEST_SETS);
    mshr_retire_valid = ($urandom % 100) < 20;
    mshr_retire       = '{id: tsp_mshr_id_t'($urandom % 4), err: ($urandom % 100) < 10,
                          waiter_valid: 1'b0, waiter: '0};
    // As in the MSHR, the waiter is a request that waits for this MSHR's fetch.
    for (int s = 0; s < NUM_REPLAY; s++) begin
      if (!mshr_retire.waiter_valid && u_props.held_q[s] && !u_props.woken_q[s] &&
          u_props.kind_q[s] == DEP_MSHR && u_props.dep_id_q[s] == mshr_retire.id &&
          $urandom % 2) begin
        mshr_retire.waiter_valid = 1'b1;
        mshr_retire.waiter       = tsp_replay_id_t'(s);
      end
    end
    wbb_retire_valid  = ($urandom % 100) < 20;
    wbb_retire_id     = tsp_wbb_id_t'($urandom % 4);
    wbb_snoop_done_valid = ($urandom % 100) < 20;
    wbb_snoop_done_id    = tsp_wbb_id_t'($urandom % 4);

    // one op of the pipeline finishes or waits again
    again_slot = NUM_REPLAY;
    done_slot  = NUM_REPLAY;
    pick       = $urandom % NUM_REPLAY;
    for (int k = 0; k < NUM_REPLAY; k++) begin
      int unsigned s;
      s = (pick + k) % NUM_REPLAY;
      if (u_props.held_q[s] && u_props.issued_q[s] && pipe_wait[s] == 0) begin
        if ($urandom % 2) done_slot = s;
        else again_slot = s;
        break;
      end
    end
    if (done_slot != NUM_REPLAY) begin
      done_valid = 1'b1;
      done_id    = tsp_replay_id_t'(done_slot);
    end
    if (again_slot != NUM_REPLAY) begin
      enq_valid           = 1'b1;
      enq_op              = u_props.op_q[again_slot];
      enq_op.replay       = 1'b1;
      enq_op.replay_id    = tsp_replay_id_t'(again_slot);
      enq_op.counted      = 1'b1;
      enq_dep             = random_dep(1'b1);
    end else if (($urandom % 100) < 45 && (u_props.held_q != '1)) begin
      enq_valid = 1'b1;
    end
    // the op of the pass is loaded whether or not it enters: a completing
    // replay, or a new request that does not wait
    enq_load = enq_valid || (($urandom % 100) < 50);
    if (!enq_valid && done_slot != NUM_REPLAY) begin
      enq_load         = 1'b1;
      enq_op           = u_props.op_q[done_slot];
      enq_op.replay    = 1'b1;
      enq_op.replay_id = tsp_replay_id_t'(done_slot);
    end

    out_ready = out_valid && (($urandom % 100) < 60);
    if (!rst_n) begin
      enq_load   = 1'b0;
      enq_valid  = 1'b0;
      done_valid = 1'b0;
      out_ready  = 1'b0;
    end
  end

  always @(posedge clk) begin
    for (int s = 0; s < NUM_REPLAY; s++) begin
      if (pipe_wait[s] != 0) pipe_wait[s]--;
    end
    if (out_valid && out_ready) pipe_wait[out_op.replay_id] = 2 + $urandom % 3;
  end

  // ==========================================================================
  // Report
  // ==========================================================================

  int unsigned hit_count[NUM_PROPS];
  string       prop_name[NUM_PROPS] = '{
      "FreeSlotIsFree",
      "FreeCountExact",
      "IssueOnlyReady",
      "ValidWhenReady",
      "OldestFirst",
      "ContentKept",
      "SetCheck",
      "OfferHeld"
  };

  always @(posedge clk) begin
    if (rst_n) begin
      if (enq_valid && !enq_op.replay) hit_count[0]++;
      if (done_valid) hit_count[1]++;
      if (out_valid && out_ready) hit_count[2]++;
      if ($countones(u_props.ready) > 1) hit_count[3]++;
      if (out_valid && out_ready && (u_props.before_q[out_op.replay_id] & u_props.held_q) != '0)
        hit_count[4]++;
      if (out_valid && out_ready && out_op.err) hit_count[5]++;
      if (u_props.set_waiting) hit_count[6]++;
      if (out_valid && !out_ready) hit_count[7]++;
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
    if (failed != 0) $error("replay queue properties failed");
    $finish;
  end

endmodule
