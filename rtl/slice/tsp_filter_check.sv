// ============================================================================
// tsp_filter_check.sv : page filter check of the request class
// ============================================================================

`include "tsp_assert.svh"

module tsp_filter_check
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                             clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                             rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // request-class candidate and its entry, from the arbiter
    input  logic                             cand_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the check reads the request fields of the op
    input  tsp_slice_op_t                    cand_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic           [ NUM_FILTER-1:0] cand_match_i,
    output logic                             cand_hit_o,
    output logic                             cand_ok_o,
    input  logic                             cand_take_i,
    // entry state
    input  logic           [ NUM_FILTER-1:0] ent_closed_i,
    input  logic           [            1:0] entry_room_i,
    input  logic           [            1:0] buf_room_i,
    input  logic                             dn_room_i,
    input  logic                             snp_want_i,
    // what the grant did
    output logic                             take_hold_o,
    output logic                             take_retry_o,
    output logic                             take_fence_o,
    output tsp_filter_id_t                   take_list_o,
    // hold buffer write, one cycle after the grant
    output logic                             push_valid_o,
    output tsp_filter_id_t                   push_list_o,
    output tsp_held_t                        push_o,
    output tsp_poison_t                      push_poison_o,
    output tsp_line_data_t                   push_data_o,
    output logic           [ NUM_FILTER-1:0] push_lists_o,
    // I/O Retry
    output logic                             io_rsp_valid_o,
    input  logic                             io_rsp_ready_i,
    output tsp_io_rsp_t                      io_rsp_o
);

  // ==========================================================================
  // Candidate
  // ==========================================================================

  logic           cand_core;
  logic           cand_io;
  logic           cand_wb;
  logic           cand_fence;
  logic           cand_closed;
  logic           hold_room;
  logic           entry_room;
  logic           buf_room;
  logic           io_slot_q;
  tsp_io_tag_t    io_tag_q;
  tsp_filter_id_t cand_list;

  always_comb begin
    cand_list = '0;
    for (int e = 0; e < NUM_FILTER; e++) begin
      if (cand_match_i[e]) begin
        cand_list = tsp_filter_id_t'(e);
      end
    end
  end

  assign cand_core = cand_op_i.kind == OPK_CORE &&
      cand_op_i.req_op inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE, REQ_WRITEBACK, REQ_EVICT};
  assign cand_io = cand_op_i.kind inside {OPK_IO_RD, OPK_IO_WR};
  assign cand_wb = cand_op_i.req_op == REQ_WRITEBACK;
  assign cand_fence = cand_op_i.kind == OPK_CORE && cand_op_i.req_op == REQ_RENAME_ACK;

  // retiring S entries and releasing D entries take nothing more
  assign cand_closed = |(cand_match_i & ent_closed_i);
  assign cand_hit_o = cand_valid_i &&
      (((cand_core || cand_io) && !cand_op_i.mig.released && |cand_match_i) || cand_fence);

  // The room was taken a cycle early, in two forms. A write still to come
  // from the register below counts as made, so two holds in adjacent cycles
  // cannot both take the last free entry.
  assign entry_room = entry_room_i[push_valid_o];
  assign buf_room = buf_room_i[push_valid_o && push_o.has_buf];
  assign hold_room = entry_room && (!cand_wb || buf_room) && !cand_closed;

  // A pending SnpRename takes the DN queue ahead of Retry, because requests
  // retried every cycle would otherwise keep it out and COMMIT would never end.
  assign cand_ok_o = cand_fence || (cand_io ? !io_slot_q : (hold_room || (dn_room_i && !snp_want_i)));

  assign take_hold_o = cand_take_i && cand_core && hold_room;
  assign take_retry_o = cand_take_i && cand_core && !hold_room;
  assign take_list_o = cand_list;

  // A fence is counted here, behind every earlier request of the slice, and
  // takes no pipeline pass.
  assign take_fence_o = cand_take_i && cand_fence;

  // ==========================================================================
  // Hold buffer write
  // ==========================================================================

  // A held request enters its list in the cycle after its grant, from this
  // register, so the grant reaches only the register's enable.
  tsp_held_t push_held;

  always_comb begin
    push_held            = '0;
    push_held.req_op     = cand_op_i.req_op;
    push_held.src        = cand_op_i.src;
    push_held.txn_id     = cand_op_i.txn_id;
    push_held.part       = cand_op_i.part;
    push_held.line_index = cand_op_i.line[LINE_IN_PAGE_W-1:0];
    push_held.has_buf    = cand_wb;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_valid_o <= 1'b0;
      push_list_o  <= '0;
    end else begin
      push_valid_o <= take_hold_o;
      if (take_hold_o) begin
        push_list_o <= cand_list;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_hold_o) begin
      push_o        <= push_held;
      push_poison_o <= cand_op_i.poison;
      push_data_o   <= cand_op_i.data;
    end
  end

  for (genvar e = 0; e < NUM_FILTER; e++) begin : g_push_list
    assign push_lists_o[e] = push_valid_o && push_list_o == tsp_filter_id_t'(e);
  end

  // ==========================================================================
  // I/O Retry
  // ==========================================================================

  // I/O requests are answered with Retry; the bridge looks the page up again
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_slot_q <= 1'b0;
      io_tag_q  <= '0;
    end else begin
      if ((io_rsp_valid_o && io_rsp_ready_i) || (cand_take_i && cand_io)) begin
        io_slot_q <= cand_take_i && cand_io;
      end
      if (cand_take_i && cand_io) begin
        io_tag_q <= cand_op_i.io_tag;
      end
    end
  end

  assign io_rsp_valid_o  = io_slot_q;
  assign io_rsp_o.tag    = io_tag_q;
  assign io_rsp_o.status = IO_RSP_RETRY;
  assign io_rsp_o.poison = '0;
  assign io_rsp_o.data   = '0;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_HANDSHAKE(IoRsp_A, io_rsp_valid_o, io_rsp_ready_i, io_rsp_o)
  `TSP_ASSERT(TakeOnlyHit_A, cand_take_i |-> cand_hit_o && cand_ok_o)
  `TSP_ASSERT(RenameBeforeRetry_A, take_retry_o |-> !snp_want_i)
  `TSP_ASSERT(FenceNeverHeld_A, take_fence_o |-> !take_hold_o && !take_retry_o)
  `TSP_ASSERT(NoHoldWhenClosed_A, take_hold_o |-> !cand_closed)
  // A replay head in its first cycle is not yet checked, and its match still
  // holds bits of the line that sat there before, so only a take is checked.
  `TSP_ASSERT(OneEntryPerPage_A, cand_take_i |-> $onehot0(cand_match_i))
  `TSP_ASSERT(HoldHasEntry_A, take_hold_o |-> cand_match_i != '0)
  `TSP_ASSERT_KNOWN(CandHitKnown_A, cand_hit_o)

endmodule
