// ============================================================================
// tsp_slice_arb.sv : class round robin, set hazards and credits
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_arb
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_arb_pkg::*;
(
    input  logic                                                                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                                                init_done_i,
    // completion class
    input  logic                                                                cmp_valid_i,
    output logic                                                                cmp_ready_o,
    input  tsp_slice_op_t                                                       cmp_op_i,
    // request class: replays ahead of new requests
    input  logic                                                                rq_valid_i,
    output logic                                                                rq_ready_o,
    input  tsp_slice_op_t                                                       rq_op_i,
    input  logic                                                                in_valid_i,
    output logic                                                                in_ready_o,
    input  tsp_slice_op_t                                                       in_op_i,
    input  logic                                                                in_next_valid_i,
    input  tsp_slice_op_t                                                       in_next_op_i,
    // page filter entries and the check of the request-class candidate
    input  logic           [                 NUM_FILTER-1:0]                    ent_valid_i,
    input  tsp_page_t      [                 NUM_FILTER-1:0]                    ent_page_i,
    input  logic           [                 NUM_FILTER-1:0]                    ent_change_i,
    output logic                                                                req_cand_valid_o,
    output tsp_slice_op_t                                                       req_cand_op_o,
    output logic           [                 NUM_FILTER-1:0]                    req_cand_match_o,
    input  logic                                                                hold_hit_i,
    input  logic                                                                hold_ok_i,
    output logic                                                                hold_take_o,
    output logic                                                                rq_drop_valid_o,
    output tsp_replay_id_t                                                      rq_drop_id_o,
    // migration class
    input  logic                                                                mig_valid_i,
    output logic                                                                mig_ready_o,
    input  tsp_slice_op_t                                                       mig_op_i,
    input  logic                                                                mig_next_valid_i,
    input  tsp_slice_op_t                                                       mig_next_op_i,
    // write queues of the arrays
    input  logic           [                  NUM_BANKS-1:0][ TAG_WQ_CNT_W-1:0] tag_wq_count_i,
    input  logic           [                  NUM_BANKS-1:0][DATA_WQ_CNT_W-1:0] data_wq_count_i,
    input  logic           [                  NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_valid_i,
    input  tsp_set_t       [                  NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_set_i,
    // free resources
    input  logic           [            EGRESS_CREDIT_W-1:0]                    egress_credit_i,
    input  logic           [$clog2(IO_RSP_FIFO_DEPTH+1)-1:0]                    io_rsp_free_i,
    input  logic           [                    MSHR_ID_W:0]                    mshr_free_i,
    input  logic           [                     WBB_ID_W:0]                    wbb_free_i,
    input  logic           [                  REPLAY_ID_W:0]                    replay_free_i,
    // issue into T1
    output logic                                                                issue_valid_o,
    output tsp_slice_op_t                                                       issue_op_o,
    // I/O responses held by ops in T1..E
    output logic           [$clog2(IO_RSP_FIFO_DEPTH+1)-1:0]                    io_inflight_o
);

  typedef enum logic [1:0] {
    CLASS_CMP = 2'd0,
    CLASS_REQ = 2'd1,
    CLASS_MIG = 2'd2
  } class_e;

  // ==========================================================================
  // Candidate stages
  // ==========================================================================

  // Completions and replays are picked from 32 and 16 entries. Each pick
  // enters a two-entry stage first, so that the issue choice starts from flops.
  // The completion pick may change while it waits, so a pick is offered to a
  // stage only when it has room.
  logic          cmp_room;
  logic          cmp_valid;
  logic          cmp_ready;
  tsp_slice_op_t cmp_op;
  logic          cmp_tail_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the check ahead reads the line of the entry behind
  tsp_slice_op_t cmp_tail;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          rq_room;
  logic          rq_valid;
  logic          rq_ready;
  tsp_slice_op_t rq_op;
  logic          rq_tail_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the check ahead reads the line of the entry behind
  tsp_slice_op_t rq_tail;
  /* verilator lint_on UNUSEDSIGNAL */

  tsp_arb_stage u_cmp_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (cmp_valid_i),
      .in_ready_o  (cmp_room),
      .in_op_i     (cmp_op_i),
      .head_valid_o(cmp_valid),
      .head_o      (cmp_op),
      .tail_valid_o(cmp_tail_valid),
      .tail_o      (cmp_tail),
      .pop_i       (cmp_ready)
  );

  tsp_arb_stage u_rq_stage (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .in_valid_i  (rq_valid_i),
      .in_ready_o  (rq_room),
      .in_op_i     (rq_op_i),
      .head_valid_o(rq_valid),
      .head_o      (rq_op),
      .tail_valid_o(rq_tail_valid),
      .tail_o      (rq_tail),
      .pop_i       (rq_ready)
  );

  assign cmp_ready_o = cmp_valid_i && cmp_room;
  assign rq_ready_o  = rq_valid_i && rq_room;

  // ==========================================================================
  // In-flight ops, T1..E
  // ==========================================================================

  flight_t [NUM_STAGES-1:0] flight_q;
  flight_t                  issue_flight;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[NUM_STAGES-2:0], issue_flight};
    end
  end

  // ==========================================================================
  // Reservations held in flight
  // ==========================================================================

  held_t held;

  tsp_arb_held u_held (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .enter_i    (issue_flight),
      .leave_tag_i(flight_q[LAST_TAG_STAGE]),
      .leave_all_i(flight_q[NUM_STAGES-1]),
      .held_o     (held)
  );

  logic [EGRESS_CREDIT_W-1:0]                  core_held;
  logic [       IO_CNT_W-1:0]                  io_held;
  logic [        MSHR_ID_W:0]                  req_held;
  logic [         WBB_ID_W:0]                  wbb_held;
  logic [      REPLAY_ID_W:0]                  new_held;
  logic [      NUM_BANKS-1:0][STAGE_CNT_W-1:0] data_held;

  assign core_held = held.core;
  assign io_held   = held.io;
  assign req_held  = held.req;
  assign wbb_held  = held.wbb;
  assign new_held  = held.fresh;
  assign data_held = held.data;

  assign io_inflight_o = io_held;

  // ==========================================================================
  // Resources for the next issue
  // ==========================================================================

  room_t [          1:0]                    room_now;
  logic  [NUM_BANKS-1:0]                    tag_room_now;
  logic  [NUM_BANKS-1:0][TAG_WRITE_STAGE:0] tag_bank_ops;

  tsp_arb_room u_room (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flight_i       (flight_q),
      .held_i         (held),
      .tag_wq_count_i (tag_wq_count_i),
      .data_wq_count_i(data_wq_count_i),
      .egress_credit_i(egress_credit_i),
      .io_rsp_free_i  (io_rsp_free_i),
      .mshr_free_i    (mshr_free_i),
      .wbb_free_i     (wbb_free_i),
      .replay_free_i  (replay_free_i),
      .room_o         (room_now),
      .tag_room_o     (tag_room_now),
      .tag_bank_ops_o (tag_bank_ops)
  );

  /* verilator lint_off UNUSEDSIGNAL */  // the checks read a few fields of each record
  function automatic logic room_ok(flight_t cand, flight_t last, room_t [1:0] room,
                                   logic [NUM_BANKS-1:0] tag_room);
    tsp_bank_t bank;
    logic      same_bank;
    logic      ok;
    bank      = cand.set[BANK_W-1:0];
    same_bank = last.valid && last.set[BANK_W-1:0] == bank;
    ok        = tag_room[bank] && room[same_bank && last.data_wr].data[bank];
    if (cand.dest == DEST_CORE) begin
      ok &= room[last.valid && last.dest == DEST_CORE].core;
    end
    if (cand.dest == DEST_IO) begin
      ok &= room[last.valid && last.dest == DEST_IO].io;
    end
    if (cand.req_class) begin
      ok &= room[last.valid && last.req_class].req;
    end
    if (cand.req_new) begin
      ok &= room[last.valid && last.req_new].fresh;
    end
    if (cand.wbb_class) begin
      ok &= room[last.valid && last.wbb_class].wbb;
    end
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Set hazards for the next issue
  // ==========================================================================

  // A set is busy while an op to it is in T1, whatever the op writes, then
  // while a data write of the op is still to queue or queued. A tag row needs
  // no wait, because the tag array hands a read of the set the row written up
  // to its T2, or the newest queued row. The terms are taken for each candidate one
  // cycle ahead, for the stage each op will be in then, and the issue cycle
  // adds the op issued at the last edge. A data write that leaves its queue
  // meanwhile keeps its set busy one cycle longer.
  /* verilator lint_off UNUSEDSIGNAL */  // the check reads the set of the record
  function automatic logic set_free(hazard_t hazard, tsp_set_t set, flight_t last);
    return !(|hazard) && !(last.valid && last.set == set);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // filter entries of the page, corrected in the issue cycle for every entry
  // that changed at the last edge
  function automatic logic [NUM_FILTER-1:0] page_match(tsp_page_t page,
                                                       logic [NUM_FILTER-1:0] valid,
                                                       tsp_page_t [NUM_FILTER-1:0] pages);
    logic [NUM_FILTER-1:0] match;
    for (int e = 0; e < NUM_FILTER; e++) begin
      match[e] = valid[e] && pages[e] == page;
    end
    return match;
  endfunction

  // ==========================================================================
  // Checks per class
  // ==========================================================================

  // Each class offers a registered candidate. Its check is taken in the cycle
  // before, for the op that will then be offered: the head if it stays, or
  // the entry that replaces it if the head leaves now.
  localparam int unsigned NUM_CANDS = 4;
  localparam int unsigned CAND_CMP = 0;
  localparam int unsigned CAND_RQ = 1;
  localparam int unsigned CAND_IN = 2;
  localparam int unsigned CAND_MIG = 3;

  logic                  in_load;
  logic                  mig_load;
  logic                  cmp_checked_q;
  logic                  rq_checked_q;
  hazard_t               cmp_hazard_q;
  hazard_t               rq_hazard_q;
  hazard_t               in_hazard_q;
  hazard_t               mig_hazard_q;
  logic [NUM_FILTER-1:0] rq_match_q;
  logic [NUM_FILTER-1:0] in_match_q;

  // both forms are taken, [0] for the head that stays and [1] for the entry
  // that replaces it, and the grant only picks one
  tsp_set_t [NUM_CANDS-1:0][1:0] cand_set;
  hazard_t  [NUM_CANDS-1:0][1:0] cand_hazard;
  logic     [NUM_FILTER-1:0]     rq_match_now;
  logic     [NUM_FILTER-1:0]     rq_next_match;
  logic     [NUM_FILTER-1:0]     in_match_now;
  logic     [NUM_FILTER-1:0]     in_next_match;

  assign in_load  = in_ready_o || !in_valid_i;
  assign mig_load = mig_ready_o || !mig_valid_i;

  assign cand_set[CAND_CMP] = {line_set(cmp_tail.line), line_set(cmp_op.line)};
  assign cand_set[CAND_RQ]  = {line_set(rq_tail.line), line_set(rq_op.line)};
  assign cand_set[CAND_IN]  = {line_set(in_next_op_i.line), line_set(in_op_i.line)};
  assign cand_set[CAND_MIG] = {line_set(mig_next_op_i.line), line_set(mig_op_i.line)};

  for (genvar c = 0; c < NUM_CANDS; c++) begin : g_cand
    for (genvar f = 0; f < 2; f++) begin : g_form
      tsp_arb_set_hazard #(
          .AHEAD(1)
      ) u_hazard (
          .set_i          (cand_set[c][f]),
          .flight_i       (flight_q),
          .data_wq_valid_i(data_wq_valid_i),
          .data_wq_set_i  (data_wq_set_i),
          .hazard_o       (cand_hazard[c][f])
      );
    end
  end

  always_comb begin
    rq_next_match = page_match(line_page(rq_checked_q ? rq_tail.line : rq_op.line), ent_valid_i,
                               ent_page_i);
    in_next_match = page_match(line_page(in_next_op_i.line), ent_valid_i, ent_page_i);
  end

  // A head that stays keeps its match, corrected for the entries that changed
  // at the last edge. The same correction serves the issue check.
  always_comb begin
    rq_match_now = rq_match_q;
    in_match_now = in_match_q;
    for (int e = 0; e < NUM_FILTER; e++) begin
      if (ent_change_i[e]) begin
        rq_match_now[e] = ent_valid_i[e] && ent_page_i[e] == line_page(rq_op.line);
        in_match_now[e] = ent_valid_i[e] && ent_page_i[e] == line_page(in_op_i.line);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_checked_q <= 1'b0;
      rq_checked_q  <= 1'b0;
      cmp_hazard_q  <= '0;
      rq_hazard_q   <= '0;
      in_hazard_q   <= '0;
      mig_hazard_q  <= '0;
      rq_match_q    <= '0;
      in_match_q    <= '0;
    end else begin
      // an entry that enters an empty head is checked in its first cycle there
      cmp_checked_q <= cmp_ready ? cmp_tail_valid : cmp_valid;
      rq_checked_q  <= rq_ready ? rq_tail_valid : rq_valid;
      cmp_hazard_q  <= cand_hazard[CAND_CMP][cmp_ready];
      rq_hazard_q   <= cand_hazard[CAND_RQ][rq_ready];
      in_hazard_q   <= cand_hazard[CAND_IN][in_load];
      mig_hazard_q  <= cand_hazard[CAND_MIG][mig_load];
      rq_match_q    <= (rq_ready || !rq_checked_q) ? rq_next_match : rq_match_now;
      in_match_q    <= in_load ? in_next_match : in_match_now;
    end
  end

  flight_t               last;
  logic                  use_replay;
  tsp_slice_op_t         req_op;
  hazard_t               req_hazard;
  logic                  req_checked;
  logic [NUM_FILTER-1:0] req_match_now;
  flight_t               cmp_flight;
  flight_t               req_flight;
  flight_t               mig_flight;
  logic                  cmp_ok;
  logic                  req_ok;
  logic                  mig_ok;

  // the op issued at the last edge
  assign last = flight_q[0];

  // a waiting replay always goes ahead of new requests
  assign use_replay  = rq_valid;
  assign req_op      = use_replay ? rq_op : in_op_i;
  assign req_hazard  = use_replay ? rq_hazard_q : in_hazard_q;
  assign req_checked = use_replay ? rq_checked_q : in_valid_i;
  assign req_match_now = use_replay ? rq_match_now : in_match_now;

  assign cmp_flight = op_flight(cmp_op);
  assign req_flight = op_flight(req_op);
  assign mig_flight = op_flight(mig_op_i);

  // A request for a filtered page takes the slot without a pipeline pass,
  // whatever the hazards and credits, when the filter can hold or retry it.
  assign cmp_ok = init_done_i && cmp_valid && cmp_checked_q &&
      set_free(cmp_hazard_q, cmp_flight.set, last) &&
      room_ok(cmp_flight, last, room_now, tag_room_now);
  assign req_ok = init_done_i && req_checked &&
      (hold_hit_i ? hold_ok_i :
       set_free(req_hazard, req_flight.set, last) &&
       room_ok(req_flight, last, room_now, tag_room_now));
  assign mig_ok = init_done_i && mig_valid_i &&
      set_free(mig_hazard_q, mig_flight.set, last) &&
      room_ok(mig_flight, last, room_now, tag_room_now);

  assign req_cand_valid_o = rq_valid || in_valid_i;
  assign req_cand_op_o    = req_op;
  assign req_cand_match_o = req_match_now;

  // ==========================================================================
  // Class round robin
  // ==========================================================================

  logic [2:0] class_grant;

  tsp_rr_arb #(
      .N(3)
  ) u_class_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      ({mig_ok, req_ok, cmp_ok}),
      .accept_i   (|class_grant),
      .grant_o    (class_grant),
      /* verilator lint_off PINCONNECTEMPTY */  // the one-hot grant selects the op
      .grant_idx_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign hold_take_o     = class_grant[CLASS_REQ] && hold_hit_i;
  assign rq_drop_valid_o = hold_take_o && use_replay;
  assign rq_drop_id_o    = rq_op.replay_id;
  assign issue_valid_o   = |class_grant && !hold_take_o;
  assign cmp_ready       = class_grant[CLASS_CMP];
  assign rq_ready        = class_grant[CLASS_REQ] && use_replay;
  assign in_ready_o      = class_grant[CLASS_REQ] && !use_replay;
  assign mig_ready_o     = class_grant[CLASS_MIG];

  // The op and its record are picked with the one-hot grant, an AND-OR.
  always_comb begin
    issue_flight = (cmp_flight & {$bits(flight_t){class_grant[CLASS_CMP]}}) |
        (req_flight & {$bits(flight_t){class_grant[CLASS_REQ] && !hold_hit_i}}) |
        (mig_flight & {$bits(flight_t){class_grant[CLASS_MIG]}});
    issue_op_o = (cmp_op & {$bits(tsp_slice_op_t){class_grant[CLASS_CMP]}}) |
        (req_op & {$bits(tsp_slice_op_t){class_grant[CLASS_REQ]}}) |
        (mig_op_i & {$bits(tsp_slice_op_t){class_grant[CLASS_MIG]}});
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  held_t held_sum;

  always_comb begin
    held_sum = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      if (flight_q[s].valid) begin
        held_sum.core += EGRESS_CREDIT_W'(flight_q[s].dest == DEST_CORE);
        held_sum.io += IO_CNT_W'(flight_q[s].dest == DEST_IO);
        if (flight_q[s].data_wr) begin
          held_sum.data[flight_q[s].set[BANK_W-1:0]] += 1'b1;
        end
        if (s <= LAST_TAG_STAGE) begin
          held_sum.req += (MSHR_ID_W + 1)'(flight_q[s].req_class);
          held_sum.wbb += (WBB_ID_W + 1)'(flight_q[s].wbb_class);
          held_sum.fresh += (REPLAY_ID_W + 1)'(flight_q[s].req_new);
        end
      end
    end
  end

  `TSP_ASSERT(HeldCountsExact_A, held == held_sum)

  // Every issued op passes the checks taken directly from the current state,
  // so a check taken a cycle early that missed a change fails here at once.
  /* verilator lint_off UNUSEDSIGNAL */  // the checks read a few fields of the op
  function automatic logic issue_check_now(tsp_slice_op_t op);
    flight_t   flight;
    tsp_bank_t bank;
    logic      ok;
    flight = op_flight(op);
    bank   = flight.set[BANK_W-1:0];
    ok     = tag_queue_room(tag_wq_count_i[bank], tag_bank_ops[bank]);
    ok &= (32'(data_wq_count_i[bank]) + 32'(data_held[bank]) + 1) <= DATA_WQ_DEPTH;
    if (flight.dest == DEST_CORE) begin
      ok &= ({1'b0, core_held} + 1'b1) <= {1'b0, egress_credit_i};
    end
    if (flight.dest == DEST_IO) begin
      ok &= ({1'b0, io_held} + 1'b1) <= {1'b0, io_rsp_free_i};
    end
    if (flight.req_class) begin
      ok &= ({1'b0, req_held} + 1'b1) <= {1'b0, mshr_free_i};
    end
    if (flight.req_new) begin
      ok &= ({1'b0, new_held} + 1'b1) <= {1'b0, replay_free_i};
    end
    if (flight.wbb_class) begin
      ok &= ({1'b0, wbb_held} + 1'b1) <= {1'b0, wbb_free_i};
    end
    return ok;
  endfunction

  // a request of a page with a filter entry, or a fence, never reaches T1
  function automatic logic filtered_now(tsp_slice_op_t op);
    logic core;
    logic io;
    core = op.kind == OPK_CORE &&
        op.req_op inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITEBACK, REQ_EVICT};
    io = op.kind inside {OPK_IO_RD, OPK_IO_WR};
    return ((core || io) && !op.mig.released &&
            |page_match(line_page(op.line), ent_valid_i, ent_page_i)) ||
        (op.kind == OPK_CORE && op.req_op == REQ_RENAME_ACK);
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  hazard_t issue_hazard;
  logic    issue_check;
  logic    req_filtered;

  tsp_arb_set_hazard #(
      .AHEAD(0)
  ) u_issue_hazard (
      .set_i          (line_set(issue_op_o.line)),
      .flight_i       (flight_q),
      .data_wq_valid_i(data_wq_valid_i),
      .data_wq_set_i  (data_wq_set_i),
      .hazard_o       (issue_hazard)
  );

  always_comb begin
    issue_check  = !(|issue_hazard) && issue_check_now(issue_op_o);
    req_filtered = filtered_now(req_op);
  end

  `TSP_ASSERT(IssuePassesDirectCheck_A, issue_valid_o |-> issue_check)
  `TSP_ASSERT(IssueNotFiltered_A, issue_valid_o && class_grant[CLASS_REQ] |-> !req_filtered)
  `TSP_ASSERT(HoldOnlyFiltered_A, hold_take_o |-> req_filtered)
  `TSP_ASSERT(MatchIsDirect_A, req_cand_valid_o && req_checked |-> req_match_now == page_match(
                               line_page(req_op.line), ent_valid_i, ent_page_i))

  // a loaded candidate is the one whose check was taken
  `TSP_ASSERT(InLoadsNext_A, in_load && in_next_valid_i |=> in_valid_i && in_op_i == $past(
                             in_next_op_i))
  `TSP_ASSERT(InLoadsNothing_A, in_load && !in_next_valid_i |=> !in_valid_i)
  `TSP_ASSERT(InStays_A, !in_load |=> in_valid_i && $stable(in_op_i))
  `TSP_ASSERT(MigLoadsNext_A, mig_load && mig_next_valid_i |=> mig_valid_i && mig_op_i == $past(
                              mig_next_op_i))
  `TSP_ASSERT(MigLoadsNothing_A, mig_load && !mig_next_valid_i |=> !mig_valid_i)
  `TSP_ASSERT(MigStays_A, !mig_load |=> mig_valid_i && $stable(mig_op_i))
`endif

  `TSP_ASSERT(NoIssueBeforeInit_A, !init_done_i |-> !issue_valid_o)
  `TSP_ASSERT(OneSetInFlight_A, issue_valid_o |=> flight_q[0].valid)
  `TSP_ASSERT(IssueRecordOfOp_A, issue_valid_o |-> issue_flight == op_flight(issue_op_o))
  `TSP_ASSERT(NoRecordWithoutIssue_A, !issue_valid_o |-> issue_flight == '0)
  `TSP_ASSERT(EgressNeverOver_A, core_held <= egress_credit_i)
  `TSP_ASSERT(IoNeverOver_A, io_held <= io_rsp_free_i)
  `TSP_ASSERT(MshrNeverOver_A, req_held <= mshr_free_i)
  `TSP_ASSERT(WbbNeverOver_A, wbb_held <= wbb_free_i)
  `TSP_ASSERT(HoldTakeWithOk_A, hold_take_o |-> hold_ok_i)
  `TSP_ASSERT(ReplayNeverOver_A, new_held <= replay_free_i)
  `TSP_ASSERT(CmpReadyWithValid_A, cmp_ready |-> cmp_valid && cmp_checked_q)
  `TSP_ASSERT(ReplayReadyWithValid_A, rq_ready |-> rq_valid && rq_checked_q)
  `TSP_ASSERT(InReadyWithValid_A, in_ready_o |-> in_valid_i)
  `TSP_ASSERT(MigReadyWithValid_A, mig_ready_o |-> mig_valid_i)
  `TSP_ASSERT_ONEHOT0(OneClass_A, class_grant)

  // The set rule itself: an older op of a set has its tag row written by the
  // younger op's T2, and no younger op of a set is in flight while an older
  // one still has its data write to queue.
  for (genvar older = 1; older < NUM_STAGES; older++) begin : g_set_rule
    for (genvar younger = 0; younger < older; younger++) begin : g_pair
      logic same_set;
      assign same_set = flight_q[older].valid && flight_q[younger].valid &&
          flight_q[older].set == flight_q[younger].set;
      if (older - younger <= TAG_BUSY_STAGE + 1) begin : g_tag_write
        `TSP_ASSERT(NoYoungerBeforeTagWrite_A, !same_set)
      end
      `TSP_ASSERT(NoYoungerBeforeDataWrite_A, same_set |-> !flight_q[older].data_wr)
    end
  end

  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank_check
    `TSP_ASSERT(DataQueueNeverOver_A, 32'(data_wq_count_i[b]) + 32'(data_held[b]) <= DATA_WQ_DEPTH)
  end

endmodule
