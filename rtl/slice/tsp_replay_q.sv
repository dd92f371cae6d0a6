// ============================================================================
// tsp_replay_q.sv : waiting requests, set order and wakeups
// ============================================================================

`include "tsp_assert.svh"

module tsp_replay_q
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // T3: a new request takes free_id_o, a replay that waits again keeps its slot
    input  logic                              enq_load_i,
    input  logic                              enq_valid_i,
    input  tsp_slice_op_t                     enq_op_i,
    input  tsp_dep_t                          enq_dep_i,
    // T3: a replay completed
    input  logic                              done_valid_i,
    input  tsp_replay_id_t                    done_id_i,
    // A: a replay taken by the page filter leaves the queue
    input  logic                              drop_valid_i,
    input  tsp_replay_id_t                    drop_id_i,
    output tsp_replay_id_t                    free_id_o,
    output logic             [ REPLAY_ID_W:0] free_count_o,
    // T2: does the set have a waiting request
    input  tsp_set_t                          cam_set_i,
    output logic                              cam_hit_o,
    // wakeups
    input  logic                              mshr_retire_valid_i,
    input  tsp_mshr_retire_t                  mshr_retire_i,
    input  logic                              wbb_retire_valid_i,
    input  tsp_wbb_id_t                       wbb_retire_id_i,
    input  logic                              wbb_snoop_done_valid_i,
    input  tsp_wbb_id_t                       wbb_snoop_done_id_i,
    // oldest request that may issue
    output logic                              out_valid_o,
    input  logic                              out_ready_i,
    output tsp_slice_op_t                     out_op_o,
    // waiting lines, for the drain of a page
    output logic             [NUM_REPLAY-1:0] entry_valid_o,
    output tsp_line_t        [NUM_REPLAY-1:0] entry_line_o
);

  localparam logic [REPLAY_ID_W:0] ALL_FREE = (REPLAY_ID_W + 1)'(NUM_REPLAY);

  // ==========================================================================
  // Slot state
  // ==========================================================================

  logic          [NUM_REPLAY-1:0]                 valid_q;
  logic          [NUM_REPLAY-1:0]                 issued_q;
  logic          [NUM_REPLAY-1:0]                 met_q;
  logic          [NUM_REPLAY-1:0]                 err_q;
  tsp_dep_kind_e [NUM_REPLAY-1:0]                 dep_kind_q;
  logic          [NUM_REPLAY-1:0][ MSHR_ID_W-1:0] dep_id_q;
  tsp_set_t      [NUM_REPLAY-1:0]                 set_q;
  // older_q[i][j]: slot j entered before slot i; same_set_q adds "and to the same set"
  logic          [NUM_REPLAY-1:0][NUM_REPLAY-1:0] older_q;
  logic          [NUM_REPLAY-1:0][NUM_REPLAY-1:0] older_same_q;
  logic          [ REPLAY_ID_W:0]                 free_base_q;
  logic                                           took_q;
  logic          [ REPLAY_ID_W:0]                 free_count;
  // the enqueue of the last cycle, folded into the slot bits at this edge
  logic                                           pend_q;
  tsp_replay_id_t                                 pend_slot_q;
  logic                                           pend_met_q;
  logic          [NUM_REPLAY-1:0]                 pend_hot;
  // slot bits with the last enqueue applied
  logic          [NUM_REPLAY-1:0]                 slot_valid;
  logic          [NUM_REPLAY-1:0]                 slot_issued;
  logic          [NUM_REPLAY-1:0]                 slot_met;
  logic          [NUM_REPLAY-1:0]                 slot_err;
  tsp_slice_op_t [NUM_REPLAY-1:0]                 op_q;

  // line data, strobes and poison, kept in a RAM
  typedef struct packed {
    tsp_byte_mask_t strb;
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } payload_t;

  payload_t       payload_wdata;
  payload_t       payload_rdata;

  logic           enq_new;
  logic           enq_again;
  tsp_replay_id_t enq_slot;
  logic           enq_met;
  logic           pop;
  tsp_replay_id_t pick;

  tsp_set_t       enq_set;

  assign enq_new   = enq_valid_i && !enq_op_i.replay;
  assign enq_set   = line_set(enq_op_i.line);
  assign enq_again = enq_valid_i && enq_op_i.replay;
  assign enq_slot  = enq_op_i.replay ? enq_op_i.replay_id : free_id_o;
  assign pop       = out_valid_o && out_ready_i;

  // The op, its set and its dependency are written in every T3 pass, into
  // the free slot or into the slot of a replay, before the decision to
  // enqueue is known, so that the late enqueue enable reaches only the state
  // bits. A free slot's fields are never read, and a replay in T3 still owns
  // its slot and either waits again or ends.
  logic load_free;
  logic load_again;
  logic load_slot;

  assign load_free  = enq_load_i && !enq_op_i.replay && free_count != '0;
  assign load_again = enq_load_i && enq_op_i.replay;
  assign load_slot  = load_free || load_again;

  // a wakeup in the enqueue cycle is not lost
  always_comb begin
    enq_met = enq_dep_i.met || (enq_dep_i.kind == DEP_NONE);
    if (enq_dep_i.kind == DEP_MSHR && mshr_retire_valid_i &&
        mshr_retire_i.id == tsp_mshr_id_t'(enq_dep_i.id)) begin
      enq_met = 1'b1;
    end
    if (enq_dep_i.kind == DEP_WBB && wbb_retire_valid_i &&
        wbb_retire_id_i == tsp_wbb_id_t'(enq_dep_i.id)) begin
      enq_met = 1'b1;
    end
    if (enq_dep_i.kind == DEP_WBB_SNOOP && wbb_snoop_done_valid_i &&
        wbb_snoop_done_id_i == tsp_wbb_id_t'(enq_dep_i.id)) begin
      enq_met = 1'b1;
    end
  end

  // ==========================================================================
  // Last enqueue
  // ==========================================================================

  // The late enqueue loads only a few flops. Its slot's valid, issued, woken
  // and error bits take it at the next edge, and until then every reader sees
  // the slot bits with the enqueue applied, as if they had taken it at once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= 1'b0;
      pend_slot_q <= '0;
      pend_met_q  <= 1'b0;
    end else begin
      pend_q      <= enq_valid_i;
      pend_slot_q <= enq_slot;
      pend_met_q  <= enq_met;
    end
  end

  assign pend_hot    = pend_q ? (NUM_REPLAY'(1) << pend_slot_q) : '0;
  assign slot_valid  = valid_q | pend_hot;
  assign slot_issued = issued_q & ~pend_hot;
  assign slot_met    = (met_q & ~pend_hot) | (pend_hot & {NUM_REPLAY{pend_met_q}});
  assign slot_err    = err_q & ~(took_q ? pend_hot : '0);

  // ==========================================================================
  // Free slot
  // ==========================================================================

  always_comb begin
    free_id_o = '0;
    for (int i = NUM_REPLAY - 1; i >= 0; i--) begin
      if (!slot_valid[i]) begin
        free_id_o = tsp_replay_id_t'(i);
      end
    end
  end

  // The count register leaves out the request that entered in the last
  // cycle, which a flop of its own subtracts, so the late enqueue loads only
  // that flop and never the count's adder.
  assign free_count   = free_base_q - (REPLAY_ID_W + 1)'(took_q);
  assign free_count_o = free_count;

  // ==========================================================================
  // Set check
  // ==========================================================================

  always_comb begin
    cam_hit_o = 1'b0;
    for (int i = 0; i < NUM_REPLAY; i++) begin
      if (slot_valid[i] && set_q[i] == cam_set_i) begin
        cam_hit_o = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Oldest eligible slot
  // ==========================================================================

  logic           [NUM_REPLAY-1:0] eligible;
  logic           [NUM_REPLAY-1:0] oldest;

  // The payload RAM is read a cycle ahead, so the oldest eligible slot is
  // offered from a register, and the slot on offer is not picked again. The
  // offer holds until it is taken, as a valid/ready offer must, so a slot
  // that wakes up while the offer waits goes after it. Replays of one set
  // still leave in age order, because a slot is eligible only when no older
  // slot of its set is held.
  logic                            out_valid_q;
  tsp_replay_id_t                  out_id_q;
  logic                            load;

  always_comb begin
    for (int i = 0; i < NUM_REPLAY; i++) begin
      eligible[i] = slot_valid[i] && !slot_issued[i] && slot_met[i] &&
          ((older_same_q[i] & slot_valid) == '0) &&
          !(out_valid_q && out_id_q == tsp_replay_id_t'(i));
    end
    for (int i = 0; i < NUM_REPLAY; i++) begin
      oldest[i] = eligible[i] && ((older_q[i] & eligible) == '0);
    end
  end

  always_comb begin
    pick = '0;
    for (int i = NUM_REPLAY - 1; i >= 0; i--) begin
      if (oldest[i]) begin
        pick = tsp_replay_id_t'(i);
      end
    end
  end

  assign load = (|eligible) && (!out_valid_q || out_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_id_q    <= '0;
    end else if (load) begin
      out_valid_q <= 1'b1;
      out_id_q    <= pick;
    end else if (out_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_comb begin
    out_op_o           = op_q[out_id_q];
    out_op_o.replay    = 1'b1;
    out_op_o.replay_id = out_id_q;
    out_op_o.err       = slot_err[out_id_q];
    out_op_o.strb      = payload_rdata.strb;
    out_op_o.poison    = payload_rdata.poison;
    out_op_o.data      = payload_rdata.data;
  end

  assign out_valid_o = out_valid_q;

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      issued_q     <= '0;
      met_q        <= '0;
      err_q        <= '0;
      dep_id_q     <= '0;
      set_q        <= '0;
      older_q      <= '0;
      older_same_q <= '0;
      free_base_q  <= ALL_FREE;
      took_q       <= 1'b0;
      for (int i = 0; i < NUM_REPLAY; i++) begin
        dep_kind_q[i] <= DEP_NONE;
      end
    end else begin
      // the last enqueue first, so that this cycle's events override it
      if (pend_q) begin
        valid_q[pend_slot_q]  <= 1'b1;
        issued_q[pend_slot_q] <= 1'b0;
        met_q[pend_slot_q]    <= pend_met_q;
        if (took_q) begin
          err_q[pend_slot_q] <= 1'b0;
        end
      end

      // wakeups
      for (int i = 0; i < NUM_REPLAY; i++) begin
        if (mshr_retire_valid_i && dep_kind_q[i] == DEP_MSHR &&
            tsp_mshr_id_t'(dep_id_q[i]) == mshr_retire_i.id) begin
          met_q[i] <= 1'b1;
        end
        if (wbb_retire_valid_i && dep_kind_q[i] == DEP_WBB &&
            tsp_wbb_id_t'(dep_id_q[i]) == wbb_retire_id_i) begin
          met_q[i] <= 1'b1;
        end
        if (wbb_snoop_done_valid_i && dep_kind_q[i] == DEP_WBB_SNOOP &&
            tsp_wbb_id_t'(dep_id_q[i]) == wbb_snoop_done_id_i) begin
          met_q[i] <= 1'b1;
        end
        if (mshr_retire_valid_i && mshr_retire_i.err && mshr_retire_i.waiter_valid &&
            mshr_retire_i.waiter == tsp_replay_id_t'(i)) begin
          err_q[i] <= 1'b1;
        end
      end

      if (pop) begin
        issued_q[out_id_q] <= 1'b1;
      end

      if (done_valid_i) begin
        valid_q[done_id_i]  <= 1'b0;
        issued_q[done_id_i] <= 1'b0;
        err_q[done_id_i]    <= 1'b0;
      end

      if (drop_valid_i) begin
        valid_q[drop_id_i]  <= 1'b0;
        issued_q[drop_id_i] <= 1'b0;
        err_q[drop_id_i]    <= 1'b0;
      end

      if (load_slot) begin
        dep_kind_q[enq_slot] <= enq_dep_i.kind;
        dep_id_q[enq_slot]   <= enq_dep_i.id;
        set_q[enq_slot]      <= enq_set;
      end


      // The free slot's row and column are written in every cycle, whether
      // or not a request enters it, so that the order matrices stay off the
      // T3 decision. Rows and columns of free slots are never read.
      if (free_count != '0) begin
        for (int j = 0; j < NUM_REPLAY; j++) begin
          older_q[j][free_id_o] <= 1'b0;
          older_same_q[j][free_id_o] <= 1'b0;
          older_q[free_id_o][j] <= slot_valid[j] && (tsp_replay_id_t'(j) != free_id_o);
          older_same_q[free_id_o][j] <= slot_valid[j] && (tsp_replay_id_t'(j) != free_id_o) &&
              (set_q[j] == enq_set);
        end
      end

      free_base_q <= free_count + (REPLAY_ID_W + 1)'(done_valid_i) +
          (REPLAY_ID_W + 1)'(drop_valid_i);
      took_q <= enq_new;
    end
  end

  // ==========================================================================
  // Payloads
  // ==========================================================================

  // The slot on offer is read again in every cycle it waits. The payload
  // fields of op_q are left at zero.
  assign payload_wdata.strb   = enq_op_i.strb;
  assign payload_wdata.poison = enq_op_i.poison;
  assign payload_wdata.data   = enq_op_i.data;

  tsp_ram_2p #(
      .DEPTH(NUM_REPLAY),
      .WIDTH($bits(payload_t))
  ) u_payload_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (enq_valid_i),
      .waddr_i(enq_slot),
      .wdata_i(payload_wdata),
      .re_i   (load || (out_valid_q && !out_ready_i)),
      .raddr_i(load ? pick : out_id_q),
      .rdata_o(payload_rdata)
  );

  for (genvar i = 0; i < NUM_REPLAY; i++) begin : g_payload
    always_ff @(posedge clk_i) begin
      if (load_slot && enq_slot == tsp_replay_id_t'(i)) begin
        op_q[i]        <= enq_op_i;
        op_q[i].strb   <= '0;
        op_q[i].poison <= '0;
        op_q[i].data   <= '0;
      end
    end
  end

  for (genvar i = 0; i < NUM_REPLAY; i++) begin : g_entry
    assign entry_line_o[i] = op_q[i].line;
  end

  assign entry_valid_o = slot_valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [REPLAY_ID_W:0] free_seen;

  always_comb begin
    free_seen = '0;
    for (int i = 0; i < NUM_REPLAY; i++) begin
      free_seen = free_seen + (REPLAY_ID_W + 1)'(!slot_valid[i]);
    end
  end

  `TSP_ASSERT(FreeCountExact_A, free_count == free_seen)
  `TSP_ASSERT(EnqNewHasSlot_A, enq_new |-> free_count != '0)
  `TSP_ASSERT(EnqInLoad_A, enq_valid_i |-> enq_load_i)
  `TSP_ASSERT(LoadAgainOwnsSlot_A,
              load_again |-> slot_valid[enq_op_i.replay_id] && slot_issued[enq_op_i.replay_id])
  `TSP_ASSERT(LoadAgainEnds_A,
              load_again |-> enq_again || (done_valid_i && done_id_i == enq_op_i.replay_id))
  `TSP_ASSERT(EnqAgainOwnsSlot_A,
              enq_again |-> slot_valid[enq_op_i.replay_id] && slot_issued[enq_op_i.replay_id])
  `TSP_ASSERT(DoneOwnsSlot_A, done_valid_i |-> slot_valid[done_id_i] && slot_issued[done_id_i])
  `TSP_ASSERT(DoneNotEnq_A, done_valid_i && enq_valid_i |-> done_id_i != enq_slot)
  `TSP_ASSERT(DropOwnsSlot_A, drop_valid_i |-> slot_valid[drop_id_i] && slot_issued[drop_id_i])
  `TSP_ASSERT(DropNotDone_A, drop_valid_i && done_valid_i |-> drop_id_i != done_id_i)
  `TSP_ASSERT(DropNotEnq_A, drop_valid_i && enq_valid_i |-> drop_id_i != enq_slot)
  `TSP_ASSERT(PopWithValid_A, out_ready_i |-> out_valid_o)
  `TSP_ASSERT_HANDSHAKE(Out_A, out_valid_o, out_ready_i, out_op_o)
  // replays leave in age order within a set
  `TSP_ASSERT(SetOrder_A, pop |-> (older_same_q[out_id_q] & slot_valid) == '0)
  `TSP_ASSERT(OfferEligible_A,
              out_valid_o |-> slot_valid[out_id_q] && !slot_issued[out_id_q] && slot_met[out_id_q])
  `TSP_ASSERT(NoWaitOnNothing_A, enq_valid_i |-> enq_dep_i.kind != DEP_NONE || !enq_op_i.replay)
  `TSP_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
