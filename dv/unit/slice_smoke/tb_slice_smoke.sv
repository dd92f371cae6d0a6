// ============================================================================
// tb_slice_smoke.sv : directed slice test, miss to writeback
// ============================================================================

module tb_slice_smoke;

  import tsp_pkg::*;
  import tsp_slice_pkg::*;

  localparam int unsigned MEM_LATENCY = 20;
  localparam int unsigned WR_LATENCY = 6;
  localparam int unsigned TIMEOUT = 3000;
  localparam int unsigned HIT_LATENCY_MAX = 12;
  localparam tsp_slice_id_t SLICE = 4'd5;
  localparam int unsigned IO_HELD = 3 * IO_RSP_FIFO_DEPTH;
  localparam int unsigned IO_HELD_TAG = 32;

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
  logic                                            trk_rsp_valid;
  logic                                            req_valid;
  logic                                            req_ready;
  tsp_req_msg_t                                    req;
  logic                                            srsp_valid;
  logic                                            srsp_ready;
  tsp_srsp_msg_t                                   srsp;
  logic                                            dn_valid;
  logic                                            dn_ready;
  tsp_dn_msg_t                                     dn;
  logic                                            io_req_valid;
  logic                                            io_req_ready;
  tsp_io_req_t                                     io_req;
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

  assign dn_ready     = 1'b1;
  logic io_hold = 1'b0;
  assign io_rsp_ready = !io_hold;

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
      .io_req_valid_i    (io_req_valid),
      .io_req_ready_o    (io_req_ready),
      .io_req_i          (io_req),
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
      .trk_lookup_valid_i(1'b0),
      .trk_lookup_page_i ('0),
      .trk_rd_valid_i    (1'b0),
      .trk_rd_addr_i     ('0),
      .trk_rsp_valid_o   (trk_rsp_valid)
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
  bit             rd_error  [tsp_line_t];
  bit             slow_read [tsp_line_t];

  int             due_index;

  always @(posedge clk) begin
    if (!rst_n) begin
      mem_rd_rsp_valid <= 1'b0;
      mem_wr_rsp_valid <= 1'b0;
    end else begin
      if (mem_rd_valid) begin
        rd_queue.push_back('{mem_rd.id, mem_rd.line,
                           cycle + (slow_read.exists(mem_rd.line) ? 400 : MEM_LATENCY)});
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
        mem_rd_rsp.err <= rd_error.exists(rd_queue[due_index].line);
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
  // I/O driver
  // ==========================================================================

  tsp_io_req_t io_queue[$];

  always @(posedge clk) begin
    if (!rst_n) begin
      io_req_valid <= 1'b0;
    end else if (!io_req_valid || io_req_ready) begin
      if (io_queue.size() > 0) begin
        io_req       <= io_queue.pop_front();
        io_req_valid <= 1'b1;
      end else begin
        io_req_valid <= 1'b0;
      end
    end
  end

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

  task automatic expect_fault(input tsp_fault_e kind, input tsp_line_t line, input string what);
    int waited;
    waited = 0;
    while (faults_seen.size() == 0 && waited < 50) begin
      @(posedge clk);
      waited++;
    end
    if (faults_seen.size() == 0) begin
      check(1'b0, $sformatf("%s: no fault record", what));
    end else begin
      tsp_fault_t seen;
      seen = faults_seen.pop_front();
      check(seen.kind == kind, $sformatf("%s: fault kind %0d", what, seen.kind));
      check(seen.line == line, $sformatf("%s: fault line", what));
      check(seen.unit == {1'b0, SLICE}, $sformatf("%s: fault unit", what));
    end
  endtask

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

  task automatic expect_io(input tsp_io_tag_t tag, input tsp_io_status_e status,
                           input bit with_data, input tsp_line_data_t data, input string what);
    int waited;
    waited = 0;
    while (io_seen.size() == 0 && waited < TIMEOUT) begin
      @(posedge clk);
      waited++;
    end
    if (io_seen.size() == 0) begin
      check(1'b0, $sformatf("%s: no I/O response", what));
    end else begin
      tsp_io_rsp_t seen;
      seen = io_seen.pop_front();
      check(seen.tag == tag, $sformatf("%s: tag %0d", what, seen.tag));
      check(seen.status == status, $sformatf("%s: status %0d", what, seen.status));
      if (with_data) begin
        check(seen.data == data, $sformatf("%s: data differs", what));
      end
    end
  endtask

  task automatic pulse_snapshot();
    @(negedge clk);
    snapshot = 1'b1;
    @(negedge clk);
    snapshot = 1'b0;
    idle(4);
  endtask

  // the read port answers one cycle after the request; the counter is idle meanwhile
  task automatic read_mon(input tsp_mon_kind_e kind, input bit copy, input int index,
                          output int unsigned value);
    @(negedge clk);
    mon_rd_valid         = 1'b1;
    mon_rd_addr.kind     = kind;
    mon_rd_addr.snapshot = copy;
    mon_rd_addr.index    = LOCAL_COLOR_W'(index);
    @(negedge clk);
    @(negedge clk);
    value        = mon_rd_data;
    mon_rd_valid = 1'b0;
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(posedge clk);
  endtask

  // ==========================================================================
  // Hit throughput
  // ==========================================================================

  int accepted_in_window;
  bit counting;

  always @(posedge clk) begin
    if (counting && req_valid && req_ready) accepted_in_window++;
  end

`ifndef TSP_GATE_LEVEL
  // ==========================================================================
  // RAM backdoor for error injection
  // ==========================================================================

  task automatic flip_tag_bit(input tsp_line_t line, input int way, input int bit_index);
    int row;
    int position;
    row      = int'(set_row(line_set(line)));
    position = way * TAG_CODE_W + bit_index;
    case (line_bank(
        line
    ))
      2'd0: dut.u_tag_array.u_bank[0].u_ram.mem_q[row][position] ^= 1'b1;
      2'd1: dut.u_tag_array.u_bank[1].u_ram.mem_q[row][position] ^= 1'b1;
      2'd2: dut.u_tag_array.u_bank[2].u_ram.mem_q[row][position] ^= 1'b1;
      default: dut.u_tag_array.u_bank[3].u_ram.mem_q[row][position] ^= 1'b1;
    endcase
  endtask

  task automatic flip_data_bit(input tsp_line_t line, input int way, input int bit_index);
    int row;
    row = int'(set_row(line_set(line))) * NUM_WAYS + way;
    case (line_bank(
        line
    ))
      2'd0: dut.u_data_array.u_bank[0].u_ram.mem_q[row][bit_index] ^= 1'b1;
      2'd1: dut.u_data_array.u_bank[1].u_ram.mem_q[row][bit_index] ^= 1'b1;
      2'd2: dut.u_data_array.u_bank[2].u_ram.mem_q[row][bit_index] ^= 1'b1;
      default: dut.u_data_array.u_bank[3].u_ram.mem_q[row][bit_index] ^= 1'b1;
    endcase
  endtask

`endif

  task automatic expect_poison(input int core, input int txn, input tsp_poison_t poison,
                               input string what);
    int waited;
    int found;
    waited = 0;
    found  = -1;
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
      check(rsp_seen[found].msg.op == DN_DATA, $sformatf("%s: not Data", what));
      check(rsp_seen[found].msg.poison == poison, $sformatf(
            "%s: poison %b", what, rsp_seen[found].msg.poison));
      rsp_seen.delete(found);
    end
  endtask

`ifndef TSP_GATE_LEVEL
  // ==========================================================================
  // Reached paths (read from inside the slice, never used as expected values)
  // ==========================================================================

  int waits_on_mshr;
  int waits_on_set;

  always @(posedge clk) begin
    if (rst_n && dut.rq_enq_valid && !dut.rq_enq_op.replay) begin
      if (dut.rq_enq_dep.kind == DEP_MSHR) waits_on_mshr++;
      if (dut.rq_enq_dep.kind == DEP_NONE) waits_on_set++;
    end
  end

`endif

  // ==========================================================================
  // Unknown values on the outputs
  // ==========================================================================

  logic [15:0] controls;
  int          checked_cycles;

  assign controls = {init_done, req_ready, srsp_ready, dn_valid, io_req_ready, io_rsp_valid,
                     tt_lookup_valid, tt_answer_ready, mem_rd_valid, mem_wr_valid, mig_ready,
                     mig_rsp_valid, mig_fwd_ready, fault_valid, fault_lost, trk_rsp_valid};

  // A netlist starts from unknown values, so every control output must be
  // known from the first edge after reset, and a message whenever its valid is.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      checked_cycles++;
      if ($isunknown(controls)) check(1'b0, $sformatf("control outputs unknown: %b", controls));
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
    tsp_line_t      line_b     [18];
    tsp_line_t      line_c;
    tsp_line_t      line_e1;
    tsp_line_t      line_e2;
    tsp_line_t      line_f;
    tsp_line_t      line_g;
    tsp_line_t      line_h;
    tsp_line_t      line_d     [17];
    tsp_line_data_t data_core2;
    tsp_line_data_t data_core3;
    tsp_line_data_t data_b1;
    tsp_line_data_t merged;
    tsp_io_req_t    io;
    int             latency;
    int             txn;
    int             window;
    int             hit_lines;
    tsp_set_t       set_a;
    tsp_line_t      line_u;
    int             color_u;
    int unsigned    usage;

    part_mask          = '1;
    snapshot           = 1'b0;
    mon_rd_valid       = 1'b0;
    mon_rd_addr        = '0;
    passed             = 0;
    failed             = 0;
    cycle              = 0;
    counting           = 1'b0;
    accepted_in_window = 0;
    checked_cycles     = 0;
`ifndef TSP_GATE_LEVEL
    waits_on_mshr = 0;
    waits_on_set  = 0;
`endif
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    check(!$isunknown(controls), $sformatf("control outputs after reset: %b", controls));

    while (init_done !== 1'b1 && cycle < 4 * TIMEOUT) @(posedge clk);
    check(init_done === 1'b1, "initialization ended");

    set_a  = tsp_set_t'(10'h125);
    line_a = make_line(tsp_tag_t'(36'h1_2345_6789), set_a);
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

    // hit with no owner and no sharer: Data E within the latency budget
    idle(10);
    send(REQ_RD_SHARED, 2, txn, line_a);
    expect_rsp(2, txn, DN_DATA, GRANT_E, pattern(line_a), "hit", latency);
    check(latency >= 0 && latency <= HIT_LATENCY_MAX, $sformatf(
          "hit latency %0d cycles, limit %0d", latency, HIT_LATENCY_MAX));
    $display("hit latency: %0d cycles from REQ acceptance to first data", latency);
    check(mem_reads[line_a] == 1, "hit reads no memory");
    txn++;

    // RdUnique: the owner is snooped, its dirty data is returned and kept
    data_core2                           = store_value(2);
    dirty_data[core_line_key(2, line_a)] = data_core2;
    send(REQ_RD_UNIQUE, 3, txn, line_a);
    expect_snoop(DN_SNP_INV, NUM_CORES'(1) << 2, line_a, "RdUnique snoop");
    expect_rsp(3, txn, DN_DATA, GRANT_E, data_core2, "RdUnique", latency);
    txn++;

    // WriteBack from the owner: Ack, data kept dirty in the LLC
    data_core3 = store_value(3);
    send(REQ_WRITEBACK, 3, txn, line_a, data_core3);
    expect_rsp(3, txn, DN_ACK, GRANT_I, '0, "writeback", latency);
    txn++;

    // stale WriteBack from a core that is not the owner: Ack, nothing changes
    send(REQ_WRITEBACK, 5, txn, line_a, store_value(99));
    expect_rsp(5, txn, DN_ACK, GRANT_I, '0, "stale writeback", latency);
    txn++;

    send(REQ_RD_SHARED, 4, txn, line_a);
    expect_rsp(4, txn, DN_DATA, GRANT_E, data_core3, "read after writeback", latency);
    txn++;

    // RdShared with another owner: SnpShr, then Data S
    send(REQ_RD_SHARED, 6, txn, line_a);
    expect_snoop(DN_SNP_SHR, NUM_CORES'(1) << 4, line_a, "RdShared snoop");
    expect_rsp(6, txn, DN_DATA, GRANT_S, data_core3, "shared read", latency);
    txn++;

    // fill the set: ways 1..15 take lines b0..b14 (first way at RRPV 3)
    for (int i = 0; i < 15; i++) begin
      line_b[i] = make_line(tsp_tag_t'(36'h0_0ABC_0000 + 36'(i)), set_a);
      send(REQ_RD_SHARED, 7, txn, line_b[i]);
      expect_rsp(7, txn, DN_DATA, GRANT_E, pattern(line_b[i]), $sformatf("set fill %0d", i),
                 latency);
      txn++;
    end

    // b0 is written back dirty by its owner
    data_b1 = store_value(7);
    send(REQ_WRITEBACK, 7, txn, line_b[0], data_b1);
    expect_rsp(7, txn, DN_ACK, GRANT_I, '0, "writeback b0", latency);
    txn++;

    // a 16th line: way 0 (line a) sits at RRPV 0 and ways 1..15 at 2, so one
    // aging step puts b0 (way 1) first at 3; it is dirty with no sharers
    line_b[15] = make_line(tsp_tag_t'(36'h0_0ABC_1000), set_a);
    send(REQ_RD_SHARED, 8, txn, line_b[15]);
    expect_rsp(8, txn, DN_DATA, GRANT_E, pattern(line_b[15]), "victim miss", latency);
    txn++;
    idle(40);
    check(mem_writes.exists(line_b[0]) && mem_writes[line_b[0]] == 1, "dirty victim written once");
    check(last_write.exists(line_b[0]) && last_write[line_b[0]] == data_b1,
          "victim data written to memory");

    // the next miss takes b1 (way 2), clean with sharer core 7: back-invalidated
    line_b[16] = make_line(tsp_tag_t'(36'h0_0ABC_2000), set_a);
    send(REQ_RD_SHARED, 8, txn, line_b[16]);
    expect_rsp(8, txn, DN_DATA, GRANT_E, pattern(line_b[16]), "second victim miss", latency);
    expect_snoop(DN_SNP_INV, NUM_CORES'(1) << 7, line_b[1], "back-invalidation");
    txn++;
    idle(40);
    check(!mem_writes.exists(line_b[1]), "clean victim not written");

    // b0 comes back from memory with the written data
    send(REQ_RD_SHARED, 9, txn, line_b[0]);
    expect_rsp(9, txn, DN_DATA, GRANT_E, data_b1, "refetch of the written victim", latency);
    expect_snoop(DN_SNP_INV, NUM_CORES'(1) << 7, line_b[2], "third back-invalidation");
    txn++;

    // partial I/O write miss fetches the line, merges word 0 and keeps it dirty
    line_c        = make_line(tsp_tag_t'(36'h3_0000_0042), tsp_set_t'(10'h2F3));
    io            = '0;
    io.write      = 1'b1;
    io.tag        = 6'd3;
    io.line       = line_c;
    io.strb       = 64'hFF;
    io.data       = '0;
    io.data[63:0] = 64'h0123_4567_89AB_CDEF;
    io_queue.push_back(io);
    expect_io(6'd3, IO_RSP_OKAY, 1'b0, '0, "partial I/O write");
    merged       = pattern(line_c);
    merged[63:0] = 64'h0123_4567_89AB_CDEF;
    io           = '0;
    io.tag       = 6'd4;
    io.line      = line_c;
    io_queue.push_back(io);
    expect_io(6'd4, IO_RSP_OKAY, 1'b1, merged, "I/O read after write");
    send(REQ_RD_SHARED, 10, txn, line_c);
    expect_rsp(10, txn, DN_DATA, GRANT_E, merged, "core read of the I/O line", latency);
    txn++;

    // full-line I/O write to a line a core holds dirty: SnpInv, then the write
    line_e1 = make_line(tsp_tag_t'(36'h3_0000_0100), tsp_set_t'(10'h301));
    send(REQ_RD_UNIQUE, 11, txn, line_e1);
    expect_rsp(11, txn, DN_DATA, GRANT_E, pattern(line_e1), "owner for I/O write", latency);
    txn++;
    dirty_data[core_line_key(11, line_e1)] = store_value(11);
    io                                     = '0;
    io.write                               = 1'b1;
    io.tag                                 = 6'd5;
    io.line                                = line_e1;
    io.strb                                = '1;
    io.data                                = store_value(55);
    io_queue.push_back(io);
    expect_snoop(DN_SNP_INV, NUM_CORES'(1) << 11, line_e1, "I/O write snoop");
    expect_io(6'd5, IO_RSP_OKAY, 1'b0, '0, "full I/O write over a dirty owner");
    send(REQ_RD_SHARED, 12, txn, line_e1);
    expect_rsp(12, txn, DN_DATA, GRANT_E, store_value(55), "read after I/O write", latency);
    txn++;

    // I/O read of a line with a dirty owner: SnpShr, data kept, owner left in S
    line_e2 = make_line(tsp_tag_t'(36'h3_0000_0200), tsp_set_t'(10'h302));
    send(REQ_RD_SHARED, 13, txn, line_e2);
    expect_rsp(13, txn, DN_DATA, GRANT_E, pattern(line_e2), "owner for I/O read", latency);
    txn++;
    dirty_data[core_line_key(13, line_e2)] = store_value(13);
    io                                     = '0;
    io.tag                                 = 6'd6;
    io.line                                = line_e2;
    io_queue.push_back(io);
    expect_snoop(DN_SNP_SHR, NUM_CORES'(1) << 13, line_e2, "I/O read snoop");
    expect_io(6'd6, IO_RSP_OKAY, 1'b1, store_value(13), "I/O read of a dirty line");
    send(REQ_RD_SHARED, 14, txn, line_e2);
    expect_rsp(14, txn, DN_DATA, GRANT_S, store_value(13), "read beside the old owner", latency);
    txn++;

    // memory read error: Error, a record, no allocation; a retry reads again
    line_f           = make_line(tsp_tag_t'(36'h3_0000_0300), tsp_set_t'(10'h303));
    rd_error[line_f] = 1'b1;
    send(REQ_RD_SHARED, 1, txn, line_f);
    expect_rsp(1, txn, DN_ERROR, GRANT_I, '0, "memory read error", latency);
    expect_fault(FAULT_MEM_RD_ERR, line_f, "memory read error");
    txn++;
    rd_error.delete(line_f);
    send(REQ_RD_SHARED, 1, txn, line_f);
    expect_rsp(1, txn, DN_DATA, GRANT_E, pattern(line_f), "read after the error", latency);
    check(mem_reads[line_f] == 2, "line not allocated after the error");
    txn++;

    // partition violation: Error, a record, no lookup
    line_g = make_line(tsp_tag_t'(36'h3_0000_0400), tsp_set_t'(10'h304));
    part_mask[3][line_color(line_g)] = 1'b0;
    send(REQ_RD_SHARED, 2, txn, line_g, '0, tsp_part_t'(3));
    expect_rsp(2, txn, DN_ERROR, GRANT_I, '0, "partition violation", latency);
    expect_fault(FAULT_PART_VIOL, line_g, "partition violation");
    check(!mem_reads.exists(line_g), "violation reads no memory");
    txn++;
    // a WriteBack of the same partition is never checked
    send(REQ_WRITEBACK, 2, txn, line_g, store_value(1), tsp_part_t'(3));
    expect_rsp(2, txn, DN_ACK, GRANT_I, '0, "unchecked writeback", latency);
    txn++;
    part_mask = '1;

    // a full set of fills in flight: the 17th miss ages every way to 3 and
    // picks way 0, which is still busy, so it waits; a hit to the set behind
    // it waits too, and both finish once the fills are in
    for (int i = 0; i < 16; i++) begin
      line_d[i] = make_line(tsp_tag_t'(36'h6_0000_0000 + 36'(i)), tsp_set_t'(10'h3A0));
      slow_read[line_d[i]] = 1'b1;
      send(REQ_RD_SHARED, 15, (txn + i) % 256, line_d[i]);
    end
    line_d[16] = make_line(tsp_tag_t'(36'h6_0000_0010), tsp_set_t'(10'h3A0));
    send(REQ_RD_SHARED, 14, txn, line_d[16]);
    send(REQ_RD_SHARED, 13, txn, line_d[5]);
    for (int i = 0; i < 16; i++) begin
      expect_rsp(15, (txn + i) % 256, DN_DATA, GRANT_E, pattern(line_d[i]), $sformatf(
                 "busy set fill %0d", i), latency);
    end
    expect_rsp(14, txn, DN_DATA, GRANT_E, pattern(line_d[16]), "miss behind a busy victim",
               latency);
    expect_snoop(DN_SNP_INV, NUM_CORES'(1) << 15, line_d[0], "busy victim back-invalidated");
    expect_snoop(DN_SNP_SHR, NUM_CORES'(1) << 15, line_d[5], "hit behind the waiting miss");
    expect_rsp(13, txn, DN_DATA, GRANT_S, pattern(line_d[5]), "hit behind the waiting miss",
               latency);
    for (int i = 0; i <= 16; i++) begin
      check(mem_reads[line_d[i]] == 1, $sformatf("busy set line %0d read once", i));
    end
    txn = (txn + 16) % 256;
    idle(40);

`ifndef TSP_GATE_LEVEL
    // ECC: a corrected tag bit is scrubbed, a corrected data bit is fixed on
    // the way out, two bad bits in a data word come back as poison
    line_h = make_line(tsp_tag_t'(36'h3_0000_0500), tsp_set_t'(10'h305));
    send(REQ_RD_SHARED, 1, txn, line_h);
    expect_rsp(1, txn, DN_DATA, GRANT_E, pattern(line_h), "ECC line fill", latency);
    txn++;
    send(REQ_EVICT, 1, txn, line_h);
    expect_rsp(1, txn, DN_ACK, GRANT_I, '0, "ECC line evict", latency);
    txn++;
    idle(10);
    flip_tag_bit(line_h, 0, 3);
    send(REQ_RD_SHARED, 2, txn, line_h);
    expect_rsp(2, txn, DN_DATA, GRANT_E, pattern(line_h), "read through a tag CE", latency);
    expect_fault(FAULT_TAG_CE, line_h, "tag CE");
    txn++;
    send(REQ_EVICT, 2, txn, line_h);
    expect_rsp(2, txn, DN_ACK, GRANT_I, '0, "evict after the scrub", latency);
    check(faults_seen.size() == 0, "tag CE scrubbed by the row write");
    txn++;
    idle(10);
    flip_data_bit(line_h, 0, 70);
    send(REQ_RD_SHARED, 3, txn, line_h);
    expect_rsp(3, txn, DN_DATA, GRANT_E, pattern(line_h), "read through a data CE", latency);
    expect_fault(FAULT_DATA_CE, line_h, "data CE");
    txn++;
    send(REQ_EVICT, 3, txn, line_h);
    expect_rsp(3, txn, DN_ACK, GRANT_I, '0, "evict after the data CE", latency);
    txn++;
    idle(10);
    flip_data_bit(line_h, 0, 2 * DATA_CODE_W + 4);
    flip_data_bit(line_h, 0, 2 * DATA_CODE_W + 9);
    send(REQ_RD_SHARED, 4, txn, line_h);
    expect_poison(4, txn, tsp_poison_t'(8'b0000_0100), "read through a data UE");
    expect_fault(FAULT_DATA_UE, line_h, "data UE");
    txn++;

`endif

    // hit throughput: 64 lines shared by cores 0 and 1, then read by the others
    hit_lines = 64;
    for (int i = 0; i < hit_lines; i++) begin
      tsp_line_t line;
      line = make_line(tsp_tag_t'(36'h5_0000_0000), tsp_set_t'(i * 13 + 8));
      send(REQ_RD_SHARED, 0, (txn + i) % 256, line);
    end
    for (int i = 0; i < hit_lines; i++) begin
      tsp_line_t line;
      line = make_line(tsp_tag_t'(36'h5_0000_0000), tsp_set_t'(i * 13 + 8));
      expect_rsp(0, (txn + i) % 256, DN_DATA, GRANT_E, pattern(line), "prepare", latency);
    end
    for (int i = 0; i < hit_lines; i++) begin
      tsp_line_t line;
      line = make_line(tsp_tag_t'(36'h5_0000_0000), tsp_set_t'(i * 13 + 8));
      send(REQ_RD_SHARED, 1, (txn + i) % 256, line);
      expect_snoop(DN_SNP_SHR, NUM_CORES'(1) << 0, line, "prepare snoop");
      expect_rsp(1, (txn + i) % 256, DN_DATA, GRANT_S, pattern(line), "prepare shared", latency);
    end
    idle(20);

    window = 0;
    for (int round = 0; round < 7; round++) begin
      for (int i = 0; i < hit_lines; i++) begin
        tsp_line_t line;
        line = make_line(tsp_tag_t'(36'h5_0000_0000), tsp_set_t'(((i * 37) % hit_lines) * 13 + 8));
        send(REQ_RD_SHARED, 2 + round, (txn + i) % 256, line);
      end
    end
    @(posedge clk);
    @(posedge clk);
    counting = 1'b1;
    while (req_queue.size() > 0) begin
      @(posedge clk);
      window++;
    end
    counting = 1'b0;
    idle(40);
    $display("hit throughput: %0d requests accepted in %0d cycles", accepted_in_window, window);
    check(accepted_in_window * 10 >= window * 9, $sformatf(
          "hit throughput %0d/%0d below 0.9 per cycle", accepted_in_window, window));
    for (int round = 0; round < 7; round++) begin
      for (int i = 0; i < hit_lines; i++) begin
        tsp_line_t line;
        line = make_line(tsp_tag_t'(36'h5_0000_0000), tsp_set_t'(((i * 37) % hit_lines) * 13 + 8));
        expect_rsp(2 + round, (txn + i) % 256, DN_DATA, GRANT_S, pattern(line), "throughput hit",
                   latency);
      end
    end
    check(snp_seen.size() == 0, "no snoop on shared hits");

    // usage counts the lines of a color hit for the first time in an epoch
    line_u  = make_line(tsp_tag_t'(36'h6_0000_0001), tsp_set_t'(10'h2c5));
    color_u = int'(line_local_color(line_u));
    send(REQ_RD_SHARED, 10, 1, line_u);
    expect_rsp(10, 1, DN_DATA, GRANT_E, pattern(line_u), "usage miss", latency);
    send(REQ_EVICT, 10, 2, line_u);
    expect_rsp(10, 2, DN_ACK, GRANT_I, '0, "usage evict", latency);
    pulse_snapshot();
    read_mon(MON_USAGE, 1'b0, color_u, usage);
    check(usage == 0, $sformatf("usage %0d after a snapshot, expected 0", usage));
    send(REQ_RD_SHARED, 11, 1, line_u);
    expect_rsp(11, 1, DN_DATA, GRANT_E, pattern(line_u), "usage first hit", latency);
    send(REQ_RD_SHARED, 12, 1, line_u);
    expect_snoop(DN_SNP_SHR, NUM_CORES'(1) << 11, line_u, "usage second hit snoop");
    expect_rsp(12, 1, DN_DATA, GRANT_S, pattern(line_u), "usage second hit", latency);
    idle(10);
    read_mon(MON_USAGE, 1'b0, color_u, usage);
    check(usage == 1, $sformatf("usage %0d after two hits on one line, expected 1", usage));
    pulse_snapshot();
    read_mon(MON_USAGE, 1'b1, color_u, usage);
    check(usage == 1, $sformatf("usage snapshot %0d, expected 1", usage));
    read_mon(MON_USAGE, 1'b0, color_u, usage);
    check(usage == 0, $sformatf("usage %0d in a new epoch, expected 0", usage));
    send(REQ_RD_SHARED, 13, 1, line_u);
    expect_rsp(13, 1, DN_DATA, GRANT_S, pattern(line_u), "usage hit in a new epoch", latency);
    idle(10);
    read_mon(MON_USAGE, 1'b0, color_u, usage);
    check(usage == 1, $sformatf("usage %0d after a hit in a new epoch, expected 1", usage));

    // I/O read misses while the response port is held: the slice stops at the room of
    // its response FIFO, and every read is answered once the port opens
    @(negedge clk);
    io_hold = 1'b1;
    for (int i = 0; i < IO_HELD; i++) begin
      io      = '0;
      io.tag  = tsp_io_tag_t'(IO_HELD_TAG + i);
      io.line = make_line(tsp_tag_t'(36'h7_0000_0000 + i), tsp_set_t'(i * 29 + 3));
      io_queue.push_back(io);
    end
    idle(IO_HELD * MEM_LATENCY * 2);
    @(negedge clk);
    io_hold = 1'b0;
    for (int t = 0; t < TIMEOUT && io_seen.size() < IO_HELD; t++) idle(1);
    check(io_seen.size() == IO_HELD, $sformatf("%0d I/O responses after the hold, expected %0d",
                                               io_seen.size(), IO_HELD));
    for (int i = 0; i < IO_HELD; i++) begin
      int        found;
      tsp_line_t line;
      found = -1;
      line  = make_line(tsp_tag_t'(36'h7_0000_0000 + i), tsp_set_t'(i * 29 + 3));
      foreach (io_seen[k]) if (found < 0 && io_seen[k].tag == tsp_io_tag_t'(IO_HELD_TAG + i)) found = k;
      if (found < 0) begin
        check(1'b0, $sformatf("held I/O read %0d: no response", i));
      end else begin
        check(io_seen[found].status == IO_RSP_OKAY,
              $sformatf("held I/O read %0d: status %0d", i, io_seen[found].status));
        check(io_seen[found].data == pattern(line), $sformatf("held I/O read %0d: data differs", i));
        io_seen.delete(found);
      end
    end

    idle(20);
    check(rsp_seen.size() == 0, "no unexpected response");
    check(io_seen.size() == 0, "no unexpected I/O response");
    check(faults_seen.size() == 0, "no unexpected fault record");
`ifndef TSP_GATE_LEVEL
    $display("replay waits: %0d on an MSHR, %0d behind an older request of the set", waits_on_mshr,
             waits_on_set);
    check(waits_on_mshr > 0 && waits_on_set > 0, "replay paths reached");
`endif
    check(checked_cycles > 0, "control outputs sampled after reset");
    $display("control outputs checked on %0d cycles after reset", checked_cycles);
    $display("slice_smoke: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("slice_smoke failed");
    $finish;
  end

  initial begin
    #2000000;
    $display("slice_smoke: %0d passed, %0d failed (cycle watchdog)", passed, failed + 1);
    $error("watchdog");
    $finish;
  end

endmodule
