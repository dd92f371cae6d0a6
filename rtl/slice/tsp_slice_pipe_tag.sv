// ============================================================================
// tsp_slice_pipe_tag.sv : T1..T3, tag lookup and directory decision
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_pipe_tag
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                           clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                           rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tsp_slice_id_t                  slice_id_i,
    input  logic                           snapshot_i,
    // issue from A
    input  logic                           issue_valid_i,
    input  tsp_slice_op_t                  issue_op_i,
    // tag array
    output logic                           tag_rd_valid_o,
    output tsp_set_t                       tag_rd_set_o,
    input  logic                           tag_rd_valid_i,
    output tsp_tag_t                       tag_rd_tag_o,
    input  logic            [NUM_WAYS-1:0] tag_match_i,
    input  tsp_tag_row_t                   tag_row_i,
    input  logic            [NUM_WAYS-1:0] tag_ce_i,
    input  logic            [NUM_WAYS-1:0] tag_ue_i,
    output logic                           tag_wr_valid_o,
    output tsp_set_t                       tag_wr_set_o,
    output tsp_tag_row_t                   tag_wr_row_o,
    // T2 lookups
    output tsp_set_t                       cam_set_o,
    output tsp_line_t                      cam_line_o,
    input  logic            [NUM_WAYS-1:0] way_owner_valid_i,
    input  tsp_mshr_id_t    [NUM_WAYS-1:0] way_owner_id_i,
    input  logic                           replay_cam_hit_i,
    input  logic                           wbb_hit_i,
    input  tsp_wbb_id_t                    wbb_id_i,
    input  logic                           wbb_snooped_i,
    input  logic                           wbb_retire_valid_i,
    input  tsp_wbb_id_t                    wbb_retire_id_i,
    input  logic                           wbb_snoop_done_valid_i,
    input  tsp_wbb_id_t                    wbb_snoop_done_id_i,
    input  logic                           epoch_valid_i,
    // ways held by the page filter
    input  logic            [NUM_WAYS-1:0] exclude_i,
    // T3: MSHR
    output logic                           mshr_alloc_valid_o,
    output tsp_mshr_alloc_t                mshr_alloc_o,
    input  tsp_mshr_id_t                   mshr_free_id_i,
    output logic                           mshr_retire_valid_o,
    output tsp_mshr_id_t                   mshr_retire_id_o,
    // T3: writeback buffer
    output logic                           wbb_alloc_valid_o,
    output tsp_wbb_alloc_t                 wbb_alloc_o,
    input  tsp_wbb_id_t                    wbb_free_id_i,
    // T3: replay queue
    output logic                           rq_enq_load_o,
    output logic                           rq_enq_valid_o,
    output tsp_slice_op_t                  rq_enq_op_o,
    output tsp_dep_t                       rq_enq_dep_o,
    input  tsp_replay_id_t                 rq_free_id_i,
    output logic                           rq_done_valid_o,
    output tsp_replay_id_t                 rq_done_id_o,
    // T3: monitor
    output logic                           mon_evt_valid_o,
    output tsp_mon_evt_t                   mon_evt_o,
    output logic                           mon_lost_valid_o,
    output logic            [NUM_WAYS-1:0] mon_lost_ways_o,
    output tsp_part_t       [NUM_WAYS-1:0] mon_lost_part_o,
    output logic                           epoch_set_valid_o,
    // T3: first lookup of a core read or upgrade, for the hot-page tracker
    output logic                           first_lookup_valid_o,
    output tsp_slice_op_t                  first_lookup_op_o,
    // T3: tag faults
    output logic                           fault_valid_o,
    output tsp_fault_t                     fault_o,
    // to D1
    output logic                           d1_valid_o,
    output tsp_dstage_t                    d1_o
);

  // ==========================================================================
  // T1 and T2
  // ==========================================================================

  logic          t1_valid_q;
  tsp_slice_op_t t1_op_q;
  logic          t2_valid_q;
  tsp_slice_op_t t2_op_q;
  logic          t3_valid_q;
  tsp_slice_op_t t3_op_q;

  // Stages that the flops at the macro pins add between the tag read and
  // T2, so that T2 and T3 stay the last two stages before D1.
  localparam int unsigned PIN_DELAY = TAG_RD_LATENCY - 2;

  logic          [PIN_DELAY:0] pin_valid;
  tsp_slice_op_t [PIN_DELAY:0] pin_op;

  assign pin_valid[0] = t1_valid_q;
  assign pin_op[0]    = t1_op_q;

  for (genvar s = 1; s <= PIN_DELAY; s++) begin : g_pin_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pin_valid[s] <= 1'b0;
      end else begin
        pin_valid[s] <= pin_valid[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      pin_op[s] <= pin_op[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      t1_valid_q <= 1'b0;
      t2_valid_q <= 1'b0;
      t3_valid_q <= 1'b0;
    end else begin
      t1_valid_q <= issue_valid_i;
      t2_valid_q <= pin_valid[PIN_DELAY];
      t3_valid_q <= t2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    t1_op_q <= issue_op_i;
    t2_op_q <= pin_op[PIN_DELAY];
    t3_op_q <= t2_op_q;
  end

  assign tag_rd_valid_o = t1_valid_q;
  assign tag_rd_set_o   = line_set(t1_op_q.line);
  assign tag_rd_tag_o   = line_tag(t2_op_q.line);

  assign cam_set_o      = line_set(t2_op_q.line);
  assign cam_line_o     = t2_op_q.line;

  // T2 results, registered into T3. A WBB entry that retires, or ends its
  // back-invalidation, while the op is between its lookup and its enqueue
  // still counts as retired or snooped.
  logic                        set_wait_q;
  logic                        wbb_hit_q;
  tsp_wbb_id_t                 wbb_id_q;
  logic                        wbb_met_q;
  logic                        wbb_snooped_q;
  logic                        epoch_valid_q;
  logic         [NUM_WAYS-1:0] owner_valid_q;
  tsp_mshr_id_t [NUM_WAYS-1:0] owner_id_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_wait_q    <= 1'b0;
      wbb_hit_q     <= 1'b0;
      wbb_id_q      <= '0;
      wbb_met_q     <= 1'b0;
      wbb_snooped_q <= 1'b0;
      epoch_valid_q <= 1'b0;
      owner_valid_q <= '0;
      owner_id_q    <= '0;
    end else begin
      set_wait_q    <= replay_cam_hit_i && !t2_op_q.replay;
      wbb_hit_q     <= wbb_hit_i;
      wbb_id_q      <= wbb_id_i;
      wbb_met_q     <= wbb_hit_i && wbb_retire_valid_i && wbb_retire_id_i == wbb_id_i;
      wbb_snooped_q <= wbb_hit_i && (wbb_snooped_i ||
                                     (wbb_snoop_done_valid_i && wbb_snoop_done_id_i == wbb_id_i));
      epoch_valid_q <= epoch_valid_i && !snapshot_i;
      owner_valid_q <= way_owner_valid_i;
      owner_id_q    <= way_owner_id_i;
    end
  end

  // ==========================================================================
  // T3 lookup
  // ==========================================================================

  tsp_slice_op_t                 op;
  tsp_set_t                      set;
  tsp_tag_t                      tag;
  tsp_tag_row_t                  clean_row;
  logic           [NUM_WAYS-1:0] match;
  tsp_way_t                      hit_way;
  tsp_tag_entry_t                hit_entry;
  logic                          ue_any;
  logic                          ce_any;

  assign op      = t3_op_q;
  assign set     = line_set(op.line);
  assign tag     = line_tag(op.line);
  assign ue_any  = |tag_ue_i;
  assign ce_any  = |tag_ce_i;

  // Uncorrectable ways are dropped; touched bits of an epoch that ended are
  // cleared by whatever row write comes first. The ways that match the op's
  // tag come from the array's compare in T2, which leaves out uncorrectable
  // ways, so the tag compare is off the T3 decision.
  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      clean_row[w] = tag_row_i[w];
      if (tag_ue_i[w]) begin
        clean_row[w]      = '0;
        clean_row[w].rrpv = RRPV_EVICT;
      end
      if (!epoch_valid_q) begin
        clean_row[w].touched = 1'b0;
      end
    end
  end

  assign match = tag_match_i;

  always_comb begin
    hit_way = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (match[w]) begin
        hit_way = tsp_way_t'(w);
      end
    end
  end

  // The hit and victim entries are taken with their one-hot selects, which
  // keeps the way encoders off the T3 decision. Both are read from the row as
  // it came from the array: a matching way is never uncorrectable, and a
  // lookup that finds an uncorrectable way never allocates, so the victim
  // matters only for rows without one. This keeps the uncorrectable flags out
  // of the victim choice.
  always_comb begin
    hit_entry = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      hit_entry |= match[w] ? tag_row_i[w] : '0;
    end
    hit_entry.touched &= epoch_valid_q;
  end

  // Ways in error that no MSHR owns are lost. An owned way that reads
  // invalid or uncorrectable is reserved: its MSHR still holds the line,
  // and its completion writes the entry again.
  logic         [NUM_WAYS-1:0] lost;
  logic         [NUM_WAYS-1:0] reserved;
  logic                        lost_any;
  logic                        reserved_any;
  tsp_mshr_id_t                reserved_owner_id;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      lost[w]     = tag_ue_i[w] && !owner_valid_q[w];
      reserved[w] = owner_valid_q[w] && (tag_ue_i[w] || !tag_row_i[w].valid);
    end
  end

  assign lost_any     = |lost;
  assign reserved_any = |reserved;

  always_comb begin
    reserved_owner_id = '0;
    for (int w = NUM_WAYS - 1; w >= 0; w--) begin
      if (reserved[w]) begin
        reserved_owner_id = owner_id_q[w];
      end
    end
  end

  // ==========================================================================
  // Victim
  // ==========================================================================

  logic                          victim_valid;
  tsp_way_t                      victim;
  logic           [NUM_WAYS-1:0] victim_onehot;
  logic                          victim_owned;
  tsp_rrpv_t      [NUM_WAYS-1:0] rrpv_now;
  tsp_rrpv_t      [NUM_WAYS-1:0] rrpv_aged;
  tsp_tag_entry_t                victim_entry;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      rrpv_now[w] = tag_row_i[w].rrpv;
    end
  end

  tsp_rrip u_rrip (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .valid_i        (t3_valid_q),
      .rrpv_i         (rrpv_now),
      .exclude_i      (exclude_i),
      .victim_valid_o (victim_valid),
      .victim_o       (victim),
      .victim_onehot_o(victim_onehot),
      .rrpv_aged_o    (rrpv_aged)
  );

  always_comb begin
    victim_entry = '0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      victim_entry |= victim_onehot[w] ? tag_row_i[w] : '0;
    end
  end

  assign victim_owned = |(victim_onehot & owner_valid_q);

  // ==========================================================================
  // Directory decision and row update
  // ==========================================================================

  logic         row_wr;
  logic         row_same;
  tsp_tag_row_t row_d;
  logic         wbb_take;
  logic         count_now;
  logic         evt_hit;
  logic         evt_miss;
  logic         evt_first;
  logic         evt_alloc;
  logic         evt_evict;
  tsp_part_t    evict_part;
  tsp_dstage_t  ds;

  tsp_slice_tag_decide u_decide (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .t3_valid_i         (t3_valid_q),
      .op_i               (op),
      .tag_row_i          (tag_row_i),
      .clean_row_i        (clean_row),
      .tag_ce_i           (tag_ce_i),
      .tag_ue_i           (tag_ue_i),
      .match_i            (match),
      .hit_way_i          (hit_way),
      .hit_entry_i        (hit_entry),
      .set_wait_i         (set_wait_q),
      .wbb_hit_i          (wbb_hit_q),
      .wbb_id_i           (wbb_id_q),
      .wbb_met_i          (wbb_met_q),
      .wbb_snooped_i      (wbb_snooped_q),
      .wbb_retire_valid_i (wbb_retire_valid_i),
      .wbb_retire_id_i    (wbb_retire_id_i),
      .epoch_valid_i      (epoch_valid_q),
      .owner_valid_i      (owner_valid_q),
      .owner_id_i         (owner_id_q),
      .lost_any_i         (lost_any),
      .reserved_i         (reserved),
      .reserved_any_i     (reserved_any),
      .reserved_owner_id_i(reserved_owner_id),
      .victim_valid_i     (victim_valid),
      .victim_i           (victim),
      .victim_onehot_i    (victim_onehot),
      .victim_entry_i     (victim_entry),
      .victim_owned_i     (victim_owned),
      .rrpv_aged_i        (rrpv_aged),
      .exclude_i          (exclude_i),
      .mshr_free_id_i     (mshr_free_id_i),
      .wbb_free_id_i      (wbb_free_id_i),
      .rq_free_id_i       (rq_free_id_i),
      .row_wr_o           (row_wr),
      .row_same_o         (row_same),
      .row_o              (row_d),
      .mshr_alloc_valid_o (mshr_alloc_valid_o),
      .mshr_alloc_o       (mshr_alloc_o),
      .mshr_retire_valid_o(mshr_retire_valid_o),
      .wbb_take_o         (wbb_take),
      .rq_enq_valid_o     (rq_enq_valid_o),
      .rq_enq_op_o        (rq_enq_op_o),
      .rq_enq_dep_o       (rq_enq_dep_o),
      .rq_done_valid_o    (rq_done_valid_o),
      .count_now_o        (count_now),
      .evt_hit_o          (evt_hit),
      .evt_miss_o         (evt_miss),
      .evt_first_o        (evt_first),
      .evt_alloc_o        (evt_alloc),
      .evt_evict_o        (evt_evict),
      .evict_part_o       (evict_part),
      .ds_o               (ds)
  );

  assign mshr_retire_id_o = op.mshr_id;

  // ==========================================================================
  // Tag write register
  // ==========================================================================

  // The row write leaves T3 through one register, so the way exclusion and
  // the directory decision end at flops instead of fanning out into every
  // slot of the bank queues. The write reaches its queue in D1, and the
  // arbiter keeps the set busy and counts the write until then.
  // Row and set are loaded in every T3 pass, so that the late row write
  // drives only the valid flop. The array reads them only with the valid.
  logic         tag_wr_valid_q;
  tsp_set_t     tag_wr_set_q;
  tsp_tag_row_t tag_wr_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_wr_valid_q <= 1'b0;
    end else begin
      tag_wr_valid_q <= row_wr && !row_same;
    end
  end

  always_ff @(posedge clk_i) begin
    if (t3_valid_q) begin
      tag_wr_set_q <= set;
      tag_wr_row_q <= row_d;
    end
  end

  // ==========================================================================
  // T3 outputs
  // ==========================================================================

  assign tag_wr_valid_o          = tag_wr_valid_q;
  assign tag_wr_set_o            = tag_wr_set_q;
  assign tag_wr_row_o            = tag_wr_row_q;

  tsp_line_t victim_line;

  assign victim_line             = tag_set_to_line(victim_entry.tag, slice_id_i, set);

  assign wbb_alloc_valid_o       = wbb_take;
  assign wbb_alloc_o.line        = victim_line;
  assign wbb_alloc_o.dirty       = victim_entry.dirty;
  assign wbb_alloc_o.sharers     = victim_entry.sharers;
  assign wbb_alloc_o.owner_valid = victim_entry.owner_valid;
  assign wbb_alloc_o.owner       = victim_entry.owner;
  assign wbb_alloc_o.part        = victim_entry.part;

  assign rq_enq_load_o           = t3_valid_q;
  assign rq_done_id_o            = op.replay_id;

  assign epoch_set_valid_o       = row_wr;

  // The tracker counts in the cycle the monitor counts, so both see a snapshot alike.
  assign first_lookup_valid_o    = t3_valid_q && count_now && (op.kind == OPK_CORE) &&
      req_is_checked(op.req_op);
  assign first_lookup_op_o       = op;

  // A victim is counted in its own color, not in the color of the line that
  // replaces it. With 256 sets two local color bits lie in the tag, so the
  // ways of one set can hold lines of four colors.
  always_comb begin
    mon_evt_valid_o       = t3_valid_q && (evt_hit || evt_miss || evt_alloc || evt_evict);
    mon_evt_o             = '0;
    mon_evt_o.color       = line_local_color(op.line);
    mon_evt_o.part        = op.part;
    mon_evt_o.hit         = evt_hit;
    mon_evt_o.miss        = evt_miss;
    mon_evt_o.first_touch = evt_first;
    mon_evt_o.alloc       = evt_alloc;
    mon_evt_o.alloc_color = line_local_color(op.line);
    mon_evt_o.alloc_part  = op.part;
    mon_evt_o.evict       = evt_evict;
    mon_evt_o.evict_color = evt_alloc ? line_local_color(victim_line) : line_local_color(op.line);
    mon_evt_o.evict_part  = evict_part;
  end

  // Lost ways are counted from their entries as read, without correction,
  // because a double error leaves the stored bits as they are.
  always_comb begin
    mon_lost_valid_o = t3_valid_q && lost_any;
    for (int w = 0; w < NUM_WAYS; w++) begin
      mon_lost_ways_o[w] = lost[w] && tag_row_i[w].valid;
      mon_lost_part_o[w] = tag_row_i[w].part;
    end
  end

  always_comb begin
    fault_valid_o   = t3_valid_q && (ue_any || ce_any);
    fault_o         = '0;
    fault_o.kind    = ue_any ? FAULT_TAG_UE : FAULT_TAG_CE;
    fault_o.unit    = {1'b0, slice_id_i};
    fault_o.from_io = op.dest == DEST_IO || op.kind inside {OPK_IO_RD, OPK_IO_WR};
    fault_o.core    = op.src;
    fault_o.part    = op.part;
    fault_o.line    = op.line;
  end

  // ==========================================================================
  // D1 register
  // ==========================================================================

  logic        d1_valid_q;
  tsp_dstage_t d1_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d1_valid_q <= 1'b0;
    end else begin
      d1_valid_q <= t3_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d1_q <= ds;
  end

  assign d1_valid_o = d1_valid_q;
  assign d1_o       = d1_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(TagReadLinedUp_A, tag_rd_valid_i == t3_valid_q)
  `TSP_ASSERT(OneHitWay_A, t3_valid_q |-> $onehot0(match))
  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_match_check
    `TSP_ASSERT(MatchOfCleanRow_A,
                t3_valid_q |-> match[w] == (clean_row[w].valid && clean_row[w].tag == tag))
  end
  `TSP_ASSERT(RowWriteInPass_A, row_wr |-> t3_valid_q)
  `TSP_ASSERT(WriteInD1_A, tag_wr_valid_o |-> d1_valid_o && line_set(d1_o.op.line) == tag_wr_set_o)
  `TSP_ASSERT(
      CompletionOwnsWay_A,
      t3_valid_q && op.kind inside {OPK_FILL, OPK_SNOOP} |-> owner_valid_q[op.way] && owner_id_q[op.way] == op.mshr_id)

endmodule
