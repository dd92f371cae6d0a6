// ============================================================================
// tsp_wbb_props.sv : writeback buffer line, write and retire properties
// ============================================================================

module tsp_wbb_props
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            alloc_valid_i,
    input  tsp_wbb_alloc_t  alloc_i,
    input  logic            data_valid_i,
    input  tsp_wbb_id_t     data_id_i,
    input  tsp_line_data_t  data_i,
    input  tsp_poison_t     poison_i,
    input  tsp_line_t       lookup_line_i,
    input  logic            snp_ready_i,
    input  logic            snp_done_valid_i,
    input  tsp_snp_done_t   snp_done_i,
    input  logic            mem_wr_ready_i,
    input  logic            mem_wr_rsp_valid_i,
    input  tsp_mem_wr_rsp_t mem_wr_rsp_i,
    // seen by the testbench
    output logic            free_valid_o,
    output tsp_wbb_id_t     free_id_o,
    output logic            lookup_hit_o,
    output tsp_wbb_id_t     lookup_id_o,
    output logic            retire_valid_o,
    output tsp_wbb_id_t     retire_id_o,
    output logic            snp_valid_o,
    output tsp_snp_req_t    snp_o,
    output logic            mem_wr_valid_o,
    output tsp_mem_wr_req_t mem_wr_o
);

  localparam int unsigned N = NUM_WBB;

  // ==========================================================================
  // Design
  // ==========================================================================

  logic [WBB_ID_W:0] free_count;
  logic              fault_valid;
  tsp_fault_t        fault;
  logic [   N-1:0]   busy;

  tsp_wbb u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (alloc_valid_i),
      .alloc_i           (alloc_i),
      .free_valid_o      (free_valid_o),
      .free_id_o         (free_id_o),
      .free_count_o      (free_count),
      .data_valid_i      (data_valid_i),
      .data_id_i         (data_id_i),
      .data_i            (data_i),
      .poison_i          (poison_i),
      .lookup_line_i     (lookup_line_i),
      .lookup_hit_o      (lookup_hit_o),
      .lookup_id_o       (lookup_id_o),
      .retire_valid_o    (retire_valid_o),
      .retire_id_o       (retire_id_o),
      .snp_valid_o       (snp_valid_o),
      .snp_ready_i       (snp_ready_i),
      .snp_o             (snp_o),
      .snp_done_valid_i  (snp_done_valid_i),
      .snp_done_i        (snp_done_i),
      .mem_wr_valid_o    (mem_wr_valid_o),
      .mem_wr_ready_i    (mem_wr_ready_i),
      .mem_wr_o          (mem_wr_o),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid_i),
      .mem_wr_rsp_i      (mem_wr_rsp_i),
      .fault_valid_o     (fault_valid),
      .fault_o           (fault),
      .busy_o            (busy)
  );

  // ==========================================================================
  // Reference entries
  // ==========================================================================

  // An entry is held from its allocation until its retirement is announced.
  logic          [N-1:0] held_q;
  logic          [N-1:0] snp_sent_q;
  logic          [N-1:0] snp_wait_q;
  logic          [N-1:0] data_wait_q;
  logic          [N-1:0] dirty_q;
  logic          [N-1:0] write_sent_q;
  logic          [N-1:0] write_done_q;
  tsp_line_t     [N-1:0] line_q;
  tsp_core_vec_t [N-1:0] targets_q;

  logic                  alloc_take;
  tsp_core_vec_t         alloc_targets;
  logic                  snp_send;
  tsp_wbb_id_t           snp_id;
  logic                  write_send;
  logic          [N-1:0] settled;
  logic          [N-1:0] must_hit;
  logic                  must_hit_line;
  logic                  may_hit_line;

  assign alloc_take = alloc_valid_i && free_valid_o;
  assign alloc_targets = alloc_i.sharers |
      (alloc_i.owner_valid ? tsp_core_vec_t'(1 << alloc_i.owner) : '0);
  assign snp_send = snp_valid_o && snp_ready_i;
  assign snp_id = tsp_wbb_id_t'(snp_o.tag.entry);
  assign write_send = mem_wr_valid_o && mem_wr_ready_i;

  always_comb begin
    must_hit_line = 1'b0;
    may_hit_line  = 1'b0;
    for (int e = 0; e < N; e++) begin
      // snoops answered, victim data in, memory written if needed
      settled[e]  = !snp_wait_q[e] && !data_wait_q[e] && (!dirty_q[e] || write_done_q[e]);
      must_hit[e] = held_q[e] && !settled[e];
      must_hit_line |= must_hit[e] && line_q[e] == lookup_line_i;
      may_hit_line |= held_q[e] && line_q[e] == lookup_line_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= '0;
      snp_sent_q   <= '0;
      snp_wait_q   <= '0;
      data_wait_q  <= '0;
      dirty_q      <= '0;
      write_sent_q <= '0;
      write_done_q <= '0;
      line_q       <= '0;
      targets_q    <= '0;
    end else begin
      if (retire_valid_o) begin
        held_q[retire_id_o] <= 1'b0;
      end
      if (alloc_take) begin
        held_q[free_id_o]       <= 1'b1;
        snp_sent_q[free_id_o]   <= 1'b0;
        snp_wait_q[free_id_o]   <= alloc_targets != '0;
        data_wait_q[free_id_o]  <= alloc_i.dirty;
        dirty_q[free_id_o]      <= alloc_i.dirty;
        write_sent_q[free_id_o] <= 1'b0;
        write_done_q[free_id_o] <= 1'b0;
        line_q[free_id_o]       <= alloc_i.line;
        targets_q[free_id_o]    <= alloc_targets;
      end
      if (snp_send) begin
        snp_sent_q[snp_id] <= 1'b1;
      end
      if (snp_done_valid_i) begin
        snp_wait_q[tsp_wbb_id_t'(snp_done_i.id)] <= 1'b0;
        if (snp_done_i.has_data) begin
          dirty_q[tsp_wbb_id_t'(snp_done_i.id)] <= 1'b1;
        end
      end
      if (data_valid_i) begin
        data_wait_q[data_id_i] <= 1'b0;
      end
      if (write_send) begin
        write_sent_q[mem_wr_o.id] <= 1'b1;
      end
      if (mem_wr_rsp_valid_i) begin
        write_done_q[mem_wr_rsp_i.id] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Reset and pipeline rules
  // ==========================================================================

  logic      started_q = 1'b0;
  tsp_line_t looked_line_q;
  logic      looked_hit_q;
  logic      alloc_before_q;
  tsp_line_t alloc_line_q;

  always_ff @(posedge clk_i) begin
    started_q     <= 1'b1;
    looked_line_q <= lookup_line_i;
    looked_hit_q  <= lookup_hit_o;
    alloc_line_q  <= alloc_i.line;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_before_q <= 1'b0;
    end else begin
      alloc_before_q <= alloc_valid_i;
    end
  end

  AsmResetFirst: assume property (@(posedge clk_i) started_q || !rst_ni);
  // T3 allocates a victim whose line missed the T2 lookup a cycle earlier;
  // the set busy rule keeps two ops of one line out of adjacent T3 cycles
  AsmAlloc:
  assume property (@(posedge clk_i) !rst_ni || !alloc_valid_i ||
                   (free_valid_o && alloc_i.line == looked_line_q && !looked_hit_q &&
                    !(alloc_before_q && alloc_line_q == alloc_i.line)));
  // victim data once, for a dirty victim
  AsmData:
  assume property (@(posedge clk_i) !rst_ni || !data_valid_i ||
                   (held_q[data_id_i] && data_wait_q[data_id_i]));
  // snoop completion once, after the snoop left
  AsmSnoopDone:
  assume property (@(posedge clk_i) !rst_ni || !snp_done_valid_i ||
                   (32'(snp_done_i.id) < N &&
                    held_q[tsp_wbb_id_t'(snp_done_i.id)] &&
                    snp_sent_q[tsp_wbb_id_t'(snp_done_i.id)] &&
                    snp_wait_q[tsp_wbb_id_t'(snp_done_i.id)]));
  // write response once, after the write was taken
  AsmWriteResponse:
  assume property (@(posedge clk_i) !rst_ni || !mem_wr_rsp_valid_i ||
                   (held_q[mem_wr_rsp_i.id] && write_sent_q[mem_wr_rsp_i.id] &&
                    !write_done_q[mem_wr_rsp_i.id]));

  // ==========================================================================
  // Properties, one-expression form for the proofs
  // ==========================================================================

  // a new entry takes a free slot, at the earliest in the cycle its retirement is announced
  logic alloc_slot_free;

  assign alloc_slot_free = !held_q[free_id_o] || (retire_valid_o && retire_id_o == free_id_o);

  AllocFree: assert property (@(posedge clk_i) !rst_ni || !alloc_take || alloc_slot_free);
  // the lookup finds every entry that can still change its line in memory
  LookupFinds: assert property (@(posedge clk_i) !rst_ni || !must_hit_line || lookup_hit_o);
  LookupExact:
  assert property (@(posedge clk_i) !rst_ni || !lookup_hit_o ||
                   (held_q[lookup_id_o] && line_q[lookup_id_o] == lookup_line_i));
  // the back-invalidation leaves once per entry, with its targets
  SnoopOnce:
  assert property (@(posedge clk_i) !rst_ni || !snp_send ||
                   (held_q[snp_id] && !snp_sent_q[snp_id] && snp_o.tag.owner == SNP_OWNER_WBB &&
                    snp_o.targets == targets_q[snp_id] && snp_o.line == line_q[snp_id]));
  // one memory write per dirty entry, after its snoops and data
  WriteOnce:
  assert property (@(posedge clk_i) !rst_ni || !write_send ||
                   (held_q[mem_wr_o.id] && dirty_q[mem_wr_o.id] && !write_sent_q[mem_wr_o.id] &&
                    !snp_wait_q[mem_wr_o.id] && !data_wait_q[mem_wr_o.id] &&
                    mem_wr_o.line == line_q[mem_wr_o.id]));
  // retirement once, and only after the write response
  RetireSettled:
  assert property (@(posedge clk_i) !rst_ni || !retire_valid_o ||
                   (held_q[retire_id_o] && settled[retire_id_o]));
  // the unit's own allocation rule: no live entry holds the line allocated,
  // while an entry that only waits for its retire slot may
  AllocUniqueLine:
  assert property (@(posedge clk_i) !rst_ni || !alloc_valid_i || u_dut.alloc_match == '0);

  // no two entries of one line can change memory
  for (genvar i = 0; i < N; i++) begin : g_line
    for (genvar j = i + 1; j < N; j++) begin : g_pair
      OneEntryPerLine:
      assert property (@(posedge clk_i) !rst_ni ||
                       !(must_hit[i] && must_hit[j] && line_q[i] == line_q[j]));
    end
  end

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

`ifdef FORMAL
  localparam logic [2:0] ST_FREE = 3'd0;
  localparam logic [2:0] ST_ACTIVE = 3'd1;
  localparam logic [2:0] ST_WRITE = 3'd2;
  localparam logic [2:0] ST_WAIT = 3'd3;
  localparam logic [2:0] ST_RETIRE = 3'd4;

  logic [WBB_ID_W:0] free_seen;
  logic [WBB_ID_W:0] snoops_queued;

  always_comb begin
    free_seen     = '0;
    snoops_queued = '0;
    for (int e = 0; e < N; e++) begin
      free_seen = free_seen + (WBB_ID_W + 1)'(u_dut.state_q[e] == ST_FREE);
      snoops_queued = snoops_queued +
          (WBB_ID_W + 1)'(held_q[e] && targets_q[e] != '0 && !snp_sent_q[e]);
    end
  end

  HelpFreeCount: assert property (@(posedge clk_i) !rst_ni || u_dut.free_count_q == free_seen);
  HelpSnoopCount:
  assert property (@(posedge clk_i) !rst_ni ||
                   32'(u_dut.snp_fifo_count) + 32'(u_dut.snp_push_q) == 32'(snoops_queued));
  HelpFifoPointers:
  assert property (@(posedge clk_i) !rst_ni ||
                   32'(u_dut.u_snp_fifo.wr_ptr_q) ==
                   (32'(u_dut.u_snp_fifo.rd_ptr_q) + 32'(u_dut.snp_fifo_count)) % N);
  HelpRetireAnnounce:
  assert property (@(posedge clk_i) !rst_ni || !retire_valid_o ||
                   (u_dut.state_q[retire_id_o] == ST_FREE && held_q[retire_id_o] &&
                    settled[retire_id_o]));
  HelpWriteReg:
  assert property (@(posedge clk_i) !rst_ni || !u_dut.mem_wr_valid_q ||
                   (u_dut.state_q[mem_wr_o.id] == ST_WAIT && !write_sent_q[mem_wr_o.id] &&
                    mem_wr_o.line == line_q[mem_wr_o.id]));
  HelpWriteRead:
  assert property (@(posedge clk_i) !rst_ni || !u_dut.read_q ||
                   (u_dut.state_q[u_dut.read_id_q] == ST_WAIT &&
                    !write_sent_q[u_dut.read_id_q] && !u_dut.mem_wr_valid_q && !u_dut.pick_q));
  HelpWritePick:
  assert property (@(posedge clk_i) !rst_ni || !u_dut.pick_q ||
                   (u_dut.state_q[u_dut.pick_id_q] == ST_WAIT &&
                    !write_sent_q[u_dut.pick_id_q] && !u_dut.mem_wr_valid_q));

  for (genvar e = 0; e < N; e++) begin : g_help
    logic [2:0] state;
    logic       announced;

    assign state = u_dut.state_q[e];
    assign announced = retire_valid_o && retire_id_o == tsp_wbb_id_t'(e);

    HelpHeld:
    assert property (@(posedge clk_i) !rst_ni || (state == ST_FREE) == (!held_q[e] || announced));
    HelpState: assert property (@(posedge clk_i) !rst_ni || state <= ST_RETIRE);
    HelpLine:
    assert property (@(posedge clk_i) !rst_ni || state == ST_FREE ||
                     (u_dut.line_q[e] == line_q[e] &&
                      (u_dut.llc_dirty_q[e] || u_dut.snp_dirty_q[e]) == dirty_q[e]));
    HelpActive:
    assert property (@(posedge clk_i) !rst_ni || state != ST_ACTIVE ||
                     (u_dut.snp_wait_q[e] == snp_wait_q[e] &&
                      u_dut.data_wait_q[e] == data_wait_q[e] && !write_sent_q[e] &&
                      (snp_wait_q[e] || !snp_sent_q[e] || targets_q[e] != '0) &&
                      (!snp_sent_q[e] || targets_q[e] != '0)));
    HelpSnoopWait:
    assert property (@(posedge clk_i) !rst_ni || !held_q[e] ||
                     (!snp_wait_q[e] || targets_q[e] != '0) &&
                     (!snp_sent_q[e] || targets_q[e] != '0) &&
                     (snp_wait_q[e] || snp_sent_q[e] || targets_q[e] == '0));
    HelpWrite:
    assert property (@(posedge clk_i) !rst_ni || state != ST_WRITE ||
                     (!snp_wait_q[e] && !data_wait_q[e] && dirty_q[e] && !write_sent_q[e] &&
                      !(u_dut.mem_wr_valid_q && mem_wr_o.id == tsp_wbb_id_t'(e)) &&
                      !(u_dut.read_q && u_dut.read_id_q == tsp_wbb_id_t'(e)) &&
                      !(u_dut.pick_q && u_dut.pick_id_q == tsp_wbb_id_t'(e))));
    HelpWait:
    assert property (@(posedge clk_i) !rst_ni || state != ST_WAIT ||
                     (!snp_wait_q[e] && !data_wait_q[e] && dirty_q[e] && !write_done_q[e] &&
                      (write_sent_q[e] != ((u_dut.mem_wr_valid_q && mem_wr_o.id == tsp_wbb_id_t'(e)) ||
                                           (u_dut.read_q && u_dut.read_id_q == tsp_wbb_id_t'(e)) ||
                                           (u_dut.pick_q && u_dut.pick_id_q == tsp_wbb_id_t'(e))))));
    HelpRetire:
    assert property (@(posedge clk_i) !rst_ni || state != ST_RETIRE || (held_q[e] && settled[e]));
    HelpSentFlags:
    assert property (@(posedge clk_i) !rst_ni || !held_q[e] ||
                     ((!write_done_q[e] || write_sent_q[e]) && (!write_sent_q[e] || dirty_q[e])));
  end

  // the back-invalidation in the queue's input register, likewise
  tsp_wbb_id_t push_id;

  assign push_id = tsp_wbb_id_t'(u_dut.snp_req_q.tag.entry);

  HelpPushed:
  assert property (@(posedge clk_i) !rst_ni || !u_dut.snp_push_q ||
                   (held_q[push_id] && !snp_sent_q[push_id] && snp_wait_q[push_id] &&
                    u_dut.snp_req_q.tag.owner == SNP_OWNER_WBB &&
                    u_dut.snp_req_q.line == line_q[push_id] &&
                    u_dut.snp_req_q.targets == targets_q[push_id]));

  // queued back-invalidations belong to held entries not yet sent, each once
  for (genvar k = 0; k < N; k++) begin : g_fifo
    tsp_snp_req_t queued;
    logic         queued_valid;
    tsp_wbb_id_t  queued_id;

    assign queued = u_dut.u_snp_fifo.entry_q[k];
    assign queued_id = tsp_wbb_id_t'(queued.tag.entry);
    assign queued_valid = ((32'(k) + N - 32'(u_dut.u_snp_fifo.rd_ptr_q)) % N) <
        32'(u_dut.snp_fifo_count);

    HelpQueuedNotPushed:
    assert property (@(posedge clk_i) !rst_ni || !(queued_valid && u_dut.snp_push_q) ||
                     queued_id != push_id);
    HelpQueued:
    assert property (@(posedge clk_i) !rst_ni || !queued_valid ||
                     (held_q[queued_id] && !snp_sent_q[queued_id] && snp_wait_q[queued_id] &&
                      queued.tag.owner == SNP_OWNER_WBB && queued.line == line_q[queued_id] &&
                      queued.targets == targets_q[queued_id]));
    for (genvar m = k + 1; m < N; m++) begin : g_other
      tsp_snp_req_t other;
      logic         other_valid;

      assign other = u_dut.u_snp_fifo.entry_q[m];
      assign other_valid = ((32'(m) + N - 32'(u_dut.u_snp_fifo.rd_ptr_q)) % N) <
          32'(u_dut.snp_fifo_count);

      HelpQueuedOnce:
      assert property (@(posedge clk_i) !rst_ni || !(queued_valid && other_valid) ||
                       queued.tag.entry != other.tag.entry);
    end
  end
`endif

  // ==========================================================================
  // Properties, concurrent form for simulation
  // ==========================================================================

`ifndef FORMAL
  int unsigned fail_count[8];
  logic [N-1:0] line_twice;

  always_comb begin
    line_twice = '0;
    for (int i = 0; i < N; i++) begin
      for (int j = 0; j < N; j++) begin
        line_twice[i] |= i != j && must_hit[i] && must_hit[j] && line_q[i] == line_q[j];
      end
    end
  end

  AllocFree_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_take |-> alloc_slot_free)
  else fail_count[0]++;
  LookupFinds_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) must_hit_line |-> lookup_hit_o)
  else fail_count[1]++;
  LookupExact_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_hit_o |-> held_q[lookup_id_o] && line_q[lookup_id_o] == lookup_line_i)
  else fail_count[2]++;
  SnoopOnce_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snp_send |-> held_q[snp_id] && !snp_sent_q[snp_id] &&
                   snp_o.targets == targets_q[snp_id] ##1 snp_sent_q[$past(snp_id)])
  else fail_count[3]++;
  WriteOnce_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_send |-> dirty_q[mem_wr_o.id] && !write_sent_q[mem_wr_o.id] &&
                   !snp_wait_q[mem_wr_o.id] && !data_wait_q[mem_wr_o.id])
  else fail_count[4]++;
  RetireSettled_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire_valid_o |-> held_q[retire_id_o] && settled[retire_id_o])
  else fail_count[5]++;
  OneEntryPerLine_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (|must_hit) |-> line_twice == '0)
  else fail_count[6]++;
  AllocUniqueLine_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> u_dut.alloc_match == '0)
  else fail_count[7]++;
`endif

endmodule
