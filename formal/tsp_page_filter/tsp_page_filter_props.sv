// ============================================================================
// tsp_page_filter_props.sv : rename answer and fence rules, M38 miter
// ============================================================================

module tsp_page_filter_props
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              mig_valid_i,
    input tsp_mig_op_t                                       mig_i,
    input logic                                              mig_rsp_ready_i,
    input logic                                              fwd_valid_i,
    input tsp_mig_fwd_t                                      fwd_i,
    input logic                                              cand_valid_i,
    input tsp_slice_op_t                                     cand_op_i,
    input logic                                              cand_take_i,
    input logic                                              op_ready_i,
    input logic                                              issue_valid_i,
    input tsp_slice_op_t                                     issue_op_i,
    input logic          [  NUM_WAYS-1:0][   NUM_FILTER-1:0] t3_cmp_i,
    input logic                                              pipe_rsp_valid_i,
    input tsp_mig_rsp_t                                      pipe_rsp_i,
    input logic          [  NUM_MSHR-1:0]                    mshr_valid_i,
    input tsp_line_t     [  NUM_MSHR-1:0]                    mshr_line_i,
    input logic          [   NUM_WBB-1:0]                    wbb_busy_i,
    input tsp_line_t     [   NUM_WBB-1:0]                    wbb_line_i,
    input logic          [NUM_REPLAY-1:0]                    replay_valid_i,
    input tsp_line_t     [NUM_REPLAY-1:0]                    replay_line_i,
    input logic          [ NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0] tag_wq_valid_i,
    input tsp_set_t      [ NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0] tag_wq_set_i,
    input logic          [ NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_valid_i,
    input tsp_set_t      [ NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_set_i,
    input logic                                              ack_valid_i,
    input tsp_core_id_t                                      ack_src_i,
    input tsp_snp_tag_t                                      ack_tag_i,
    input logic                                              dn_ready_i,
    input logic                                              io_rsp_ready_i,
    input logic                                              rsp_check_valid_i,
    input tsp_slice_op_t                                     rsp_check_op_i,
    input tsp_dn_op_e                                        rsp_check_dn_i
);

  // ==========================================================================
  // Product and mutant copy
  // ==========================================================================

  typedef struct packed {
    logic                         mig_ready;
    logic                         mig_rsp_valid;
    tsp_mig_rsp_t                 mig_rsp;
    logic                         fwd_ready;
    logic          [NUM_FILTER-1:0] ent_valid;
    tsp_page_t     [NUM_FILTER-1:0] ent_page;
    logic          [NUM_FILTER-1:0] ent_change;
    logic                         cand_hit;
    logic                         cand_ok;
    logic                         op_valid;
    tsp_slice_op_t                op;
    logic                         op_next_valid;
    tsp_slice_op_t                op_next;
    tsp_tag_t      [NUM_FILTER-1:0] cmp_tag;
    logic          [NUM_WAYS-1:0] exclude;
    logic                         dn_valid;
    tsp_dn_msg_t                  dn;
    logic                         io_rsp_valid;
    tsp_io_rsp_t                  io_rsp;
    logic                         set_s_valid;
    tsp_page_t                    set_s_page;
  } ports_t;

  ports_t                gold;
  logic [NUM_FILTER-1:0] cand_match;

`define TSP_PAGE_FILTER_PORTS(out) \
      .clk_i            (clk_i), \
      .rst_ni           (rst_ni), \
      .mig_valid_i      (mig_valid_i), \
      .mig_ready_o      (out.mig_ready), \
      .mig_i            (mig_i), \
      .mig_rsp_valid_o  (out.mig_rsp_valid), \
      .mig_rsp_ready_i  (mig_rsp_ready_i), \
      .mig_rsp_o        (out.mig_rsp), \
      .fwd_valid_i      (fwd_valid_i), \
      .fwd_ready_o      (out.fwd_ready), \
      .fwd_i            (fwd_i), \
      .ent_valid_o      (out.ent_valid), \
      .ent_page_o       (out.ent_page), \
      .ent_change_o     (out.ent_change), \
      .cand_valid_i     (cand_valid_i), \
      .cand_op_i        (cand_op_i), \
      .cand_match_i     (cand_match), \
      .cand_hit_o       (out.cand_hit), \
      .cand_ok_o        (out.cand_ok), \
      .cand_take_i      (cand_take_i), \
      .op_valid_o       (out.op_valid), \
      .op_ready_i       (op_ready_i), \
      .op_o             (out.op), \
      .op_next_valid_o  (out.op_next_valid), \
      .op_next_o        (out.op_next), \
      .issue_valid_i    (issue_valid_i), \
      .issue_op_i       (issue_op_i), \
      .cmp_tag_o        (out.cmp_tag), \
      .t3_cmp_i         (t3_cmp_i), \
      .exclude_o        (out.exclude), \
      .pipe_rsp_valid_i (pipe_rsp_valid_i), \
      .pipe_rsp_i       (pipe_rsp_i), \
      .mshr_valid_i     (mshr_valid_i), \
      .mshr_line_i      (mshr_line_i), \
      .wbb_busy_i       (wbb_busy_i), \
      .wbb_line_i       (wbb_line_i), \
      .replay_valid_i   (replay_valid_i), \
      .replay_line_i    (replay_line_i), \
      .tag_wq_valid_i   (tag_wq_valid_i), \
      .tag_wq_set_i     (tag_wq_set_i), \
      .data_wq_valid_i  (data_wq_valid_i), \
      .data_wq_set_i    (data_wq_set_i), \
      .ack_valid_i      (ack_valid_i), \
      .ack_src_i        (ack_src_i), \
      .ack_tag_i        (ack_tag_i), \
      .dn_valid_o       (out.dn_valid), \
      .dn_ready_i       (dn_ready_i), \
      .dn_o             (out.dn), \
      .io_rsp_valid_o   (out.io_rsp_valid), \
      .io_rsp_ready_i   (io_rsp_ready_i), \
      .io_rsp_o         (out.io_rsp), \
      .rsp_check_valid_i(rsp_check_valid_i), \
      .rsp_check_op_i   (rsp_check_op_i), \
      .rsp_check_dn_i   (rsp_check_dn_i), \
      .set_s_valid_o    (out.set_s_valid), \
      .set_s_page_o     (out.set_s_page)

  tsp_page_filter u_gold (`TSP_PAGE_FILTER_PORTS(gold));

  // the entries of the candidate's page, as the slice arbiter gives them
  always_comb begin
    for (int e = 0; e < NUM_FILTER; e++) begin
      cand_match[e] = gold.ent_valid[e] && gold.ent_page[e] == line_page(cand_op_i.line);
    end
  end

