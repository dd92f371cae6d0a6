// ============================================================================
// tb_mem_master.sv : memory master unit test
// ============================================================================

module tb_mem_master;
  import tsp_pkg::*;

  localparam int unsigned N = SLICES_PER_PORT;
  localparam int unsigned RANDOM_CYCLES = 30000;
  localparam int unsigned FAIR_CYCLES = 2000;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam int unsigned MAX_LATENCY = 40;

  typedef logic [MEM_AXI_ID_W-1:0] axi_id_t;

  logic clk;
  logic rst_n;
  logic init_done;
  int   passed;
  int   failed;
  int   cycle;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // PA of a line name, written from the name layout: {name[47:20], name[55:48], name[11:6], 6'b0}
  function automatic tsp_pa_t expected_pa(tsp_line_t line);
    logic [55:0] name;
    name = {line, 6'b0};
    return {name[47:20], name[55:48], name[11:6], 6'b0};
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic            [             N-1:0] rd_valid;
  logic            [             N-1:0] rd_ready;
  tsp_mem_rd_req_t [             N-1:0] rd_req;
  logic            [             N-1:0] rd_rsp_valid;
  tsp_mem_rd_rsp_t [             N-1:0] rd_rsp;
  logic            [             N-1:0] wr_valid;
  logic            [             N-1:0] wr_ready;
  tsp_mem_wr_req_t [             N-1:0] wr_req;
  logic            [             N-1:0] wr_rsp_valid;
  tsp_mem_wr_rsp_t [             N-1:0] wr_rsp;

  logic                                 awvalid;
  logic                                 awready;
  axi_id_t                              awid;
  tsp_pa_t                              awaddr;
  logic            [               7:0] awlen;
  logic            [               2:0] awsize;
  logic            [               1:0] awburst;
  logic            [               3:0] awcache;
  logic            [               2:0] awprot;
  logic            [               3:0] awqos;
  logic                                 wvalid;
  logic                                 wready;
  logic            [    AXI_DATA_W-1:0] wdata;
  logic            [    AXI_STRB_W-1:0] wstrb;
  logic                                 wlast;
  logic            [MEM_AXI_USER_W-1:0] wuser;
  logic                                 bvalid;
  logic                                 bready;
  axi_id_t                              bid;
  logic            [               1:0] bresp;
  logic                                 arvalid;
  logic                                 arready;
  axi_id_t                              arid;
  tsp_pa_t                              araddr;
  logic            [               7:0] arlen;
  logic            [               2:0] arsize;
  logic            [               1:0] arburst;
  logic            [               3:0] arcache;
  logic            [               2:0] arprot;
  logic            [               3:0] arqos;
  logic                                 rvalid;
  logic                                 rready;
  axi_id_t                              rid;
  logic            [    AXI_DATA_W-1:0] rdata;
  logic            [               1:0] rresp;
  logic                                 rlast;
  logic            [MEM_AXI_USER_W-1:0] ruser;

  tsp_mem_master u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .init_done_i    (init_done),
      .rd_valid_i     (rd_valid),
      .rd_ready_o     (rd_ready),
      .rd_i           (rd_req),
      .rd_rsp_valid_o (rd_rsp_valid),
      .rd_rsp_o       (rd_rsp),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_i           (wr_req),
      .wr_rsp_valid_o (wr_rsp_valid),
      .wr_rsp_o       (wr_rsp),
      .m_axi_awvalid_o(awvalid),
      .m_axi_awready_i(awready),
      .m_axi_awid_o   (awid),
      .m_axi_awaddr_o (awaddr),
      .m_axi_awlen_o  (awlen),
      .m_axi_awsize_o (awsize),
      .m_axi_awburst_o(awburst),
      .m_axi_awcache_o(awcache),
      .m_axi_awprot_o (awprot),
      .m_axi_awqos_o  (awqos),
      .m_axi_wvalid_o (wvalid),
      .m_axi_wready_i (wready),
      .m_axi_wdata_o  (wdata),
      .m_axi_wstrb_o  (wstrb),
      .m_axi_wlast_o  (wlast),
      .m_axi_wuser_o  (wuser),
      .m_axi_bvalid_i (bvalid),
      .m_axi_bready_o (bready),
      .m_axi_bid_i    (bid),
      .m_axi_bresp_i  (bresp),
      .m_axi_arvalid_o(arvalid),
      .m_axi_arready_i(arready),
      .m_axi_arid_o   (arid),
      .m_axi_araddr_o (araddr),
      .m_axi_arlen_o  (arlen),
      .m_axi_arsize_o (arsize),
      .m_axi_arburst_o(arburst),
      .m_axi_arcache_o(arcache),
      .m_axi_arprot_o (arprot),
      .m_axi_arqos_o  (arqos),
      .m_axi_rvalid_i (rvalid),
      .m_axi_rready_o (rready),
      .m_axi_rid_i    (rid),
      .m_axi_rdata_i  (rdata),
      .m_axi_rresp_i  (rresp),
      .m_axi_rlast_i  (rlast),
      .m_axi_ruser_i  (ruser)
  );

  // ==========================================================================
  // Test state
  // ==========================================================================

  int              request_percent;
  int              ready_percent;
  int              max_latency;

  // slice side: entries in use and what each request carried
  bit              rd_busy         [       N] [NUM_MSHR];
  bit              wr_busy         [       N] [ NUM_WBB];
  tsp_pa_t         rd_expect_addr  [axi_id_t];
  tsp_pa_t         wr_expect_addr  [axi_id_t];
  tsp_line_data_t  wr_expect_data  [axi_id_t];
  tsp_poison_t     wr_expect_pois  [axi_id_t];

  // memory side: responses owed and what the slice should then see
  axi_id_t         rd_owed         [       $];
  int              rd_owed_due     [       $];
  axi_id_t         wr_owed         [       $];
  int              wr_owed_due     [       $];
  axi_id_t         aw_order        [       $];
  tsp_line_data_t  w_data_order    [       $];
  tsp_poison_t     w_pois_order    [       $];
  int              aw_seen;
  int              w_seen;
  tsp_mem_rd_rsp_t rd_rsp_expect   [axi_id_t];
  tsp_mem_wr_rsp_t wr_rsp_expect   [axi_id_t];

  // fairness bookkeeping
  int              rd_waited       [       N];
  int              wr_waited       [       N];
  int              rd_grant_log    [       $];
  int              wr_grant_log    [       $];
  int              reads_done;
  int              writes_done;
  int              rd_errors_seen;
  int              wr_errors_seen;
  int              poisoned_seen;

  // directed lines for the PA rebuild, with the expected PA worked out by hand
  localparam tsp_line_t DIRECTED_LINE = tsp_line_t'({8'h5A, 28'h1234567, 8'hC3, 6'h2A});
  localparam tsp_pa_t DIRECTED_PA = 48'h1234_5675_AA80;
  bit directed_sent;

  function automatic int pick_free(input bit busy[NUM_MSHR], input int count);
    int start;
    start = $urandom_range(count - 1);
    for (int k = 0; k < count; k++) begin
      if (!busy[(start+k)%count]) return (start + k) % count;
    end
    return -1;
  endfunction

  function automatic tsp_line_t random_line();
    return tsp_line_t'({$urandom(), $urandom()});
  endfunction

  function automatic tsp_line_data_t random_data();
    tsp_line_data_t value;
    for (int k = 0; k < LINE_BITS / 32; k++) value[k*32+:32] = $urandom();
    return value;
  endfunction

  function automatic logic [1:0] random_resp();
    int pick;
    pick = $urandom_range(9);
    if (pick == 0) return 2'b10;
    if (pick == 1) return 2'b11;
    return 2'b00;
  endfunction

  // ==========================================================================
  // Slice drivers and response checks
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n && init_done) begin
      // accepted requests and the fairness bound (at most N-1 others go first)
      for (int s = 0; s < N; s++) begin
        if (rd_valid[s] && rd_ready[s]) begin
          rd_grant_log.push_back(s);
          rd_waited[s] = 0;
        end else if (rd_valid[s] && (|(rd_valid & rd_ready))) begin
          rd_waited[s]++;
          check(rd_waited[s] < N, $sformatf(
                "read of slice %0d passed over %0d times", s, rd_waited[s]));
        end
        if (wr_valid[s] && wr_ready[s]) begin
          wr_grant_log.push_back(s);
          wr_waited[s] = 0;
        end else if (wr_valid[s] && (|(wr_valid & wr_ready))) begin
          wr_waited[s]++;
          check(wr_waited[s] < N, $sformatf(
                "write of slice %0d passed over %0d times", s, wr_waited[s]));
        end
      end
      check($countones(rd_valid & rd_ready) <= 1, "more than one read taken in a cycle");
      check($countones(wr_valid & wr_ready) <= 1, "more than one write taken in a cycle");

      // responses at the slices
      for (int s = 0; s < N; s++) begin
        if (rd_rsp_valid[s]) begin
          axi_id_t id;
          id = axi_id_t'({s[1:0], rd_rsp[s].id});
          if (rd_rsp_expect.exists(id)) begin
            check(rd_rsp[s] == rd_rsp_expect[id], $sformatf("read response %0h differs", id));
            if (rd_rsp[s].err) rd_errors_seen++;
            if (rd_rsp[s].poison != '0) poisoned_seen++;
            rd_rsp_expect.delete(id);
            rd_busy[s][rd_rsp[s].id] = 1'b0;
            reads_done++;
          end else begin
            check(1'b0, $sformatf("read response to slice %0d entry %0d never sent", s, rd_rsp[s].id
                  ));
          end
        end
        if (wr_rsp_valid[s]) begin
          axi_id_t id;
          id = axi_id_t'({s[1:0], wr_rsp[s].id});
          if (wr_rsp_expect.exists(id)) begin
            check(wr_rsp[s] == wr_rsp_expect[id], $sformatf("write response %0h differs", id));
            if (wr_rsp[s].err) wr_errors_seen++;
            wr_rsp_expect.delete(id);
            wr_busy[s][wr_rsp[s].id] = 1'b0;
            writes_done++;
          end else begin
            check(1'b0, $sformatf(
                  "write response to slice %0d entry %0d never sent", s, wr_rsp[s].id));
          end
        end
      end

      // new requests; valid holds until taken
      for (int s = 0; s < N; s++) begin
        if (!rd_valid[s] || rd_ready[s]) begin
          int entry;
          entry = pick_free(rd_busy[s], NUM_MSHR);
          if (entry >= 0 && $urandom_range(99) < request_percent) begin
            tsp_mem_rd_req_t req;
            req.id   = tsp_mshr_id_t'(entry);
            req.line = random_line();
            if (!directed_sent && s == 2) begin
              req.line = DIRECTED_LINE;
              directed_sent = 1'b1;
            end
            rd_busy[s][entry] = 1'b1;
            rd_expect_addr[axi_id_t'({s[1:0], req.id})] = expected_pa(req.line);
            if (req.line == DIRECTED_LINE) begin
              check(expected_pa(req.line) == DIRECTED_PA, "hand-worked PA of the directed line");
            end
            rd_req[s]   <= req;
            rd_valid[s] <= 1'b1;
          end else begin
            rd_valid[s] <= 1'b0;
          end
        end
        if (!wr_valid[s] || wr_ready[s]) begin
          int entry;
          entry = pick_free(wr_busy[s], NUM_WBB);
          if (entry >= 0 && $urandom_range(99) < request_percent) begin
            tsp_mem_wr_req_t req;
            axi_id_t id;
            req.id             = tsp_wbb_id_t'(entry);
            req.line           = random_line();
            req.poison         = ($urandom_range(3) == 0) ? tsp_poison_t'($urandom()) : '0;
            req.data           = random_data();
            id                 = axi_id_t'({s[1:0], req.id});
            wr_busy[s][entry]  = 1'b1;
            wr_expect_addr[id] = expected_pa(req.line);
            wr_expect_data[id] = req.data;
            wr_expect_pois[id] = req.poison;
            wr_req[s]   <= req;
            wr_valid[s] <= 1'b1;
          end else begin
            wr_valid[s] <= 1'b0;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Memory model
  // ==========================================================================

  always @(posedge clk) begin
    if (rst_n) begin
      check(!(arvalid || awvalid || wvalid) || init_done, "request before init");

      // read address
      if (arvalid && arready) begin
        check(
            {arlen, arsize, arburst, arcache, arprot, arqos} ==
              {8'd0, 3'd6, 2'b01, 4'b0011, 3'd0, 4'd0},
            "AR attributes");
        if (rd_expect_addr.exists(arid)) begin
          check(araddr == rd_expect_addr[arid], $sformatf(
                "AR %0h address %h expected %h", arid, araddr, rd_expect_addr[arid]));
          if (rd_expect_addr[arid] == DIRECTED_PA) begin
            check(araddr == DIRECTED_PA, "directed line address");
          end
          rd_expect_addr.delete(arid);
          rd_owed.push_back(arid);
          rd_owed_due.push_back(cycle + $urandom_range(max_latency));
        end else begin
          check(1'b0, $sformatf("AR with ID %0h that no slice sent", arid));
        end
      end

      // write address and data in order
      if (awvalid && awready) begin
        check(
            {awlen, awsize, awburst, awcache, awprot, awqos} ==
              {8'd0, 3'd6, 2'b01, 4'b0011, 3'd0, 4'd0},
            "AW attributes");
        if (wr_expect_addr.exists(awid)) begin
          check(awaddr == wr_expect_addr[awid], $sformatf("AW %0h address", awid));
          wr_expect_addr.delete(awid);
        end else begin
          check(1'b0, $sformatf("AW with ID %0h that no slice sent", awid));
        end
        aw_order.push_back(awid);
        aw_seen++;
      end
      if (wvalid && wready) begin
        w_seen++;
        check(w_seen <= aw_seen + 1, "W beat sent before the AW of an earlier beat");
        check(aw_seen >= w_seen || awvalid, "W beat sent before its AW was presented");
        check(wlast && (wstrb == '1), "W last and strobes");
        w_data_order.push_back(wdata);
        w_pois_order.push_back(wuser);
      end
      // pair W beats with AW addresses in order
      while (aw_order.size() != 0 && w_data_order.size() != 0) begin
        axi_id_t id;
        id = aw_order.pop_front();
        check(w_data_order.pop_front() == wr_expect_data[id], $sformatf("W data of %0h", id));
        check(w_pois_order.pop_front() == wr_expect_pois[id], $sformatf("W poison of %0h", id));
        wr_owed.push_back(id);
        wr_owed_due.push_back(cycle + $urandom_range(max_latency));
      end

      // read data, out of order
      if (!rvalid || rready) begin
        rvalid <= 1'b0;
        if (rd_owed.size() != 0 && $urandom_range(99) < ready_percent) begin
          int pick;
          pick = $urandom_range(rd_owed.size() - 1);
          if (rd_owed_due[pick] <= cycle) begin
            tsp_mem_rd_rsp_t expect_rsp;
            axi_id_t id;
            logic [1:0] resp;
            logic [MEM_AXI_USER_W-1:0] poison;
            tsp_line_data_t data;
            id     = rd_owed[pick];
            resp   = random_resp();
            poison = ($urandom_range(3) == 0) ? MEM_AXI_USER_W'($urandom()) : '0;
            data   = random_data();
            rd_owed.delete(pick);
            rd_owed_due.delete(pick);
            expect_rsp.id     = id[MSHR_ID_W-1:0];
            expect_rsp.err    = (resp == 2'b10) || (resp == 2'b11);
            expect_rsp.poison = poison;
            expect_rsp.data   = data;
            rd_rsp_expect[id] = expect_rsp;
            rvalid <= 1'b1;
            rid    <= id;
            rresp  <= resp;
            ruser  <= poison;
            rdata  <= data;
            rlast  <= 1'b1;
          end
        end
      end

      // write responses, out of order
      if (!bvalid || bready) begin
        bvalid <= 1'b0;
        if (wr_owed.size() != 0 && $urandom_range(99) < ready_percent) begin
          int pick;
          pick = $urandom_range(wr_owed.size() - 1);
          if (wr_owed_due[pick] <= cycle) begin
            tsp_mem_wr_rsp_t expect_rsp;
            axi_id_t id;
            logic [1:0] resp;
            id   = wr_owed[pick];
            resp = random_resp();
            wr_owed.delete(pick);
            wr_owed_due.delete(pick);
            expect_rsp.id     = id[WBB_ID_W-1:0];
            expect_rsp.err    = (resp == 2'b10) || (resp == 2'b11);
            wr_rsp_expect[id] = expect_rsp;
            bvalid <= 1'b1;
            bid    <= id;
            bresp  <= resp;
          end
        end
      end

      arready <= ($urandom_range(99) < ready_percent);
      awready <= ($urandom_range(99) < ready_percent);
      wready  <= ($urandom_range(99) < ready_percent);
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    cycle = 0;
    passed = 0;
    failed = 0;
    request_percent = 40;
    ready_percent = 70;
    max_latency = MAX_LATENCY;
    directed_sent = 1'b0;
    reads_done = 0;
    writes_done = 0;
    rd_errors_seen = 0;
    wr_errors_seen = 0;
    poisoned_seen = 0;
    aw_seen = 0;
    w_seen = 0;
    rst_n = 1'b0;
    init_done = 1'b0;
    rd_valid = '0;
    wr_valid = '0;
    rd_req = '0;
    wr_req = '0;
    arready = 1'b0;
    awready = 1'b0;
    wready = 1'b0;
    rvalid = 1'b0;
    bvalid = 1'b0;
    rid = '0;
    bid = '0;
    rresp = '0;
    bresp = '0;
    rdata = '0;
    ruser = '0;
    rlast = 1'b0;
    for (int s = 0; s < N; s++) begin
      rd_waited[s] = 0;
      wr_waited[s] = 0;
      for (int e = 0; e < NUM_MSHR; e++) rd_busy[s][e] = 1'b0;
      for (int e = 0; e < NUM_WBB; e++) wr_busy[s][e] = 1'b0;
    end
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (5) @(posedge clk);
    check(!rready && !bready, "R and B not accepted before init");
    init_done <= 1'b1;
    @(posedge clk);

    // random traffic with back-pressure, errors and poison
    repeat (RANDOM_CYCLES) @(posedge clk);

    // drain, then a saturated run: every slice always requests, memory always ready
    request_percent = 0;
    repeat (300) @(posedge clk);
    request_percent = 100;
    ready_percent = 100;
    max_latency = 0;
    repeat (200) @(posedge clk);
    rd_grant_log.delete();
    wr_grant_log.delete();
    repeat (FAIR_CYCLES) @(posedge clk);
    begin
      int rotations_rd;
      int rotations_wr;
      rotations_rd = 0;
      rotations_wr = 0;
      for (int k = 1; k < rd_grant_log.size(); k++) begin
        if (rd_grant_log[k] == (rd_grant_log[k-1] + 1) % N) rotations_rd++;
      end
      for (int k = 1; k < wr_grant_log.size(); k++) begin
        if (wr_grant_log[k] == (wr_grant_log[k-1] + 1) % N) rotations_wr++;
      end
      check(rd_grant_log.size() > FAIR_CYCLES / 2, $sformatf(
            "saturated reads took %0d of %0d cycles", rd_grant_log.size(), FAIR_CYCLES));
      check(wr_grant_log.size() > FAIR_CYCLES / 2, $sformatf(
            "saturated writes took %0d of %0d cycles", wr_grant_log.size(), FAIR_CYCLES));
      check(rotations_rd == rd_grant_log.size() - 1, $sformatf(
            "read grants out of rotation %0d of %0d", rotations_rd, rd_grant_log.size()));
      check(rotations_wr == wr_grant_log.size() - 1, $sformatf(
            "write grants out of rotation %0d of %0d", rotations_wr, wr_grant_log.size()));
    end

    // drain
    request_percent = 0;
    repeat (400) @(posedge clk);
    check(rd_rsp_expect.size() == 0 && rd_owed.size() == 0 && rd_expect_addr.size() == 0,
          "reads left over");
    check(wr_rsp_expect.size() == 0 && wr_owed.size() == 0 && wr_expect_addr.size() == 0,
          "writes left over");
    check(directed_sent, "directed line sent");
    check(rd_errors_seen > 0 && wr_errors_seen > 0 && poisoned_seen > 0,
          "errors and poison exercised");
    $display("reads %0d, writes %0d, read errors %0d, write errors %0d, poisoned reads %0d",
             reads_done, writes_done, rd_errors_seen, wr_errors_seen, poisoned_seen);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_mem_master failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_mem_master timed out");
  end

endmodule
