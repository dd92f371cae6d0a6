// ============================================================================
// tb_page_filter.sv : page filter and hold buffer unit test
// ============================================================================

module tb_page_filter;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 400000;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 30) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Device
  // ==========================================================================

  // The bench stands in for the slice arbiter, which gives the filter the
  // entries of the candidate's page.

  logic                                                mig_valid;
  logic                                                mig_ready;
  tsp_mig_op_t                                         mig;
  logic                                                mig_rsp_valid;
  logic                                                mig_rsp_ready;
  tsp_mig_rsp_t                                        mig_rsp;
  logic                                                fwd_valid;
  logic                                                fwd_ready;
  tsp_mig_fwd_t                                        fwd;
  logic                                                cand_valid;
  tsp_slice_op_t                                       cand_op;
  logic                                                cand_hit;
  logic                                                cand_ok;
  logic                                                cand_take;
  logic          [NUM_FILTER-1:0]                      cand_match;
  logic          [NUM_FILTER-1:0]                      ent_valid;
  tsp_page_t     [NUM_FILTER-1:0]                      ent_page;
  logic          [NUM_FILTER-1:0]                      ent_change;
  logic                                                op_next_valid;
  tsp_slice_op_t                                       op_next;
  logic                                                op_valid;
  logic                                                op_ready;
  tsp_slice_op_t                                       op;
  logic                                                issue_valid;
  tsp_slice_op_t                                       issue_op;
  tsp_tag_row_t                                        t3_row;
  tsp_tag_t      [    NUM_FILTER-1:0]                    cmp_tag;
  tsp_tag_t      [    NUM_FILTER-1:0]                    cmp_tag_t3;
  logic          [      NUM_WAYS-1:0][   NUM_FILTER-1:0] t3_cmp;
  logic          [NUM_WAYS-1:0]                        exclude;
  logic                                                pipe_rsp_valid;
  tsp_mig_rsp_t                                        pipe_rsp;
  logic          [NUM_MSHR-1:0]                        mshr_valid;
  tsp_line_t     [NUM_MSHR-1:0]                        mshr_line;
  logic          [ NUM_WBB-1:0]                        wbb_busy;
  tsp_line_t     [ NUM_WBB-1:0]                        wbb_line;
  logic          [NUM_REPLAY-1:0]                      replay_valid;
  tsp_line_t     [NUM_REPLAY-1:0]                      replay_line;
  logic          [NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0]    tag_wq_valid;
  tsp_set_t      [NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0]    tag_wq_set;
  logic          [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0]    data_wq_valid;
  tsp_set_t      [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0]    data_wq_set;
  logic                                                ack_valid;
  tsp_core_id_t                                        ack_src;
  tsp_snp_tag_t                                        ack_tag;
  logic                                                dn_valid;
  logic                                                dn_ready;
  tsp_dn_msg_t                                         dn;
  logic                                                io_rsp_valid;
  logic                                                io_rsp_ready;
  tsp_io_rsp_t                                         io_rsp;
  logic                                                set_s_valid;
  tsp_page_t                                           set_s_page;

  tsp_page_filter u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mig_valid_i      (mig_valid),
      .mig_ready_o      (mig_ready),
      .mig_i            (mig),
      .mig_rsp_valid_o  (mig_rsp_valid),
      .mig_rsp_ready_i  (mig_rsp_ready),
      .mig_rsp_o        (mig_rsp),
      .fwd_valid_i      (fwd_valid),
      .fwd_ready_o      (fwd_ready),
      .fwd_i            (fwd),
      .ent_valid_o      (ent_valid),
      .ent_page_o       (ent_page),
      .ent_change_o     (ent_change),
      .cand_valid_i     (cand_valid),
      .cand_op_i        (cand_op),
      .cand_match_i     (cand_match),
      .cand_hit_o       (cand_hit),
      .cand_ok_o        (cand_ok),
      .cand_take_i      (cand_take),
      .op_valid_o       (op_valid),
      .op_ready_i       (op_ready),
      .op_o             (op),
      .op_next_valid_o  (op_next_valid),
      .op_next_o        (op_next),
      .issue_valid_i    (issue_valid),
      .issue_op_i       (issue_op),
      .cmp_tag_o        (cmp_tag),
      .t3_cmp_i         (t3_cmp),
      .exclude_o        (exclude),
      .pipe_rsp_valid_i (pipe_rsp_valid),
      .pipe_rsp_i       (pipe_rsp),
      .mshr_valid_i     (mshr_valid),
      .mshr_line_i      (mshr_line),
      .wbb_busy_i       (wbb_busy),
      .wbb_line_i       (wbb_line),
      .replay_valid_i   (replay_valid),
      .replay_line_i    (replay_line),
      .tag_wq_valid_i   (tag_wq_valid),
      .tag_wq_set_i     (tag_wq_set),
      .data_wq_valid_i  (data_wq_valid),
      .data_wq_set_i    (data_wq_set),
      .ack_valid_i      (ack_valid),
      .ack_src_i        (ack_src),
      .ack_tag_i        (ack_tag),
      .dn_valid_o       (dn_valid),
      .dn_ready_i       (dn_ready),
      .dn_o             (dn),
      .io_rsp_valid_o   (io_rsp_valid),
      .io_rsp_ready_i   (io_rsp_ready),
      .io_rsp_o         (io_rsp),
      .rsp_check_valid_i(1'b0),
      .rsp_check_op_i   ('0),
      .rsp_check_dn_i   (DN_DATA),
      .set_s_valid_o    (set_s_valid),
      .set_s_page_o     (set_s_page)
  );

  // tag array compare: the filter's tags as they stood in T2 against the row in T3
  always_ff @(posedge clk) begin
    cmp_tag_t3 <= cmp_tag;
  end

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      for (int e = 0; e < NUM_FILTER; e++) begin
        t3_cmp[w][e] = t3_row[w].valid && t3_row[w].tag == cmp_tag_t3[e];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < NUM_FILTER; e++) begin
      cand_match[e] = ent_valid[e] && ent_page[e] == line_page(cand_op.line);
    end
  end

  // ==========================================================================
  // Reference model of the hold rules
  // ==========================================================================

  // A held request as the model keeps it
  typedef struct {
    tsp_req_op_e     req_op;
    tsp_core_id_t    src;
    tsp_txn_id_t     txn_id;
    tsp_part_t       part;
    tsp_line_index_t index;
    tsp_line_data_t  data;
  } held_t;

  held_t        model_list[NUM_FILTER][$];
  int           model_count;
  int           model_bufs;
  tsp_page_t    model_page[NUM_FILTER];
  bit           model_valid[NUM_FILTER];
  // a retiring S entry or a releasing D entry: every request gets Retry
  bit           model_closed[NUM_FILTER];
  tsp_core_vec_t model_fences[NUM_MIG_CTX];
  tsp_core_vec_t model_acks[NUM_MIG_CTX];
  int           late_fences[NUM_MIG_CTX][$];
  held_t        retry_expect[$];
  held_t        op_expect[$];
  int           retries_seen;
  int           ops_seen;
  int           pct_dn_ready;
  int           pct_op_ready;
  int           pct_rsp_ready;
  tsp_mig_rsp_t rsp_q[$];
  bit           auto_ack;
  tsp_mig_op_t  move_expect[$];
  int           moves_in_pipe_max;

  // the list of a page, or -1
  function automatic int model_match(tsp_page_t page);
    for (int e = 0; e < NUM_FILTER; e++) if (model_valid[e] && model_page[e] == page) return e;
    return -1;
  endfunction

  // ==========================================================================
  // Environment: answers, retries, acks, issue order
  // ==========================================================================

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dn_ready      <= 1'b0;
      io_rsp_ready  <= 1'b0;
      mig_rsp_ready <= 1'b0;
      op_ready      <= 1'b0;
    end else begin
      if (mig_rsp_valid && mig_rsp_ready) rsp_q.push_back(mig_rsp);

      // Retry answers come in the order the model predicted them
      if (dn_valid && dn_ready) begin
        if (dn.op == DN_RETRY) begin
          retries_seen++;
          if (retry_expect.size() == 0) begin
            check(1'b0, $sformatf("unexpected Retry to core %h txn %0d", dn.target, dn.txn_id));
          end else begin
            held_t h;
            h = retry_expect.pop_front();
            check(dn.target == core_onehot(h.src) && dn.txn_id == h.txn_id,
                  $sformatf("Retry to %h txn %0d, expected core %0d txn %0d", dn.target,
                            dn.txn_id, h.src, h.txn_id));
          end
        end else begin
          check(dn.op == DN_SNP_RENAME && dn.target == '1, "DN message is a Retry or SnpRename");
          snp_seen.push_back(dn);
        end
      end

      // requests issued from the migration class, in the model's order
      if (op_valid && op_ready && op.kind == OPK_CORE) begin
        ops_seen++;
        if (op_expect.size() == 0) begin
          check(1'b0, $sformatf("unexpected issue of core %0d txn %0d", op.src, op.txn_id));
        end else begin
          held_t h;
          h = op_expect.pop_front();
          check(op.src == h.src && op.txn_id == h.txn_id && op.req_op == h.req_op &&
                op.line[LINE_IN_PAGE_W-1:0] == h.index && op.mig.released,
                $sformatf("issue of core %0d txn %0d, expected core %0d txn %0d", op.src,
                          op.txn_id, h.src, h.txn_id));
          if (h.req_op == REQ_WRITEBACK) check(op.data == h.data, "held WriteBack data");
        end
      end

      // line moves issue in the order they were sent, with their line and data
      if (op_valid && op_ready && op.kind == OPK_MIG) begin
        if (move_expect.size() == 0) begin
          check(1'b0, "unexpected issue of a line move");
        end else begin
          tsp_mig_op_t m;
          m = move_expect.pop_front();
          check(op.mig.op == m.op && op.mig.ctx == m.ctx && op.line == {m.page, m.line_index} &&
                op.data == m.data && op.poison == m.poison,
                $sformatf("issue of %s ctx %0d line %0d, expected %s ctx %0d line %0d",
                          op.mig.op.name(), op.mig.ctx, op.line[LINE_IN_PAGE_W-1:0],
                          m.op.name(), m.ctx, m.line_index));
        end
      end

      dn_ready      <= ($urandom_range(99) < pct_dn_ready);
      io_rsp_ready  <= ($urandom_range(99) < 70);
      mig_rsp_ready <= ($urandom_range(99) < pct_rsp_ready);
      op_ready      <= ($urandom_range(99) < pct_op_ready);
    end
  end

  tsp_dn_msg_t snp_seen[$];

  // a line move answers from E six cycles after it issues
  tsp_slice_op_t move_q[$];
  int            move_due[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pipe_rsp_valid <= 1'b0;
      pipe_rsp       <= '0;
      issue_valid    <= 1'b0;
      issue_op       <= '0;
    end else begin
      pipe_rsp_valid <= 1'b0;
      issue_valid    <= op_valid && op_ready;
      issue_op       <= op;
      if (op_valid && op_ready && op.kind == OPK_MIG) begin
        move_q.push_back(op);
        move_due.push_back(cycle + 6);
      end
      if (move_q.size() != 0 && move_due[0] <= cycle) begin
        tsp_mig_rsp_t  r;
        tsp_slice_op_t m;
        m = move_q.pop_front();
        void'(move_due.pop_front());
        r            = '0;
        r.op         = m.mig.op;
        r.ctx        = m.mig.ctx;
        r.done       = 1'b1;
        r.line_index = m.line[LINE_IN_PAGE_W-1:0];
        pipe_rsp_valid <= 1'b1;
        pipe_rsp       <= r;
      end
      if (move_q.size() > moves_in_pipe_max) moves_in_pipe_max = move_q.size();
    end
  end

  // ==========================================================================
  // Drivers
  // ==========================================================================

  // Inputs change at the falling edge, so the rising edge sees them settled.
  task automatic send_op(tsp_mig_op_t m);
    @(negedge clk);
    mig_valid = 1'b1;
    mig       = m;
    #1;
    while (!mig_ready) begin
      @(negedge clk);
      #1;
    end
    if (m.op inside {MIG_LINE_TAKE, MIG_LINE_INSTALL}) move_expect.push_back(m);
    @(negedge clk);
    mig_valid = 1'b0;
  endtask

  task automatic send_fwd(tsp_mig_fwd_t f);
    @(negedge clk);
    fwd_valid = 1'b1;
    fwd       = f;
    #1;
    while (!fwd_ready) begin
      @(negedge clk);
      #1;
    end
    @(negedge clk);
    fwd_valid = 1'b0;
  endtask

  task automatic wait_rsp(int ctx, tsp_mig_op_e kind, output tsp_mig_rsp_t r);
    for (int n = 0; n < 5000; n++) begin
      foreach (rsp_q[i]) begin
        if (rsp_q[i].ctx == MIG_CTX_W'(ctx) && rsp_q[i].op == kind) begin
          r = rsp_q[i];
          rsp_q.delete(i);
          return;
        end
      end
      @(posedge clk);
    end
    check(1'b0, $sformatf("no %s answer for context %0d", kind.name(), ctx));
    r = '0;
  endtask

  function automatic tsp_mig_op_t make_op(tsp_mig_op_e kind, int ctx, bit dest, tsp_page_t page);
    tsp_mig_op_t m;
    m           = '0;
    m.op        = kind;
    m.ctx       = MIG_CTX_W'(ctx);
    m.role_dest = dest;
    m.page      = page;
    return m;
  endfunction

  task automatic filter_set(int ctx, bit dest, tsp_page_t page);
    tsp_mig_rsp_t r;
    tsp_mig_op_t  m = make_op(MIG_FILTER_SET, ctx, dest, page);
    m.new_color = 8'h5a;
    send_op(m);
    wait_rsp(ctx, MIG_FILTER_SET, r);
    check(r.done, "FILTER_SET done");
    model_valid[{ctx[MIG_CTX_W-1:0], dest}]  = 1'b1;
    model_closed[{ctx[MIG_CTX_W-1:0], dest}] = 1'b0;
    model_page[{ctx[MIG_CTX_W-1:0], dest}]   = page;
    if (!dest) begin
      model_fences[ctx] = '0;
      model_acks[ctx]   = '0;
    end
  endtask

  // The filter counts rename answers and fences apart, one bit per core each.
  task automatic check_counts(int ctx, string when);
    check(u_dut.fence_q[ctx] == model_fences[ctx],
          $sformatf("%s: fences %h, expected %h", when, u_dut.fence_q[ctx], model_fences[ctx]));
    check(u_dut.ack_q[ctx] == model_acks[ctx],
          $sformatf("%s: rename answers %h, expected %h", when, u_dut.ack_q[ctx], model_acks[ctx]));
  endtask

  // The retiring state of S's entry and the valid state of both entries
  task automatic check_entry(int ctx, string when);
    for (int d = 0; d < 2; d++) begin
      int e = 2 * ctx + d;
      check(u_dut.ent_valid_q[e] == model_valid[e],
            $sformatf("%s: entry %0d valid %0b, expected %0b", when, e, u_dut.ent_valid_q[e],
                      model_valid[e]));
    end
    check(u_dut.ent_retire_q[2 * ctx] == (model_valid[2 * ctx] && model_closed[2 * ctx]),
          $sformatf("%s: S entry retiring %0b, expected %0b", when, u_dut.ent_retire_q[2 * ctx],
                    model_valid[2 * ctx] && model_closed[2 * ctx]));
    check(!u_dut.ent_retire_q[2 * ctx + 1], $sformatf("%s: D entry retiring", when));
  endtask

  // D's list never grows while it releases: later requests get Retry
  int release_list_cycles[NUM_FILTER];

  for (genvar e = 1; e < NUM_FILTER; e += 2) begin : g_release_bound
    always @(posedge clk) begin
      if (rst_n && u_dut.ent_release_q[e] && u_dut.list_busy[e]) release_list_cycles[e]++;
    end
    ReleaseListBounded_A: assert property (@(posedge clk) disable iff (!rst_n)
        u_dut.ent_release_q[e] |=> u_dut.u_hold_buf.size_q[e] <= $past(u_dut.u_hold_buf.size_q[e]))
      else begin
        failed++;
        $display("FAIL cycle %0d: D list %0d grew while it released", cycle, e);
      end
  end

  tsp_txn_id_t next_txn;

  // Present one request at A. The model decides hold or Retry, and the
  // filter's answer must agree. A request that misses every entry is not taken.
  task automatic present(tsp_req_op_e req_op, tsp_page_t page, int index, bit released = 1'b0,
                         bit io = 1'b0, bit replay = 1'b0);
    held_t h;
    int    list;
    h.req_op = req_op;
    h.src    = tsp_core_id_t'($urandom_range(NUM_CORES - 1));
    h.txn_id = next_txn++;
    h.part   = tsp_part_t'($urandom_range(NUM_PARTS - 1));
    h.index  = tsp_line_index_t'(index);
    h.data   = {16{$urandom()}};
    @(negedge clk);
    cand_valid            = 1'b1;
    cand_op               = '0;
    cand_op.kind          = io ? OPK_IO_RD : OPK_CORE;
    cand_op.req_op        = req_op;
    cand_op.src           = h.src;
    cand_op.txn_id        = h.txn_id;
    cand_op.part          = h.part;
    cand_op.io_tag        = tsp_io_tag_t'(h.txn_id);
    cand_op.line          = {page, h.index};
    cand_op.mig.released  = released;
    cand_op.replay        = replay;
    cand_op.data          = h.data;
    #1;
    list = model_match(page);
    check(cand_hit == (list >= 0 && !released),
          $sformatf("filter hit %0b for page %h, model %0b", cand_hit, page, list >= 0 && !released));
    if (cand_hit) begin
      while (!cand_ok) begin
        @(negedge clk);
        #1;
      end
      cand_take = 1'b1;
      if (!io && model_closed[list]) begin
        retry_expect.push_back(h);
      end else if (!io) begin
        if (model_count < NUM_HOLD && (req_op != REQ_WRITEBACK || model_bufs < NUM_HOLD_BUF)) begin
          model_list[list].push_back(h);
          model_count++;
          if (req_op == REQ_WRITEBACK) model_bufs++;
        end else begin
          retry_expect.push_back(h);
        end
      end
      @(negedge clk);
      cand_take = 1'b0;
    end
    cand_valid = 1'b0;
  endtask

  // A RenameAck at A: always a hit and always taken, with no answer
  task automatic send_fence(int ctx, int core);
    @(negedge clk);
    cand_valid     = 1'b1;
    cand_op        = '0;
    cand_op.kind   = OPK_CORE;
    cand_op.req_op = REQ_RENAME_ACK;
    cand_op.src    = tsp_core_id_t'(core);
    cand_op.txn_id = next_txn++;
    cand_op.mig.ctx = MIG_CTX_W'(ctx);
    #1;
    check(cand_hit && cand_ok, "RenameAck is not taken at once at the filter check");
    cand_take = 1'b1;
    model_fences[ctx][core] = 1'b1;
    @(negedge clk);
    cand_take  = 1'b0;
    cand_valid = 1'b0;
    check_counts(ctx, $sformatf("fence of core %0d", core));
  endtask

  // RELEASE in S: the forwards come in hold order, then done
  task automatic release_s(int ctx, output held_t fwd[$]);
    tsp_mig_rsp_t r;
    int           list = 2 * ctx;
    send_op(make_op(MIG_RELEASE, ctx, 1'b0, model_page[list]));
    forever begin
      int found = -1;
      foreach (rsp_q[i]) begin
        if (found < 0 && rsp_q[i].ctx == MIG_CTX_W'(ctx) &&
            rsp_q[i].op inside {MIG_FORWARD, MIG_RELEASE}) found = i;
      end
      if (found < 0) begin
        @(posedge clk);
        continue;
      end
      r = rsp_q[found];
      rsp_q.delete(found);
      if (r.op == MIG_RELEASE) break;
      if (model_list[list].size() == 0) begin
        check(1'b0, "FORWARD with nothing held");
      end else begin
        held_t h = model_list[list].pop_front();
        check(r.req.src == h.src && r.req.txn_id == h.txn_id && r.req.req_op == h.req_op &&
              r.line_index == h.index && r.state.part == h.part,
              $sformatf("FORWARD core %0d txn %0d, expected core %0d txn %0d", r.req.src,
                        r.req.txn_id, h.src, h.txn_id));
        if (h.req_op == REQ_WRITEBACK) check(r.data == h.data, "forwarded WriteBack data");
        model_count--;
        if (h.req_op == REQ_WRITEBACK) model_bufs--;
        fwd.push_back(h);
      end
    end
    check(r.done, "RELEASE in S done");
    check(model_list[list].size() == 0, "every held request forwarded");
    // the entry retires until every fence is in
    if (&model_fences[ctx]) model_valid[list] = 1'b0;
    else model_closed[list] = 1'b1;
    @(negedge clk);
    check_entry(ctx, "after RELEASE in S");
  endtask

  // the rest of the fences, with a retire poll after each group
  task automatic retire(int ctx);
    bit done;
    poll(ctx, done);
    check(done == (&model_fences[ctx]), $sformatf("retire poll done %0b with fences %h", done,
                                                   model_fences[ctx]));
    while (late_fences[ctx].size() != 0) begin
      send_fence(ctx, late_fences[ctx].pop_front());
      if ($urandom_range(3) == 0 || late_fences[ctx].size() == 0) begin
        repeat (2) @(posedge clk);
        poll(ctx, done);
        check(done == (&model_fences[ctx]), $sformatf("retire poll done %0b with fences %h",
                                                       done, model_fences[ctx]));
      end
    end
    model_valid[2 * ctx]  = 1'b0;
    model_closed[2 * ctx] = 1'b0;
    check_entry(ctx, "after the retire poll said done");
  endtask

  // forwards to D, then RELEASE in D: forwards issue snp_mark D's own held requests
  task automatic release_d(int ctx, held_t fwd[$], bit probe = 1'b0);
    tsp_mig_rsp_t r;
    int           list = 2 * ctx + 1;
    int           keep_op_ready = pct_op_ready;
    foreach (fwd[i]) begin
      tsp_mig_fwd_t f = '0;
      f.ctx        = MIG_CTX_W'(ctx);
      f.line_index = fwd[i].index;
      f.req.req_op = fwd[i].req_op;
      f.req.src    = fwd[i].src;
      f.req.txn_id = fwd[i].txn_id;
      f.part       = fwd[i].part;
      f.data       = fwd[i].data;
      op_expect.push_back(fwd[i]);
      send_fwd(f);
    end
    // A probe stops the issue, so that requests meet the releasing entry. An
    // empty list ends the release at once, so there is nothing to probe.
    if (model_list[list].size() == 0) probe = 1'b0;
    if (probe) begin
      for (int n = 0; n < 2000 && op_expect.size() != 0; n++) @(posedge clk);
      pct_op_ready = 0;
      repeat (2) @(posedge clk);
    end
    foreach (model_list[list][i]) op_expect.push_back(model_list[list][i]);
    send_op(make_op(MIG_RELEASE, ctx, 1'b1, model_page[list]));
    model_closed[list] = 1'b1;
    if (probe) begin
      for (int i = 0; i < 3; i++) present(REQ_RD_SHARED, model_page[list], 20 + i);
      present(REQ_WRITEBACK, model_page[list], 30);
      pct_op_ready = keep_op_ready;
    end
    wait_rsp(ctx, MIG_RELEASE, r);
    check(r.done, "RELEASE in D done");
    model_count -= model_list[list].size();
    foreach (model_list[list][i]) if (model_list[list][i].req_op == REQ_WRITEBACK) model_bufs--;
    model_list[list].delete();
    model_valid[list]  = 1'b0;
    model_closed[list] = 1'b0;
    for (int n = 0; n < 2000 && op_expect.size() != 0; n++) @(posedge clk);
    check(op_expect.size() == 0, $sformatf("%0d held requests never issued", op_expect.size()));
  endtask

  // RENAME: done only when every core has answered
  // Each core's fence comes before its answer, after it, or after RELEASE in S.
  task automatic rename(int ctx, int pct_late = 30);
    tsp_mig_rsp_t r;
    int           snp_mark = snp_seen.size();
    int           when[NUM_CORES];
    send_op(make_op(MIG_RENAME, ctx, 1'b0, model_page[2 * ctx]));
    model_fences[ctx] = '0;
    model_acks[ctx]   = '0;
    check_counts(ctx, "MIG_RENAME taken");
    while (snp_seen.size() == snp_mark) @(posedge clk);
    check(snp_seen[snp_mark].snp_tag.owner == SNP_OWNER_RENAME &&
          snp_seen[snp_mark].snp_tag.entry == MSHR_ID_W'(ctx), "SnpRename tag");
    check(line_page(snp_seen[snp_mark].line) == model_page[2 * ctx], "SnpRename names the old page");
    check(snp_seen[snp_mark].color == 8'h5a, "SnpRename carries the new color");
    late_fences[ctx].delete();
    foreach (when[c]) begin
      when[c] = ($urandom_range(99) < pct_late) ? 2 : $urandom_range(1);
      if (when[c] == 2) late_fences[ctx].push_back(c);
    end
    late_fences[ctx].shuffle();
    for (int c = 0; c < NUM_CORES; c++) begin
      if (when[c] == 0) send_fence(ctx, c);
      @(negedge clk);
      ack_valid = 1'b1;
      ack_src   = tsp_core_id_t'(c);
      ack_tag   = '{SNP_OWNER_RENAME, MSHR_ID_W'(ctx)};
      @(negedge clk);
      ack_valid = 1'b0;
      model_acks[ctx][c] = 1'b1;
      @(negedge clk);
      check_counts(ctx, $sformatf("rename answer of core %0d", c));
      if (when[c] == 1) send_fence(ctx, c);
      repeat ($urandom_range(3)) @(negedge clk);
      check(c == NUM_CORES - 1 || !(rsp_q.size() != 0 && rsp_q[$].op == MIG_RENAME),
            $sformatf("RENAME answered after %0d acks", c + 1));
    end
    wait_rsp(ctx, MIG_RENAME, r);
    check(r.done, "RENAME done");
  endtask

  // End a move that holds no request: every fence before RELEASE in S, so
  // the S entry goes at its release, then RELEASE in D if D has an entry.
  task automatic end_move(int ctx, bit has_d);
    held_t none[$];
    rename(ctx, 0);
    release_s(ctx, none);
    check(none.size() == 0, "no forward from an empty list");
    check(!model_valid[2 * ctx], "S entry removed at its release with every fence in");
    if (has_d) release_d(ctx, none);
    retire(ctx);
  endtask

  task automatic poll(int ctx, output bit done);
    tsp_mig_rsp_t r;
    send_op(make_op(MIG_DRAIN_POLL, ctx, 1'b0, model_page[2 * ctx]));
    wait_rsp(ctx, MIG_DRAIN_POLL, r);
    done = r.done;
  endtask

  function automatic tsp_page_t random_page();
    tsp_page_t p;
    p = {$urandom(), $urandom()};
    return p;
  endfunction

  function automatic void clear_sources();
    mshr_valid    = '0;
    wbb_busy      = '0;
    replay_valid  = '0;
    tag_wq_valid  = '0;
    data_wq_valid = '0;
  endfunction

  // ==========================================================================
  // Tests
  // ==========================================================================

  // Drain: every source kind holds the page once, and the poll sees it. A
  // drained page never gains a source, so the clean poll comes last.
  task automatic test_drain(int ctx, tsp_page_t page);
    bit done;
    tsp_line_t line = {page, 6'd17};
    for (int k = 0; k < 5; k++) begin
      clear_sources();
      case (k)
        0: begin mshr_valid[7] = 1'b1; mshr_line[7] = line; end
        1: begin wbb_busy[30] = 1'b1; wbb_line[30] = line; end
        2: begin replay_valid[11] = 1'b1; replay_line[11] = line; end
        3: begin tag_wq_valid[2][1] = 1'b1; tag_wq_set[2][1] = line_set(line); end
        default: begin data_wq_valid[1][0] = 1'b1; data_wq_set[1][0] = line_set(line); end
      endcase
      poll(ctx, done);
      check(!done, $sformatf("drain done while source %0d holds the page", k));
    end
    // a line of another page in an entry of the same kind does not count
    clear_sources();
    mshr_valid[3] = 1'b1;
    mshr_line[3]  = {page ^ 44'h100, 6'd1};
    poll(ctx, done);
    check(done, "drain with a line of another page in an MSHR");
    clear_sources();
  endtask

  task automatic test_move(int phase_len);
    tsp_page_t s_page = random_page();
    tsp_page_t d_page = random_page();
    tsp_page_t other  = random_page();
    held_t     fwd[$];
    int        ctx    = $urandom_range(NUM_MIG_CTX - 1);

    filter_set(ctx, 1'b0, s_page);
    filter_set(ctx, 1'b1, d_page);
    test_drain(ctx, s_page);

    // HOLD: requests for the page, WriteBacks past the line buffers, other pages
    for (int i = 0; i < phase_len; i++) begin
      int pick = $urandom_range(9);
      case (pick)
        0, 1:    present(REQ_WRITEBACK, s_page, $urandom_range(63));
        2:       present(REQ_EVICT, s_page, $urandom_range(63));
        3:       present(REQ_RD_SHARED, other, $urandom_range(63));
        4:       present(REQ_RD_UNIQUE, s_page, $urandom_range(63), 1'b1);
        5:       present(REQ_RD_SHARED, d_page, $urandom_range(63));
        default: present(REQ_RD_SHARED, s_page, $urandom_range(63));
      endcase
    end
    // an I/O request of the page is answered with Retry
    present(REQ_RD_SHARED, s_page, 3, 1'b0, 1'b1);
    for (int n = 0; n < 50 && !io_rsp_valid; n++) @(posedge clk);
    check(io_rsp_valid && io_rsp.status == IO_RSP_RETRY, "I/O Retry for a held page");

    // MOVE: a few line moves through the migration class
    for (int i = 0; i < 4; i++) begin
      tsp_mig_rsp_t r;
      tsp_mig_op_t  m = make_op(i % 2 ? MIG_LINE_INSTALL : MIG_LINE_TAKE, ctx, i % 2, i % 2 ? d_page : s_page);
      m.line_index = tsp_line_index_t'(i);
      send_op(m);
      wait_rsp(ctx, m.op, r);
      check(r.line_index == tsp_line_index_t'(i), "line move answer names its line");
    end

    rename(ctx);
    release_s(ctx, fwd);
    // old-name requests meet the retiring entry, new and replayed
    if (model_closed[2 * ctx]) begin
      present(REQ_RD_SHARED, s_page, 9);
      present(REQ_WRITEBACK, s_page, 10, 1'b0, 1'b0, 1'b1);
    end
    // in RELEASE of D a released request passes the filter
    present(REQ_RD_SHARED, d_page, 5, 1'b1);
    release_d(ctx, fwd, $urandom_range(1));
    retire(ctx);
    for (int n = 0; n < 200 && retry_expect.size() != 0; n++) @(posedge clk);
    check(retry_expect.size() == 0, $sformatf("%0d Retry answers missing", retry_expect.size()));
    check(model_count == 0, "hold buffer empty after the move");
  endtask

  // A stream of line moves of two contexts, sent without waiting for answers.
  // The moves answer in the order they were sent, and an op of another kind
  // answers after every move of its context.
  task automatic test_move_stream(int num_moves, bit expect_overlap);
    int           ctx_a = $urandom_range(NUM_MIG_CTX - 1);
    int           ctx_b = (ctx_a + 1 + $urandom_range(NUM_MIG_CTX - 2)) % NUM_MIG_CTX;
    tsp_page_t    pages[2][2];
    tsp_mig_op_t  sent[$];
    tsp_mig_rsp_t got[$];
    int           last_move_a;
    int           poll_at;

    foreach (pages[c, d]) pages[c][d] = random_page();
    filter_set(ctx_a, 1'b0, pages[0][0]);
    filter_set(ctx_a, 1'b1, pages[0][1]);
    filter_set(ctx_b, 1'b0, pages[1][0]);
    filter_set(ctx_b, 1'b1, pages[1][1]);
    moves_in_pipe_max = 0;

    for (int i = 0; i < num_moves; i++) begin
      int          c    = $urandom_range(1);
      bit          dest = $urandom_range(1);
      tsp_mig_op_t m;
      m            = make_op(dest ? MIG_LINE_INSTALL : MIG_LINE_TAKE, c ? ctx_b : ctx_a, dest,
                             pages[c][dest]);
      m.line_index = tsp_line_index_t'($urandom_range(63));
      m.data       = {16{$urandom()}};
      m.poison     = tsp_poison_t'($urandom());
      send_op(m);
      sent.push_back(m);
    end
    // a drain poll right behind the moves of its context
    send_op(make_op(MIG_DRAIN_POLL, ctx_a, 1'b0, pages[0][0]));

    for (int n = 0; n < 5000 && got.size() < num_moves + 1; n++) begin
      int found = -1;
      foreach (rsp_q[i]) begin
        if (found < 0 && rsp_q[i].ctx inside {MIG_CTX_W'(ctx_a), MIG_CTX_W'(ctx_b)}) found = i;
      end
      if (found >= 0) begin
        got.push_back(rsp_q[found]);
        rsp_q.delete(found);
      end else begin
        @(posedge clk);
      end
    end
    check(got.size() == num_moves + 1, $sformatf("%0d of %0d answers of the stream", got.size(),
                                                 num_moves + 1));

    // move answers in the order sent, the poll after the last move of its context
    last_move_a = -1;
    poll_at     = -1;
    foreach (got[i]) begin
      if (got[i].op == MIG_DRAIN_POLL) poll_at = i;
      else if (got[i].ctx == MIG_CTX_W'(ctx_a)) last_move_a = i;
    end
    check(poll_at > last_move_a, "drain poll answered after the moves of its context");
    for (int i = 0, k = 0; i < got.size(); i++) begin
      if (got[i].op == MIG_DRAIN_POLL) continue;
      if (k < sent.size()) begin
        check(got[i].op == sent[k].op && got[i].ctx == sent[k].ctx &&
              got[i].line_index == sent[k].line_index && got[i].done,
              $sformatf("move answer %0d is %s ctx %0d line %0d, expected %s ctx %0d line %0d", k,
                        got[i].op.name(), got[i].ctx, got[i].line_index, sent[k].op.name(),
                        sent[k].ctx, sent[k].line_index));
      end
      k++;
    end
    if (expect_overlap) begin
      check(moves_in_pipe_max >= 2, $sformatf("at most %0d line moves in flight",
                                              moves_in_pipe_max));
    end
    check(move_expect.size() == 0, "every line move issued");

    end_move(ctx_a, 1'b1);
    end_move(ctx_b, 1'b1);
    repeat (5) @(posedge clk);
  endtask

  `include "tb_page_filter_pipe.svh"

  string test_name;

  initial begin
    passed        = 0;
    failed        = 0;
    cycle         = 0;
    next_txn      = '0;
    model_count   = 0;
    model_bufs    = 0;
    foreach (model_valid[e]) model_valid[e] = 1'b0;
    foreach (model_closed[e]) model_closed[e] = 1'b0;
    mig_valid     = 1'b0;
    mig           = '0;
    fwd_valid     = 1'b0;
    fwd           = '0;
    ack_valid     = 1'b0;
    cand_valid    = 1'b0;
    cand_op       = '0;
    cand_take     = 1'b0;
    t3_row        = '0;
    ack_src       = '0;
    ack_tag       = '0;
    mshr_line     = '0;
    wbb_line      = '0;
    replay_line   = '0;
    tag_wq_set    = '0;
    data_wq_set   = '0;
    clear_sources();
    pct_dn_ready  = 100;
    pct_op_ready  = 100;
    pct_rsp_ready = 100;
    rst_n         = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    if ($value$plusargs("TEST=%s", test_name) && test_name != "default") run_named(test_name);

    // directed: a short move with free flow, then one that fills the buffer
    test_move(10);
    test_move(60);
    test_move_stream(24, 1'b1);

    // random: backpressure on every output
    for (int round = 0; round < 6; round++) begin
      pct_dn_ready  = $urandom_range(30, 100);
      pct_op_ready  = $urandom_range(20, 100);
      pct_rsp_ready = $urandom_range(20, 100);
      test_move($urandom_range(5, 80));
      test_move_stream($urandom_range(4, 30), 1'b0);
    end

    repeat (50) @(posedge clk);
    check(retry_expect.size() == 0 && op_expect.size() == 0, "nothing left expected");
    $display("Retry answers %0d, issued held requests %0d, %0d cycles of a releasing D list",
             retries_seen, ops_seen, release_list_cycles.sum());
    check(release_list_cycles.sum() > 0, "no D list was seen while it released");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_page_filter failed");
    $finish;
  end

  initial begin
    #(WATCHDOG_CYCLES * 10);
    $display("watchdog");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_page_filter watchdog");
  end

endmodule