`ifdef M38_EQUAL
  ports_t mutant;

  tsp_page_filter_m38 u_mutant (`TSP_PAGE_FILTER_PORTS(mutant));
`endif

`undef TSP_PAGE_FILTER_PORTS

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  AsmResetFirst: assume property (@(posedge clk_i) started_q || !rst_ni);

`ifndef M38_EQUAL

  // ==========================================================================
  // Rename answer rule at the ports
  // ==========================================================================

  // A SnpRename is open from the cycle after it leaves on DN until each of
  // the 16 cores has answered it once on SRSP with its own tag. Answers are
  // tracked by the context bits of the tag, as the unit numbers them.
  localparam int unsigned TAG_W = $bits(tsp_snp_tag_t);

  logic          [NUM_MIG_CTX-1:0] open_q;
  tsp_snp_tag_t  [NUM_MIG_CTX-1:0] open_tag_q;
  tsp_core_vec_t [NUM_MIG_CTX-1:0] acked_q;
  logic                            rename_out;
  logic          [  MIG_CTX_W-1:0] rename_ctx;
  logic          [  MIG_CTX_W-1:0] ack_ctx;
  tsp_core_vec_t                   acked_next;

  assign rename_out = gold.dn_valid && dn_ready_i && gold.dn.op == DN_SNP_RENAME;
  assign rename_ctx = gold.dn.snp_tag.entry[MIG_CTX_W-1:0];
  assign ack_ctx    = ack_tag_i.entry[MIG_CTX_W-1:0];
  assign acked_next = acked_q[ack_ctx] | core_onehot(ack_src_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q     <= '0;
      open_tag_q <= '0;
      acked_q    <= '0;
    end else begin
      if (ack_valid_i) begin
        acked_q[ack_ctx] <= acked_next;
        if (&acked_next) begin
          open_q[ack_ctx] <= 1'b0;
        end
      end
      if (rename_out) begin
        open_q[rename_ctx]     <= 1'b1;
        open_tag_q[rename_ctx] <= gold.dn.snp_tag;
        acked_q[rename_ctx]    <= '0;
      end
    end
  end

  AsmAckAnswersRename:
  assume property (@(posedge clk_i) !rst_ni || !ack_valid_i ||
                   (open_q[ack_ctx] && TAG_W'(ack_tag_i) == TAG_W'(open_tag_q[ack_ctx])));
  AsmAckOnce: assume property (@(posedge clk_i) !rst_ni || !ack_valid_i || !acked_q[ack_ctx][ack_src_i]);

  // the unit's RenameAckExpected_A and RenameAckOnce_A rules
  AckExpected: assert property (@(posedge clk_i) !rst_ni || !ack_valid_i || u_gold.ack_ctx_ok);
  AckOnce:
  assert property (@(posedge clk_i) !rst_ni || !ack_valid_i || !u_gold.ack_q[ack_ctx][ack_src_i]);
  // a context has one SnpRename open at a time, so the model above is exact
  RenameNotOpen: assert property (@(posedge clk_i) !rst_ni || !rename_out || !open_q[rename_ctx]);

`ifndef FENCE_RULE
  // the rule still lets an answer reach an open rename
  RenameAckTaken: cover property (@(posedge clk_i) rst_ni && ack_valid_i && open_q[ack_ctx]);
