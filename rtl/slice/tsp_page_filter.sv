// ============================================================================
// tsp_page_filter.sv : page filter and migration operations of a slice
// ============================================================================

`include "tsp_assert.svh"

module tsp_page_filter
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // engine operations and answers
    input  logic                                              mig_valid_i,
    output logic                                              mig_ready_o,
    input  tsp_mig_op_t                                       mig_i,
    output logic                                              mig_rsp_valid_o,
    input  logic                                              mig_rsp_ready_i,
    output tsp_mig_rsp_t                                      mig_rsp_o,
    // released requests forwarded from S
    input  logic                                              fwd_valid_i,
    output logic                                              fwd_ready_o,
    input  tsp_mig_fwd_t                                      fwd_i,
    // entries, for the arbiter's check one cycle ahead
    output logic          [NUM_FILTER-1:0]                    ent_valid_o,
    output tsp_page_t     [NUM_FILTER-1:0]                    ent_page_o,
    output logic          [NUM_FILTER-1:0]                    ent_change_o,
    // request-class candidate at A
    input  logic                                              cand_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the check reads the request fields of the op
    input  tsp_slice_op_t                                     cand_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic          [NUM_FILTER-1:0]                    cand_match_i,
    output logic                                              cand_hit_o,
    output logic                                              cand_ok_o,
    input  logic                                              cand_take_i,
    // migration-class candidate
    output logic                                              op_valid_o,
    input  logic                                              op_ready_i,
    output tsp_slice_op_t                                     op_o,
    output logic                                              op_next_valid_o,
    output tsp_slice_op_t                                     op_next_o,
    // issue into T1
    input  logic                                              issue_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the drain and the exclusion read the page of the op
    input  tsp_slice_op_t                                     issue_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    // entry tags for the compare of the row entering T3, its matches, ways of filtered pages
    output tsp_tag_t      [NUM_FILTER-1:0]                    cmp_tag_o,
    input  logic          [  NUM_WAYS-1:0][NUM_FILTER-1:0]    t3_cmp_i,
    output logic          [  NUM_WAYS-1:0]                    exclude_o,
    // E stage answers of line moves
    input  logic                                              pipe_rsp_valid_i,
    input  tsp_mig_rsp_t                                      pipe_rsp_i,
    // drain sources
    input  logic          [  NUM_MSHR-1:0]                    mshr_valid_i,
    input  tsp_line_t     [  NUM_MSHR-1:0]                    mshr_line_i,
    input  logic          [   NUM_WBB-1:0]                    wbb_busy_i,
    input  tsp_line_t     [   NUM_WBB-1:0]                    wbb_line_i,
    input  logic          [NUM_REPLAY-1:0]                    replay_valid_i,
    input  tsp_line_t     [NUM_REPLAY-1:0]                    replay_line_i,
    input  logic          [ NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0] tag_wq_valid_i,
    input  tsp_set_t      [ NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0] tag_wq_set_i,
    input  logic          [ NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_valid_i,
    input  tsp_set_t      [ NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_set_i,
    // rename answers from SRSP
    input  logic                                              ack_valid_i,
    input  tsp_core_id_t                                      ack_src_i,
    input  tsp_snp_tag_t                                      ack_tag_i,
    // Retry and SnpRename to egress
    output logic                                              dn_valid_o,
    input  logic                                              dn_ready_i,
    output tsp_dn_msg_t                                       dn_o,
    // I/O Retry
    output logic                                              io_rsp_valid_o,
    input  logic                                              io_rsp_ready_i,
    output tsp_io_rsp_t                                       io_rsp_o,
    // responses written at E and I/O answers, for the invariant checks
    input  logic                                              rsp_check_valid_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the checks read the page and the release mark
    input  tsp_slice_op_t                                     rsp_check_op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  tsp_dn_op_e                                        rsp_check_dn_i,
    // tracker tap
    output logic                                              set_s_valid_o,
    output tsp_page_t                                         set_s_page_o
);

  localparam int unsigned RSP_DEPTH = 6;
  localparam int unsigned RSP_CNT_W = $clog2(RSP_DEPTH + 1);
  localparam int unsigned DN_DEPTH = 2;
  localparam int unsigned FWD_DEPTH = 2;
  localparam int unsigned MOVE_DEPTH = 4;
  localparam int unsigned ROLE_S = 0;
  localparam int unsigned ROLE_D = 1;

  function automatic tsp_filter_id_t filter_id(logic [MIG_CTX_W-1:0] ctx, logic role_dest);
    return {ctx, role_dest};
  endfunction

  function automatic tsp_line_t page_line(tsp_page_t page, tsp_line_index_t index);
    return {page, index};
  endfunction

  // ==========================================================================
  // Filter entries
  // ==========================================================================

  logic           [ NUM_FILTER-1:0] ent_valid_q;
  tsp_page_t      [ NUM_FILTER-1:0] ent_page_q;
  tsp_color_t     [ NUM_FILTER-1:0] ent_color_q;
  logic           [ NUM_FILTER-1:0] ent_release_q;
  logic           [ NUM_FILTER-1:0] ent_retire_q;
  tsp_core_vec_t  [NUM_MIG_CTX-1:0] ack_q;
  tsp_core_vec_t  [NUM_MIG_CTX-1:0] fence_q;
  logic           [NUM_MIG_CTX-1:0] released_q;
  logic           [NUM_MIG_CTX-1:0] renaming_q;
  logic           [NUM_MIG_CTX-1:0] rename_sent_q;
  logic           [NUM_MIG_CTX-1:0] drained_q;
  logic           [NUM_MIG_CTX-1:0] ctx_busy_q;
  logic           [NUM_MIG_CTX-1:0][RSP_CNT_W-1:0] ctx_moves_q;

  // ==========================================================================
  // Filter check at A
  // ==========================================================================

  logic                             take_hold;
  logic                             take_retry;
  logic                             take_fence;
  tsp_filter_id_t                   take_list;
  logic           [  MIG_CTX_W-1:0] fence_ctx;
  logic           [ NUM_FILTER-1:0] ent_closed;
  logic           [            1:0] hold_entry_room;
  logic           [            1:0] hold_buf_room;
  logic                             dn_room;
  logic                             snp_want;
  logic                             push_valid;
  tsp_filter_id_t                   push_list;
  tsp_held_t                        push_held;
  tsp_poison_t                      push_poison;
  tsp_line_data_t                   push_data;
  logic           [ NUM_FILTER-1:0] push_lists;

  // retiring S entries and releasing D entries take nothing more
  for (genvar e = 0; e < NUM_FILTER; e++) begin : g_closed
    if (e % 2 == ROLE_S) begin : g_source
      assign ent_closed[e] = ent_retire_q[e];
    end else begin : g_dest
      assign ent_closed[e] = ent_release_q[e];
    end
  end

  tsp_filter_check u_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cand_valid_i  (cand_valid_i),
      .cand_op_i     (cand_op_i),
      .cand_match_i  (cand_match_i),
      .cand_hit_o    (cand_hit_o),
      .cand_ok_o     (cand_ok_o),
      .cand_take_i   (cand_take_i),
      .ent_closed_i  (ent_closed),
      .entry_room_i  (hold_entry_room),
      .buf_room_i    (hold_buf_room),
      .dn_room_i     (dn_room),
      .snp_want_i    (snp_want),
      .take_hold_o   (take_hold),
      .take_retry_o  (take_retry),
      .take_fence_o  (take_fence),
      .take_list_o   (take_list),
      .push_valid_o  (push_valid),
      .push_list_o   (push_list),
      .push_o        (push_held),
      .push_poison_o (push_poison),
      .push_data_o   (push_data),
      .push_lists_o  (push_lists),
      .io_rsp_valid_o(io_rsp_valid_o),
      .io_rsp_ready_i(io_rsp_ready_i),
      .io_rsp_o      (io_rsp_o)
  );

  assign fence_ctx = cand_op_i.mig.ctx;

  // ==========================================================================
  // Hold buffer
  // ==========================================================================

  tsp_filter_id_t                  pop_list;
  logic                            head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the line buffer fields are read inside the hold buffer
  tsp_held_t                       head;
  /* verilator lint_on UNUSEDSIGNAL */
  tsp_poison_t                     head_poison;
  tsp_line_data_t                  head_data;
  logic                            pop;
  logic                            stage;
  logic                            held_pop;
  logic                            rel_valid;
  tsp_filter_id_t                  rel_list;
  /* verilator lint_off UNUSEDSIGNAL */  // the line buffer fields are read inside the hold buffer
  tsp_held_t                       rel;
  /* verilator lint_on UNUSEDSIGNAL */
  tsp_poison_t                     rel_poison;
  tsp_line_data_t                  rel_data;
  logic           [NUM_FILTER-1:0] list_busy;
  logic           [NUM_FILTER-1:0] list_queued;
  /* verilator lint_off UNUSEDSIGNAL */  // the count is read by the assertions only
  logic           [   HOLD_ID_W:0] hold_count;
  /* verilator lint_on UNUSEDSIGNAL */

  tsp_hold_buf u_hold_buf (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .push_valid_i (push_valid),
      .push_list_i  (push_list),
      .push_i       (push_held),
      .push_poison_i(push_poison),
      .push_data_i  (push_data),
      .entry_room_o (hold_entry_room),
      .buf_room_o   (hold_buf_room),
      .pop_list_i   (pop_list),
      .head_valid_o (head_valid),
      .head_o       (head),
      .head_poison_o(head_poison),
      .head_data_o  (head_data),
      .pop_i        (pop),
      .stage_i      (stage),
      .rel_valid_o  (rel_valid),
      .rel_list_o   (rel_list),
      .rel_o        (rel),
      .rel_poison_o (rel_poison),
      .rel_data_o   (rel_data),
      .rel_take_i   (held_pop),
      .list_busy_o  (list_busy),
      .list_queued_o(list_queued),
      .count_o      (hold_count)
  );

  // ==========================================================================
  // Engine operation intake
  // ==========================================================================

  tsp_filter_id_t                 mig_id;
  logic                           mig_take;
  logic                           is_move;
  logic                           ctx_idle;
  logic                           accept_ok;
  logic                           move_room;
  logic                           move_pop;
  logic           [RSP_CNT_W-1:0] moves_issued_q;
  logic                           fwd_valid;
  logic                           poll_busy;
  logic                           rsp_room;

  assign mig_id = filter_id(mig_i.ctx, mig_i.role_dest);
  assign is_move = mig_i.op inside {MIG_LINE_TAKE, MIG_LINE_INSTALL};
  assign ctx_idle = !ctx_busy_q[mig_i.ctx] && ctx_moves_q[mig_i.ctx] == '0;

  // Line moves of a context may follow each other into the pipeline, which
  // answers them in order at E. Any other op waits until its context has no
  // answer outstanding, so the answers of a context keep their order.
  always_comb begin
    accept_ok = rsp_room;
    if (!is_move) begin
      accept_ok &= ctx_idle;
    end
    unique case (mig_i.op)
      MIG_FILTER_SET:                  accept_ok &= !ent_valid_q[mig_id];
      MIG_DRAIN_POLL:                  accept_ok &= !poll_busy;
      MIG_LINE_TAKE, MIG_LINE_INSTALL: accept_ok &= !ctx_busy_q[mig_i.ctx] && move_room;
      MIG_RELEASE:                     accept_ok &= !mig_i.role_dest || !fwd_valid;
      default: begin
      end
    endcase
  end

  assign mig_ready_o = accept_ok;
  assign mig_take    = mig_valid_i && mig_ready_o;

  // A filter set in the S role or a rename clears its context's rename
  // state. The context and the op are decoded beside the ready, which the
  // clear takes last, so the late ready does not pass through the decode.
  logic [NUM_MIG_CTX-1:0] rename_clear;

  always_comb begin
    for (int c = 0; c < NUM_MIG_CTX; c++) begin
      rename_clear[c] = mig_valid_i && mig_i.ctx == MIG_CTX_W'(c) &&
          (mig_i.op == MIG_RENAME || (mig_i.op == MIG_FILTER_SET && !mig_i.role_dest)) &&
          accept_ok;
    end
  end

  // a line move as a pipeline op
  tsp_slice_op_t move_op;

  always_comb begin
    move_op           = '0;
    move_op.kind      = OPK_MIG;
    move_op.dest      = DEST_NONE;
    move_op.req_op    = REQ_RD_SHARED;
    move_op.part      = mig_i.state.part;
    move_op.line      = page_line(mig_i.page, mig_i.line_index);
    move_op.counted   = 1'b1;
    move_op.mig.op    = mig_i.op;
    move_op.mig.ctx   = mig_i.ctx;
    move_op.mig.state = mig_i.state;
    move_op.strb      = '1;
    move_op.poison    = mig_i.poison;
    move_op.data      = mig_i.data;
  end

  // a forward from S, named by D's entry
  tsp_slice_op_t forward_op;

  always_comb begin
    forward_op              = '0;
    forward_op.kind         = OPK_CORE;
    forward_op.dest         = DEST_CORE;
    forward_op.req_op       = fwd_i.req.req_op;
    forward_op.src          = fwd_i.req.src;
    forward_op.txn_id       = fwd_i.req.txn_id;
    forward_op.part         = fwd_i.part;
    forward_op.line         = page_line(ent_page_q[filter_id(fwd_i.ctx, 1'b1)], fwd_i.line_index);
    forward_op.mig.released = 1'b1;
    forward_op.strb         = '1;
    forward_op.poison       = fwd_i.poison;
    forward_op.data         = fwd_i.data;
  end


  // ==========================================================================
  // Hold buffer pops: S forwards, D issues
  // ==========================================================================

  logic          [NUM_FILTER-1:0] pop_want;
  logic                           pop_any;
  logic                           pop_is_d;
  logic                           held_valid;
  logic                           held_pop_free;
  logic                           offer_held;
  tsp_filter_id_t                 offer_list_q;
  tsp_slice_op_t                  held_op;
  logic                           fwd_rsp_push;

  always_comb begin
    pop_list = '0;
    pop_any  = 1'b0;
    for (int e = NUM_FILTER - 1; e >= 0; e--) begin
      pop_want[e] = list_queued[e] && ent_release_q[e];
      if (pop_want[e]) begin
        pop_list = tsp_filter_id_t'(e);
        pop_any  = 1'b1;
      end
    end
  end

  assign pop_is_d = pop_list[0] == 1'(ROLE_D);

  always_comb begin
    held_op              = '0;
    held_op.kind         = OPK_CORE;
    held_op.dest         = DEST_CORE;
    held_op.req_op       = rel.req_op;
    held_op.src          = rel.src;
    held_op.txn_id       = rel.txn_id;
    held_op.part         = rel.part;
    held_op.line         = page_line(ent_page_q[rel_list], rel.line_index);
    held_op.mig.released = 1'b1;
    held_op.strb         = '1;
    // Only a WriteBack owns a line buffer. The buffer number of another
    // request is left over and may name a buffer that a later WriteBack takes,
    // so its data would change while the op waits for the arbiter.
    held_op.poison       = rel.has_buf ? rel_poison : '0;
    held_op.data         = rel.has_buf ? rel_data : '0;
  end

  // D's held requests go from the hold buffer's release register into the
  // migration class's offer register. The release register takes the next
  // head only when that needs no grant.
  assign held_valid = rel_valid;
  assign stage      = pop_any && pop_is_d && head_valid && (!rel_valid || held_pop_free);

  // ==========================================================================
  // Migration-class candidate
  // ==========================================================================

  tsp_filter_issue #(
      .MOVE_DEPTH(MOVE_DEPTH),
      .FWD_DEPTH (FWD_DEPTH)
  ) u_issue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .move_valid_i(mig_take && is_move),
      .move_room_o (move_room),
      .move_i      (move_op),
      .move_pop_o  (move_pop),
      .fwd_valid_i (fwd_valid_i),
      .fwd_ready_o (fwd_ready_o),
      .fwd_i       (forward_op),
      .fwd_queued_o(fwd_valid),
      .held_valid_i(held_valid),
      .held_i      (held_op),
      .held_pop_o     (held_pop),
      .held_pop_free_o(held_pop_free),
      .op_valid_o     (op_valid_o),
      .op_ready_i     (op_ready_i),
      .op_o           (op_o),
      .next_valid_o   (op_next_valid_o),
      .next_o         (op_next_o),
      .offer_held_o   (offer_held)
  );

  // The held request in the offer register still belongs to its list, as
  // does one that waits in the hold buffer's write register.
  logic [NUM_FILTER-1:0] list_open;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_list_q <= '0;
    end else if (held_pop) begin
      offer_list_q <= rel_list;
    end
  end

  for (genvar e = 0; e < NUM_FILTER; e++) begin : g_list_open
    assign list_open[e] = list_busy[e] || push_lists[e] ||
        (offer_held && offer_list_q == tsp_filter_id_t'(e));
  end

  // ==========================================================================
  // Answers
  // ==========================================================================

  logic         [NUM_MIG_CTX-1:0] pend_q;
  tsp_mig_op_e  [NUM_MIG_CTX-1:0] pend_op_q;
  logic         [NUM_MIG_CTX-1:0] pend_done_q;
  logic         [NUM_MIG_CTX-1:0] pend_set;
  logic         [  MIG_CTX_W-1:0] pend_ctx;
  logic                           pend_push;
  tsp_mig_rsp_t                   pend_rsp;
  tsp_mig_rsp_t                   fwd_rsp;

  always_comb begin
    pend_ctx = '0;
    for (int c = NUM_MIG_CTX - 1; c >= 0; c--) begin
      if (pend_q[c]) begin
        pend_ctx = MIG_CTX_W'(c);
      end
    end
  end

  always_comb begin
    pend_rsp      = '0;
    pend_rsp.op   = pend_op_q[pend_ctx];
    pend_rsp.ctx  = pend_ctx;
    pend_rsp.done = pend_done_q[pend_ctx];
  end

  always_comb begin
    fwd_rsp            = '0;
    fwd_rsp.op         = MIG_FORWARD;
    fwd_rsp.ctx        = pop_list[FILTER_ID_W-1:1];
    fwd_rsp.line_index = head.line_index;
    fwd_rsp.req.req_op = head.req_op;
    fwd_rsp.req.src    = head.src;
    fwd_rsp.req.txn_id = head.txn_id;
    fwd_rsp.state.part = head.part;
    fwd_rsp.poison     = head.has_buf ? head_poison : '0;
    fwd_rsp.data       = head.has_buf ? head_data : '0;
  end

  tsp_filter_answers #(
      .DEPTH(RSP_DEPTH)
  ) u_answers (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .reserve_i   (mig_take),
      .room_o      (rsp_room),
      .pipe_valid_i(pipe_rsp_valid_i),
      .pipe_i      (pipe_rsp_i),
      .pend_valid_i(|pend_q),
      .pend_i      (pend_rsp),
      .pend_push_o (pend_push),
      .fwd_valid_i (pop_any && !pop_is_d && head_valid),
      .fwd_i       (fwd_rsp),
      .fwd_push_o  (fwd_rsp_push),
      .rsp_valid_o (mig_rsp_valid_o),
      .rsp_ready_i (mig_rsp_ready_i),
      .rsp_o       (mig_rsp_o)
  );

  // line moves per context, from acceptance to answer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_moves_q    <= '0;
      moves_issued_q <= '0;
    end else begin
      for (int c = 0; c < NUM_MIG_CTX; c++) begin
        ctx_moves_q[c] <= ctx_moves_q[c] +
            RSP_CNT_W'(mig_take && is_move && mig_i.ctx == MIG_CTX_W'(c)) -
            RSP_CNT_W'(pipe_rsp_valid_i && pipe_rsp_i.ctx == MIG_CTX_W'(c));
      end
      moves_issued_q <= moves_issued_q + RSP_CNT_W'(move_pop) - RSP_CNT_W'(pipe_rsp_valid_i);
    end
  end

  // ==========================================================================
  // Drain poll
  // ==========================================================================

  logic                 poll2_q;
  logic [MIG_CTX_W-1:0] poll_ctx_q;
  logic                 poll_found_q;
  logic                 poll_exact_q;
  logic                 poll_retire_q;

  tsp_filter_drain u_drain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .issue_valid_i  (issue_valid_i),
      .issue_op_i     (issue_op_i),
      .poll_i         (mig_take && mig_i.op == MIG_DRAIN_POLL),
      .poll_ctx_i     (mig_i.ctx),
      .poll_page_i    (ent_page_q[filter_id(mig_i.ctx, 1'b0)]),
      .poll_retire_i  (released_q[mig_i.ctx]),
      .mshr_valid_i   (mshr_valid_i),
      .mshr_line_i    (mshr_line_i),
      .wbb_busy_i     (wbb_busy_i),
      .wbb_line_i     (wbb_line_i),
      .replay_valid_i (replay_valid_i),
      .replay_line_i  (replay_line_i),
      .tag_wq_valid_i (tag_wq_valid_i),
      .tag_wq_set_i   (tag_wq_set_i),
      .data_wq_valid_i(data_wq_valid_i),
      .data_wq_set_i  (data_wq_set_i),
      .busy_o         (poll_busy),
      .done_valid_o   (poll2_q),
      .done_ctx_o     (poll_ctx_q),
      .done_retire_o  (poll_retire_q),
      .found_o        (poll_found_q),
      .exact_o        (poll_exact_q)
  );

  // ==========================================================================
  // Victim exclusion
  // ==========================================================================

  tsp_filter_exclude u_exclude (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ent_valid_i (ent_valid_q),
      .ent_retire_i(ent_retire_q),
      .ent_page_i  (ent_page_q),
      .issue_op_i  (issue_op_i),
      .cmp_tag_o   (cmp_tag_o),
      .t3_cmp_i    (t3_cmp_i),
      .exclude_o   (exclude_o)
  );

  // ==========================================================================
  // Retry and SnpRename messages
  // ==========================================================================

  logic        [MIG_CTX_W-1:0] snp_ctx;
  logic                        snp_push;
  logic                        dn_fifo_room;

  always_comb begin
    snp_ctx  = '0;
    snp_want = 1'b0;
    for (int c = NUM_MIG_CTX - 1; c >= 0; c--) begin
      if (renaming_q[c] && !rename_sent_q[c]) begin
        snp_ctx  = MIG_CTX_W'(c);
        snp_want = 1'b1;
      end
    end
  end

  assign dn_room = dn_fifo_room;
  assign snp_push = snp_want && dn_fifo_room;

  tsp_filter_dn #(
      .DEPTH(DN_DEPTH)
  ) u_dn (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .room_o        (dn_fifo_room),
      .check_retry_i (take_retry),
      .check_src_i   (cand_op_i.src),
      .check_txn_id_i(cand_op_i.txn_id),
      .check_line_i  (cand_op_i.line),
      .rename_i      (snp_push),
      .rename_ctx_i  (snp_ctx),
      .rename_line_i (page_line(ent_page_q[filter_id(snp_ctx, 1'b0)], '0)),
      .rename_color_i(ent_color_q[filter_id(snp_ctx, 1'b0)]),
      .dn_valid_o    (dn_valid_o),
      .dn_ready_i    (dn_ready_i),
      .dn_o          (dn_o)
  );

  assign pop = fwd_rsp_push;

  // ==========================================================================
  // Entry and context state
  // ==========================================================================

  logic                  ack_ctx_ok;
  logic [ MIG_CTX_W-1:0] ack_ctx;
  logic [NUM_FILTER-1:0] release_end;
  logic [NUM_MIG_CTX-1:0] fences_in;

  for (genvar c = 0; c < NUM_MIG_CTX; c++) begin : g_fences
    assign fences_in[c] = &fence_q[c];
  end

  assign ack_ctx = ack_tag_i.entry[MIG_CTX_W-1:0];
  assign ack_ctx_ok = ack_tag_i.owner == SNP_OWNER_RENAME && renaming_q[ack_ctx] &&
      rename_sent_q[ack_ctx];

  // A release ends once its list is empty, with nothing in the hold buffer's
  // write register or the offer register, and no hold joins it in this
  // cycle. S's entry still holds while it forwards.
  always_comb begin
    for (int e = 0; e < NUM_FILTER; e++) begin
      release_end[e] = ent_release_q[e] && !list_open[e] &&
          !(take_hold && take_list == tsp_filter_id_t'(e));
    end
  end

  // entries written at this edge, for the arbiter's correction
  logic [NUM_FILTER-1:0] ent_change_q;
  logic [NUM_FILTER-1:0] ent_change;
  logic [NUM_FILTER-1:0] retire_end;

  always_comb begin
    for (int e = 0; e < NUM_FILTER; e++) begin
      retire_end[e] = ent_retire_q[e] && fences_in[e/2] && !push_lists[e];
      ent_change[e] = release_end[e] || retire_end[e] ||
          (mig_take && mig_id == tsp_filter_id_t'(e) &&
           mig_i.op inside {MIG_FILTER_SET, MIG_RELEASE});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_change_q <= '0;
    end else begin
      ent_change_q <= ent_change;
    end
  end

  assign ent_valid_o  = ent_valid_q;
  assign ent_page_o   = ent_page_q;
  assign ent_change_o = ent_change_q;

  always_comb begin
    pend_set = '0;
    for (int c = 0; c < NUM_MIG_CTX; c++) begin
      if (release_end[2*c] || release_end[2*c+1]) begin
        pend_set[c] = 1'b1;
      end
      if (renaming_q[c] && rename_sent_q[c] && &ack_q[c]) begin
        pend_set[c] = 1'b1;
      end
    end
    if (poll2_q) begin
      pend_set[poll_ctx_q] = 1'b1;
    end
    if (mig_take && mig_i.op == MIG_FILTER_SET) begin
      pend_set[mig_i.ctx] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ent_valid_q   <= '0;
      ent_page_q    <= '0;
      ent_color_q   <= '0;
      ent_release_q <= '0;
      ent_retire_q  <= '0;
      ack_q         <= '0;
      fence_q       <= '0;
      released_q    <= '0;
      renaming_q    <= '0;
      rename_sent_q <= '0;
      drained_q     <= '0;
      ctx_busy_q    <= '0;
      pend_q        <= '0;
      pend_done_q   <= '0;
      for (int c = 0; c < NUM_MIG_CTX; c++) begin
        pend_op_q[c] <= MIG_FILTER_SET;
      end
    end else begin
      for (int e = 0; e < NUM_FILTER; e++) begin
        // S's entry retires until every fence is in
        if (release_end[e]) begin
          ent_release_q[e] <= 1'b0;
          if (e % 2 == ROLE_S && !fences_in[e/2]) begin
            ent_retire_q[e] <= 1'b1;
          end else begin
            ent_valid_q[e] <= 1'b0;
          end
          if (e % 2 == ROLE_S) begin
            released_q[e/2] <= 1'b1;
          end
        end
        if (retire_end[e]) begin
          ent_valid_q[e]  <= 1'b0;
          ent_retire_q[e] <= 1'b0;
        end
      end

      // answers that wait for their slot
      if (pend_push) begin
        pend_q[pend_ctx]     <= 1'b0;
        ctx_busy_q[pend_ctx] <= 1'b0;
      end
      for (int c = 0; c < NUM_MIG_CTX; c++) begin
        if (pend_set[c]) begin
          pend_q[c] <= 1'b1;
        end
        if (renaming_q[c] && rename_sent_q[c] && &ack_q[c]) begin
          renaming_q[c]  <= 1'b0;
          pend_op_q[c]   <= MIG_RENAME;
          pend_done_q[c] <= 1'b1;
        end
        if (release_end[2*c] || release_end[2*c+1]) begin
          pend_op_q[c]   <= MIG_RELEASE;
          pend_done_q[c] <= 1'b1;
        end
      end
      if (poll2_q) begin
        pend_op_q[poll_ctx_q] <= MIG_DRAIN_POLL;
        if (poll_retire_q) begin
          pend_done_q[poll_ctx_q] <= !ent_valid_q[filter_id(poll_ctx_q, 1'b0)];
        end else begin
          pend_done_q[poll_ctx_q] <= !poll_found_q;
          if (!poll_found_q) begin
            drained_q[poll_ctx_q] <= 1'b1;
          end
        end
      end

      // SnpRename and RenameAcks
      if (snp_push) begin
        rename_sent_q[snp_ctx] <= 1'b1;
      end
      if (ack_valid_i && ack_ctx_ok) begin
        ack_q[ack_ctx][ack_src_i] <= 1'b1;
      end
      if (take_fence) begin
        fence_q[fence_ctx][cand_op_i.src] <= 1'b1;
      end

      if (mig_take) begin
        if (!is_move) begin
          ctx_busy_q[mig_i.ctx] <= 1'b1;
        end
        unique case (mig_i.op)
          MIG_FILTER_SET: begin
            ent_valid_q[mig_id]    <= 1'b1;
            ent_page_q[mig_id]     <= mig_i.page;
            ent_color_q[mig_id]    <= mig_i.new_color;
            ent_release_q[mig_id]  <= 1'b0;
            pend_op_q[mig_i.ctx]   <= MIG_FILTER_SET;
            pend_done_q[mig_i.ctx] <= 1'b1;
            ent_retire_q[mig_id]   <= 1'b0;
            if (!mig_i.role_dest) begin
              drained_q[mig_i.ctx]  <= 1'b0;
              renaming_q[mig_i.ctx] <= 1'b0;
              released_q[mig_i.ctx] <= 1'b0;
            end
          end
          MIG_RENAME: begin
            renaming_q[mig_i.ctx] <= 1'b1;
          end
          MIG_RELEASE: begin
            ent_release_q[mig_id] <= 1'b1;
          end
          default: begin
          end
        endcase
      end
      for (int c = 0; c < NUM_MIG_CTX; c++) begin
        if (rename_clear[c]) begin
          rename_sent_q[c] <= 1'b0;
          ack_q[c]         <= '0;
          fence_q[c]       <= '0;
        end
      end
    end
  end

  assign set_s_valid_o = mig_take && mig_i.op == MIG_FILTER_SET && !mig_i.role_dest;
  assign set_s_page_o  = mig_i.page;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_HANDSHAKE(MigOp_A, mig_valid_i, mig_ready_o, mig_i)
  `TSP_ASSERT_HANDSHAKE(MigClassOp_A, op_valid_o, op_ready_i, op_o)
  `TSP_ASSERT_HANDSHAKE(MigFwd_A, fwd_valid_i, fwd_ready_o, fwd_i)
  `TSP_ASSERT_HANDSHAKE(MigRsp_A, mig_rsp_valid_o, mig_rsp_ready_i, mig_rsp_o)
  `TSP_ASSERT_HANDSHAKE(Dn_A, dn_valid_o, dn_ready_i, dn_o)
  `TSP_ASSERT(MoveAnswerIssued_A, pipe_rsp_valid_i |-> moves_issued_q != '0)
  `TSP_ASSERT(MoveAnswerOwned_A, pipe_rsp_valid_i |-> ctx_moves_q[pipe_rsp_i.ctx] != '0)
  `TSP_ASSERT(MoveNotBehindOther_A, mig_take && is_move |-> !ctx_busy_q[mig_i.ctx])
  `TSP_ASSERT(OtherNotBehindMove_A,
              mig_take && !is_move |-> ctx_moves_q[mig_i.ctx] == '0)
  `TSP_ASSERT(RenameAckExpected_A, ack_valid_i |-> ack_ctx_ok)
  `TSP_ASSERT(RenameAckOnce_A, ack_valid_i && ack_ctx_ok |-> !ack_q[ack_ctx][ack_src_i])
  `TSP_ASSERT(ForwardHasDest_A, fwd_valid_i |-> ent_valid_q[filter_id(fwd_i.ctx, 1'b1)])
  `TSP_ASSERT(NoForwardOp_A, mig_valid_i |-> mig_i.op != MIG_FORWARD)
  `TSP_ASSERT(OpDefined_A, mig_valid_i |-> mig_i.op inside {MIG_FILTER_SET, MIG_DRAIN_POLL,
                           MIG_LINE_TAKE, MIG_LINE_INSTALL, MIG_RENAME, MIG_RELEASE})
  // an entry that is not valid has an empty list, so a set finds it empty
  `TSP_ASSERT(SetListEmpty_A, mig_take && mig_i.op == MIG_FILTER_SET |-> !list_busy[mig_id])
  `TSP_ASSERT(PollHasEntry_A, mig_take && mig_i.op == MIG_DRAIN_POLL |-> ent_valid_q[filter_id(
                              mig_i.ctx, 1'b0)] || released_q[mig_i.ctx])
  `TSP_ASSERT(RenameHasEntry_A, mig_take && mig_i.op == MIG_RENAME |-> ent_valid_q[filter_id(
                                mig_i.ctx, 1'b0)])
  `TSP_ASSERT(ReleaseHasEntry_A, mig_take && mig_i.op == MIG_RELEASE |-> ent_valid_q[mig_id] &&
                                 !ent_retire_q[mig_id] && !ent_release_q[mig_id])

  // fences, retiring entries and the closed release list
  `TSP_ASSERT(FenceExpected_A, take_fence |-> rename_sent_q[fence_ctx] &&
                               ent_valid_q[filter_id(fence_ctx, 1'b0)])
  `TSP_ASSERT(FenceOnce_A, take_fence |-> !fence_q[fence_ctx][cand_op_i.src])
  `TSP_ASSERT(HoldHasRoom_A, take_hold |-> 32'(hold_count) + 32'(push_valid) < NUM_HOLD)

  // a held request is never left outside its list
  `TSP_ASSERT(HoldJoinsOpenList_A, push_valid |-> ent_valid_q[push_list] && !ent_retire_q[push_list])

  // A drained page stays drained. Queued writes of other pages in its sets may come and go.
  `TSP_ASSERT(DrainedStays_A, poll2_q && drained_q[poll_ctx_q] |-> !poll_exact_q)

  for (genvar e = 0; e < NUM_FILTER; e++) begin : g_entry_check
    `TSP_ASSERT(ClosedHoldsNothingNew_A, ent_closed[e] |-> !(take_hold && take_list == tsp_filter_id_t'(e)))
    `TSP_ASSERT(EndWaitsForWrite_A, push_lists[e] |-> !release_end[e] && !retire_end[e])
    `TSP_ASSERT(ClosedListEmpty_A, !ent_valid_q[e] || ent_retire_q[e] |-> !list_open[e])
    if (e % 2 == ROLE_S) begin : g_retire
      `TSP_ASSERT(RetireIsValid_A, ent_retire_q[e] |-> ent_valid_q[e] && !ent_release_q[e] &&
                                   !list_busy[e] && released_q[e/2])
      `TSP_ASSERT(RetireWaitsFences_A, ent_retire_q[e] && !fences_in[e/2] && !(mig_take &&
                                       mig_id == tsp_filter_id_t'(e)) |=> ent_retire_q[e])
    end else begin : g_no_retire
      `TSP_ASSERT(DestNeverRetires_A, !ent_retire_q[e])
    end
    for (genvar f = e + 1; f < NUM_FILTER; f++) begin : g_pair
      `TSP_ASSERT(PageUnique_A, ent_valid_q[e] && ent_valid_q[f] |-> ent_page_q[e] != ent_page_q[f])
    end
    // after the drain, only line moves of the page issue in S
    if (e % 2 == ROLE_S) begin : g_source
      `TSP_ASSERT(NothingAfterDrain_A,
                  issue_valid_i && ent_valid_q[e] && drained_q[e/2] && line_page(
                      issue_op_i.line
                  ) == ent_page_q[e] |-> issue_op_i.kind == OPK_MIG)
      `TSP_ASSERT(NoAnswerAfterDrain_A,
                  rsp_check_valid_i && ent_valid_q[e] && drained_q[e/2] && line_page(
                      rsp_check_op_i.line
                  ) == ent_page_q[e] |-> rsp_check_dn_i == DN_RETRY)
    end else begin : g_dest
      `TSP_ASSERT(NoAnswerBeforeRelease_A,
                  rsp_check_valid_i && ent_valid_q[e] && line_page(
                      rsp_check_op_i.line
                  ) == ent_page_q[e] |-> rsp_check_op_i.mig.released)
    end
  end

  `TSP_ASSERT_KNOWN(MigReadyKnown_A, {mig_ready_o, fwd_ready_o})

endmodule
