// ============================================================================
// tb_slice_gl.sv : gate-level slice test, reset to writeback
// ============================================================================

module tb_slice_gl;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_adv_pkg::*;

  localparam int unsigned MEM_LATENCY = 20;
  localparam int unsigned WR_LATENCY = 6;
  localparam int unsigned TIMEOUT = 3000;
  localparam int unsigned RESET_CYCLES = 5;
  localparam tsp_slice_id_t SLICE = 4'd5;

  logic clk;
  logic rst_n;
  int   cycle;
  int   passed;
  int   failed;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL %0d: %s", cycle, what);
    end
  endtask

  // ==========================================================================
  // Device
  // ==========================================================================

  logic                                            init_done;
  logic                                            req_valid;
  logic                                            req_ready;
  tsp_req_msg_t                                    req;
  logic                                            srsp_valid;
  logic                                            srsp_ready;
  tsp_srsp_msg_t                                   srsp;
  logic                                            dn_valid;
  logic                                            dn_ready;
  tsp_dn_msg_t                                     dn;
  logic                                            io_req_ready;
  logic                                            io_rsp_valid;
  logic                                            io_rsp_ready;
  tsp_io_rsp_t                                     io_rsp;
  logic                                            tt_lookup_valid;
  tsp_tt_lookup_t                                  tt_lookup;
  logic                                            tt_answer_ready;
  logic                                            mem_rd_valid;
  tsp_mem_rd_req_t                                 mem_rd;
  logic                                            mem_rd_rsp_valid;
  tsp_mem_rd_rsp_t                                 mem_rd_rsp;
  logic                                            mem_wr_valid;
  tsp_mem_wr_req_t                                 mem_wr;
  logic                                            mem_wr_rsp_valid;
  tsp_mem_wr_rsp_t                                 mem_wr_rsp;
  logic                                            mig_ready;
  logic                                            mig_rsp_valid;
  tsp_mig_rsp_t                                    mig_rsp;
  logic                                            mig_fwd_ready;
  logic            [NUM_PARTS-1:0][NUM_COLORS-1:0] part_mask;
  logic            [         31:0]                 mon_rd_data;
  logic                                            snapshot;
  logic                                            mon_rd_valid;
  tsp_mon_addr_t                                   mon_rd_addr;
  logic                                            fault_valid;
  tsp_fault_t                                      fault;
  logic                                            fault_lost;
  tsp_fault_lost_t                                 fault_lost_count;
  logic                                            trk_rsp_valid;
  logic                                            trk_rsp_found;
  tsp_trk_counts_t                                 trk_rsp_counts;
  tsp_trk_word_t                                   trk_rd_data;
  tsp_usage_row_t                                  snap_usage;

  assign dn_ready     = 1'b1;
  assign io_rsp_ready = 1'b1;

  tsp_slice dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .slice_id_i        (SLICE),
      .init_done_o       (init_done),
      .req_valid_i       (req_valid),
      .req_ready_o       (req_ready),
      .req_i             (req),
      .srsp_valid_i      (srsp_valid),
      .srsp_ready_o      (srsp_ready),
      .srsp_i            (srsp),
      .dn_valid_o        (dn_valid),
      .dn_ready_i        (dn_ready),
      .dn_o              (dn),
      .io_req_valid_i    (1'b0),
      .io_req_ready_o    (io_req_ready),
      .io_req_i          ('0),
      .io_rsp_valid_o    (io_rsp_valid),
      .io_rsp_ready_i    (io_rsp_ready),
      .io_rsp_o          (io_rsp),
      .tt_lookup_valid_o (tt_lookup_valid),
      .tt_lookup_ready_i (1'b1),
      .tt_lookup_o       (tt_lookup),
      .tt_answer_valid_i (1'b0),
      .tt_answer_ready_o (tt_answer_ready),
      .tt_answer_i       ('0),
      .mem_rd_valid_o    (mem_rd_valid),
      .mem_rd_ready_i    (1'b1),
      .mem_rd_o          (mem_rd),
      .mem_rd_rsp_valid_i(mem_rd_rsp_valid),
      .mem_rd_rsp_i      (mem_rd_rsp),
      .mem_wr_valid_o    (mem_wr_valid),
      .mem_wr_ready_i    (1'b1),
      .mem_wr_o          (mem_wr),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid),
      .mem_wr_rsp_i      (mem_wr_rsp),
      .mig_valid_i       (1'b0),
      .mig_ready_o       (mig_ready),
      .mig_i             ('0),
      .mig_rsp_valid_o   (mig_rsp_valid),
      .mig_rsp_ready_i   (1'b1),
      .mig_rsp_o         (mig_rsp),
      .mig_fwd_valid_i   (1'b0),
      .mig_fwd_ready_o   (mig_fwd_ready),
      .mig_fwd_i         ('0),
      .part_mask_i       (part_mask),
      .snapshot_i        (snapshot),
      .mon_rd_valid_i    (mon_rd_valid),
      .mon_rd_addr_i     (mon_rd_addr),
      .mon_rd_data_o     (mon_rd_data),
      .fault_valid_o     (fault_valid),
      .fault_ready_i     (1'b1),
      .fault_o           (fault),
      .fault_lost_o      (fault_lost),
      .fault_lost_count_o(fault_lost_count),
      .trk_lookup_valid_i(1'b0),
      .trk_lookup_page_i ('0),
      .trk_rsp_valid_o   (trk_rsp_valid),
      .trk_rsp_found_o   (trk_rsp_found),
      .trk_rsp_counts_o  (trk_rsp_counts),
      .trk_rd_valid_i    (1'b0),
      .trk_rd_addr_i     ('0),
      .trk_rd_data_o     (trk_rd_data),
      .snap_usage_o      (snap_usage)
  );

  // ==========================================================================
  // Lines and data
  // ==========================================================================

  function automatic tsp_line_t make_line(tsp_tag_t tag, tsp_set_t set);
    return tag_set_to_line(tag, SLICE, set);
  endfunction

  // memory contents of a line never written
  function automatic tsp_line_data_t pattern(tsp_line_t line);
    tsp_line_data_t data;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      data[w*WORD_BITS+:WORD_BITS] = {line[31:0] ^ 32'h5A5A_0000, 24'hC0FFEE, 8'(w)};
    end
    return data;
  endfunction

  function automatic tsp_line_data_t store_value(int unsigned seed);
    tsp_line_data_t data;
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      data[w*WORD_BITS+:WORD_BITS] = {32'(seed), 32'hDA7A_0000 + 32'(w)};
    end
    return data;
  endfunction

  // ==========================================================================
  // Memory
  // ==========================================================================

  typedef struct {
    tsp_mshr_id_t id;
    tsp_line_t    line;
    int           due;
  } rd_pending_t;

  typedef struct {
    tsp_wbb_id_t id;
    int          due;
  } wr_pending_t;

  tsp_line_data_t mem_data  [tsp_line_t];
  rd_pending_t    rd_queue  [         $];
  wr_pending_t    wr_queue  [         $];
  int             mem_reads [tsp_line_t];
  int             mem_writes[tsp_line_t];
  tsp_line_data_t last_write[tsp_line_t];

  int             due_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_rd_rsp_valid <= 1'b0;
      mem_wr_rsp_valid <= 1'b0;
    end else begin
      if (mem_rd_valid) begin
        rd_queue.push_back('{mem_rd.id, mem_rd.line,
                           cycle + MEM_LATENCY});
        if (mem_reads.exists(mem_rd.line)) mem_reads[mem_rd.line]++;
        else mem_reads[mem_rd.line] = 1;
      end
      if (mem_wr_valid) begin
        wr_queue.push_back('{mem_wr.id, cycle + WR_LATENCY});
        mem_data[mem_wr.line]   = mem_wr.data;
        last_write[mem_wr.line] = mem_wr.data;
        if (mem_writes.exists(mem_wr.line)) mem_writes[mem_wr.line]++;
        else mem_writes[mem_wr.line] = 1;
      end

      mem_rd_rsp_valid <= 1'b0;
      due_index = -1;
      for (int i = rd_queue.size() - 1; i >= 0; i--) begin
        if (rd_queue[i].due <= cycle) due_index = i;
      end
      if (due_index >= 0) begin
        mem_rd_rsp_valid <= 1'b1;
        mem_rd_rsp.id <= rd_queue[due_index].id;
        mem_rd_rsp.err <= 1'b0;
        mem_rd_rsp.poison <= '0;
        mem_rd_rsp.data <= mem_data.exists(
            rd_queue[due_index].line
        ) ? mem_data[rd_queue[due_index].line] : pattern(
            rd_queue[due_index].line
        );
        rd_queue.delete(due_index);
      end

      mem_wr_rsp_valid <= 1'b0;
      if (wr_queue.size() > 0 && wr_queue[0].due <= cycle) begin
        mem_wr_rsp_valid <= 1'b1;
        mem_wr_rsp.id    <= wr_queue[0].id;
        mem_wr_rsp.err   <= 1'b0;
        void'(wr_queue.pop_front());
      end
    end
  end

  // ==========================================================================
  // REQ driver
  // ==========================================================================

  tsp_req_msg_t req_queue   [$];
  int           accept_cycle[int];

  always @(posedge clk) begin
    if (!rst_n) begin
      req_valid <= 1'b0;
    end else begin
      if (req_valid && req_ready) begin
        accept_cycle[{req.src, req.txn_id}] = cycle;
      end
      if (!req_valid || req_ready) begin
        if (req_queue.size() > 0) begin
          req       <= req_queue.pop_front();
          req_valid <= 1'b1;
        end else begin
          req_valid <= 1'b0;
        end
      end
    end
  end

  task automatic send(input tsp_req_op_e op, input int core, input int txn, input tsp_line_t line,
                      input tsp_line_data_t data = '0, input tsp_part_t part = '0);
    tsp_req_msg_t msg;
    msg        = '0;
    msg.part   = part;
    msg.op     = op;
    msg.src    = tsp_core_id_t'(core);
    msg.txn_id = tsp_txn_id_t'(txn);
    msg.line   = line;
    msg.data   = data;
    req_queue.push_back(msg);
  endtask

  // ==========================================================================
  // DN monitor and snoop answers
  // ==========================================================================

  typedef struct {
    tsp_dn_msg_t msg;
    int          at;
  } dn_seen_t;

  dn_seen_t       rsp_seen  [$];
  dn_seen_t       snp_seen  [$];
  tsp_io_rsp_t    io_seen   [$];
  tsp_srsp_msg_t  srsp_queue[$];
  // data a core holds dirty, answered on a snoop
  tsp_line_data_t dirty_data[int];

  function automatic int core_line_key(int core, tsp_line_t line);
    return (core << 24) ^ int'(line[23:0]);
  endfunction

  always @(posedge clk) begin
    if (rst_n && dn_valid && dn_ready) begin
      if (dn_is_snoop(dn.op)) begin
        snp_seen.push_back('{dn, cycle});
        for (int c = 0; c < NUM_CORES; c++) begin
          if (dn.target[c]) begin
            tsp_srsp_msg_t answer;
            int            key;
            answer         = '0;
            answer.src     = tsp_core_id_t'(c);
            answer.snp_tag = dn.snp_tag;
            key            = core_line_key(c, dn.line);
            if (dirty_data.exists(key)) begin
              answer.has_data = 1'b1;
              answer.data     = dirty_data[key];
              dirty_data.delete(key);
            end
            srsp_queue.push_back(answer);
          end
        end
      end else begin
        rsp_seen.push_back('{dn, cycle});
      end
    end
    if (rst_n && io_rsp_valid && io_rsp_ready) begin
      io_seen.push_back(io_rsp);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      srsp_valid <= 1'b0;
    end else if (!srsp_valid || srsp_ready) begin
      if (srsp_queue.size() > 0) begin
        srsp       <= srsp_queue.pop_front();
        srsp_valid <= 1'b1;
      end else begin
        srsp_valid <= 1'b0;
      end
    end
  end

  tsp_fault_t faults_seen[$];

  always @(posedge clk) begin
    if (rst_n && fault_valid) begin
      faults_seen.push_back(fault);
    end
  end

  // ==========================================================================
  // Expectations
  // ==========================================================================

  task automatic expect_rsp(input int core, input int txn, input tsp_dn_op_e op,
                            input tsp_grant_e grant, input tsp_line_data_t data, input string what,
                            output int latency);
    int waited;
    int found;
    waited  = 0;
    found   = -1;
    latency = -1;
    while (found < 0 && waited < TIMEOUT) begin
      for (int i = 0; i < rsp_seen.size(); i++) begin
        if (rsp_seen[i].msg.target == (NUM_CORES'(1) << core) &&
            rsp_seen[i].msg.txn_id == tsp_txn_id_t'(txn)) begin
          found = i;
        end
      end
      if (found < 0) begin
        @(posedge clk);
        waited++;
      end
    end
    if (found < 0) begin
      check(1'b0, $sformatf("%s: no response", what));
    end else begin
      dn_seen_t seen;
      seen = rsp_seen[found];
      rsp_seen.delete(found);
      check(seen.msg.op == op, $sformatf("%s: op %0d, expected %0d", what, seen.msg.op, op));
      if (op == DN_DATA) begin
        check(seen.msg.grant == grant, $sformatf(
              "%s: grant %0d, expected %0d", what, seen.msg.grant, grant));
        check(seen.msg.data == data, $sformatf("%s: data differs", what));
        check(seen.msg.poison == '0, $sformatf("%s: poison set", what));
      end
      latency = seen.at - accept_cycle[{tsp_core_id_t'(core), tsp_txn_id_t'(txn)}];
    end
  endtask

  task automatic expect_snoop(input tsp_dn_op_e op, input tsp_core_vec_t targets,
                              input tsp_line_t line, input string what);
    int waited;
    int found;
    waited = 0;
    found  = -1;
    while (found < 0 && waited < TIMEOUT) begin
      for (int i = snp_seen.size() - 1; i >= 0; i--) begin
        if (snp_seen[i].msg.line == line) found = i;
      end
      if (found < 0) begin
        @(posedge clk);
        waited++;
      end
    end
    if (found < 0) begin
      check(1'b0, $sformatf("%s: no snoop", what));
    end else begin
      dn_seen_t seen;
      seen = snp_seen[found];
      snp_seen.delete(found);
      check(seen.msg.op == op, $sformatf("%s: snoop op %0d", what, seen.msg.op));
      check(seen.msg.target == targets, $sformatf("%s: targets %h", what, seen.msg.target));
    end
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask


  // ==========================================================================
  // Unknown values on the outputs
  // ==========================================================================

  logic [15:0] controls;
  int          unknown_cycles;

  assign controls = {init_done, req_ready, srsp_ready, dn_valid, io_req_ready, io_rsp_valid,
                     tt_lookup_valid, tt_answer_ready, mem_rd_valid, mem_wr_valid, mig_ready,
                     mig_rsp_valid, mig_fwd_ready, fault_valid, fault_lost, trk_rsp_valid};

  // Every control output must be known from the first edge after reset on,
  // and a message must be known whenever its valid is asserted.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      if ($isunknown(controls)) begin
        unknown_cycles++;
        check(1'b0, $sformatf("control outputs unknown: %b", controls));
      end
      if (dn_valid === 1'b1 && $isunknown(dn)) check(1'b0, "DN message unknown");
      if (mem_rd_valid === 1'b1 && $isunknown(mem_rd)) check(1'b0, "memory read unknown");
      if (mem_wr_valid === 1'b1 && $isunknown(mem_wr)) check(1'b0, "memory write unknown");
      if (fault_valid === 1'b1 && $isunknown(fault)) check(1'b0, "fault record unknown");
    end
  end

  // ==========================================================================
  // Test
  // ==========================================================================

  initial begin
    tsp_line_t      line_a;
    tsp_line_t      line_b;
    tsp_line_data_t data_core2;
    tsp_line_data_t data_core3;
    int             latency;
    int             txn;

    part_mask      = '1;
    snapshot       = 1'b0;
    mon_rd_valid   = 1'b0;
    mon_rd_addr    = '0;
    passed         = 0;
    failed         = 0;
    cycle          = 0;
    unknown_cycles = 0;

    // The netlist starts from unknown values in every flop and macro word.
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    check(!$isunknown(controls), $sformatf("control outputs after reset: %b", controls));

    while (init_done !== 1'b1 && cycle < 4 * TIMEOUT) @(posedge clk);
    check(init_done === 1'b1, "initialization ended");

    line_a = make_line(tsp_tag_t'(36'h1_2345_6789), tsp_set_t'(10'h125));
    line_b = make_line(tsp_tag_t'(36'h0_0ABC_0000), tsp_set_t'(10'h125));
    txn    = 1;

    // miss and fill: Data E from memory
    send(REQ_RD_SHARED, 1, txn, line_a);
    expect_rsp(1, txn, DN_DATA, GRANT_E, pattern(line_a), "miss", latency);
    check(mem_reads.exists(line_a) && mem_reads[line_a] == 1, "miss reads memory once");
    txn++;

    // the owner evicts its clean copy
    send(REQ_EVICT, 1, txn, line_a);
    expect_rsp(1, txn, DN_ACK, GRANT_I, '0, "evict", latency);
    txn++;

    // hit with no owner and no sharer
    idle(10);
    send(REQ_RD_SHARED, 2, txn, line_a);
    expect_rsp(2, txn, DN_DATA, GRANT_E, pattern(line_a), "hit", latency);
    check(mem_reads[line_a] == 1, "hit reads no memory");
    txn++;

    // RdUnique: the owner is snooped, its dirty data is returned and kept
    data_core2                           = store_value(2);
    dirty_data[core_line_key(2, line_a)] = data_core2;
    send(REQ_RD_UNIQUE, 3, txn, line_a);
    expect_snoop(DN_SNP_INV, NUM_CORES'(1) << 2, line_a, "RdUnique snoop");
    expect_rsp(3, txn, DN_DATA, GRANT_E, data_core2, "RdUnique", latency);
    txn++;

    // WriteBack from the owner, then a read of the written data
    data_core3 = store_value(3);
    send(REQ_WRITEBACK, 3, txn, line_a, data_core3);
    expect_rsp(3, txn, DN_ACK, GRANT_I, '0, "writeback", latency);
    txn++;

    send(REQ_RD_SHARED, 4, txn, line_a);
    expect_rsp(4, txn, DN_DATA, GRANT_E, data_core3, "read after writeback", latency);
    txn++;

    // RdShared with another owner: SnpShr, then Data S
    send(REQ_RD_SHARED, 6, txn, line_a);
    expect_snoop(DN_SNP_SHR, NUM_CORES'(1) << 4, line_a, "RdShared snoop");
    expect_rsp(6, txn, DN_DATA, GRANT_S, data_core3, "shared read", latency);
    txn++;

    // a second line of the same set
    send(REQ_RD_SHARED, 7, txn, line_b);
    expect_rsp(7, txn, DN_DATA, GRANT_E, pattern(line_b), "second line miss", latency);
    check(mem_reads.exists(line_b) && mem_reads[line_b] == 1, "second miss reads memory once");
    txn++;

    idle(20);
    check(rsp_seen.size() == 0, "no unexpected response");
    check(snp_seen.size() == 0, "no unexpected snoop");
    check(faults_seen.size() == 0, "no fault record");
    check(mem_writes.size() == 0, "no memory write");
    $display("slice_gl: %0d passed, %0d failed, %0d cycles with unknown controls", passed, failed,
             unknown_cycles);
    if (failed != 0) $error("slice_gl failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("slice_gl: %0d passed, %0d failed (cycle watchdog)", passed, failed + 1);
    $error("watchdog");
    $finish;
  end

endmodule