`else

  // ==========================================================================
  // Fence rule at the ports
  // ==========================================================================

  // After a context's SnpRename has left on DN, each core sends one RenameAck
  // fence for it, which reaches the filter check as a request-class
  // candidate. The engine keeps the context, and so the S entry, until the
  // retire poll says done, so it neither sets nor renames the S entry
  // of a context while its fences are out. Candidates are taken only when the
  // filter hits and agrees, as the slice arbiter does.
  logic          [NUM_MIG_CTX-1:0] fencing_q;
  tsp_core_vec_t [NUM_MIG_CTX-1:0] fenced_q;
  logic                            cand_fence;
  logic          [  MIG_CTX_W-1:0] fence_ctx;

  assign cand_fence = cand_valid_i && cand_op_i.kind == OPK_CORE &&
      cand_op_i.req_op == REQ_RENAME_ACK;
  assign fence_ctx = cand_op_i.mig.ctx;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fencing_q <= '0;
      fenced_q  <= '0;
    end else begin
      if (cand_fence && cand_take_i) begin
        fenced_q[fence_ctx][cand_op_i.src] <= 1'b1;
        if (&(fenced_q[fence_ctx] | core_onehot(cand_op_i.src))) begin
          fencing_q[fence_ctx] <= 1'b0;
        end
      end
      if (rename_out) begin
        fencing_q[rename_ctx] <= 1'b1;
        fenced_q[rename_ctx]  <= '0;
      end
    end
  end

  AsmTakeWhenAgreed:
  assume property (@(posedge clk_i) !rst_ni || !cand_take_i || (cand_valid_i && gold.cand_hit &&
                                                                 gold.cand_ok));
  AsmFenceAfterRename:
  assume property (@(posedge clk_i) !rst_ni || !cand_fence ||
                   (fencing_q[fence_ctx] && !fenced_q[fence_ctx][cand_op_i.src]));
  AsmEntryKept:
  assume property (@(posedge clk_i) !rst_ni || !mig_valid_i || mig_i.role_dest ||
                   !(mig_i.op inside {MIG_FILTER_SET, MIG_RENAME}) ||
                   !(fencing_q[mig_i.ctx] || u_gold.renaming_q[mig_i.ctx]));
  // the unit's RenameHasEntry_A rule on the engine
  AsmRenameHasEntry:
  assume property (@(posedge clk_i) !rst_ni || !mig_valid_i || mig_i.op != MIG_RENAME ||
                   (u_gold.ent_valid_q[{mig_i.ctx, 1'b0}] && !u_gold.released_q[mig_i.ctx]));

  // every fence finds its context's S entry, so no retiring entry ends early
  FenceHasEntry:
  assert property (@(posedge clk_i) !rst_ni || !u_gold.take_fence ||
                   (u_gold.ent_valid_q[{fence_ctx, 1'b0}] && u_gold.rename_sent_q[fence_ctx]));
  FenceOnce:
  assert property (@(posedge clk_i) !rst_ni || !u_gold.take_fence ||
                   !u_gold.fence_q[fence_ctx][cand_op_i.src]);
`endif

