// ============================================================================
// tsp_mig_ctx.sv : one page move through its phases
// ============================================================================

`include "tsp_assert.svh"

module tsp_mig_ctx
  import tsp_pkg::*;
  import tsp_ctrl_pkg::*;
  import tsp_tt_pkg::*;
  import tsp_mig_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // command
    input  logic         start_i,
    input  tsp_mig_cmd_t cmd_i,
    input  logic         busy_i,
    output logic         free_o,

    // translation table
    output logic               tt_want_o,
    output tsp_tt_update_t     tt_upd_o,
    input  logic               tt_grant_i,
    input  logic               tt_rsp_valid_i,
    input  tsp_tt_update_rsp_t tt_rsp_i,

    // control operations to the slices
    output logic         ctl_want_o,
    output tsp_mig_ctl_t ctl_o,
    input  logic         ctl_grant_i,
    input  logic         ctl_rsp_valid_i,
    input  tsp_mig_op_e  ctl_rsp_op_i,
    input  logic         ctl_rsp_done_i,

    // line moves
    output logic            take_want_o,
    output tsp_line_index_t take_line_o,
    input  logic            take_grant_i,
    input  logic            line_done_i,

    // I/O port rename notice
    output logic notice_want_o,
    input  logic notice_grant_i,
    input  logic notice_ack_i,

    // a forward of this context still waits in the engine
    input logic fwd_busy_i,

    // another context still holds filter entries of this context's page
    input logic page_held_i,

    // completion
    output logic     cpl_want_o,
    output tsp_cpl_t cpl_o,
    input  logic     cpl_grant_i,

    // move state seen by the engine
    output tsp_mig_phase_e phase_o,
    output tsp_pa_page_t   cmd_page_o,
    output logic           move_valid_o,
    output tsp_pa_page_t   move_page_o,
    output tsp_slice_id_t  src_slice_o,
    output tsp_slice_id_t  dst_slice_o,
    output tsp_page_t      src_page_o,
    output tsp_page_t      dst_page_o,
    output tsp_color_t     new_color_o
);

  // ==========================================================================
  // State
  // ==========================================================================

  tsp_mig_phase_e                   phase_q;
  tsp_mig_phase_e                   phase_d;
  tsp_mig_cmd_t                     cmd_q;
  logic                             victim_q;
  logic                             move_valid_q;
  tsp_pa_page_t                     move_page_q;
  tsp_color_t                       from_color_q;
  tsp_color_t                       to_color_q;
  logic                             tt_fail_q;
  logic           [            1:0] filter_done_q;
  logic                             rename_done_q;
  logic                             ack_done_q;
  logic                             commit_done_q;
  tsp_line_cnt_t                    next_take_q;
  tsp_line_cnt_t                    lines_done_q;
  logic           [DRAIN_GAP_W-1:0] gap_q;
  tsp_cpl_t                         cpl_q;

  logic                             enter_move;
  logic                             set_cpl;
  tsp_cpl_t                         cpl_d;
  logic                             victim_d;
  logic                             move_set;
  tsp_pa_page_t                     move_page_d;
  tsp_color_t                       from_color_d;
  tsp_color_t                       to_color_d;

  logic                             commit_answer;

  assign commit_answer = tt_rsp_valid_i && (phase_q inside {MC_RENAME, MC_NOTICE, MC_RENAME_WAIT});
  assign free_o        = (phase_q == MC_IDLE);
  assign phase_o       = phase_q;
  assign cmd_page_o    = cmd_q.page;
  assign move_valid_o  = move_valid_q;
  assign move_page_o   = move_page_q;
  assign src_slice_o   = mig_page_slice(move_page_q, from_color_q);
  assign dst_slice_o   = mig_page_slice(move_page_q, to_color_q);
  assign src_page_o    = mig_page_name(move_page_q, from_color_q);
  assign dst_page_o    = mig_page_name(move_page_q, to_color_q);
  assign new_color_o   = to_color_q;

  // ==========================================================================
  // Phase decisions
  // ==========================================================================

  always_comb begin
    phase_d      = phase_q;
    enter_move   = 1'b0;
    set_cpl      = 1'b0;
    cpl_d        = mig_cpl(cmd_q.tag, CPL_OK, '0, '0);
    victim_d     = victim_q;
    move_set     = 1'b0;
    move_page_d  = move_page_q;
    from_color_d = from_color_q;
    to_color_d   = to_color_q;

    unique case (phase_q)
      MC_IDLE: begin
        if (start_i) begin
          victim_d = 1'b0;
          if (busy_i) begin
            set_cpl = 1'b1;
            cpl_d   = mig_cpl(cmd_i.tag, CPL_BUSY_PAGE, '0, '0);
            phase_d = MC_CPL;
          end else begin
            phase_d = MC_SET;
          end
        end
      end

      MC_SET:  if (tt_grant_i) phase_d = MC_SET_WAIT;
      MC_PICK: if (tt_grant_i) phase_d = MC_PICK_WAIT;

      MC_SET_WAIT: begin
        if (tt_rsp_valid_i) begin
          if (tt_rsp_i.err) begin
            set_cpl = 1'b1;
            cpl_d   = mig_cpl(cmd_q.tag, CPL_TT_ERROR, '0, '0);
            phase_d = MC_CPL;
          end else if (tt_rsp_i.busy) begin
            set_cpl = 1'b1;
            cpl_d   = mig_cpl(cmd_q.tag, CPL_BUSY_PAGE, '0, '0);
            phase_d = MC_CPL;
          end else if (tt_rsp_i.color == cmd_q.color && !tt_rsp_i.ok) begin
            // The table changed nothing for a page already at the destination,
            // with or without an entry, and ahead of any victim pick.
            set_cpl = 1'b1;
            cpl_d   = mig_cpl(cmd_q.tag, CPL_BAD_ARG, '0, '0);
            phase_d = MC_CPL;
          end else if (!tt_rsp_i.ok) begin
            phase_d = MC_PICK;
          end else begin
            move_set     = 1'b1;
            move_page_d  = cmd_q.page;
            from_color_d = tt_rsp_i.color;
            to_color_d   = cmd_q.color;
            phase_d      = MC_FILTER_S;
          end
        end
      end

      // The victim is already marked moving by the table, and goes back to
      // the color its page number names.
      MC_PICK_WAIT: begin
        if (tt_rsp_valid_i) begin
          if (tt_rsp_i.err) begin
            set_cpl = 1'b1;
            cpl_d   = mig_cpl(cmd_q.tag, CPL_TT_ERROR, '0, '0);
            phase_d = MC_CPL;
          end else if (tt_rsp_i.victim_valid) begin
            victim_d     = 1'b1;
            move_set     = 1'b1;
            move_page_d  = tt_rsp_i.victim_page;
            from_color_d = tt_rsp_i.victim_color;
            to_color_d   = page_orig_color(tt_rsp_i.victim_page);
            phase_d      = MC_FILTER_S;
          end else if (tt_rsp_i.ok) begin
            phase_d = MC_SET;
          end else begin
            set_cpl = 1'b1;
            cpl_d   = mig_cpl(cmd_q.tag, CPL_NO_VICTIM, '0, '0);
            phase_d = MC_CPL;
          end
        end
      end

      // HOLD, once no other context holds filter entries of the page (a victim
      // whose own previous move still retires)
      MC_FILTER_S: if (ctl_grant_i) phase_d = MC_FILTER_D;
      MC_FILTER_D: if (ctl_grant_i) phase_d = MC_FILTER_WAIT;
      MC_FILTER_WAIT: begin
        if (filter_done_q == 2'd2) phase_d = MC_DRAIN;
      end
      MC_DRAIN: if (ctl_grant_i) phase_d = MC_DRAIN_WAIT;
      MC_DRAIN_WAIT: begin
        if (ctl_rsp_valid_i) begin
          if (ctl_rsp_done_i) begin
            enter_move = 1'b1;
            phase_d    = MC_MOVE;
          end else begin
            phase_d = MC_DRAIN_GAP;
          end
        end
      end
      MC_DRAIN_GAP: if (gap_q == '0) phase_d = MC_DRAIN;

      // MOVE
      MC_MOVE: if (lines_done_q == ALL_LINES) phase_d = MC_COMMIT;

      // COMMIT: the table's new color, RENAME and the notice overlap, as the
      // page stays marked moving until RELEASE has ended
      MC_COMMIT: if (tt_grant_i) phase_d = MC_RENAME;
      MC_RENAME: if (ctl_grant_i) phase_d = MC_NOTICE;
      MC_NOTICE: if (notice_grant_i) phase_d = MC_RENAME_WAIT;
      MC_RENAME_WAIT: begin
        if (rename_done_q && ack_done_q && commit_done_q) phase_d = MC_RELEASE_S;
      end

      // RELEASE
      MC_RELEASE_S: if (ctl_grant_i) phase_d = MC_RELEASE_S_WAIT;
      MC_RELEASE_S_WAIT: if (ctl_rsp_valid_i) phase_d = MC_RELEASE_D;
      MC_RELEASE_D: if (ctl_grant_i) phase_d = MC_RELEASE_D_WAIT;
      MC_RELEASE_D_WAIT: if (ctl_rsp_valid_i) phase_d = MC_CLEAR;
      MC_CLEAR: if (tt_grant_i) phase_d = MC_CLEAR_WAIT;
      MC_CLEAR_WAIT: begin
        if (tt_rsp_valid_i) begin
          set_cpl = 1'b1;
          phase_d = MC_RETIRE;
          if (victim_q) begin
            cpl_d = mig_cpl(
              cmd_q.tag,
              CPL_VICTIM_MOVED,
              APB_DATA_W'(move_page_q),
              {
                16'd0, from_color_q, 4'd0, move_page_q[PA_PAGE_W-1:APB_DATA_W]
              }
            );
          end else if (tt_fail_q || !tt_rsp_i.ok) begin
            cpl_d = mig_cpl(cmd_q.tag, CPL_TT_ERROR, APB_DATA_W'(from_color_q), '0);
          end else begin
            cpl_d = mig_cpl(cmd_q.tag, CPL_OK, APB_DATA_W'(from_color_q), '0);
          end
        end
      end

      // S's retiring entry, polled until every fence is in
      MC_RETIRE: if (ctl_grant_i) phase_d = MC_RETIRE_WAIT;
      MC_RETIRE_WAIT: begin
        if (ctl_rsp_valid_i) begin
          phase_d = ctl_rsp_done_i ? MC_CPL : MC_RETIRE_GAP;
        end
      end
      MC_RETIRE_GAP: if (gap_q == '0) phase_d = MC_RETIRE;

      MC_CPL: begin
        if (cpl_grant_i) begin
          phase_d = victim_q ? MC_SET : MC_IDLE;
          if (victim_q) begin
            victim_d = 1'b0;
          end
        end
      end

      default: phase_d = MC_IDLE;
    endcase
  end

  // ==========================================================================
  // Registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= MC_IDLE;
      victim_q      <= 1'b0;
      move_valid_q  <= 1'b0;
      tt_fail_q     <= 1'b0;
      filter_done_q <= '0;
      rename_done_q <= 1'b0;
      ack_done_q    <= 1'b0;
      commit_done_q <= 1'b0;
      next_take_q   <= '0;
      lines_done_q  <= '0;
      gap_q         <= '0;
    end else begin
      phase_q  <= phase_d;
      victim_q <= victim_d;

      if (move_set) begin
        move_valid_q <= 1'b1;
      end else if (phase_d inside {MC_IDLE, MC_SET}) begin
        move_valid_q <= 1'b0;
      end

      if (phase_q == MC_FILTER_S) begin
        filter_done_q <= '0;
        tt_fail_q     <= 1'b0;
      end else if (ctl_rsp_valid_i && (ctl_rsp_op_i == MIG_FILTER_SET)) begin
        filter_done_q <= filter_done_q + 1'b1;
      end

      if (commit_answer && !tt_rsp_i.ok) begin
        tt_fail_q <= 1'b1;
      end

      if (phase_q == MC_COMMIT) begin
        rename_done_q <= 1'b0;
        ack_done_q    <= 1'b0;
        commit_done_q <= 1'b0;
      end else begin
        if (commit_answer) begin
          commit_done_q <= 1'b1;
        end
        if (ctl_rsp_valid_i && (ctl_rsp_op_i == MIG_RENAME) && ctl_rsp_done_i) begin
          rename_done_q <= 1'b1;
        end
        if (notice_ack_i) begin
          ack_done_q <= 1'b1;
        end
      end

      if (enter_move) begin
        next_take_q  <= '0;
        lines_done_q <= '0;
      end else begin
        if (take_grant_i) begin
          next_take_q <= next_take_q + 1'b1;
        end
        if (line_done_i) begin
          lines_done_q <= lines_done_q + 1'b1;
        end
      end

      if (phase_q inside {MC_DRAIN_WAIT, MC_RETIRE_WAIT}) begin
        gap_q <= DRAIN_GAP_W'(DRAIN_GAP);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      cmd_q <= cmd_i;
    end
    if (move_set) begin
      move_page_q  <= move_page_d;
      from_color_q <= from_color_d;
      to_color_q   <= to_color_d;
    end
    if (set_cpl) begin
      cpl_q <= cpl_d;
    end
  end

  // ==========================================================================
  // Requests
  // ==========================================================================

  always_comb begin
    tt_upd_o.op    = TT_UPD_SET_MOVING;
    tt_upd_o.page  = cmd_q.page;
    tt_upd_o.color = cmd_q.color;
    unique case (phase_q)
      MC_PICK: tt_upd_o.op = TT_UPD_PICK_VICTIM;
      MC_COMMIT: begin
        tt_upd_o.op    = TT_UPD_COMMIT;
        tt_upd_o.page  = move_page_q;
        tt_upd_o.color = to_color_q;
      end
      MC_CLEAR: begin
        tt_upd_o.op   = TT_UPD_CLEAR_MOVING;
        tt_upd_o.page = move_page_q;
      end
      default: ;
    endcase
  end

  assign tt_want_o = phase_q inside {MC_SET, MC_PICK, MC_COMMIT, MC_CLEAR};

  // RELEASE in D waits until every forward from S has left the engine ahead of it.
  always_comb begin
    ctl_o.op        = MIG_FILTER_SET;
    ctl_o.role_dest = 1'b0;
    ctl_o.slice     = src_slice_o;
    ctl_o.page      = src_page_o;
    ctl_o.new_color = to_color_q;
    unique case (phase_q)
      MC_FILTER_D: begin
        ctl_o.role_dest = 1'b1;
        ctl_o.slice     = dst_slice_o;
        ctl_o.page      = dst_page_o;
      end
      MC_DRAIN:     ctl_o.op = MIG_DRAIN_POLL;
      MC_RETIRE:    ctl_o.op = MIG_DRAIN_POLL;
      MC_RENAME:    ctl_o.op = MIG_RENAME;
      MC_RELEASE_S: ctl_o.op = MIG_RELEASE;
      MC_RELEASE_D: begin
        ctl_o.op        = MIG_RELEASE;
        ctl_o.role_dest = 1'b1;
        ctl_o.slice     = dst_slice_o;
        ctl_o.page      = dst_page_o;
      end
      default:      ;
    endcase
  end

  assign ctl_want_o = (phase_q inside {MC_FILTER_D, MC_DRAIN, MC_RENAME, MC_RELEASE_S, MC_RETIRE}) ||
                      ((phase_q == MC_FILTER_S) && !page_held_i) ||
                      ((phase_q == MC_RELEASE_D) && !fwd_busy_i);

  assign take_want_o = (phase_q == MC_MOVE) && (next_take_q != ALL_LINES);
  assign take_line_o = next_take_q[LINE_IN_PAGE_W-1:0];
  assign notice_want_o = (phase_q == MC_NOTICE);
  assign cpl_want_o = (phase_q == MC_CPL);
  assign cpl_o = cpl_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(PhaseOrder_A, (phase_q != phase_d) |-> mig_phase_step_ok(phase_q, phase_d))
  `TSP_ASSERT(StartWhenFree_A, start_i |-> free_o)
  `TSP_ASSERT(TtGrantWanted_A, tt_grant_i |-> tt_want_o)
  `TSP_ASSERT(CtlGrantWanted_A, ctl_grant_i |-> ctl_want_o)
  `TSP_ASSERT(TakeGrantWanted_A, take_grant_i |-> take_want_o)
  `TSP_ASSERT(NoticeGrantWanted_A, notice_grant_i |-> notice_want_o)
  `TSP_ASSERT(CplGrantWanted_A, cpl_grant_i |-> cpl_want_o)
  logic tt_expected;
  logic ctl_expected;

  assign tt_expected = (phase_q inside {MC_SET_WAIT, MC_PICK_WAIT, MC_CLEAR_WAIT}) ||
      (commit_answer && !commit_done_q);
  assign ctl_expected = phase_q inside {MC_FILTER_D, MC_FILTER_WAIT, MC_DRAIN_WAIT, MC_NOTICE,
                                        MC_RENAME_WAIT, MC_RELEASE_S_WAIT, MC_RELEASE_D_WAIT,
                                        MC_RETIRE_WAIT};

  `TSP_ASSERT(TtAnswerExpected_A, tt_rsp_valid_i |-> tt_expected)
  `TSP_ASSERT(CtlAnswerExpected_A, ctl_rsp_valid_i |-> ctl_expected)
  `TSP_ASSERT(LineDoneInMove_A, line_done_i |-> (phase_q == MC_MOVE))
  `TSP_ASSERT(LinesBounded_A, lines_done_q <= next_take_q && next_take_q <= ALL_LINES)
  `TSP_ASSERT(RenameAfterMove_A,
              (ctl_grant_i && ctl_o.op == MIG_RENAME) |-> lines_done_q == ALL_LINES)
  `TSP_ASSERT(ReleaseDAfterS_A, (ctl_grant_i && phase_q == MC_RELEASE_D) |-> !fwd_busy_i)
  `TSP_ASSERT(FilterWhenFree_A, (ctl_grant_i && phase_q == MC_FILTER_S) |-> !page_held_i)
  // only a victim move can find its page still held by another context
  `TSP_ASSERT(HeldOnlyVictim_A, (phase_q == MC_FILTER_S && page_held_i) |-> victim_q)
  `TSP_ASSERT(MarkedWhileMoving_A,
              (phase_q inside {[MC_FILTER_S : MC_RETIRE_GAP]}) |-> move_valid_q)
  `TSP_ASSERT(RetireAfterRelease_A, (phase_q == MC_RETIRE) |-> (ctl_o.op == MIG_DRAIN_POLL) &&
                                    !ctl_o.role_dest)
  // the table marks no page for a move to its current color
  `TSP_ASSERT(
      NoMarkAtDest_A,
      (phase_q == MC_SET_WAIT && tt_rsp_valid_i && tt_rsp_i.ok) |-> (tt_rsp_i.color != cmd_q.color))
  `TSP_ASSERT(BadArgUnchanged_A,
              (set_cpl && cpl_d.status == CPL_BAD_ARG) |-> (phase_q == MC_SET_WAIT && !tt_rsp_i.ok))
  `TSP_ASSERT_KNOWN(PhaseKnown_A, phase_q)

endmodule
