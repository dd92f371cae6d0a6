// ============================================================================
// tsp_slice_egress_props.sv : egress order, credit and progress properties
// ============================================================================

module tsp_slice_egress_props
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_arb_pkg::*;
#(
    // the slice's setting unless a task sets a smaller one
    parameter  int unsigned DEPTH       = EGRESS_DEPTH,
    // pipeline stages that hold a response credit, T1..E in the slice
    parameter  int unsigned PIPE_STAGES = NUM_STAGES,
    parameter  int unsigned RSP_RESERVE = EGRESS_RSP_RESERVE,
    // cycles a side writer may wait while DN takes a message every cycle
    parameter  int unsigned WAIT_BOUND  = 17,
    localparam int unsigned CREDIT_W    = $clog2(DEPTH + 1)
) (
    input  logic           clk_i,
    input  logic           rst_ni,
    // pipeline model: an op issues at A and may respond at its last stage
    input  logic           issue_i,
    input  logic           respond_i,
    input  tsp_slice_rsp_t rsp_i,
    // other writers
    input  logic           snp_valid_i,
    input  tsp_dn_msg_t    snp_i,
    input  logic           tt_valid_i,
    input  tsp_tt_answer_t tt_i,
    input  logic           ing_valid_i,
    input  tsp_slice_rsp_t ing_i,
    input  logic           dn_ready_i,
    // tracked message choice
    input  logic           track_i,
    input  logic           track_side_i,
    // seen by the testbench
    output logic           snp_ready_o,
    output logic           tt_ready_o,
    output logic           ing_ready_o,
    output logic           dn_valid_o,
    output tsp_dn_msg_t    dn_o,
    output logic           rsp_valid_o,
    output logic           issue_o
);

  localparam int unsigned COUNT_W = CREDIT_W + 1;

  typedef enum logic [1:0] {
    KIND_RSP   = 2'd0,
    KIND_TT    = 2'd1,
    KIND_SNOOP = 2'd2
  } kind_e;

  // ==========================================================================
  // Expected DN messages
  // ==========================================================================

  function automatic tsp_dn_msg_t expect_rsp(tsp_slice_rsp_t rsp);
    tsp_dn_msg_t msg;
    msg             = '0;
    msg.op          = rsp.op;
    msg.target      = '0;
    msg.target[rsp.core] = 1'b1;
    msg.txn_id      = rsp.txn_id;
    msg.grant       = rsp.grant;
    msg.poison      = rsp.poison;
    msg.data        = rsp.data;
    return msg;
  endfunction

  function automatic tsp_dn_msg_t expect_tt(tsp_tt_answer_t answer);
    tsp_dn_msg_t msg;
    msg        = '0;
    msg.op     = answer.retry ? DN_RETRY : DN_TT_RESP;
    msg.target = '0;
    msg.target[answer.core] = 1'b1;
    msg.txn_id = answer.txn_id;
    msg.color  = answer.color;
    return msg;
  endfunction

  // Fields the interface defines for each kind of message.
  function automatic logic msg_match(tsp_dn_msg_t seen, tsp_dn_msg_t expected, kind_e kind);
    logic same;
    same = (seen.op == expected.op) && (seen.target == expected.target);
    unique case (kind)
      KIND_RSP: begin
        same &= (seen.txn_id == expected.txn_id) && (seen.grant == expected.grant) &&
            (seen.poison == expected.poison) && (seen.data == expected.data);
      end
      KIND_TT: begin
        same &= (seen.txn_id == expected.txn_id);
        if (expected.op == DN_TT_RESP) begin
          same &= (seen.color == expected.color);
        end
      end
      default: begin
        same = (seen == expected);
      end
    endcase
    return same;
  endfunction

  // ==========================================================================
  // Reset and input rules
  // ==========================================================================

  // Formal starts from an arbitrary state, so the first cycle is a reset.
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  logic           snp_stall_q;
  logic           tt_stall_q;
  logic           ing_stall_q;
  tsp_dn_msg_t    snp_held_q;
  tsp_tt_answer_t tt_held_q;
  tsp_slice_rsp_t ing_held_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_stall_q <= 1'b0;
      tt_stall_q  <= 1'b0;
      ing_stall_q <= 1'b0;
    end else begin
      snp_stall_q <= snp_valid_i && !snp_ready_o;
      tt_stall_q  <= tt_valid_i && !tt_ready_o;
      ing_stall_q <= ing_valid_i && !ing_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    snp_held_q <= snp_i;
    tt_held_q  <= tt_i;
    ing_held_q <= ing_i;
  end

  // ==========================================================================
  // Pipeline model
  // ==========================================================================

  // Ops in T1..E. As in the arbiter, the room of an issue is taken in the
  // cycle before from the credit, the ops in flight and the op issued then.
  logic [PIPE_STAGES-1:0] pipe_q;
  logic [   CREDIT_W-1:0] credit;
  logic [    COUNT_W-1:0] held;
  logic                   room_q;

  always_comb begin
    held = '0;
    for (int s = 0; s < PIPE_STAGES; s++) begin
      held = held + COUNT_W'(pipe_q[s]);
    end
  end

  assign issue_o = issue_i && room_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= 1'b0;
    end else begin
      room_q <= (held + COUNT_W'(issue_o) + 1'b1) <= COUNT_W'(credit);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else if (PIPE_STAGES == 1) begin
      pipe_q <= issue_o;
    end else begin
      pipe_q <= {pipe_q[PIPE_STAGES-2:0], issue_o};
    end
  end

  assign rsp_valid_o = pipe_q[PIPE_STAGES-1] && respond_i;

  // ==========================================================================
  // Design
  // ==========================================================================

  tsp_slice_egress #(
      .DEPTH      (DEPTH),
      .PIPE_STAGES(PIPE_STAGES),
      .RSP_RESERVE(RSP_RESERVE)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rsp_valid_i (rsp_valid_o),
      .rsp_i       (rsp_i),
      .rsp_credit_o(credit),
      .snp_valid_i (snp_valid_i),
      .snp_ready_o (snp_ready_o),
      .snp_i       (snp_i),
      .tt_valid_i  (tt_valid_i),
      .tt_ready_o  (tt_ready_o),
      .tt_i        (tt_i),
      .ing_valid_i (ing_valid_i),
      .ing_ready_o (ing_ready_o),
      .ing_i       (ing_i),
      // The page filter's writer stays idle here. It enters by the same
      // round robin and room rule as the others, which this harness checks.
      .mig_valid_i (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .mig_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .mig_i       ('0),
      .dn_valid_o  (dn_valid_o),
      .dn_ready_i  (dn_ready_i),
      .dn_o        (dn_o)
  );

  // ==========================================================================
  // Reference occupancy
  // ==========================================================================

  logic                 side_push;
  tsp_dn_msg_t          side_expected;
  kind_e                side_kind;
  logic                 pop;
  logic [  COUNT_W-1:0] count_q;
  logic [COUNT_W+1-1:0] count_next;

  assign pop       = dn_valid_o && dn_ready_i;
  assign side_push = (snp_valid_i && snp_ready_o) || (tt_valid_i && tt_ready_o) ||
      (ing_valid_i && ing_ready_o);
  assign count_next = (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(rsp_valid_o) +
      (COUNT_W + 1)'(side_push) - (COUNT_W + 1)'(pop);

  always_comb begin
    side_expected = snp_i;
    side_kind     = KIND_SNOOP;
    if (tt_valid_i && tt_ready_o) begin
      side_expected = expect_tt(tt_i);
      side_kind     = KIND_TT;
    end else if (ing_valid_i && ing_ready_o) begin
      side_expected = expect_rsp(ing_i);
      side_kind     = KIND_RSP;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= COUNT_W'(count_next);
    end
  end

  // ==========================================================================
  // Tracked message
  // ==========================================================================

  // One message, picked freely at entry, must leave after exactly the
  // messages that were ahead of it and carry what it entered with.
  logic                 tracking_q;
  logic [  COUNT_W-1:0] ahead_q;
  tsp_dn_msg_t          tracked_q;
  kind_e                tracked_kind_q;
  logic                 take_rsp;
  logic                 take_side;
  logic [  COUNT_W-1:0] ahead_at_entry;
  logic                 tracked_leaves;

  assign take_side = !tracking_q && track_i && side_push && (track_side_i || !rsp_valid_o);
  assign take_rsp  = !tracking_q && track_i && rsp_valid_o && !take_side;
  assign ahead_at_entry = count_q - COUNT_W'(pop) + COUNT_W'(take_side && rsp_valid_o);
  assign tracked_leaves = tracking_q && (ahead_q == '0) && pop;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q     <= 1'b0;
      ahead_q        <= '0;
      tracked_kind_q <= KIND_RSP;
    end else if (take_rsp || take_side) begin
      tracking_q     <= 1'b1;
      ahead_q        <= ahead_at_entry;
      tracked_kind_q <= take_side ? side_kind : KIND_RSP;
    end else if (tracked_leaves) begin
      tracking_q <= 1'b0;
    end else if (tracking_q && pop) begin
      ahead_q <= ahead_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_rsp || take_side) begin
      tracked_q <= take_side ? side_expected : expect_rsp(rsp_i);
    end
  end

  // ==========================================================================
  // Side writer waits
  // ==========================================================================

  logic [7:0] snp_wait_q;
  logic [7:0] tt_wait_q;
  logic [7:0] ing_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_wait_q <= '0;
      tt_wait_q  <= '0;
      ing_wait_q <= '0;
    end else begin
      snp_wait_q <= (snp_valid_i && !snp_ready_o && snp_wait_q != '1) ? snp_wait_q + 1'b1 : '0;
      tt_wait_q  <= (tt_valid_i && !tt_ready_o && tt_wait_q != '1) ? tt_wait_q + 1'b1 : '0;
      ing_wait_q <= (ing_valid_i && !ing_ready_o && ing_wait_q != '1) ? ing_wait_q + 1'b1 : '0;
    end
  end

  // ==========================================================================
  // Assumptions
  // ==========================================================================

  AsmResetFirst: assume property (@(posedge clk_i) started_q || !rst_ni);
  AsmSnpHold:
  assume property (@(posedge clk_i) !rst_ni || !snp_stall_q || (snp_valid_i && snp_i == snp_held_q));
  AsmTtHold:
  assume property (@(posedge clk_i) !rst_ni || !tt_stall_q || (tt_valid_i && tt_i == tt_held_q));
  // The TT's error answer is left out, because the order proof tracks TT answers as TtResp or Retry.
  AsmTtNoErr: assume property (@(posedge clk_i) !rst_ni || !tt_valid_i || !tt_i.err);
  AsmIngHold:
  assume property (@(posedge clk_i) !rst_ni || !ing_stall_q || (ing_valid_i && ing_i == ing_held_q));
  AsmSnpIsSnoop: assume property (@(posedge clk_i) !rst_ni || !snp_valid_i || dn_is_snoop(snp_i.op));
  AsmRspIsResponse: assume property (@(posedge clk_i) !rst_ni || !rsp_valid_o || !dn_is_snoop(rsp_i.op));
  AsmIngErrorRetry:
  assume property (@(posedge clk_i) !rst_ni || !ing_valid_i || ing_i.op inside {DN_ERROR, DN_RETRY});
`ifdef EGRESS_DN_ALWAYS_READY
  AsmDnReady: assume property (@(posedge clk_i) dn_ready_i);
`endif

  // ==========================================================================
  // Properties, one-expression form for the proofs
  // ==========================================================================

  // no message is dropped for lack of room
  NoOverflow: assert property (@(posedge clk_i) !rst_ni || count_next <= (COUNT_W + 1)'(DEPTH));
  // every response in flight has a free slot
  CreditCovered:
  assert property (@(posedge clk_i) !rst_ni || held <= COUNT_W'(DEPTH) - count_q);
  // the credit covers the responses in flight, and an issue one more
  CreditHeld: assert property (@(posedge clk_i) !rst_ni || held <= COUNT_W'(credit));
  IssueInCredit:
  assert property (@(posedge clk_i) !rst_ni || !issue_o || held + 1'b1 <= COUNT_W'(credit));
  // DN offers a message exactly while one is held
  ValidWhenHeld: assert property (@(posedge clk_i) !rst_ni || dn_valid_o == (count_q != '0));
`ifndef EGRESS_DN_ALWAYS_READY
`ifndef EGRESS_NO_TRACK
  // the tracked message is at the head when the messages ahead have left
  InOrder:
  assert property (@(posedge clk_i) !rst_ni || !(tracking_q && ahead_q == '0) ||
                   (dn_valid_o && msg_match(dn_o, tracked_q, tracked_kind_q)));
  // the tracked message is still held
  StillHeld: assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < count_q);
`endif
`else
  SnpProgress: assert property (@(posedge clk_i) !rst_ni || snp_wait_q < 8'(WAIT_BOUND));
  TtProgress: assert property (@(posedge clk_i) !rst_ni || tt_wait_q < 8'(WAIT_BOUND));
  IngProgress: assert property (@(posedge clk_i) !rst_ni || ing_wait_q < 8'(WAIT_BOUND));
`endif

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

`ifdef FORMAL
  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  // pointer sums without a modulo, both operands are below DEPTH
  function automatic logic [PTR_W:0] wrap(logic [PTR_W:0] sum);
    return (sum >= (PTR_W + 1)'(DEPTH)) ? sum - (PTR_W + 1)'(DEPTH) : sum;
  endfunction

  logic [PTR_W:0] tracked_slot;
  logic [PTR_W:0] write_slot;

  assign tracked_slot = wrap((PTR_W + 1)'(u_dut.rd_ptr_q) + (PTR_W + 1)'(ahead_q));
  assign write_slot   = wrap((PTR_W + 1)'(u_dut.rd_ptr_q) + (PTR_W + 1)'(count_q));

  HelpCount: assert property (@(posedge clk_i) !rst_ni || u_dut.count_q == count_q[CREDIT_W-1:0]);
  HelpRange: assert property (@(posedge clk_i) !rst_ni || count_q <= COUNT_W'(DEPTH));
  HelpPtrRange:
  assert property (@(posedge clk_i) !rst_ni ||
                   (32'(u_dut.rd_ptr_q) < DEPTH && 32'(u_dut.wr_ptr_q) < DEPTH));
  HelpPointers:
  assert property (@(posedge clk_i) !rst_ni || (PTR_W + 1)'(u_dut.wr_ptr_q) == write_slot);
`ifndef EGRESS_DN_ALWAYS_READY
`ifndef EGRESS_NO_TRACK
  HelpTrackedSlot:
  assert property (@(posedge clk_i) !rst_ni || !tracking_q ||
                   msg_match(u_dut.entry_q[tracked_slot[PTR_W-1:0]], tracked_q, tracked_kind_q));
`endif
`endif
`endif

  // ==========================================================================
  // Properties, concurrent form for simulation
  // ==========================================================================

`ifndef FORMAL
  int unsigned fail_count[8];

  NoOverflow_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (rsp_valid_o || side_push) |-> count_next <= (COUNT_W + 1)'(DEPTH))
  else fail_count[0]++;
  CreditCovered_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue_o |=> held <= COUNT_W'(DEPTH) - count_q)
  else fail_count[1]++;
  ValidWhenHeld_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q != '0) |-> dn_valid_o)
  else fail_count[2]++;
  NoValidWhenEmpty_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == '0) |-> !dn_valid_o)
  else fail_count[2]++;
  InOrder_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (tracking_q && ahead_q == '0) |-> dn_valid_o && msg_match(dn_o, tracked_q, tracked_kind_q))
  else fail_count[3]++;
  StillHeld_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (take_rsp || take_side) |=> tracking_q && ahead_q < count_q)
  else fail_count[4]++;
  SideProgress_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (snp_valid_i && !snp_ready_o && dn_ready_i) |-> ##[1:WAIT_BOUND] (snp_ready_o || !dn_ready_i))
  else fail_count[5]++;
  CreditHeld_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) held <= COUNT_W'(credit))
  else fail_count[6]++;
  IssueInCredit_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_o |-> held + 1'b1 <= COUNT_W'(credit))
  else fail_count[7]++;
`endif

endmodule
