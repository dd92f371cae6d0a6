// ============================================================================
// tsp_slice_arb.sv : class round robin, set hazards and credits
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_arb
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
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

  // T1 .. T3 and D1 .. E, with the stages of the macro pins
  localparam int unsigned NUM_STAGES = TAG_RD_LATENCY + DATA_RD_LATENCY + 2;
  localparam int unsigned LAST_TAG_STAGE = TAG_RD_LATENCY;
  // the row write leaves T3 through a register and reaches its queue in D1
  localparam int unsigned TAG_WRITE_STAGE = LAST_TAG_STAGE + 1;
  // An older op holds its set only until its row write can still reach a
  // younger op's read of the set by T2, where the tag array takes it in place
  // of the read row, so the tag row keeps a set busy only while its op is in T1.
  localparam int unsigned TAG_BUSY_STAGE = TAG_WRITE_STAGE - LAST_TAG_STAGE - 1;
  localparam int unsigned IO_CNT_W = $clog2(IO_RSP_FIFO_DEPTH + 1);
  localparam int unsigned STAGE_CNT_W = $clog2(NUM_STAGES + 1);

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

  typedef struct packed {
    logic          valid;
    tsp_set_t      set;
    tsp_rsp_dest_e dest;
    logic          req_class;  // may take an MSHR or WBB entry at T3
    logic          wbb_class;  // may take a WBB entry at T3
    logic          req_new;    // may take a replay slot at T3
    logic          data_wr;    // may queue a data write at E
  } flight_t;

  flight_t [NUM_STAGES-1:0] flight_q;
  flight_t                  issue_flight;

  function automatic logic op_req_class(tsp_op_kind_e kind);
    return kind inside {OPK_CORE, OPK_IO_RD, OPK_IO_WR};
  endfunction

  function automatic logic op_data_wr(tsp_op_kind_e kind, logic err, logic has_data,
                                      tsp_req_op_e req_op, tsp_mig_op_e mig_op);
    case (kind)
      OPK_FILL:  return !err;
      OPK_SNOOP: return has_data;
      OPK_IO_WR: return 1'b1;
      OPK_IO_RD: return 1'b0;
      OPK_CORE:  return req_op == REQ_WRITEBACK;
      OPK_MIG:   return mig_op == MIG_LINE_INSTALL;
      default:   return 1'b1;
    endcase
  endfunction

  // an install evicts its victim like a miss
  function automatic logic op_wbb_class(tsp_op_kind_e kind, tsp_mig_op_e mig_op);
    return op_req_class(kind) || (kind == OPK_MIG && mig_op == MIG_LINE_INSTALL);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flight_q <= '0;
    end else begin
      flight_q <= {flight_q[NUM_STAGES-2:0], issue_flight};
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // the record takes a few fields of the op
  function automatic flight_t op_flight(tsp_slice_op_t op);
    flight_t flight;
    flight.valid = 1'b1;
    flight.set = line_set(op.line);
    flight.dest = op.dest;
    flight.req_class = op_req_class(op.kind);
    flight.wbb_class = op_wbb_class(op.kind, op.mig.op);
    flight.req_new = op_req_class(op.kind) && !op.replay;
    flight.data_wr = op_data_wr(op.kind, op.err, op.has_data, op.req_op, op.mig.op);
    return flight;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */


  // ==========================================================================
  // Reservations held in flight
  // ==========================================================================

  // The counts are kept in flops and moved by the op that enters T1 and the
  // one that leaves the counted stages, so that the credit checks of the
  // next issue start at flops instead of at a sum over every stage.
  typedef struct packed {
    logic [EGRESS_CREDIT_W-1:0]                  core;
    logic [       IO_CNT_W-1:0]                  io;
    logic [        MSHR_ID_W:0]                  req;
    logic [         WBB_ID_W:0]                  wbb;
    logic [      REPLAY_ID_W:0]                  fresh;
    logic [      NUM_BANKS-1:0][STAGE_CNT_W-1:0] data;
  } held_t;

  held_t held_q;
  held_t held_next;

  flight_t   enter;
  /* verilator lint_off UNUSEDSIGNAL */  // each leaving stage moves only the counts it ends
  flight_t   leave_tag;
  flight_t   leave_all;
  /* verilator lint_on UNUSEDSIGNAL */
  tsp_bank_t enter_bank;
  tsp_bank_t all_bank;

  assign enter      = issue_flight;
  assign leave_tag  = flight_q[LAST_TAG_STAGE];
  assign leave_all  = flight_q[NUM_STAGES-1];
  assign enter_bank = enter.set[BANK_W-1:0];
  assign all_bank   = leave_all.set[BANK_W-1:0];

  // Leaving ops are taken off first, from flops only. The entering op, which
  // comes late from the grant, then only selects between a count and the
  // count plus one.
  held_t held_left;

  always_comb begin
    held_left = held_q;

    // every stage
    held_left.core = held_left.core -
        EGRESS_CREDIT_W'(leave_all.valid && leave_all.dest == DEST_CORE);
    held_left.io = held_left.io - IO_CNT_W'(leave_all.valid && leave_all.dest == DEST_IO);
    if (leave_all.valid && leave_all.data_wr) begin
      held_left.data[all_bank] = held_left.data[all_bank] - 1'b1;
    end

    // T1 .. T3
    held_left.req = held_left.req -
        (MSHR_ID_W + 1)'(leave_tag.valid && leave_tag.req_class);
    held_left.wbb = held_left.wbb - (WBB_ID_W + 1)'(leave_tag.valid && leave_tag.wbb_class);
    held_left.fresh = held_left.fresh -
        (REPLAY_ID_W + 1)'(leave_tag.valid && leave_tag.req_new);
  end

  always_comb begin
    held_next = held_left;
    if (enter.valid && enter.dest == DEST_CORE) begin
      held_next.core = held_left.core + 1'b1;
    end
    if (enter.valid && enter.dest == DEST_IO) begin
      held_next.io = held_left.io + 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (enter.valid && enter.data_wr && enter_bank == BANK_W'(b)) begin
        held_next.data[b] = held_left.data[b] + 1'b1;
      end
    end
    if (enter.valid && enter.req_class) begin
      held_next.req = held_left.req + 1'b1;
    end
    if (enter.valid && enter.wbb_class) begin
      held_next.wbb = held_left.wbb + 1'b1;
    end
    if (enter.valid && enter.req_new) begin
      held_next.fresh = held_left.fresh + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  logic [EGRESS_CREDIT_W-1:0]                  core_held;
  logic [       IO_CNT_W-1:0]                  io_held;
  logic [        MSHR_ID_W:0]                  req_held;
  logic [         WBB_ID_W:0]                  wbb_held;
  logic [      REPLAY_ID_W:0]                  new_held;
  logic [      NUM_BANKS-1:0][STAGE_CNT_W-1:0] data_held;

  assign core_held = held_q.core;
  assign io_held   = held_q.io;
  assign req_held  = held_q.req;
  assign wbb_held  = held_q.wbb;
  assign new_held  = held_q.fresh;
  assign data_held = held_q.data;

  assign io_inflight_o = io_held;

  // ==========================================================================
  // Tag write queue room per bank
  // ==========================================================================

  // Every op in T1..D1 may still queue a tag write, which reaches the queue in
  // the op's D1, and a queue drains in each cycle without a read of its bank.
  // The check follows the bank's queue from its count up to the D1 of an op
  // issued now, as if no later op read the bank, and refuses the op if any
  // read or write on the way meets a full queue. A later op of the bank can
  // take away a drain counted here, but it issues only if the same check,
  // made with this op in flight, still finds room for every write.
  function automatic logic tag_queue_room(logic [TAG_WQ_CNT_W-1:0] count,
                                          logic [TAG_WRITE_STAGE:0] bank_ops);
    int unsigned level;
    logic        room;
    logic        read;
    logic        write;
    level = 32'(count);
    room  = 1'b1;

    // ops in flight write in turn, D1 first; T1 reads now, the new op next
    for (int c = 0; c <= TAG_WRITE_STAGE; c++) begin
      read  = (c == 0) ? bank_ops[0] : (c == 1);
      write = bank_ops[TAG_WRITE_STAGE-c];
      if ((read || write) && level >= TAG_WQ_DEPTH) begin
        room = 1'b0;
      end
      if (!read && level != 0) begin
        level--;
      end
      if (write) begin
        level++;
      end
    end

    // write of the new op
    if (level >= TAG_WQ_DEPTH) begin
      room = 1'b0;
    end
    return room;
  endfunction

  // The same check one cycle ahead, for an op issued in the next cycle. The
  // write queue takes the row of the op now in D1 and drains unless the op now
  // in T1 reads the bank, and the op issued now becomes the next T1 op.
  function automatic logic tag_queue_room_next(logic [TAG_WQ_CNT_W-1:0] count,
                                               logic [TAG_WRITE_STAGE:0] bank_ops,
                                               logic issued);
    logic [TAG_WQ_CNT_W-1:0] level;
    level = count;
    if (!bank_ops[0] && level != '0) begin
      level = level - 1'b1;
    end
    if (bank_ops[TAG_WRITE_STAGE]) begin
      level = level + 1'b1;
    end
    return tag_queue_room(level, {bank_ops[TAG_WRITE_STAGE-1:0], issued});
  endfunction

  logic [NUM_BANKS-1:0][TAG_WRITE_STAGE:0] tag_bank_ops;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s <= TAG_WRITE_STAGE; s++) begin
        tag_bank_ops[b][s] = flight_q[s].valid && flight_q[s].set[BANK_W-1:0] == BANK_W'(b);
      end
    end
  end

  // ==========================================================================
  // Resources for the next issue
  // ==========================================================================

  // Every room check is made one cycle ahead from flops, in two forms: [0]
  // for the case that the op issued now takes none of the resource, [1] for
  // the case that it takes one. The issue cycle picks the form with the
  // record of that op, now in flight_q[0]. Ops that leave meanwhile are not
  // counted, which only delays an issue by a cycle.
  typedef struct packed {
    logic                 core;
    logic                 io;
    logic                 req;
    logic                 fresh;
    logic                 wbb;
    logic [NUM_BANKS-1:0] tag;
    logic [NUM_BANKS-1:0] data;
  } room_t;

  room_t [1:0] room_d;
  room_t [1:0] room_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      room_d[k].core  = ({1'b0, core_held} + (EGRESS_CREDIT_W + 1)'(k + 1)) <= {1'b0, egress_credit_i};
      room_d[k].io    = ({1'b0, io_held} + (IO_CNT_W + 1)'(k + 1)) <= {1'b0, io_rsp_free_i};
      room_d[k].req   = ({1'b0, req_held} + (MSHR_ID_W + 2)'(k + 1)) <= {1'b0, mshr_free_i};
      room_d[k].fresh = ({1'b0, new_held} + (REPLAY_ID_W + 2)'(k + 1)) <= {1'b0, replay_free_i};
      room_d[k].wbb   = ({1'b0, wbb_held} + (WBB_ID_W + 2)'(k + 1)) <= {1'b0, wbb_free_i};
      for (int b = 0; b < NUM_BANKS; b++) begin
        room_d[k].tag[b] = tag_queue_room_next(tag_wq_count_i[b], tag_bank_ops[b], 1'(k));
        room_d[k].data[b] = (32'(data_wq_count_i[b]) + 32'(data_held[b]) + 32'(k + 1)) <=
            DATA_WQ_DEPTH;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      room_q <= room_d;
    end
  end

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

  // room of each bank's tag queue for an op issued now
  logic [NUM_BANKS-1:0] tag_room;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      tag_room[b] = room_q[flight_q[0].valid && flight_q[0].set[BANK_W-1:0] == BANK_W'(b)].tag[b];
    end
  end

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
  typedef struct packed {
    logic flight;
    logic data_queue;
  } hazard_t;

  // ahead = 1 takes the hazard for the next cycle, 0 for this one
  function automatic hazard_t set_hazard(tsp_set_t set, flight_t [NUM_STAGES-1:0] flight,
                                         logic [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] dvalid,
                                         tsp_set_t [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] dset,
                                         int unsigned ahead);
    hazard_t hazard;
    hazard = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      hazard.flight |= flight[s].valid && flight[s].set == set &&
          (s + ahead <= TAG_BUSY_STAGE || flight[s].data_wr);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < DATA_WQ_DEPTH; e++) begin
        hazard.data_queue |= dvalid[b][e] && dset[b][e] == set;
      end
    end
    return hazard;
  endfunction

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

  // both forms are taken, and the grant only picks one
  hazard_t               cmp_stay_hazard;
  hazard_t               cmp_next_hazard;
  hazard_t               rq_stay_hazard;
  hazard_t               rq_next_hazard;
  hazard_t               in_stay_hazard;
  hazard_t               in_next_hazard;
  hazard_t               mig_stay_hazard;
  hazard_t               mig_next_hazard;
  logic [NUM_FILTER-1:0] rq_match_now;
  logic [NUM_FILTER-1:0] rq_next_match;
  logic [NUM_FILTER-1:0] in_match_now;
  logic [NUM_FILTER-1:0] in_next_match;

  assign in_load  = in_ready_o || !in_valid_i;
  assign mig_load = mig_ready_o || !mig_valid_i;

  always_comb begin
    cmp_stay_hazard = set_hazard(line_set(cmp_op.line), flight_q, data_wq_valid_i,
        data_wq_set_i, 1);
    cmp_next_hazard = set_hazard(line_set(cmp_tail.line), flight_q, data_wq_valid_i,
        data_wq_set_i, 1);
    rq_stay_hazard = set_hazard(line_set(rq_op.line), flight_q, data_wq_valid_i,
        data_wq_set_i, 1);
    rq_next_hazard = set_hazard(line_set(rq_tail.line), flight_q, data_wq_valid_i,
        data_wq_set_i, 1);
    in_stay_hazard = set_hazard(line_set(in_op_i.line), flight_q, data_wq_valid_i,
        data_wq_set_i, 1);
    in_next_hazard = set_hazard(line_set(in_next_op_i.line), flight_q, data_wq_valid_i,
        data_wq_set_i, 1);
    mig_stay_hazard = set_hazard(line_set(mig_op_i.line), flight_q, data_wq_valid_i,
        data_wq_set_i, 1);
    mig_next_hazard = set_hazard(line_set(mig_next_op_i.line), flight_q, data_wq_valid_i,
        data_wq_set_i, 1);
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
      cmp_hazard_q  <= cmp_ready ? cmp_next_hazard : cmp_stay_hazard;
      rq_hazard_q   <= rq_ready ? rq_next_hazard : rq_stay_hazard;
      in_hazard_q   <= in_load ? in_next_hazard : in_stay_hazard;
      mig_hazard_q  <= mig_load ? mig_next_hazard : mig_stay_hazard;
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
      set_free(cmp_hazard_q, cmp_flight.set, last) && room_ok(cmp_flight, last, room_q, tag_room);
  assign req_ok = init_done_i && req_checked &&
      (hold_hit_i ? hold_ok_i :
       set_free(req_hazard, req_flight.set, last) && room_ok(req_flight, last, room_q, tag_room));
  assign mig_ok = init_done_i && mig_valid_i &&
      set_free(mig_hazard_q, mig_flight.set, last) && room_ok(mig_flight, last, room_q, tag_room);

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

  `TSP_ASSERT(HeldCountsExact_A, held_q == held_sum)

  // Every issued op passes the checks taken directly from the current state,
  // so a check taken a cycle early that missed a change fails here at once.
  /* verilator lint_off UNUSEDSIGNAL */  // the checks read a few fields of the op
  function automatic logic issue_check_now(tsp_slice_op_t op);
    flight_t   flight;
    tsp_bank_t bank;
    logic      ok;
    flight = op_flight(op);
    bank   = flight.set[BANK_W-1:0];
    ok     = !(|set_hazard(flight.set, flight_q, data_wq_valid_i, data_wq_set_i, 0));
    ok &= tag_queue_room(tag_wq_count_i[bank], tag_bank_ops[bank]);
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

  logic issue_check;
  logic req_filtered;

  always_comb begin
    issue_check  = issue_check_now(issue_op_o);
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
