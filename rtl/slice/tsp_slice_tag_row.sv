// ============================================================================
// tsp_slice_tag_row.sv : T3 tag row update, resources and response
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_tag_row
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
    /* verilator lint_off UNUSEDSIGNAL */  // the tag of a hit way is not needed
    input  tsp_tag_entry_t                 hit_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic            [NUM_WAYS-1:0] owner_valid_i,
    input  logic            [NUM_WAYS-1:0] reserved_i,
    // victim
    input  logic                           victim_valid_i,
    input  tsp_way_t                       victim_i,
    input  logic            [NUM_WAYS-1:0] victim_onehot_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the victim's owner, RRPV and touched are not needed
    input  tsp_tag_entry_t                 victim_entry_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                           victim_owned_i,
    input  tsp_rrpv_t       [NUM_WAYS-1:0] rrpv_aged_i,
    input  logic            [NUM_WAYS-1:0] exclude_i,
    // directory decision
    input  tsp_tag_action_e                action_i,
    input  tsp_dep_t                       dep_i,
    input  logic                           fetch_i,
    input  logic                           snp_inv_i,
    input  tsp_core_vec_t                  snp_targets_i,
    input  logic                           count_now_i,
    input  logic                           needs_alloc_i,
    // free entries
    input  tsp_mshr_id_t                   mshr_free_id_i,
    input  tsp_wbb_id_t                    wbb_free_id_i,
    input  tsp_replay_id_t                 rq_free_id_i,
    // row write
    output logic                           row_wr_o,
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

  tsp_tag_t       tag;
  tsp_core_vec_t  src_bit;
  logic           hit;
  logic           ue_any;
  logic           ce_any;
  tsp_core_vec_t  others;
  logic           is_sharer;
  tsp_replay_id_t my_slot;

  assign tag       = line_tag(op_i.line);
  assign src_bit   = tsp_core_vec_t'(1) << op_i.src;
  assign hit       = |match_i;
  assign ue_any    = |tag_ue_i;
  assign ce_any    = |tag_ce_i;
  assign others    = hit_entry_i.sharers & ~src_bit;
  assign is_sharer = hit_entry_i.sharers[op_i.src];
  assign my_slot   = op_i.replay ? op_i.replay_id : rq_free_id_i;

  // ==========================================================================
  // Line moves
  // ==========================================================================

  // An install that finds its victim busy or owned, or an uncorrectable way, changes
  // nothing and answers done = 0, so the engine sends it again.
  logic                is_take;
  logic                is_install;
  logic                install_ok;
  tsp_mig_line_state_t hit_state;
  tsp_tag_entry_t      moved_entry;

  assign is_take = t3_valid_i && op_i.kind == OPK_MIG && op_i.mig.op == MIG_LINE_TAKE;
  assign is_install = t3_valid_i && op_i.kind == OPK_MIG && op_i.mig.op == MIG_LINE_INSTALL;
  assign install_ok = is_install && !hit && !ue_any && victim_valid_i &&
      !(victim_entry_i.valid && victim_entry_i.busy) && !victim_owned_i;

  always_comb begin
    hit_state             = '0;
    hit_state.valid       = hit;
    hit_state.dirty       = hit_entry_i.dirty;
    hit_state.sharers     = hit_entry_i.sharers;
    hit_state.owner_valid = hit_entry_i.owner_valid;
    hit_state.owner       = hit_entry_i.owner;
    hit_state.rrpv        = hit_entry_i.rrpv;
    hit_state.part        = hit_entry_i.part;
  end

  always_comb begin
    moved_entry             = '0;
    moved_entry.valid       = 1'b1;
    moved_entry.dirty       = op_i.mig.state.dirty;
    moved_entry.tag         = tag;
    moved_entry.sharers     = op_i.mig.state.sharers;
    moved_entry.owner_valid = op_i.mig.state.owner_valid;
    moved_entry.owner       = op_i.mig.state.owner;
    moved_entry.rrpv        = op_i.mig.state.rrpv;
    moved_entry.part        = op_i.mig.state.part;
  end

  // ==========================================================================
  // Row update, resources and response
  // ==========================================================================

  tsp_tag_row_t   row_d;
  logic           row_wr;
  logic           hit_write;
  tsp_tag_entry_t hit_next;
  tsp_dstage_t    ds;
  logic           evt_hit;
  logic           evt_miss;
  logic           evt_first;
  logic           evt_alloc;
  logic           evt_evict;
  tsp_part_t      evict_part;
  logic           wbb_take;

  tsp_tag_entry_t new_entry;
  tsp_tag_entry_t fill_entry;
  tsp_tag_entry_t snoop_entry;
  logic           rebuild;
  logic           replace;
  tsp_tag_entry_t replace_entry;

  always_comb begin
    new_entry       = '0;
    new_entry.valid = 1'b1;
    new_entry.dirty = !fetch_i;
    new_entry.busy  = fetch_i;
    new_entry.tag   = tag;
    new_entry.rrpv  = RRPV_INSERT;
    new_entry.part  = op_i.part;
  end

  // A completion on a way that reads invalid or uncorrectable writes the
  // entry again from its MSHR.
  assign rebuild = tag_ue_i[op_i.way] || !tag_row_i[op_i.way].valid;

  // A fill writes the whole entry from its MSHR, so a reserved way gets its
  // line back at the insertion RRPV. Otherwise RRPV and touched stay as read.
  always_comb begin
    fill_entry         = '0;
    fill_entry.valid   = 1'b1;
    fill_entry.tag     = tag;
    fill_entry.part    = op_i.part;
    fill_entry.rrpv    = rebuild ? RRPV_INSERT : clean_row_i[op_i.way].rrpv;
    fill_entry.touched = clean_row_i[op_i.way].touched;
    if (op_i.dest == DEST_CORE) begin
      fill_entry.owner_valid = 1'b1;
      fill_entry.owner       = op_i.src;
      fill_entry.sharers     = src_bit;
    end
  end

  // A snooped line whose entry was lost is kept dirty, because its dirty bit
  // went with the entry, and is placed at the RRPV of a first-lookup hit.
  always_comb begin
    snoop_entry         = '0;
    snoop_entry.valid   = 1'b1;
    snoop_entry.dirty   = 1'b1;
    snoop_entry.tag     = tag;
    snoop_entry.sharers = op_i.snp_inv ? '0 : op_i.snp_targets;
    snoop_entry.rrpv    = RRPV_HIT;
    snoop_entry.part    = op_i.part;
  end

  // A miss that allocates and a line install replace the victim alike.
  assign replace       = action_i == ACT_ALLOC || install_ok;
  assign replace_entry = install_ok ? moved_entry : new_entry;

  // RRPVs change only at a request's first lookup, where a hit promotes its
  // way and a miss ages the set, also when either then waits. A miss that
  // allocates at a later pass only inserts its line. Both are selected by the
  // count of the lookup, not by the allocation, to keep them off the victim
  // choice. A line install ages the set only in the pass that takes its victim.
  logic first_miss;
  logic promote;
  logic age;

  assign first_miss = count_now_i && needs_alloc_i;
  assign promote    = count_now_i && hit;
  assign age        = first_miss || install_ok;

  always_comb begin
    row_d                 = clean_row_i;
    row_wr                = t3_valid_i && (ce_any || ue_any);
    hit_write             = 1'b0;
    hit_next              = hit_entry_i;
    ds                    = '0;
    ds.op                 = op_i;
    // The victim's tag and partition go to D1 in every pass, also without a
    // victim read, so that no select is added behind the victim choice.
    ds.victim_tag         = victim_entry_i.tag;
    ds.victim_part        = victim_entry_i.part;
    mshr_alloc_valid_o    = 1'b0;
    mshr_alloc_o          = '0;
    mshr_retire_valid_o   = 1'b0;
    wbb_take              = 1'b0;
    rq_enq_valid_o        = 1'b0;
    rq_enq_dep_o          = dep_i;
    rq_done_valid_o       = 1'b0;
    evt_hit               = 1'b0;
    evt_miss              = 1'b0;
    evt_first             = 1'b0;
    evt_alloc             = 1'b0;
    evt_evict             = 1'b0;
    evict_part            = victim_entry_i.part;

    mshr_alloc_o.line     = op_i.line;
    mshr_alloc_o.src      = op_i.src;
    mshr_alloc_o.txn_id   = op_i.txn_id;
    mshr_alloc_o.io_tag   = op_i.io_tag;
    mshr_alloc_o.part     = op_i.part;
    mshr_alloc_o.dest     = DEST_NONE;
    mshr_alloc_o.released = op_i.mig.released;

    if (count_now_i) begin
      evt_hit   = hit;
      evt_miss  = !hit;
      evt_first = hit && !hit_entry_i.touched;
    end

    // responses of requests
    ds.rsp_src = DSRC_NONE;
    ds.grant = GRANT_I;
    ds.io_status = IO_RSP_OKAY;
    ds.rsp_op = DN_ACK;

    unique case (action_i)
      ACT_NONE: begin
      end

      ACT_WAIT: begin
        rq_enq_valid_o = 1'b1;
      end

      ACT_ERROR: begin
        ds.rsp_valid = 1'b1;
        ds.rsp_op    = DN_ERROR;
        ds.io_status = IO_RSP_MEMERR;
        rq_done_valid_o = op_i.replay;
      end

      ACT_SNOOP: begin
        row_wr                   = 1'b1;
        hit_write                = 1'b1;
        hit_next.busy            = 1'b1;
        mshr_alloc_valid_o       = 1'b1;
        mshr_alloc_o.snoop       = 1'b1;
        mshr_alloc_o.way         = hit_way_i;
        mshr_alloc_o.part        = hit_entry_i.part;
        mshr_alloc_o.snp_inv     = snp_inv_i;
        mshr_alloc_o.snp_targets = snp_targets_i;
        rq_enq_valid_o           = 1'b1;
        rq_enq_dep_o.kind        = DEP_MSHR;
        rq_enq_dep_o.id          = mshr_free_id_i;
        rq_enq_dep_o.met         = 1'b0;
      end

      ACT_DONE: begin
        rq_done_valid_o = op_i.replay;
        ds.rsp_valid    = 1'b1;
        ds.way          = hit_way_i;
        unique case (op_i.kind)
          OPK_CORE: begin
            unique case (op_i.req_op)
              REQ_RD_SHARED: begin
                row_wr     = 1'b1;
                hit_write  = 1'b1;
                ds.data_rd = 1'b1;
                ds.rsp_op  = DN_DATA;
                ds.rsp_src = DSRC_READ;
                if (others == '0) begin
                  ds.grant             = GRANT_E;
                  hit_next.owner_valid = 1'b1;
                  hit_next.owner       = op_i.src;
                  hit_next.sharers     = src_bit;
                end else begin
                  ds.grant             = GRANT_S;
                  hit_next.owner_valid = 1'b0;
                  hit_next.sharers     = hit_entry_i.sharers | src_bit;
                end
              end
              REQ_WRITEBACK: begin
                ds.rsp_op = DN_ACK;
                if (hit && hit_entry_i.owner_valid && hit_entry_i.owner == op_i.src) begin
                  row_wr               = 1'b1;
                  hit_write            = 1'b1;
                  hit_next.dirty       = 1'b1;
                  hit_next.owner_valid = 1'b0;
                  hit_next.sharers     = hit_entry_i.sharers & ~src_bit;
                  ds.data_wr           = 1'b1;
                  ds.wr_src            = DSRC_OP;
                end
              end
              REQ_EVICT: begin
                ds.rsp_op = DN_ACK;
                if (hit && hit_entry_i.owner_valid && hit_entry_i.owner == op_i.src) begin
                  row_wr               = 1'b1;
                  hit_write            = 1'b1;
                  hit_next.owner_valid = 1'b0;
                  hit_next.sharers     = hit_entry_i.sharers & ~src_bit;
                end
              end
              default: begin
                row_wr               = 1'b1;
                hit_write            = 1'b1;
                hit_next.owner_valid = 1'b1;
                hit_next.owner       = op_i.src;
                hit_next.sharers     = src_bit;
                if (op_i.req_op == REQ_UPGRADE && is_sharer) begin
                  ds.rsp_op = DN_ACK;
                end else begin
                  ds.data_rd = 1'b1;
                  ds.rsp_op  = DN_DATA;
                  ds.rsp_src = DSRC_READ;
                  ds.grant   = GRANT_E;
                end
              end
            endcase
          end
          OPK_IO_RD: begin
            ds.data_rd = 1'b1;
            ds.rsp_src = DSRC_READ;
          end
          default: begin
            // A partial write that fetched its line merges at its replay, which
            // promotes nothing, so the dirty bit needs a row write of its own.
            row_wr         = 1'b1;
            hit_write      = 1'b1;
            hit_next.dirty = 1'b1;
            ds.data_rd     = 1'b1;
            ds.data_wr     = 1'b1;
            ds.wr_src      = DSRC_MERGE;
          end
        endcase
      end

      ACT_ALLOC: begin
        if (fetch_i) begin
          mshr_alloc_valid_o = 1'b1;
          mshr_alloc_o.snoop = 1'b0;
          mshr_alloc_o.way   = victim_i;
          if (op_i.kind == OPK_IO_WR) begin
            // the write waits for the line and merges on its replay
            mshr_alloc_o.dest         = DEST_NONE;
            mshr_alloc_o.waiter_valid = 1'b1;
            mshr_alloc_o.waiter       = my_slot;
            rq_enq_valid_o            = 1'b1;
            rq_enq_dep_o.kind         = DEP_MSHR;
            rq_enq_dep_o.id           = mshr_free_id_i;
            rq_enq_dep_o.met          = 1'b0;
          end else begin
            mshr_alloc_o.dest = op_i.dest;
            rq_done_valid_o   = op_i.replay;
          end
        end else begin
          rq_done_valid_o = op_i.replay;
          ds.rsp_valid    = 1'b1;
          ds.data_wr      = 1'b1;
          ds.wr_src       = DSRC_OP;
        end
      end

      default: begin
      end
    endcase

    // promotion at the first lookup of a hit
    if (promote) begin
      row_wr        = 1'b1;
      hit_write     = 1'b1;
      hit_next.rrpv = RRPV_HIT;
    end

    // The touched bit is written by the pass that counts the line's first hit
    // of the epoch and by no other. A hit on a busy way counts at its first
    // lookup and waits, and a replay of a counted request leaves the bit alone.
    if (evt_first) begin
      row_wr           = 1'b1;
      hit_write        = 1'b1;
      hit_next.touched = 1'b1;
    end

    // aging of the set
    if (age) begin
      row_wr = 1'b1;
      for (int w = 0; w < NUM_WAYS; w++) begin
        row_d[w].rrpv = rrpv_aged_i[w];
      end
    end

    // victim replacement
    if (replace) begin
      row_wr    = 1'b1;
      evt_alloc = 1'b1;
      evt_evict = victim_entry_i.valid;
      for (int w = 0; w < NUM_WAYS; w++) begin
        if (victim_onehot_i[w]) begin
          row_d[w] = replace_entry;
        end
      end
      ds.way   = victim_i;
      wbb_take = victim_entry_i.valid && (victim_entry_i.dirty || victim_entry_i.sharers != '0);
      if (victim_entry_i.valid && victim_entry_i.dirty) begin
        ds.data_rd   = 1'b1;
        ds.victim_wb = 1'b1;
        ds.wbb_id    = wbb_free_id_i;
      end
    end

    // completions
    if (t3_valid_i && op_i.kind == OPK_FILL) begin
      row_wr              = 1'b1;
      mshr_retire_valid_o = 1'b1;
      ds.way              = op_i.way;
      row_d[op_i.way]     = fill_entry;
      if (op_i.err) begin
        row_d[op_i.way]      = '0;
        row_d[op_i.way].rrpv = RRPV_EVICT;
        evt_evict            = 1'b1;
        evict_part           = op_i.part;
        ds.rsp_valid         = op_i.dest != DEST_NONE;
        ds.rsp_op            = DN_ERROR;
        ds.io_status         = IO_RSP_MEMERR;
      end else begin
        ds.data_wr   = 1'b1;
        ds.wr_src    = DSRC_OP;
        ds.rsp_valid = op_i.dest != DEST_NONE;
        ds.rsp_op    = DN_DATA;
        ds.grant     = GRANT_E;
        ds.rsp_src   = DSRC_OP;
      end
    end

    if (t3_valid_i && op_i.kind == OPK_SNOOP) begin
      row_wr               = 1'b1;
      mshr_retire_valid_o  = 1'b1;
      ds.way               = op_i.way;
      row_d[op_i.way].busy = 1'b0;
      if (rebuild) begin
        row_d[op_i.way] = snoop_entry;
      end else if (op_i.snp_inv) begin
        row_d[op_i.way].sharers = clean_row_i[op_i.way].sharers & ~op_i.snp_targets;
        if (op_i.snp_targets[clean_row_i[op_i.way].owner]) begin
          row_d[op_i.way].owner_valid = 1'b0;
        end
      end else begin
        row_d[op_i.way].owner_valid = 1'b0;
      end
      if (op_i.has_data) begin
        row_d[op_i.way].dirty = 1'b1;
        ds.data_wr            = 1'b1;
        ds.wr_src             = DSRC_OP;
      end
    end

    // line moves
    if (is_take) begin
      ds.mig.rsp_valid = 1'b1;
      ds.mig.done      = 1'b1;
      ds.mig.state     = hit_state;
      ds.way           = hit_way_i;
      if (hit) begin
        row_wr        = 1'b1;
        hit_write     = 1'b1;
        hit_next      = '0;
        hit_next.rrpv = RRPV_EVICT;
        ds.data_rd    = 1'b1;
        ds.rsp_src    = DSRC_READ;
        evt_evict     = 1'b1;
        evict_part    = hit_entry_i.part;
      end
    end

    if (is_install) begin
      ds.mig.rsp_valid = 1'b1;
      ds.mig.done      = install_ok;
      if (install_ok) begin
        ds.data_wr = 1'b1;
        ds.wr_src  = DSRC_OP;
      end
    end

    // The hit way is written through its one-hot match, which keeps the way
    // encoder and a decoder off the row update.
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (hit_write && match_i[w]) begin
        row_d[w] = hit_next;
      end
    end

    rq_enq_op_o         = op_i;
    rq_enq_op_o.counted = op_i.counted || count_now_i;
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  assign row_wr_o     = row_wr;
  assign row_o        = row_d;
  assign wbb_take_o   = wbb_take;
  assign evt_hit_o    = evt_hit;
  assign evt_miss_o   = evt_miss;
  assign evt_first_o  = evt_first;
  assign evt_alloc_o  = evt_alloc;
  assign evt_evict_o  = evt_evict;
  assign evict_part_o = evict_part;
  assign ds_o         = ds;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic completion;
  logic request;

  assign completion = t3_valid_i && op_i.kind inside {OPK_FILL, OPK_SNOOP};
  assign request    = t3_valid_i && op_i.kind inside {OPK_CORE, OPK_IO_RD, OPK_IO_WR};

  `TSP_ASSERT(TakenNeverBusy_A, is_take && hit |-> !hit_entry_i.busy)
  `TSP_ASSERT(FirstHitPromoted_A, promote |-> row_wr && row_d[hit_way_i].rrpv == RRPV_HIT)
  `TSP_ASSERT(InsertedAtTwo_A, replace && !install_ok |-> row_d[victim_i].rrpv == RRPV_INSERT)
  `TSP_ASSERT(IoWriteLeavesDirty_A,
              t3_valid_i && action_i == ACT_DONE && op_i.kind == OPK_IO_WR |->
              row_wr && row_d[hit_way_i].dirty)
  `TSP_ASSERT(InstallNeverPresent_A, is_install |-> !hit)
  `TSP_ASSERT(InstallIsSrripChoice_A, install_ok |-> !exclude_i[victim_i])
  `TSP_ASSERT(FirstHitWritesTouched_A, evt_first |-> row_wr && row_d[hit_way_i].touched)
  `TSP_ASSERT(VictimReadAlone_A, replace && ds.data_rd |-> ds.victim_wb && ds.victim_tag != tag)
  `TSP_ASSERT(
      FillEntryAsAllocated_A,
      completion && op_i.kind == OPK_FILL && !reserved_i[op_i.way] |-> clean_row_i[op_i.way].tag == tag && clean_row_i[op_i.way].part == op_i.part && !clean_row_i[op_i.way].dirty)
  `TSP_ASSERT(
      CompletionRewritesWay_A,
      completion && !op_i.err |-> row_wr && row_d[op_i.way].valid && !row_d[op_i.way].busy && row_d[op_i.way].tag == tag)

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_row_check
    // an owned way keeps its line, or is reserved, until its own completion
    `TSP_ASSERT(OwnedWayKept_A,
                row_wr && owner_valid_i[w] && !(completion && op_i.way == tsp_way_t'(w)) |->
                (reserved_i[w] && !row_d[w].valid) ||
                (row_d[w].valid && row_d[w].busy && row_d[w].tag == tag_row_i[w].tag))
    // owner-valid means the owner's sharer bit is set and it is the only sharer
    `TSP_ASSERT(OwnerIsSoleSharerWrite_A,
                row_wr && row_d[w].valid && row_d[w].owner_valid |->
                row_d[w].sharers == (tsp_core_vec_t'(1) << row_d[w].owner))
    `TSP_ASSERT(BusyIsValid_A, row_wr && row_d[w].busy |-> row_d[w].valid)
    // replacement state changes only at a first lookup, but for the inserted way
    `TSP_ASSERT(LaterPassKeepsRrpv_A,
                row_wr && request && !count_now_i && !(replace && victim_onehot_i[w]) |->
                row_d[w].rrpv == clean_row_i[w].rrpv)
    `TSP_ASSERT(FirstMissAges_A,
                first_miss && !(replace && victim_onehot_i[w]) |->
                row_wr && row_d[w].rrpv == rrpv_aged_i[w])
    // a touched bit is set only by the pass that counts the way's first hit
    `TSP_ASSERT(TouchedOnlyAtFirstHit_A,
                row_wr && row_d[w].touched && !clean_row_i[w].touched |-> evt_first && match_i[w])
  end

endmodule