`else

  // ==========================================================================
  // Miter of the product and the M38 copy
  // ==========================================================================

  // The product's own RenameAckExpected_A rule is assumed here. The task
  // rename_ack proves that the unit keeps it under the RenameAck rule at its
  // ports, which the top-level scoreboard checks.
  AsmAckExpected: assume property (@(posedge clk_i) !rst_ni || !ack_valid_i || u_gold.ack_ctx_ok);

  // every flop of both copies, product first
  `define TSP_PAGE_FILTER_STATE(u) { \
      u.ent_valid_q, u.ent_page_q, u.ent_color_q, u.ent_release_q, \
      u.ent_retire_q, u.ack_q, u.fence_q, u.released_q, \
      u.renaming_q, u.rename_sent_q, u.drained_q, u.ctx_busy_q, u.ctx_moves_q, \
      u.u_check.io_slot_q, u.u_check.io_tag_q, u.u_check.push_valid_o, u.u_check.push_list_o, \
      u.u_check.push_o, u.u_check.push_poison_o, u.u_check.push_data_o, u.ent_change_q, \
      u.offer_list_q, u.moves_issued_q, u.u_answers.resv_count, \
      u.u_drain.poll1_q, u.u_drain.poll2_q, u.u_drain.poll_ctx_q, u.u_drain.poll_page_q, \
      u.u_drain.poll_found_q, u.u_drain.poll_exact_q, u.u_drain.poll_retire_q, \
      u.u_drain.stage_page_q, u.u_drain.stage_valid_q, u.u_exclude.near_q, \
      u.u_exclude.tag_q, \
      u.pend_q, u.pend_op_q, u.pend_done_q, \
      u.u_hold_buf.valid_q, u.u_hold_buf.entry_q, u.u_hold_buf.next_q, u.u_hold_buf.head_q, \
      u.u_hold_buf.tail_q, u.u_hold_buf.size_q, u.u_hold_buf.buf_valid_q, \
      u.u_hold_buf.buf_data_q, u.u_hold_buf.buf_poison_q, u.u_hold_buf.count_q, \
      u.u_hold_buf.rel_valid_q, u.u_hold_buf.rel_id_q, u.u_hold_buf.rel_list_q, u.u_hold_buf.rel_q, \
      u.u_hold_buf.entry_room_q, u.u_hold_buf.buf_room_q, \
      u.u_issue.u_move_fifo.entry_q, u.u_issue.u_move_fifo.wr_ptr_q, \
      u.u_issue.u_move_fifo.rd_ptr_q, u.u_issue.u_move_fifo.count_q, \
      u.u_issue.u_fwd_fifo.entry_q, u.u_issue.u_fwd_fifo.wr_ptr_q, \
      u.u_issue.u_fwd_fifo.rd_ptr_q, u.u_issue.u_fwd_fifo.count_q, \
      u.u_dn.u_dn_fifo.entry_q, u.u_dn.u_dn_fifo.wr_ptr_q, u.u_dn.u_dn_fifo.rd_ptr_q, \
      u.u_dn.u_dn_fifo.count_q, \
      u.u_answers.u_rsp_fifo.entry_q, u.u_answers.u_rsp_fifo.wr_ptr_q, \
      u.u_answers.u_rsp_fifo.rd_ptr_q, u.u_answers.u_rsp_fifo.count_q, \
      u.u_issue.u_src_arb.mask_q, u.u_issue.offer_valid_q, u.u_issue.offer_held_q, \
      u.u_issue.offer_q}

  logic same_state;

  assign same_state = `TSP_PAGE_FILTER_STATE(u_gold) == `TSP_PAGE_FILTER_STATE(u_mutant);

  `undef TSP_PAGE_FILTER_STATE

  // Both copies power up alike, including the flops that have no reset.
  AsmSameStart: assume property (@(posedge clk_i) started_q || same_state);

  SamePorts: assert property (@(posedge clk_i) gold == mutant);
  SameState: assert property (@(posedge clk_i) same_state);

`endif

endmodule
