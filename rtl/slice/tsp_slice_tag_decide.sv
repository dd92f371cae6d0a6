// ============================================================================
// tsp_slice_tag_decide.sv : T3 directory decision and skipped-write check
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_tag_decide
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // T3 op and its row
    input  logic                           t3_valid_i,
    input  tsp_slice_op_t                  op_i,
    input  tsp_tag_row_t                   tag_row_i,
    input  tsp_tag_row_t                   clean_row_i,
    input  logic            [NUM_WAYS-1:0] tag_ce_i,
    input  logic            [NUM_WAYS-1:0] tag_ue_i,
    input  logic            [NUM_WAYS-1:0] match_i,
    input  tsp_way_t                       hit_way_i,
    input  tsp_tag_entry_t                 hit_entry_i,
    // T2 results
    input  logic                           set_wait_i,
    input  logic                           wbb_hit_i,
    input  tsp_wbb_id_t                    wbb_id_i,
    input  logic                           wbb_met_i,
    input  logic                           wbb_snooped_i,
    input  logic                           wbb_retire_valid_i,
    input  tsp_wbb_id_t                    wbb_retire_id_i,
    input  logic                           epoch_valid_i,
    input  logic            [NUM_WAYS-1:0] owner_valid_i,
    input  tsp_mshr_id_t    [NUM_WAYS-1:0] owner_id_i,
    // ways in error
    input  logic                           lost_any_i,
    input  logic            [NUM_WAYS-1:0] reserved_i,
    input  logic                           reserved_any_i,
    input  tsp_mshr_id_t                   reserved_owner_id_i,
    // victim
    input  logic                           victim_valid_i,
    input  tsp_way_t                       victim_i,
    input  logic            [NUM_WAYS-1:0] victim_onehot_i,
    input  tsp_tag_entry_t                 victim_entry_i,
    input  logic                           victim_owned_i,
    input  tsp_rrpv_t       [NUM_WAYS-1:0] rrpv_aged_i,
    input  logic            [NUM_WAYS-1:0] exclude_i,
    // free entries
    input  tsp_mshr_id_t                   mshr_free_id_i,
    input  tsp_wbb_id_t                    wbb_free_id_i,
    input  tsp_replay_id_t                 rq_free_id_i,
    // row write
    output logic                           row_wr_o,
    output logic                           row_same_o,
    output tsp_tag_row_t                   row_o,
    // resources
    output logic                           mshr_alloc_valid_o,
    output tsp_mshr_alloc_t                mshr_alloc_o,
    output logic                           mshr_retire_valid_o,
    output logic                           wbb_take_o,
    output logic                           rq_enq_valid_o,
    output tsp_slice_op_t                  rq_enq_op_o,
    output tsp_dep_t                       rq_enq_dep_o,
    output logic                           rq_done_valid_o,
    // monitor events
    output logic                           count_now_o,
    output logic                           evt_hit_o,
    output logic                           evt_miss_o,
    output logic                           evt_first_o,
    output logic                           evt_alloc_o,
    output logic                           evt_evict_o,
    output tsp_part_t                      evict_part_o,
    // D1 record
    output tsp_dstage_t                    ds_o
);

  // ==========================================================================
  // Lookup terms
  // ==========================================================================

  tsp_core_vec_t src_bit;
  logic          hit;
  logic          ue_any;
  logic          ce_any;
  tsp_core_vec_t others;
  logic          owner_other;
  logic          is_sharer;
  tsp_mshr_id_t  hit_owner_id;
  tsp_mshr_id_t  victim_owner_id;

  assign src_bit     = tsp_core_vec_t'(1) << op_i.src;
  assign hit         = |match_i;
  assign ue_any      = |tag_ue_i;
  assign ce_any      = |tag_ce_i;
  assign others      = hit_entry_i.sharers & ~src_bit;
  assign owner_other = hit_entry_i.owner_valid && hit_entry_i.owner != op_i.src;
  assign is_sharer   = hit_entry_i.sharers[op_i.src];

  always_comb begin
    hit_owner_id    = '0;
    victim_owner_id = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      hit_owner_id |= match_i[w] ? owner_id_i[w] : '0;
      victim_owner_id |= victim_onehot_i[w] ? owner_id_i[w] : '0;
    end
  end

  // ==========================================================================
  // Directory decision
  // ==========================================================================

  tsp_tag_action_e action;
  logic            reserve_wait;
  logic            lookup_kind;
  logic            count_now;
  logic            needs_alloc;
  logic            release_miss;
  logic            fetch;
  logic            snp_inv;
  tsp_core_vec_t   snp_targets;
  tsp_dep_t        dep;
  logic            is_req;
  logic            is_full_write;

  assign is_req = op_i.kind inside {OPK_CORE, OPK_IO_RD, OPK_IO_WR};
  assign lookup_kind   = (op_i.kind inside {OPK_IO_RD, OPK_IO_WR}) ||
                         (op_i.kind == OPK_CORE &&
                          op_i.req_op inside {REQ_RD_SHARED, REQ_RD_UNIQUE, REQ_UPGRADE});
  assign is_full_write = (op_i.kind == OPK_IO_WR) && (&op_i.strb);

  // What a request does when it is not made to wait
  always_comb begin
    action       = ACT_NONE;
    reserve_wait = 1'b0;
    needs_alloc  = 1'b0;
    release_miss = 1'b0;
    fetch        = 1'b0;
    snp_inv      = 1'b0;
    snp_targets  = '0;
    dep          = '0;
    count_now    = 1'b0;

    if (t3_valid_i && is_req) begin
      if (op_i.err) begin
        action = ACT_ERROR;
      end else if (set_wait_i) begin
        action   = ACT_WAIT;
        dep.kind = DEP_NONE;
        dep.met  = 1'b1;
      end else begin
        count_now = lookup_kind && !op_i.counted;
        if (hit && hit_entry_i.busy) begin
          action   = ACT_WAIT;
          dep.kind = DEP_MSHR;
          dep.id   = hit_owner_id;
        end else if (!hit && lost_any_i) begin
          action = ACT_ERROR;
        end else if (!hit && reserved_any_i) begin
          // The reserved way may hold this line, so nothing allocates. The
          // request is counted at its replay, when the way's tag is known.
          action       = ACT_WAIT;
          reserve_wait = 1'b1;
          count_now    = 1'b0;
          dep.kind     = DEP_MSHR;
          dep.id       = reserved_owner_id_i;
        end else begin
          unique case (op_i.kind)
            OPK_CORE: begin
              unique case (op_i.req_op)
                REQ_RD_SHARED: begin
                  if (!hit) begin
                    needs_alloc = 1'b1;
                    fetch       = 1'b1;
                  end else if (owner_other) begin
                    action      = ACT_SNOOP;
                    snp_targets = tsp_core_vec_t'(1) << hit_entry_i.owner;
                  end else begin
                    action = ACT_DONE;
                  end
                end
                REQ_WRITEBACK, REQ_EVICT: begin
                  action       = ACT_DONE;
                  release_miss = !hit;
                end
                default: begin
                  // RdUnique, Upgrade (served as RdUnique when not a sharer)
                  if (!hit) begin
                    needs_alloc = 1'b1;
                    fetch       = 1'b1;
                  end else if (others != '0) begin
                    action      = ACT_SNOOP;
                    snp_inv     = 1'b1;
                    snp_targets = others;
                  end else begin
                    action = ACT_DONE;
                  end
                end
              endcase
            end
            OPK_IO_RD: begin
              if (!hit) begin
                needs_alloc = 1'b1;
                fetch       = 1'b1;
              end else if (hit_entry_i.owner_valid) begin
                action      = ACT_SNOOP;
                snp_targets = tsp_core_vec_t'(1) << hit_entry_i.owner;
              end else begin
                action = ACT_DONE;
              end
            end
            default: begin
              // I/O write: a partial miss fetches first, a full-line miss does not
              if (!hit) begin
                needs_alloc = 1'b1;
                fetch       = !is_full_write;
              end else if (hit_entry_i.sharers != '0) begin
                action      = ACT_SNOOP;
                snp_inv     = 1'b1;
                snp_targets = hit_entry_i.sharers;
              end else begin
                action = ACT_DONE;
              end
            end
          endcase

          // A WriteBack or Evict whose line is a victim in the writeback buffer
          // waits until every answer of the victim's back-invalidation is in.
          // Its Ack could otherwise reach the core ahead of the SnpInv, which
          // then finds the core's writeback buffer empty and returns no data.
          // A snoop that completes in T3 is left to the replay queue's wakeup
          // in the enqueue cycle, to keep the snoop engine off the T3 decision.
          if (release_miss && wbb_hit_i && !wbb_snooped_i) begin
            action   = ACT_WAIT;
            dep.kind = DEP_WBB_SNOOP;
            dep.id   = MSHR_ID_W'(wbb_id_i);
          end else if (needs_alloc && wbb_hit_i) begin
            action   = ACT_WAIT;
            dep.kind = DEP_WBB;
            dep.id   = MSHR_ID_W'(wbb_id_i);
            dep.met  = wbb_met_i || (wbb_retire_valid_i && wbb_retire_id_i == wbb_id_i);
          end else if (needs_alloc) begin
            if (victim_entry_i.valid && victim_entry_i.busy) begin
              action   = ACT_WAIT;
              dep.kind = DEP_MSHR;
              dep.id   = victim_owner_id;
            end else begin
              action = ACT_ALLOC;
            end
          end
        end
      end
    end
  end

  // ==========================================================================
  // Line moves and row update
  // ==========================================================================

  logic         row_wr;
  tsp_tag_row_t row_d;

  tsp_slice_tag_row u_row (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .t3_valid_i         (t3_valid_i),
      .op_i               (op_i),
      .tag_row_i          (tag_row_i),
      .clean_row_i        (clean_row_i),
      .tag_ce_i           (tag_ce_i),
      .tag_ue_i           (tag_ue_i),
      .match_i            (match_i),
      .hit_way_i          (hit_way_i),
      .hit_entry_i        (hit_entry_i),
      .owner_valid_i      (owner_valid_i),
      .reserved_i         (reserved_i),
      .victim_valid_i     (victim_valid_i),
      .victim_i           (victim_i),
      .victim_onehot_i    (victim_onehot_i),
      .victim_entry_i     (victim_entry_i),
      .victim_owned_i     (victim_owned_i),
      .rrpv_aged_i        (rrpv_aged_i),
      .exclude_i          (exclude_i),
      .action_i           (action),
      .dep_i              (dep),
      .fetch_i            (fetch),
      .snp_inv_i          (snp_inv),
      .snp_targets_i      (snp_targets),
      .count_now_i        (count_now),
      .needs_alloc_i      (needs_alloc),
      .mshr_free_id_i     (mshr_free_id_i),
      .wbb_free_id_i      (wbb_free_id_i),
      .rq_free_id_i       (rq_free_id_i),
      .row_wr_o           (row_wr),
      .row_o              (row_d),
      .mshr_alloc_valid_o (mshr_alloc_valid_o),
      .mshr_alloc_o       (mshr_alloc_o),
      .mshr_retire_valid_o(mshr_retire_valid_o),
      .wbb_take_o         (wbb_take_o),
      .rq_enq_valid_o     (rq_enq_valid_o),
      .rq_enq_op_o        (rq_enq_op_o),
      .rq_enq_dep_o       (rq_enq_dep_o),
      .rq_done_valid_o    (rq_done_valid_o),
      .evt_hit_o          (evt_hit_o),
      .evt_miss_o         (evt_miss_o),
      .evt_first_o        (evt_first_o),
      .evt_alloc_o        (evt_alloc_o),
      .evt_evict_o        (evt_evict_o),
      .evict_part_o       (evict_part_o),
      .ds_o               (ds_o)
  );

  // ==========================================================================
  // Skipped write
  // ==========================================================================

  // A hit that changes nothing in its way skips the row write. Read hits of
  // lines that already list the reader would otherwise fill the bank's write
  // queue, which drains only in cycles without a read of that bank. The check
  // looks at the hit way's fields, not at the whole row, to stay off the
  // uncorrectable-flag path into the write queue. A replay of a counted
  // request changes no RRPV or touched bit, so only its directory state is
  // compared.
  logic hit_same;
  logic dir_same;

  always_comb begin
    unique case (op_i.kind)
      OPK_IO_RD: dir_same = 1'b1;
      OPK_IO_WR: dir_same = hit_entry_i.dirty;
      default: begin
        if (op_i.req_op == REQ_RD_SHARED && others != '0) begin
          dir_same = !hit_entry_i.owner_valid && is_sharer;
        end else begin
          dir_same = hit_entry_i.owner_valid && hit_entry_i.owner == op_i.src &&
              hit_entry_i.sharers == src_bit;
        end
      end
    endcase
  end

  always_comb begin
    hit_same = epoch_valid_i && !ce_any && !ue_any && lookup_kind && action == ACT_DONE;
    if (op_i.counted) begin
      hit_same &= dir_same;
    end else begin
      hit_same &= hit_entry_i.rrpv == RRPV_HIT && hit_entry_i.touched && dir_same;
    end
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign row_wr_o    = row_wr;
  assign row_same_o  = hit_same;
  assign row_o       = row_d;
  assign count_now_o = count_now;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // a busy way is never replaced; SRRIP's choice ignoring busy is the only way allocated
  `TSP_ASSERT(AllocNeverBusy_A, t3_valid_i && action == ACT_ALLOC |-> !victim_entry_i.busy)
  `TSP_ASSERT(AllocIsSrripChoice_A,
              t3_valid_i && action == ACT_ALLOC |-> victim_valid_i && !exclude_i[victim_i])
  `TSP_ASSERT(
      BusyVictimWaits_A,
      t3_valid_i && is_req && needs_alloc && !wbb_hit_i && victim_entry_i.valid && victim_entry_i.busy |-> action == ACT_WAIT && dep.kind == DEP_MSHR)
  `TSP_ASSERT(
      BusyWayHasOwner_A,
      t3_valid_i && action == ACT_WAIT && dep.kind == DEP_MSHR && !reserve_wait |-> owner_valid_i[hit&&hit_entry_i.busy?hit_way_i : victim_i])
  `TSP_ASSERT(
      CompletionWayBusy_A,
      t3_valid_i && op_i.kind inside {OPK_FILL, OPK_SNOOP} && !reserved_i[op_i.way] |-> clean_row_i[op_i.way].valid && clean_row_i[op_i.way].busy)
  `TSP_ASSERT(HitNotInWbb_A, t3_valid_i && is_req && hit |-> !wbb_hit_i)
  `TSP_ASSERT(AllocRowClean_A, t3_valid_i && action == ACT_ALLOC |-> !ue_any)
  `TSP_ASSERT(NoAllocBesideReserved_A, t3_valid_i && action == ACT_ALLOC |-> !reserved_any_i)
  `TSP_ASSERT(SkippedWriteSameRow_A, row_wr && hit_same |-> row_d == tag_row_i)
  `TSP_ASSERT(FirstHitNotSkipped_A, evt_first_o |-> row_wr && !hit_same)

  // owner-valid means the owner's sharer bit is set and it is the only sharer
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_dir_check
    `TSP_ASSERT(OwnerIsSoleSharerRead_A,
                t3_valid_i && clean_row_i[w].valid && clean_row_i[w].owner_valid |->
                clean_row_i[w].sharers == (tsp_core_vec_t'(1) << clean_row_i[w].owner))
  end

endmodule
