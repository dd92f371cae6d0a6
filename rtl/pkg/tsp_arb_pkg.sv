// ============================================================================
// tsp_arb_pkg.sv : records and checks of the slice arbiter
// ============================================================================

package tsp_arb_pkg;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  // ==========================================================================
  // Stages in flight
  // ==========================================================================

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

  // ==========================================================================
  // Room shared with other writers
  // ==========================================================================

  // cycles by which the room checks lead the issue (tsp_arb_room)
  localparam int unsigned ROOM_LEAD = 1;
  // A write of another writer is not seen by the op in A, nor by an op that
  // issues on room taken before the write, one per cycle of lead.
  localparam int unsigned ROOM_LEAD_ISSUES = 1 + ROOM_LEAD;

  // egress slots that only pipeline responses may take
  localparam int unsigned EGRESS_RSP_RESERVE = NUM_STAGES + ROOM_LEAD_ISSUES;
  // free I/O response entries beyond the I/O ops in T1..E that a side answer
  // needs, its own entry included
  localparam int unsigned IO_SIDE_MARGIN = ROOM_LEAD_ISSUES + 1;

  // ==========================================================================
  // Record of an op in flight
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
  // Reservations, room and set hazards
  // ==========================================================================

  typedef struct packed {
    logic [EGRESS_CREDIT_W-1:0]                  core;
    logic [       IO_CNT_W-1:0]                  io;
    logic [        MSHR_ID_W:0]                  req;
    logic [         WBB_ID_W:0]                  wbb;
    logic [      REPLAY_ID_W:0]                  fresh;
    logic [      NUM_BANKS-1:0][STAGE_CNT_W-1:0] data;
  } held_t;

  typedef struct packed {
    logic                 core;
    logic                 io;
    logic                 req;
    logic                 fresh;
    logic                 wbb;
    logic [NUM_BANKS-1:0] tag;
    logic [NUM_BANKS-1:0] data;
  } room_t;

  typedef struct packed {
    logic flight;
    logic data_queue;
  } hazard_t;

  // ==========================================================================
  // Tag write queue room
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

endpackage
