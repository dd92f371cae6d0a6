// ============================================================================
// tsp_slice_egress.sv : ordered DN FIFO for responses and snoops
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_egress
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_arb_pkg::*;
#(
    parameter  int unsigned DEPTH       = EGRESS_DEPTH,
    // stages that hold a response credit, T1..E in the slice
    parameter  int unsigned PIPE_STAGES = NUM_STAGES,
    // slots never taken by the other writers
    parameter  int unsigned RSP_RESERVE = EGRESS_RSP_RESERVE,
    localparam int unsigned CREDIT_W    = $clog2(DEPTH + 1)
) (
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // pipeline responses, E stage, covered by a credit taken at A
    input  logic                          rsp_valid_i,
    input  tsp_slice_rsp_t                rsp_i,
    output logic           [CREDIT_W-1:0] rsp_credit_o,
    // snoops
    input  logic                          snp_valid_i,
    output logic                          snp_ready_o,
    input  tsp_dn_msg_t                   snp_i,
    // translation table answers
    input  logic                          tt_valid_i,
    output logic                          tt_ready_o,
    input  tsp_tt_answer_t                tt_i,
    // ingress Error and Retry responses
    input  logic                          ing_valid_i,
    output logic                          ing_ready_o,
    input  tsp_slice_rsp_t                ing_i,
    // page filter Retry responses and SnpRename
    input  logic                          mig_valid_i,
    output logic                          mig_ready_o,
    input  tsp_dn_msg_t                   mig_i,
    // mesh DN
    output logic                          dn_valid_o,
    input  logic                          dn_ready_i,
    output tsp_dn_msg_t                   dn_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned NUM_SIDE = 4;
  localparam int unsigned SIDE_SNP = 0;
  localparam int unsigned SIDE_TT = 1;
  localparam int unsigned SIDE_ING = 2;
  localparam int unsigned SIDE_MIG = 3;
  localparam logic [CREDIT_W-1:0] FULL_COUNT = CREDIT_W'(DEPTH);
  localparam logic [CREDIT_W-1:0] RESERVE = CREDIT_W'(RSP_RESERVE);

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t ptr_next(ptr_t ptr);
    return (ptr == ptr_t'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  function automatic tsp_dn_msg_t rsp_to_dn(tsp_slice_rsp_t rsp);
    tsp_dn_msg_t msg;
    msg        = '0;
    msg.op     = rsp.op;
    msg.target = core_onehot(rsp.core);
    msg.txn_id = rsp.txn_id;
    msg.grant  = rsp.grant;
    msg.line   = rsp.line;
    msg.poison = rsp.poison;
    msg.data   = rsp.data;
    return msg;
  endfunction

  function automatic tsp_dn_msg_t tt_to_dn(tsp_tt_answer_t answer);
    tsp_dn_msg_t msg;
    msg        = '0;
    msg.op     = answer.err ? DN_ERROR : answer.retry ? DN_RETRY : DN_TT_RESP;
    msg.target = core_onehot(answer.core);
    msg.txn_id = answer.txn_id;
    msg.color  = (answer.err || answer.retry) ? '0 : answer.color;
    return msg;
  endfunction

  // ==========================================================================
  // Other writers
  // ==========================================================================

  // One of them enters per cycle, behind a response of the same cycle, and
  // only while more than the reserve is free.
  logic        [        NUM_SIDE-1:0] side_valid;
  logic        [        NUM_SIDE-1:0] side_grant;
  logic        [$clog2(NUM_SIDE)-1:0] side_idx;
  logic                               side_room;
  logic                               side_push;
  tsp_dn_msg_t                        side_msg;
  logic        [        CREDIT_W-1:0] count_q;
  logic        [        CREDIT_W-1:0] free_slots;
  logic                               pop;
  logic        [                 1:0] num_push;

  assign side_valid[SIDE_SNP] = snp_valid_i;
  assign side_valid[SIDE_TT] = tt_valid_i;
  assign side_valid[SIDE_ING] = ing_valid_i;
  assign side_valid[SIDE_MIG] = mig_valid_i;

  assign free_slots = FULL_COUNT - count_q;
  assign side_room = (free_slots > RESERVE);
  assign side_push = (|side_valid) && side_room;

  tsp_rr_arb #(
      .N(NUM_SIDE)
  ) u_side_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (side_valid),
      .accept_i   (side_push),
      .grant_o    (side_grant),
      .grant_idx_o(side_idx)
  );

  assign snp_ready_o = side_room && side_grant[SIDE_SNP];
  assign tt_ready_o  = side_room && side_grant[SIDE_TT];
  assign ing_ready_o = side_room && side_grant[SIDE_ING];
  assign mig_ready_o = side_room && side_grant[SIDE_MIG];

  always_comb begin
    unique case (side_idx)
      2'(SIDE_TT): side_msg = tt_to_dn(tt_i);
      2'(SIDE_ING): side_msg = rsp_to_dn(ing_i);
      2'(SIDE_MIG): side_msg = mig_i;
      default: side_msg = snp_i;
    endcase
  end

  // While another writer waits for room, the credit only shrinks, so the
  // pipeline drains and a steady stream of responses under DN backpressure
  // cannot starve snoops. It never drops below the responses in flight.
  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_d;
  logic [CREDIT_W-1:0] free_next;
  logic [CREDIT_W-1:0] credit_kept;

  assign free_next = FULL_COUNT - count_q + CREDIT_W'(pop) - CREDIT_W'(num_push);
  assign credit_kept = credit_q - CREDIT_W'(rsp_valid_i);
  assign credit_d    = ((|side_valid) && !side_room && (credit_kept < free_next)) ? credit_kept :
      free_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= FULL_COUNT;
    end else begin
      credit_q <= credit_d;
    end
  end

  assign rsp_credit_o = credit_q;

  // ==========================================================================
  // FIFO
  // ==========================================================================

  // held in registers, two writes per cycle
  tsp_dn_msg_t [DEPTH-1:0] entry_q;
  ptr_t                    wr_ptr_q;
  ptr_t                    rd_ptr_q;
  ptr_t                    side_ptr;

  assign pop      = dn_valid_o && dn_ready_i;
  assign side_ptr = rsp_valid_i ? ptr_next(wr_ptr_q) : wr_ptr_q;
  assign num_push = 2'(rsp_valid_i) + 2'(side_push);

  always_ff @(posedge clk_i) begin
    if (rsp_valid_i) begin
      entry_q[wr_ptr_q] <= rsp_to_dn(rsp_i);
    end
    if (side_push) begin
      entry_q[side_ptr] <= side_msg;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (side_push) begin
        wr_ptr_q <= ptr_next(side_ptr);
      end else if (rsp_valid_i) begin
        wr_ptr_q <= side_ptr;
      end
      if (pop) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      count_q <= count_q + CREDIT_W'(num_push) - CREDIT_W'(pop);
    end
  end

  assign dn_valid_o = (count_q != '0);
  assign dn_o       = entry_q[rd_ptr_q];

  // ==========================================================================
  // Assertions
  // ==========================================================================

  if (RSP_RESERVE >= DEPTH) begin : g_bad_reserve
    $error("RSP_RESERVE must leave room for the other writers");
  end

  // The arbiter takes its credit a cycle ahead, so a side write at the last
  // slot above the reserve can meet the ops in T1..E, the one in A and the
  // one that issues in the next cycle on the credit taken before that write.
  if (RSP_RESERVE < PIPE_STAGES + ROOM_LEAD_ISSUES) begin : g_short_reserve
    $error("RSP_RESERVE must cover the ops in A..E and the next issue");
  end

  `TSP_ASSERT(NoOverflow_A, ({1'b0, count_q} + (CREDIT_W + 1)'(num_push)) <= {1'b0, FULL_COUNT})
  `TSP_ASSERT(CountInRange_A, count_q <= FULL_COUNT)
  `TSP_ASSERT(RspWithinCredit_A, rsp_valid_i |-> (credit_q != '0))
  `TSP_ASSERT(CreditWithinFree_A, credit_q <= free_slots)
  `TSP_ASSERT(PointersAgree_A, (count_q == '0 || count_q == FULL_COUNT) == (wr_ptr_q == rd_ptr_q))
  `TSP_ASSERT(RspIsResponse_A, rsp_valid_i |-> !dn_is_snoop(rsp_i.op))
  `TSP_ASSERT(IngIsErrorOrRetry_A, ing_valid_i |-> (ing_i.op inside {DN_ERROR, DN_RETRY}))
  `TSP_ASSERT(SnpIsSnoop_A, snp_valid_i |-> dn_is_snoop(snp_i.op))
  `TSP_ASSERT(MigIsRetryOrRename_A, mig_valid_i |-> (mig_i.op inside {DN_RETRY, DN_SNP_RENAME}))
  `TSP_ASSERT(ResponseOneTarget_A, (dn_valid_o && !dn_is_snoop(dn_o.op)) |-> $onehot(dn_o.target))
  `TSP_ASSERT(SnoopHasTarget_A, (dn_valid_o && dn_is_snoop(dn_o.op)) |-> (dn_o.target != '0))
  `TSP_ASSERT_HANDSHAKE(Snp_A, snp_valid_i, snp_ready_o, snp_i)
  `TSP_ASSERT_HANDSHAKE(Tt_A, tt_valid_i, tt_ready_o, tt_i)
  `TSP_ASSERT_HANDSHAKE(Ing_A, ing_valid_i, ing_ready_o, ing_i)
  `TSP_ASSERT_HANDSHAKE(Mig_A, mig_valid_i, mig_ready_o, mig_i)
  `TSP_ASSERT_HANDSHAKE(Dn_A, dn_valid_o, dn_ready_i, dn_o)
  `TSP_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_i)
  `TSP_ASSERT_KNOWN(DnReadyKnown_A, dn_ready_i)

endmodule
