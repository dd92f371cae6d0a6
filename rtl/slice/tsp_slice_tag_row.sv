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
    input  tsp_tag_entry_t                 hit_entry_i,
    input  logic            [NUM_WAYS-1:0] owner_valid_i,
    input  logic            [NUM_WAYS-1:0] reserved_i,
    // victim
    input  logic                           victim_valid_i,
    input  tsp_way_t                       victim_i,
    input  tsp_tag_entry_t                 victim_entry_i,
    input  logic                           victim_owned_i,
    input  tsp_rrpv_t       [NUM_WAYS-1:0] rrpv_aged_i,
    input  logic            [NUM_WAYS-1:0] exclude_i,
    // directory decision
    input  tsp_tag_action_e                action_i,
    input  tsp_dep_t                       dep_i,
    input  logic                           fetch_i,
    input  logic                           snp_inv_i,
    input  tsp_core_vec_t                  snp_targets_i,
    input  logic                           lookup_kind_i,
    input  logic                           count_now_i,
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
  // Inputs
  // ==========================================================================

  tsp_slice_op_t                  op;
  tsp_tag_t                       tag;
  tsp_core_vec_t                  src_bit;
  tsp_tag_row_t                   clean_row;
  logic                           hit;
  tsp_way_t                       hit_way;
  /* verilator lint_off UNUSEDSIGNAL */  // the tag of a hit way is not needed
  tsp_tag_entry_t                 hit_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           ue_any;
  logic                           ce_any;
  tsp_core_vec_t                  others;
  logic                           is_sharer;
  logic                           t3_valid_q;
  logic                           victim_valid;
  tsp_way_t                       victim;
  /* verilator lint_off UNUSEDSIGNAL */  // RRPV and touched of the victim are not needed
  tsp_tag_entry_t                 victim_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  tsp_rrpv_t       [NUM_WAYS-1:0] rrpv_aged;
  tsp_tag_action_e                action;
  tsp_dep_t                       dep;
  logic                           fetch;
  logic                           snp_inv;
  tsp_core_vec_t                  snp_targets;
  logic                           lookup_kind;
  logic                           count_now;
  tsp_replay_id_t                 my_slot;

  assign t3_valid_q   = t3_valid_i;
  assign op           = op_i;
  assign tag          = line_tag(op.line);
  assign src_bit      = tsp_core_vec_t'(1) << op.src;
  assign clean_row    = clean_row_i;
  assign hit          = |match_i;
  assign hit_way      = hit_way_i;
  assign hit_entry    = hit_entry_i;
  assign ue_any       = |tag_ue_i;
  assign ce_any       = |tag_ce_i;
  assign others       = hit_entry.sharers & ~src_bit;
  assign is_sharer    = hit_entry.sharers[op.src];
  assign victim_valid = victim_valid_i;
  assign victim       = victim_i;
  assign victim_entry = victim_entry_i;
  assign rrpv_aged    = rrpv_aged_i;
  assign action       = action_i;
  assign dep          = dep_i;
  assign fetch        = fetch_i;
  assign snp_inv      = snp_inv_i;
  assign snp_targets  = snp_targets_i;
  assign lookup_kind  = lookup_kind_i;
  assign count_now    = count_now_i;
  assign my_slot      = op.replay ? op.replay_id : rq_free_id_i;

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

  assign is_take = t3_valid_q && op.kind == OPK_MIG && op.mig.op == MIG_LINE_TAKE;
  assign is_install = t3_valid_q && op.kind == OPK_MIG && op.mig.op == MIG_LINE_INSTALL;
  assign install_ok = is_install && !hit && !ue_any && victim_valid &&
      !(victim_entry.valid && victim_entry.busy) && !victim_owned_i;

  always_comb begin
    hit_state             = '0;
    hit_state.valid       = hit;
    hit_state.dirty       = hit_entry.dirty;
    hit_state.sharers     = hit_entry.sharers;
    hit_state.owner_valid = hit_entry.owner_valid;
    hit_state.owner       = hit_entry.owner;
    hit_state.rrpv        = hit_entry.rrpv;
    hit_state.part        = hit_entry.part;
  end

  always_comb begin
    moved_entry             = '0;
    moved_entry.valid       = 1'b1;
    moved_entry.dirty       = op.mig.state.dirty;
    moved_entry.tag         = tag;
    moved_entry.sharers     = op.mig.state.sharers;
    moved_entry.owner_valid = op.mig.state.owner_valid;
    moved_entry.owner       = op.mig.state.owner;
    moved_entry.rrpv        = op.mig.state.rrpv;
    moved_entry.part        = op.mig.state.part;
  end

  // ==========================================================================
  // Row update, resources and response
  // ==========================================================================

  tsp_tag_row_t   row_d;
  logic           row_wr;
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
  logic           snoop_rebuild;

  always_comb begin
    new_entry       = '0;
    new_entry.valid = 1'b1;
    new_entry.dirty = !fetch;
    new_entry.busy  = fetch;
    new_entry.tag   = tag;
    new_entry.rrpv  = RRPV_INSERT;
    new_entry.part  = op.part;
  end

  // A fill writes the whole entry from its MSHR, so a reserved way gets its
  // line back. RRPV and touched stay as read.
  always_comb begin
    fill_entry         = '0;
    fill_entry.valid   = 1'b1;
    fill_entry.tag     = tag;
    fill_entry.part    = op.part;
    fill_entry.rrpv    = clean_row[op.way].rrpv;
    fill_entry.touched = clean_row[op.way].touched;
    if (op.dest == DEST_CORE) begin
      fill_entry.owner_valid = 1'b1;
      fill_entry.owner       = op.src;
      fill_entry.sharers     = src_bit;
    end
  end

  // A snooped line whose entry was lost is kept dirty, because its dirty bit
  // went with the entry.
  assign snoop_rebuild = tag_ue_i[op.way] || !tag_row_i[op.way].valid;

  always_comb begin
    snoop_entry         = '0;
    snoop_entry.valid   = 1'b1;
    snoop_entry.dirty   = 1'b1;
    snoop_entry.tag     = tag;
    snoop_entry.sharers = op.snp_inv ? '0 : op.snp_targets;
    snoop_entry.rrpv    = RRPV_EVICT;
    snoop_entry.part    = op.part;
  end

  always_comb begin
    row_d                 = clean_row;
    row_wr                = t3_valid_q && (ce_any || ue_any);
    ds                    = '0;
    ds.op                 = op;
    mshr_alloc_valid_o    = 1'b0;
    mshr_alloc_o          = '0;
    mshr_retire_valid_o   = 1'b0;
    wbb_take              = 1'b0;
    rq_enq_valid_o        = 1'b0;
    rq_enq_dep_o          = dep;
    rq_done_valid_o       = 1'b0;
    evt_hit               = 1'b0;
    evt_miss              = 1'b0;
    evt_first             = 1'b0;
    evt_alloc             = 1'b0;
    evt_evict             = 1'b0;
    evict_part            = victim_entry.part;

    mshr_alloc_o.line     = op.line;
    mshr_alloc_o.src      = op.src;
    mshr_alloc_o.txn_id   = op.txn_id;
    mshr_alloc_o.io_tag   = op.io_tag;
    mshr_alloc_o.part     = op.part;
    mshr_alloc_o.dest     = DEST_NONE;
    mshr_alloc_o.released = op.mig.released;

    if (count_now) begin
      evt_hit   = hit;
      evt_miss  = !hit;
      evt_first = hit && !hit_entry.touched;
    end

    // responses of requests
    ds.rsp_src = DSRC_NONE;
    ds.grant = GRANT_I;
    ds.io_status = IO_RSP_OKAY;
    ds.rsp_op = DN_ACK;

    unique case (action)
      ACT_NONE: begin
      end

      ACT_WAIT: begin
        rq_enq_valid_o = 1'b1;
      end

      ACT_ERROR: begin
        ds.rsp_valid = 1'b1;
        ds.rsp_op    = DN_ERROR;
        ds.io_status = IO_RSP_MEMERR;
        rq_done_valid_o = op.replay;
      end

      ACT_SNOOP: begin
        row_wr                   = 1'b1;
        row_d[hit_way].busy      = 1'b1;
        row_d[hit_way].rrpv      = RRPV_HIT;
        row_d[hit_way].touched   = 1'b1;
        mshr_alloc_valid_o       = 1'b1;
        mshr_alloc_o.snoop       = 1'b1;
        mshr_alloc_o.way         = hit_way;
        mshr_alloc_o.part        = hit_entry.part;
        mshr_alloc_o.snp_inv     = snp_inv;
        mshr_alloc_o.snp_targets = snp_targets;
        rq_enq_valid_o           = 1'b1;
        rq_enq_dep_o.kind        = DEP_MSHR;
        rq_enq_dep_o.id          = mshr_free_id_i;
        rq_enq_dep_o.met         = 1'b0;
      end

      ACT_DONE: begin
        rq_done_valid_o = op.replay;
        ds.rsp_valid    = 1'b1;
        ds.way          = hit_way;
        if (lookup_kind) begin
          row_wr                 = 1'b1;
          row_d[hit_way].rrpv    = RRPV_HIT;
          row_d[hit_way].touched = 1'b1;
        end
        unique case (op.kind)
          OPK_CORE: begin
            unique case (op.req_op)
              REQ_RD_SHARED: begin
                row_wr     = 1'b1;
                ds.data_rd = 1'b1;
                ds.rsp_op  = DN_DATA;
                ds.rsp_src = DSRC_READ;
                if (others == '0) begin
                  ds.grant                   = GRANT_E;
                  row_d[hit_way].owner_valid = 1'b1;
                  row_d[hit_way].owner       = op.src;
                  row_d[hit_way].sharers     = src_bit;
                end else begin
                  ds.grant                   = GRANT_S;
                  row_d[hit_way].owner_valid = 1'b0;
                  row_d[hit_way].sharers     = hit_entry.sharers | src_bit;
                end
              end
              REQ_WRITEBACK: begin
                ds.rsp_op = DN_ACK;
                if (hit && hit_entry.owner_valid && hit_entry.owner == op.src) begin
                  row_wr                     = 1'b1;
                  row_d[hit_way].dirty       = 1'b1;
                  row_d[hit_way].owner_valid = 1'b0;
                  row_d[hit_way].sharers     = hit_entry.sharers & ~src_bit;
                  ds.data_wr                 = 1'b1;
                  ds.wr_src                  = DSRC_OP;
                end
              end
              REQ_EVICT: begin
                ds.rsp_op = DN_ACK;
                if (hit && hit_entry.owner_valid && hit_entry.owner == op.src) begin
                  row_wr                     = 1'b1;
                  row_d[hit_way].owner_valid = 1'b0;
                  row_d[hit_way].sharers     = hit_entry.sharers & ~src_bit;
                end
              end
              default: begin
                row_wr                     = 1'b1;
                row_d[hit_way].owner_valid = 1'b1;
                row_d[hit_way].owner       = op.src;
                row_d[hit_way].sharers     = src_bit;
                if (op.req_op == REQ_UPGRADE && is_sharer) begin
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
            row_d[hit_way].dirty = 1'b1;
            ds.data_rd           = 1'b1;
            ds.data_wr           = 1'b1;
            ds.wr_src            = DSRC_MERGE;
          end
        endcase
      end

      ACT_ALLOC: begin
        row_wr    = 1'b1;
        evt_alloc = 1'b1;
        evt_evict = victim_entry.valid;
        for (int w = 0; w < NUM_WAYS; w++) begin
          row_d[w].rrpv = rrpv_aged[w];
        end
        row_d[victim] = new_entry;
        ds.way        = victim;
        wbb_take      = victim_entry.valid && (victim_entry.dirty || victim_entry.sharers != '0);
        if (victim_entry.valid && victim_entry.dirty) begin
          ds.data_rd   = 1'b1;
          ds.victim_wb = 1'b1;
          ds.wbb_id    = wbb_free_id_i;
        end
        if (fetch) begin
          mshr_alloc_valid_o = 1'b1;
          mshr_alloc_o.snoop = 1'b0;
          mshr_alloc_o.way   = victim;
          if (op.kind == OPK_IO_WR) begin
            // the write waits for the line and merges on its replay
            mshr_alloc_o.dest         = DEST_NONE;
            mshr_alloc_o.waiter_valid = 1'b1;
            mshr_alloc_o.waiter       = my_slot;
            rq_enq_valid_o            = 1'b1;
            rq_enq_dep_o.kind         = DEP_MSHR;
            rq_enq_dep_o.id           = mshr_free_id_i;
            rq_enq_dep_o.met          = 1'b0;
          end else begin
            mshr_alloc_o.dest = op.dest;
            rq_done_valid_o   = op.replay;
          end
        end else begin
          rq_done_valid_o = op.replay;
          ds.rsp_valid    = 1'b1;
          ds.data_wr      = 1'b1;
          ds.wr_src       = DSRC_OP;
        end
      end

      default: begin
      end
    endcase

    // completions
    if (t3_valid_q && op.kind == OPK_FILL) begin
      row_wr              = 1'b1;
      mshr_retire_valid_o = 1'b1;
      ds.way              = op.way;
      row_d[op.way]       = fill_entry;
      if (op.err) begin
        row_d[op.way]      = '0;
        row_d[op.way].rrpv = RRPV_EVICT;
        evt_evict          = 1'b1;
        evict_part         = op.part;
        ds.rsp_valid       = op.dest != DEST_NONE;
        ds.rsp_op          = DN_ERROR;
        ds.io_status       = IO_RSP_MEMERR;
      end else begin
        ds.data_wr   = 1'b1;
        ds.wr_src    = DSRC_OP;
        ds.rsp_valid = op.dest != DEST_NONE;
        ds.rsp_op    = DN_DATA;
        ds.grant     = GRANT_E;
        ds.rsp_src   = DSRC_OP;
      end
    end

    if (t3_valid_q && op.kind == OPK_SNOOP) begin
      row_wr              = 1'b1;
      mshr_retire_valid_o = 1'b1;
      ds.way              = op.way;
      row_d[op.way].busy  = 1'b0;
      if (snoop_rebuild) begin
        row_d[op.way] = snoop_entry;
      end else if (op.snp_inv) begin
        row_d[op.way].sharers = clean_row[op.way].sharers & ~op.snp_targets;
        if (op.snp_targets[clean_row[op.way].owner]) begin
          row_d[op.way].owner_valid = 1'b0;
        end
      end else begin
        row_d[op.way].owner_valid = 1'b0;
      end
      if (op.has_data) begin
        row_d[op.way].dirty = 1'b1;
        ds.data_wr          = 1'b1;
        ds.wr_src           = DSRC_OP;
      end
    end

    // line moves
    if (is_take) begin
      ds.mig.rsp_valid = 1'b1;
      ds.mig.done      = 1'b1;
      ds.mig.state     = hit_state;
      ds.way           = hit_way;
      if (hit) begin
        row_wr              = 1'b1;
        row_d[hit_way]      = '0;
        row_d[hit_way].rrpv = RRPV_EVICT;
        ds.data_rd          = 1'b1;
        ds.rsp_src          = DSRC_READ;
        evt_evict           = 1'b1;
        evict_part          = hit_entry.part;
      end
    end

    if (is_install) begin
      ds.mig.rsp_valid = 1'b1;
      ds.mig.done      = install_ok;
      if (install_ok) begin
        row_wr    = 1'b1;
        evt_alloc = 1'b1;
        evt_evict = victim_entry.valid;
        for (int w = 0; w < NUM_WAYS; w++) begin
          row_d[w].rrpv = rrpv_aged[w];
        end
        row_d[victim] = moved_entry;
        ds.way        = victim;
        wbb_take      = victim_entry.valid && (victim_entry.dirty || victim_entry.sharers != '0);
        if (victim_entry.valid && victim_entry.dirty) begin
          ds.data_rd   = 1'b1;
          ds.victim_wb = 1'b1;
          ds.wbb_id    = wbb_free_id_i;
        end
        ds.data_wr = 1'b1;
        ds.wr_src  = DSRC_OP;
      end
    end

    rq_enq_op_o         = op;
    rq_enq_op_o.counted = op.counted || count_now;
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

  assign completion = t3_valid_q && op.kind inside {OPK_FILL, OPK_SNOOP};

  `TSP_ASSERT(TakenNeverBusy_A, is_take && hit |-> !hit_entry.busy)
  `TSP_ASSERT(InstallNeverPresent_A, is_install |-> !hit)
  `TSP_ASSERT(InstallIsSrripChoice_A, install_ok |-> !exclude_i[victim])
  `TSP_ASSERT(
      FillEntryAsAllocated_A,
      completion && op.kind == OPK_FILL && !reserved_i[op.way] |-> clean_row[op.way].tag == tag && clean_row[op.way].part == op.part && !clean_row[op.way].dirty)
  `TSP_ASSERT(
      CompletionRewritesWay_A,
      completion && !op.err |-> row_wr && row_d[op.way].valid && !row_d[op.way].busy && row_d[op.way].tag == tag)

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_row_check
    // an owned way keeps its line, or is reserved, until its own completion
    `TSP_ASSERT(OwnedWayKept_A,
                row_wr && owner_valid_i[w] && !(completion && op.way == tsp_way_t'(w)) |->
                (reserved_i[w] && !row_d[w].valid) ||
                (row_d[w].valid && row_d[w].busy && row_d[w].tag == tag_row_i[w].tag))
    // owner-valid means the owner's sharer bit is set and it is the only sharer
    `TSP_ASSERT(OwnerIsSoleSharerWrite_A,
                row_wr && row_d[w].valid && row_d[w].owner_valid |->
                row_d[w].sharers == (tsp_core_vec_t'(1) << row_d[w].owner))
    `TSP_ASSERT(BusyIsValid_A, row_wr && row_d[w].busy |-> row_d[w].valid)
  end

endmodule
