// ============================================================================
// tsp_slice_ingress.sv : REQ and I/O intake, partition check
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_ingress
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tsp_slice_id_t                                  slice_id_i,
    input  logic                                           init_done_i,
    input  logic           [NUM_PARTS-1:0][NUM_COLORS-1:0] part_mask_i,
    // mesh REQ
    input  logic                                           req_valid_i,
    output logic                                           req_ready_o,
    input  tsp_req_msg_t                                   req_i,
    // I/O requests
    input  logic                                           io_req_valid_i,
    output logic                                           io_req_ready_o,
    input  tsp_io_req_t                                    io_req_i,
    // request-class candidate, and the op that replaces it when it leaves
    output logic                                           op_valid_o,
    input  logic                                           op_ready_i,
    output tsp_slice_op_t                                  op_o,
    output logic                                           next_valid_o,
    output tsp_slice_op_t                                  next_o,
    // TtLookup forwarded to the translation table
    output logic                                           tt_lookup_valid_o,
    input  logic                                           tt_lookup_ready_i,
    output tsp_tt_lookup_t                                 tt_lookup_o,
    // Error responses to egress
    output logic                                           rsp_valid_o,
    input  logic                                           rsp_ready_i,
    output tsp_slice_rsp_t                                 rsp_o,
    // denied I/O requests
    output logic                                           io_rsp_valid_o,
    input  logic                                           io_rsp_ready_i,
    output tsp_io_rsp_t                                    io_rsp_o,
    // partition faults
    output logic                                           req_fault_valid_o,
    output tsp_fault_t                                     req_fault_o,
    output logic                                           io_fault_valid_o,
    output tsp_fault_t                                     io_fault_o
);

  // ==========================================================================
  // Intake and partition check
  // ==========================================================================

  localparam int unsigned REQ_COUNT_W = $clog2(REQ_FIFO_DEPTH + 1);
  localparam int unsigned IO_COUNT_W = $clog2(IO_FIFO_DEPTH + 1);

  typedef struct packed {
    logic         denied;
    tsp_req_msg_t msg;
  } req_entry_t;

  typedef struct packed {
    logic        denied;
    tsp_io_req_t msg;
  } io_entry_t;

  req_entry_t req_in;
  io_entry_t  io_in;
  req_entry_t req_head;
  io_entry_t  io_head;
  logic       req_fifo_ready;
  logic       io_fifo_ready;
  logic       req_head_valid;
  logic       io_head_valid;
  logic       req_pop;
  logic       io_pop;
  logic       req_fifo_valid;
  logic       io_fifo_valid;
  logic [REQ_COUNT_W-1:0] req_fifo_count;
  logic [ IO_COUNT_W-1:0] io_fifo_count;
  logic       req_bypass;
  logic       io_bypass;

  assign req_in.msg = req_i;
  assign req_in.denied = req_is_checked(
      req_i.op
  ) && !part_mask_i[req_i.part][line_color(
      req_i.line
  )];

  // I/O requests are registered before the partition check, because they
  // arrive late from the bridge and the mask read is a 4,096-to-1 choice.
  logic        io_stage_valid_q;
  tsp_io_req_t io_stage_q;

  assign io_req_ready_o = init_done_i && (!io_stage_valid_q || io_fifo_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_stage_valid_q <= 1'b0;
    end else if (io_req_ready_o) begin
      io_stage_valid_q <= io_req_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (io_req_valid_i && io_req_ready_o) begin
      io_stage_q <= io_req_i;
    end
  end

  assign io_in.msg = io_stage_q;
  assign io_in.denied = !part_mask_i[io_stage_q.part][line_color(io_stage_q.line)];

  tsp_fifo #(
      .T    (req_entry_t),
      .DEPTH(REQ_FIFO_DEPTH)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_valid_i && req_ready_o),
      .in_ready_o (req_fifo_ready),
      .in_data_i  (req_in),
      .out_valid_o(req_fifo_valid),
      .out_ready_i(req_pop),
      .out_data_o (req_head),
      .count_o    (req_fifo_count)
  );

  tsp_fifo #(
      .T    (io_entry_t),
      .DEPTH(IO_FIFO_DEPTH)
  ) u_io_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (io_stage_valid_q),
      .in_ready_o (io_fifo_ready),
      .in_data_i  (io_in),
      .out_valid_o(io_fifo_valid),
      .out_ready_i(io_pop),
      .out_data_o (io_head),
      .count_o    (io_fifo_count)
  );

  // A message that the candidate register takes straight from the input is
  // still written into its FIFO, so that the write enables of the FIFO never
  // wait for the late partition check, and it is dropped from there in the
  // next cycle, where it is the only entry.
  logic req_skip_q;
  logic io_skip_q;

  assign req_head_valid = req_fifo_valid && !req_skip_q;
  assign io_head_valid  = io_fifo_valid && !io_skip_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_skip_q <= 1'b0;
      io_skip_q  <= 1'b0;
    end else begin
      req_skip_q <= req_bypass;
      io_skip_q  <= io_bypass;
    end
  end

  // ==========================================================================
  // REQ head
  // ==========================================================================

  logic req_is_tt;
  logic req_denied;
  logic req_to_pipe;
  logic io_denied;
  logic io_to_pipe;
  logic req_front;
  logic io_front;

  // request-class candidate
  logic          cand_valid_q;
  logic          cand_io_q;
  tsp_slice_op_t cand_q;

  // REQ acceptance limit
  logic [REQ_COUNT_W:0] req_waiting;

  // Ready is taken from flops only, so that it has no path from the grant.
  // The entry that the skip drops has already gone into the candidate.
  assign req_waiting = (REQ_COUNT_W + 1)'(cand_valid_q && !cand_io_q) +
      (REQ_COUNT_W + 1)'(req_fifo_count) - (REQ_COUNT_W + 1)'(req_skip_q);
  assign req_ready_o = init_done_i && req_waiting <= (REQ_COUNT_W + 1)'(REQ_WAIT_MAX);

  assign req_is_tt = req_head_valid && !req_head.denied && req_head.msg.op == REQ_TT_LOOKUP;
  assign req_denied = req_head_valid && req_head.denied;
  // A RenameAck goes on to the filter check, where it is counted as a fence.
  assign req_to_pipe = req_head_valid && !req_head.denied && !req_is_tt;
  assign io_denied = io_head_valid && io_head.denied;
  assign io_to_pipe = io_head_valid && !io_head.denied;

  // A head that is answered here waits while the candidate holds an older
  // message of its stream, so each stream keeps its order.
  assign req_front = !(cand_valid_q && !cand_io_q);
  assign io_front = !(cand_valid_q && cand_io_q);

  // TtLookup carries the PA line address; the page is its upper bits
  assign tt_lookup_valid_o = req_is_tt && req_front;
  assign tt_lookup_o.page = req_head.msg.line[LINE_IN_PAGE_W+:PA_PAGE_W];
  assign tt_lookup_o.core = req_head.msg.src;
  assign tt_lookup_o.txn_id = req_head.msg.txn_id;

  assign rsp_valid_o = req_denied && req_front;
  assign rsp_o.op = DN_ERROR;
  assign rsp_o.core = req_head.msg.src;
  assign rsp_o.txn_id = req_head.msg.txn_id;
  assign rsp_o.grant = GRANT_I;
  assign rsp_o.line = req_head.msg.line;
  assign rsp_o.poison = '0;
  assign rsp_o.data = '0;

  assign io_rsp_valid_o = io_denied && io_front;
  assign io_rsp_o.tag = io_head.msg.tag;
  assign io_rsp_o.status = IO_RSP_DENIED;
  assign io_rsp_o.poison = '0;
  assign io_rsp_o.data = '0;

  // ==========================================================================
  // Request-class candidate
  // ==========================================================================

  function automatic tsp_slice_op_t req_op(tsp_req_msg_t msg);
    tsp_slice_op_t op;
    op        = '0;
    op.kind   = OPK_CORE;
    op.dest   = DEST_CORE;
    op.req_op = msg.op;
    op.src    = msg.src;
    op.txn_id = msg.txn_id;
    op.part   = msg.part;
    op.line   = msg.line;
    if (msg.op == REQ_RENAME_ACK) begin
      op.mig.ctx = msg.snp_tag.entry[MIG_CTX_W-1:0];
    end
    op.strb   = '1;
    op.poison = msg.poison;
    op.data   = msg.data;
    return op;
  endfunction

  function automatic tsp_slice_op_t io_op(tsp_io_req_t msg);
    tsp_slice_op_t op;
    op        = '0;
    op.kind   = msg.write ? OPK_IO_WR : OPK_IO_RD;
    op.dest   = DEST_IO;
    op.req_op = REQ_RD_SHARED;
    op.io_tag = msg.tag;
    op.part   = msg.part;
    op.line   = msg.line;
    op.strb   = msg.strb;
    op.data   = msg.data;
    return op;
  endfunction

  // The candidate sits in a register, so the arbiter checks it one cycle
  // ahead. It takes the head of a FIFO, or a message that arrives at an empty
  // FIFO directly, so a request reaches the arbiter in the cycle after its
  // acceptance as it would from the FIFO.
  logic          pick_io_q;
  logic          load;
  logic          req_present;
  logic          req_next;
  logic          io_present;
  logic          io_next;
  logic          next_io;
  tsp_req_msg_t  req_next_msg;
  tsp_io_req_t   io_next_msg;

  // The choice between the streams is made from flops only, because REQ's
  // valid and the partition check come late. An I/O request goes ahead of a
  // REQ message that arrives at an empty FIFO, and a denied message that
  // wins the choice leaves the candidate empty for a cycle.
  assign req_present = req_head_valid ? req_to_pipe :
      req_valid_i && req_ready_o && req_i.op != REQ_TT_LOOKUP;
  assign req_next = req_present && (req_head_valid || !req_in.denied);
  assign io_present = io_head_valid ? io_to_pipe : io_stage_valid_q;
  assign io_next = io_present && (io_head_valid || !io_in.denied);
  assign next_io = io_present && (!req_to_pipe || pick_io_q);
  assign req_next_msg = req_head_valid ? req_head.msg : req_i;
  assign io_next_msg = io_head_valid ? io_head.msg : io_stage_q;

  assign next_valid_o = next_io ? io_next : req_next;
  assign next_o = next_io ? io_op(io_next_msg) : req_op(req_next_msg);

  assign load = !cand_valid_q || op_ready_i;
  assign req_bypass = load && req_next && !next_io && !req_head_valid;
  assign io_bypass = load && io_next && next_io && !io_head_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cand_valid_q <= 1'b0;
      cand_io_q    <= 1'b0;
      pick_io_q    <= 1'b0;
    end else if (load) begin
      cand_valid_q <= next_valid_o;
      cand_io_q    <= next_io;
      if (req_to_pipe && io_present) begin
        pick_io_q <= !next_io;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load) begin
      cand_q <= next_o;
    end
  end

  assign op_valid_o = cand_valid_q;
  assign op_o = cand_q;

  // ==========================================================================
  // Pops and faults
  // ==========================================================================

  assign req_pop = req_skip_q || (load && req_next && !next_io && req_head_valid) ||
                   (req_is_tt && req_front && tt_lookup_ready_i) ||
                   (req_denied && req_front && rsp_ready_i);
  assign io_pop = io_skip_q || (load && io_next && next_io && io_head_valid) ||
                  (io_denied && io_front && io_rsp_ready_i);

  always_comb begin
    req_fault_o        = '0;
    req_fault_o.kind   = FAULT_PART_VIOL;
    req_fault_o.unit   = {1'b0, slice_id_i};
    req_fault_o.core   = req_head.msg.src;
    req_fault_o.part   = req_head.msg.part;
    req_fault_o.line   = req_head.msg.line;
    io_fault_o         = '0;
    io_fault_o.kind    = FAULT_PART_VIOL;
    io_fault_o.unit    = {1'b0, slice_id_i};
    io_fault_o.from_io = 1'b1;
    io_fault_o.part    = io_head.msg.part;
    io_fault_o.line    = io_head.msg.line;
  end

  assign req_fault_valid_o = rsp_valid_o && rsp_ready_i;
  assign io_fault_valid_o  = io_rsp_valid_o && io_rsp_ready_i;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(NoReqBeforeInit_A, !init_done_i |-> !req_ready_o && !io_req_ready_o)
  `TSP_ASSERT(NoReqAtLimit_A, req_waiting > (REQ_COUNT_W + 1)'(REQ_WAIT_MAX) |-> !req_ready_o)
  `TSP_ASSERT(ReqWaitingBound_A, req_waiting <= (REQ_COUNT_W + 1)'(REQ_WAIT_MAX + 1))
  `TSP_ASSERT(ReqFifoTakesAccepted_A, req_ready_o |-> req_fifo_ready)
  `TSP_ASSERT(RefusedBehindHead_A, init_done_i && !req_ready_o |-> req_head_valid)
  `TSP_ASSERT_HANDSHAKE(ReqIn_A, req_valid_i, req_ready_o, req_i)
  `TSP_ASSERT_HANDSHAKE(IoIn_A, io_req_valid_i, io_req_ready_o, io_req_i)
  `TSP_ASSERT_HANDSHAKE(OpOut_A, op_valid_o, op_ready_i, op_o)
  `TSP_ASSERT_HANDSHAKE(TtOut_A, tt_lookup_valid_o, tt_lookup_ready_i, tt_lookup_o)
  `TSP_ASSERT_HANDSHAKE(RspOut_A, rsp_valid_o, rsp_ready_i, rsp_o)
  `TSP_ASSERT_HANDSHAKE(IoRspOut_A, io_rsp_valid_o, io_rsp_ready_i, io_rsp_o)
  `TSP_ASSERT(DeniedNeverToPipe_A, load && next_valid_o |->
                                   (next_io ? !(io_head_valid ? io_head.denied : io_in.denied) :
                                    !(req_head_valid ? req_head.denied : req_in.denied)))
  `TSP_ASSERT(BypassIntoEmpty_A, req_bypass |-> !req_head_valid && req_valid_i && req_ready_o)
  `TSP_ASSERT(IoBypassIntoEmpty_A, io_bypass |-> !io_head_valid && io_stage_valid_q && io_fifo_ready)
  `TSP_ASSERT(SkipAlone_A, req_skip_q |-> req_fifo_count == 1)
  `TSP_ASSERT(IoSkipAlone_A, io_skip_q |-> io_fifo_count == 1)
  `TSP_ASSERT(UncheckedNeverDenied_A, req_valid_i && req_ready_o && !req_is_checked(req_i.op
                                      ) |-> !req_in.denied)
  `TSP_ASSERT(FenceNamesRename_A, req_head_valid && req_head.msg.op == REQ_RENAME_ACK |->
                                  req_head.msg.snp_tag.owner == SNP_OWNER_RENAME)
  `TSP_ASSERT_KNOWN(OpValidKnown_A, op_valid_o)

endmodule
