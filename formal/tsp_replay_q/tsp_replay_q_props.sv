// ============================================================================
// tsp_replay_q_props.sv : replay queue slot, order and wakeup properties
// ============================================================================

module tsp_replay_q_props
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             enq_load_i,
    input  logic             enq_valid_i,
    input  tsp_slice_op_t    enq_op_i,
    input  tsp_dep_t         enq_dep_i,
    input  logic             done_valid_i,
    input  tsp_replay_id_t   done_id_i,
    input  tsp_set_t         cam_set_i,
    input  logic             mshr_retire_valid_i,
    input  tsp_mshr_retire_t mshr_retire_i,
    input  logic             wbb_retire_valid_i,
    input  tsp_wbb_id_t      wbb_retire_id_i,
    input  logic             wbb_snoop_done_valid_i,
    input  tsp_wbb_id_t      wbb_snoop_done_id_i,
    input  logic             out_ready_i,
    // seen by the testbench
    output tsp_replay_id_t   free_id_o,
    output logic             out_valid_o,
    output tsp_slice_op_t    out_op_o
);

  localparam int unsigned N = NUM_REPLAY;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic [REPLAY_ID_W:0] free_count;
  logic                 cam_hit;

  tsp_replay_q u_dut (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enq_load_i         (enq_load_i),
      .enq_valid_i        (enq_valid_i),
      .enq_op_i           (enq_op_i),
      .enq_dep_i          (enq_dep_i),
      .done_valid_i       (done_valid_i),
      .done_id_i          (done_id_i),
      // the reference below has no drop, so none is made
      .drop_valid_i       (1'b0),
      .drop_id_i          ('0),
      .free_id_o          (free_id_o),
      .free_count_o       (free_count),
      .cam_set_i          (cam_set_i),
      .cam_hit_o          (cam_hit),
      .mshr_retire_valid_i(mshr_retire_valid_i),
      .mshr_retire_i      (mshr_retire_i),
      .wbb_retire_valid_i (wbb_retire_valid_i),
      .wbb_retire_id_i    (wbb_retire_id_i),
      .wbb_snoop_done_valid_i(wbb_snoop_done_valid_i),
      .wbb_snoop_done_id_i(wbb_snoop_done_id_i),
      .out_valid_o        (out_valid_o),
      .out_ready_i        (out_ready_i),
      .out_op_o           (out_op_o),
      /* verilator lint_off PINCONNECTEMPTY */  // the drain lines are not checked here
      .entry_valid_o      (),
      .entry_line_o       ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Reference slots
  // ==========================================================================

  // Rebuilt from the ports: which slots hold a request, which are in the
  // pipeline, which are woken, and which entered before which.
  logic          [N-1:0]        held_q;
  logic          [N-1:0]        issued_q;
  logic          [N-1:0]        woken_q;
  logic          [N-1:0]        err_q;
  tsp_dep_kind_e [N-1:0]        kind_q;
  tsp_mshr_id_t  [N-1:0]        dep_id_q;
  tsp_set_t      [N-1:0]        set_q;
  logic          [N-1:0][N-1:0] before_q;
  tsp_slice_op_t [N-1:0]        op_q;

  logic                         enq_new;
  logic                         enq_again;
  tsp_replay_id_t               enq_slot;
  logic                         enq_woken;
  logic                         pop;
  tsp_replay_id_t               pop_slot;
  logic          [N-1:0]        wake;
  logic          [N-1:0]        ready;
  logic          [N-1:0]        blocked;
  logic                         any_free;
  logic          [REPLAY_ID_W:0] free_seen;
  logic                         set_waiting;

  assign enq_new   = enq_valid_i && !enq_op_i.replay;
  assign enq_again = enq_valid_i && enq_op_i.replay;
  assign enq_slot  = enq_op_i.replay ? enq_op_i.replay_id : free_id_o;
  assign pop       = out_valid_o && out_ready_i;
  assign pop_slot  = out_op_o.replay_id;

  function automatic logic retire_hit(tsp_dep_kind_e kind, tsp_mshr_id_t id, logic mshr_valid,
                                      tsp_mshr_retire_t mshr, logic wbb_valid, tsp_wbb_id_t wbb,
                                      logic snoop_valid, tsp_wbb_id_t snoop);
    return (kind == DEP_MSHR && mshr_valid && mshr.id == id) ||
        (kind == DEP_WBB && wbb_valid && tsp_mshr_id_t'(wbb) == id) ||
        (kind == DEP_WBB_SNOOP && snoop_valid && tsp_mshr_id_t'(snoop) == id);
  endfunction

  always_comb begin
    enq_woken = enq_dep_i.kind == DEP_NONE || enq_dep_i.met ||
        retire_hit(enq_dep_i.kind, tsp_mshr_id_t'(enq_dep_i.id), mshr_retire_valid_i,
                   mshr_retire_i, wbb_retire_valid_i, wbb_retire_id_i, wbb_snoop_done_valid_i,
                   wbb_snoop_done_id_i);
    any_free    = 1'b0;
    free_seen   = '0;
    set_waiting = 1'b0;
    for (int i = 0; i < N; i++) begin
      wake[i] = retire_hit(kind_q[i], dep_id_q[i], mshr_retire_valid_i, mshr_retire_i,
                           wbb_retire_valid_i, wbb_retire_id_i, wbb_snoop_done_valid_i,
                           wbb_snoop_done_id_i);
      blocked[i] = 1'b0;
      for (int j = 0; j < N; j++) begin
        blocked[i] |= before_q[i][j] && held_q[j] && set_q[j] == set_q[i];
      end
      ready[i] = held_q[i] && !issued_q[i] && woken_q[i] && !blocked[i];
      any_free |= !held_q[i];
      free_seen = free_seen + (REPLAY_ID_W + 1)'(!held_q[i]);
      set_waiting |= held_q[i] && set_q[i] == cam_set_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q   <= '0;
      issued_q <= '0;
      woken_q  <= '0;
      err_q    <= '0;
      dep_id_q <= '0;
      set_q    <= '0;
      before_q <= '0;
      for (int i = 0; i < N; i++) begin
        kind_q[i] <= DEP_NONE;
      end
    end else begin
      for (int i = 0; i < N; i++) begin
        if (wake[i]) begin
          woken_q[i] <= 1'b1;
        end
        if (mshr_retire_valid_i && mshr_retire_i.err && mshr_retire_i.waiter_valid &&
            mshr_retire_i.waiter == tsp_replay_id_t'(i)) begin
          err_q[i] <= 1'b1;
        end
      end
      if (pop) begin
        issued_q[pop_slot] <= 1'b1;
      end
      if (done_valid_i) begin
        held_q[done_id_i]   <= 1'b0;
        issued_q[done_id_i] <= 1'b0;
        err_q[done_id_i]    <= 1'b0;
      end
      if (enq_valid_i) begin
        held_q[enq_slot]   <= 1'b1;
        issued_q[enq_slot] <= 1'b0;
        woken_q[enq_slot]  <= enq_woken;
        kind_q[enq_slot]   <= enq_dep_i.kind;
        dep_id_q[enq_slot] <= tsp_mshr_id_t'(enq_dep_i.id);
        set_q[enq_slot]    <= line_set(enq_op_i.line);
      end
      if (enq_new) begin
        err_q[enq_slot] <= 1'b0;
        for (int j = 0; j < N; j++) begin
          before_q[enq_slot][j] <= held_q[j] && (tsp_replay_id_t'(j) != enq_slot);
          before_q[j][enq_slot] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enq_valid_i) begin
      op_q[enq_slot] <= enq_op_i;
    end
  end

  // fields that leave as they entered
  function automatic logic op_match(tsp_slice_op_t seen, tsp_slice_op_t stored);
    tsp_slice_op_t a;
    tsp_slice_op_t b;
    a           = seen;
    b           = stored;
    a.replay    = 1'b0;
    b.replay    = 1'b0;
    a.replay_id = '0;
    b.replay_id = '0;
    a.err       = 1'b0;
    b.err       = 1'b0;
    return a == b;
  endfunction

  // the fields kept in flops, with the RAM's payload fields cleared
  function automatic tsp_slice_op_t op_head(tsp_slice_op_t op);
    tsp_slice_op_t head;
    head        = op;
    head.strb   = '0;
    head.poison = '0;
    head.data   = '0;
    return head;
  endfunction


  // ready in the previous cycle as well: the offer comes from a register, so
  // a request that becomes ready is offered one cycle later
  logic [N-1:0] ready_prev_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_prev_q <= '0;
    end else begin
      ready_prev_q <= ready;
    end
  end

  // The requests ready, for a cycle already, when the offer on the output
  // was made. The offer holds until it is taken, so a request that becomes
  // ready while it waits may be passed by that one offer.
  logic         offer_prev_q;
  logic         pop_prev_q;
  logic         offer_new;
  logic [N-1:0] start_ready;
  logic [N-1:0] start_ready_q;
  tsp_slice_op_t out_prev_q;

  assign offer_new   = out_valid_o && (!offer_prev_q || pop_prev_q);
  assign start_ready = offer_new ? (ready & ready_prev_q) : start_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_prev_q  <= 1'b0;
      pop_prev_q    <= 1'b0;
      start_ready_q <= '0;
    end else begin
      offer_prev_q  <= out_valid_o;
      pop_prev_q    <= pop;
      start_ready_q <= start_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    out_prev_q <= out_op_o;
  end

  // ==========================================================================
  // Reset and pipeline rules
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  AsmResetFirst: assume property (@(posedge clk_i) started_q || !rst_ni);
  // a new request only when a slot is free
  AsmEnqHasSlot: assume property (@(posedge clk_i) !rst_ni || !enq_new || any_free);
  // a replay that waits again, or completes, is one the queue issued
  AsmAgainIssued:
  assume property (@(posedge clk_i) !rst_ni || !enq_again ||
                   (held_q[enq_op_i.replay_id] && issued_q[enq_op_i.replay_id] &&
                    enq_dep_i.kind != DEP_NONE && enq_op_i.line == op_q[enq_op_i.replay_id].line));
  AsmDoneIssued:
  assume property (@(posedge clk_i) !rst_ni || !done_valid_i ||
                   (held_q[done_id_i] && issued_q[done_id_i]));
  AsmDoneNotAgain:
  assume property (@(posedge clk_i) !rst_ni || !(done_valid_i && enq_again &&
                                                 done_id_i == enq_op_i.replay_id));
  // every enqueue comes with the op's load, and a replay that is loaded waits
  // again or completes in the same cycle, as a replay in T3 does
  AsmEnqInLoad: assume property (@(posedge clk_i) !rst_ni || !enq_valid_i || enq_load_i);
  AsmLoadAgainEnds:
  assume property (@(posedge clk_i) !rst_ni || !(enq_load_i && enq_op_i.replay) || enq_again ||
                   (done_valid_i && done_id_i == enq_op_i.replay_id));
  AsmReadyWithValid: assume property (@(posedge clk_i) !rst_ni || !out_ready_i || out_valid_o);

  // ==========================================================================
  // Properties, one-expression form for the proofs
  // ==========================================================================

  // a new request never takes a slot that holds one
  FreeSlotIsFree: assert property (@(posedge clk_i) !rst_ni || !enq_new || !held_q[free_id_o]);
  FreeCountExact: assert property (@(posedge clk_i) !rst_ni || free_count == free_seen);
  // only a woken request with no older one of its set issues, and only once
  IssueOnlyReady: assert property (@(posedge clk_i) !rst_ni || !pop || ready[pop_slot]);
  // a woken request with no older one of its set is offered from the next cycle on
  ValidWhenReady:
  assert property (@(posedge clk_i) !rst_ni || !(|(ready & ready_prev_q)) || out_valid_o);
  // no younger request passes one that was ready a cycle earlier when its
  // offer was made
  OldestFirst:
  assert property (@(posedge clk_i) !rst_ni || !pop ||
                   ((before_q[pop_slot] & start_ready) == '0));
  // an offer that waits stays on the output unchanged until it is taken; the
  // payload fields come from the RAM and are compared in the simulation form,
  // and the fetch error flag is left out here, because the free MSHR retire
  // input may name the offered slot as the waiter of a failed fetch again
  OfferHeld:
  assert property (@(posedge clk_i) !rst_ni || !offer_prev_q || pop_prev_q ||
                   (out_valid_o && op_match(op_head(out_op_o), op_head(out_prev_q)) &&
                    out_op_o.replay_id == out_prev_q.replay_id));
  // the request leaves as it entered, with the fetch error of its MSHR
  // The payload fields sit in a RAM, whose words the proof does not reach,
  // so here they are left out; the simulation form below checks them.
  ContentKept:
  assert property (@(posedge clk_i) !rst_ni || !out_valid_o ||
                   (op_match(op_head(out_op_o), op_head(op_q[pop_slot])) && out_op_o.replay &&
                    out_op_o.err == err_q[pop_slot]));
  SetCheck: assert property (@(posedge clk_i) !rst_ni || cam_hit == set_waiting);

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

`ifdef FORMAL
  HelpValid: assert property (@(posedge clk_i) !rst_ni || u_dut.slot_valid == held_q);
  HelpIssued: assert property (@(posedge clk_i) !rst_ni || (u_dut.slot_issued & held_q) == issued_q);
  // the last enqueue took a free slot when new, and its own slot when a replay
  HelpPendNew:
  assert property (@(posedge clk_i) !rst_ni || !u_dut.took_q ||
                   (u_dut.pend_q && !u_dut.valid_q[u_dut.pend_slot_q]));
  HelpPendAgain:
  assert property (@(posedge clk_i) !rst_ni || !(u_dut.pend_q && !u_dut.took_q) ||
                   u_dut.valid_q[u_dut.pend_slot_q]);
  HelpIssuedFree: assert property (@(posedge clk_i) !rst_ni || (issued_q & ~held_q) == '0);
  HelpErr: assert property (@(posedge clk_i) !rst_ni || (u_dut.slot_err & held_q) == (err_q & held_q));
  HelpOffer:
  assert property (@(posedge clk_i) !rst_ni || !out_valid_o ||
                   (ready[u_dut.out_id_q] && (before_q[u_dut.out_id_q] & start_ready) == '0));

  for (genvar i = 0; i < N; i++) begin : g_help
    HelpWoken:
    assert property (@(posedge clk_i) !rst_ni || !held_q[i] || u_dut.slot_met[i] == woken_q[i]);
    HelpDep:
    assert property (@(posedge clk_i) !rst_ni || !held_q[i] ||
                     (u_dut.dep_kind_q[i] == kind_q[i] &&
                      tsp_mshr_id_t'(u_dut.dep_id_q[i]) == dep_id_q[i]));
    HelpSet:
    assert property (@(posedge clk_i) !rst_ni || !held_q[i] ||
                     (u_dut.set_q[i] == set_q[i] && set_q[i] == line_set(op_q[i].line)));
    tsp_slice_op_t dut_op;
    assign dut_op = u_dut.op_q[i];
    HelpOp:
    assert property (@(posedge clk_i) !rst_ni || !held_q[i] || op_match(dut_op, op_head(op_q[i])));

    for (genvar j = 0; j < N; j++) begin : g_pair
      HelpBefore:
      assert property (@(posedge clk_i) !rst_ni || !(held_q[i] && held_q[j]) ||
                       (u_dut.older_q[i][j] == before_q[i][j] &&
                        u_dut.older_same_q[i][j] == (before_q[i][j] && set_q[i] == set_q[j])));
      if (i != j) begin : g_order
        HelpBeforeOrder:
        assert property (@(posedge clk_i) !rst_ni || !(held_q[i] && held_q[j]) ||
                         (before_q[i][j] != before_q[j][i]));
      end
      // entry order is transitive
      HelpBeforeChain:
      assert property (@(posedge clk_i) !rst_ni || !(held_q[i] && held_q[j] && before_q[i][j]) ||
                       ((before_q[j] & held_q & ~before_q[i]) == '0));
    end
  end
`endif

  // ==========================================================================
  // Properties, concurrent form for simulation
  // ==========================================================================

`ifndef FORMAL
  int unsigned fail_count[8];

  FreeSlotIsFree_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) enq_new |-> !held_q[free_id_o])
  else fail_count[0]++;
  FreeCountExact_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (enq_new || done_valid_i) |=>
                   free_count == free_seen)
  else fail_count[1]++;
  IssueOnlyReady_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> ready[pop_slot] ##1
                   !ready[$past(pop_slot)])
  else fail_count[2]++;
  ValidWhenReady_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|(ready & ready_prev_q)) |-> out_valid_o)
  else fail_count[3]++;
  OldestFirst_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop |-> (before_q[pop_slot] & start_ready) == '0)
  else fail_count[4]++;
  OfferHeld_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_op_o))
  else fail_count[7]++;
  ContentKept_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop |-> op_match(out_op_o, op_q[pop_slot]) && out_op_o.err == err_q[pop_slot])
  else fail_count[5]++;
  SetCheck_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) set_waiting |-> cam_hit)
  else fail_count[6]++;
  NoFalseSetHit_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) !set_waiting |-> !cam_hit)
  else fail_count[6]++;
`endif

endmodule
