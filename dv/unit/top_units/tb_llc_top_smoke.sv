// ============================================================================
// tb_llc_top_smoke.sv : top wiring smoke test
// ============================================================================

module tb_llc_top_smoke;
  import tsp_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 20000;
  localparam int unsigned RESPONSE_TIMEOUT = 400;
  localparam logic [15:0] ADDR_STATUS = 16'h0004;
  localparam logic [15:0] ADDR_CMD_ARG0 = 16'h0060;
  localparam logic [15:0] ADDR_CMD_PUSH = 16'h006C;
  localparam logic [15:0] ADDR_CPL0 = 16'h0070;
  localparam logic [15:0] ADDR_CPL1 = 16'h0074;
  localparam logic [15:0] ADDR_CPL_POP = 16'h0078;

  logic clk;
  logic rst_n;
  int   passed;
  int   failed;
  int   cycle;
  int   release_cycle;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input bit ok, input string what);
    if (ok) passed++;
    else begin
      failed++;
      if (failed < 20) $display("FAIL %0t: %s", $time, what);
    end
  endtask

  // PA of a line name: {name[47:20], name[55:48], name[11:6]}
  function automatic logic [47:0] expected_pa(tsp_line_t line);
    logic [55:0] name;
    name = {line, 6'b0};
    return {name[47:20], name[55:48], name[11:6], 6'b0};
  endfunction

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic          [   NUM_SLICES-1:0]                     mesh_req_valid;
  logic          [   NUM_SLICES-1:0]                     mesh_req_ready;
  tsp_req_msg_t  [   NUM_SLICES-1:0]                     mesh_req;
  logic          [   NUM_SLICES-1:0]                     mesh_srsp_valid;
  logic          [   NUM_SLICES-1:0]                     mesh_srsp_ready;
  tsp_srsp_msg_t [   NUM_SLICES-1:0]                     mesh_srsp;
  logic          [   NUM_SLICES-1:0]                     mesh_dn_valid;
  logic          [   NUM_SLICES-1:0]                     mesh_dn_ready;
  tsp_dn_msg_t   [   NUM_SLICES-1:0]                     mesh_dn;

  logic          [NUM_MEM_PORTS-1:0]                     awvalid;
  logic          [NUM_MEM_PORTS-1:0]                     awready;
  logic          [NUM_MEM_PORTS-1:0][  MEM_AXI_ID_W-1:0] awid;
  logic          [NUM_MEM_PORTS-1:0][          PA_W-1:0] awaddr;
  logic          [NUM_MEM_PORTS-1:0][               7:0] awlen;
  logic          [NUM_MEM_PORTS-1:0][               2:0] awsize;
  logic          [NUM_MEM_PORTS-1:0][               1:0] awburst;
  logic          [NUM_MEM_PORTS-1:0][               3:0] awcache;
  logic          [NUM_MEM_PORTS-1:0][               2:0] awprot;
  logic          [NUM_MEM_PORTS-1:0][               3:0] awqos;
  logic          [NUM_MEM_PORTS-1:0]                     wvalid;
  logic          [NUM_MEM_PORTS-1:0]                     wready;
  logic          [NUM_MEM_PORTS-1:0][    AXI_DATA_W-1:0] wdata;
  logic          [NUM_MEM_PORTS-1:0][    AXI_STRB_W-1:0] wstrb;
  logic          [NUM_MEM_PORTS-1:0]                     wlast;
  logic          [NUM_MEM_PORTS-1:0][MEM_AXI_USER_W-1:0] wuser;
  logic          [NUM_MEM_PORTS-1:0]                     bvalid;
  logic          [NUM_MEM_PORTS-1:0]                     bready;
  logic          [NUM_MEM_PORTS-1:0][  MEM_AXI_ID_W-1:0] bid;
  logic          [NUM_MEM_PORTS-1:0][               1:0] bresp;
  logic          [NUM_MEM_PORTS-1:0]                     arvalid;
  logic          [NUM_MEM_PORTS-1:0]                     arready;
  logic          [NUM_MEM_PORTS-1:0][  MEM_AXI_ID_W-1:0] arid;
  logic          [NUM_MEM_PORTS-1:0][          PA_W-1:0] araddr;
  logic          [NUM_MEM_PORTS-1:0][               7:0] arlen;
  logic          [NUM_MEM_PORTS-1:0][               2:0] arsize;
  logic          [NUM_MEM_PORTS-1:0][               1:0] arburst;
  logic          [NUM_MEM_PORTS-1:0][               3:0] arcache;
  logic          [NUM_MEM_PORTS-1:0][               2:0] arprot;
  logic          [NUM_MEM_PORTS-1:0][               3:0] arqos;
  logic          [NUM_MEM_PORTS-1:0]                     rvalid;
  logic          [NUM_MEM_PORTS-1:0]                     rready;
  logic          [NUM_MEM_PORTS-1:0][  MEM_AXI_ID_W-1:0] rid;
  logic          [NUM_MEM_PORTS-1:0][    AXI_DATA_W-1:0] rdata;
  logic          [NUM_MEM_PORTS-1:0][               1:0] rresp;
  logic          [NUM_MEM_PORTS-1:0]                     rlast;
  logic          [NUM_MEM_PORTS-1:0][MEM_AXI_USER_W-1:0] ruser;

  logic                                                  s_awready;
  logic                                                  s_wready;
  logic                                                  s_bvalid;
  logic          [  IO_AXI_ID_W-1:0]                     s_bid;
  logic          [              1:0]                     s_bresp;
  logic                                                  s_arready;
  logic                                                  s_rvalid;
  logic          [  IO_AXI_ID_W-1:0]                     s_rid;
  logic          [   AXI_DATA_W-1:0]                     s_rdata;
  logic          [              1:0]                     s_rresp;
  logic                                                  s_rlast;
  tsp_poison_t                                           s_ruser;

  logic                                                  psel;
  logic                                                  penable;
  logic                                                  pwrite;
  logic          [             15:0]                     paddr;
  logic          [             31:0]                     pwdata;
  logic                                                  pready;
  logic          [             31:0]                     prdata;
  logic                                                  pslverr;
  logic                                                  irq;

  tsp_llc_top u_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .mesh_req_valid_i (mesh_req_valid),
      .mesh_req_ready_o (mesh_req_ready),
      .mesh_req_i       (mesh_req),
      .mesh_srsp_valid_i(mesh_srsp_valid),
      .mesh_srsp_ready_o(mesh_srsp_ready),
      .mesh_srsp_i      (mesh_srsp),
      .mesh_dn_valid_o  (mesh_dn_valid),
      .mesh_dn_ready_i  (mesh_dn_ready),
      .mesh_dn_o        (mesh_dn),
      .m_axi_awvalid_o  (awvalid),
      .m_axi_awready_i  (awready),
      .m_axi_awid_o     (awid),
      .m_axi_awaddr_o   (awaddr),
      .m_axi_awlen_o    (awlen),
      .m_axi_awsize_o   (awsize),
      .m_axi_awburst_o  (awburst),
      .m_axi_awcache_o  (awcache),
      .m_axi_awprot_o   (awprot),
      .m_axi_awqos_o    (awqos),
      .m_axi_wvalid_o   (wvalid),
      .m_axi_wready_i   (wready),
      .m_axi_wdata_o    (wdata),
      .m_axi_wstrb_o    (wstrb),
      .m_axi_wlast_o    (wlast),
      .m_axi_wuser_o    (wuser),
      .m_axi_bvalid_i   (bvalid),
      .m_axi_bready_o   (bready),
      .m_axi_bid_i      (bid),
      .m_axi_bresp_i    (bresp),
      .m_axi_arvalid_o  (arvalid),
      .m_axi_arready_i  (arready),
      .m_axi_arid_o     (arid),
      .m_axi_araddr_o   (araddr),
      .m_axi_arlen_o    (arlen),
      .m_axi_arsize_o   (arsize),
      .m_axi_arburst_o  (arburst),
      .m_axi_arcache_o  (arcache),
      .m_axi_arprot_o   (arprot),
      .m_axi_arqos_o    (arqos),
      .m_axi_rvalid_i   (rvalid),
      .m_axi_rready_o   (rready),
      .m_axi_rid_i      (rid),
      .m_axi_rdata_i    (rdata),
      .m_axi_rresp_i    (rresp),
      .m_axi_rlast_i    (rlast),
      .m_axi_ruser_i    (ruser),
      .s_axi_awvalid_i  (1'b0),
      .s_axi_awready_o  (s_awready),
      .s_axi_awid_i     ('0),
      .s_axi_awaddr_i   ('0),
      .s_axi_awlen_i    ('0),
      .s_axi_awsize_i   ('0),
      .s_axi_awburst_i  ('0),
      .s_axi_awuser_i   ('0),
      .s_axi_wvalid_i   (1'b0),
      .s_axi_wready_o   (s_wready),
      .s_axi_wdata_i    ('0),
      .s_axi_wstrb_i    ('0),
      .s_axi_wlast_i    (1'b0),
      .s_axi_bvalid_o   (s_bvalid),
      .s_axi_bready_i   (1'b1),
      .s_axi_bid_o      (s_bid),
      .s_axi_bresp_o    (s_bresp),
      .s_axi_arvalid_i  (1'b0),
      .s_axi_arready_o  (s_arready),
      .s_axi_arid_i     ('0),
      .s_axi_araddr_i   ('0),
      .s_axi_arlen_i    ('0),
      .s_axi_arsize_i   ('0),
      .s_axi_arburst_i  ('0),
      .s_axi_aruser_i   ('0),
      .s_axi_rvalid_o   (s_rvalid),
      .s_axi_rready_i   (1'b1),
      .s_axi_rid_o      (s_rid),
      .s_axi_rdata_o    (s_rdata),
      .s_axi_rresp_o    (s_rresp),
      .s_axi_rlast_o    (s_rlast),
      .s_axi_ruser_o    (s_ruser),
      .psel_i           (psel),
      .penable_i        (penable),
      .pwrite_i         (pwrite),
      .paddr_i          (paddr),
      .pwdata_i         (pwdata),
      .pstrb_i          (4'hF),
      .pprot_i          (3'd0),
      .pready_o         (pready),
      .prdata_o         (prdata),
      .pslverr_o        (pslverr),
      .irq_o            (irq)
  );

  // ==========================================================================
  // APB
  // ==========================================================================

  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] value,
                            output logic [31:0] data, output bit error);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= addr;
    pwdata  <= value;
    @(posedge clk);
    penable <= 1'b1;
    forever begin
      @(posedge clk);
      if (pready) break;
    end
    data  = prdata;
    error = pslverr;
    // one idle cycle, so the next access never assigns psel in the same time step
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data);
    bit error;
    apb_access(1'b0, addr, '0, data, error);
    check(!error, $sformatf("APB read of %h", addr));
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] value);
    bit error;
    logic [31:0] data;
    apb_access(1'b1, addr, value, data, error);
    check(!error, $sformatf("APB write of %h", addr));
  endtask

  // ==========================================================================
  // Mesh requests and memory
  // ==========================================================================

  task automatic send_req(input int slice, input tsp_req_msg_t message);
    mesh_req_valid[slice] <= 1'b1;
    mesh_req[slice]       <= message;
    forever begin
      @(posedge clk);
      if (mesh_req_valid[slice] && mesh_req_ready[slice]) break;
    end
    mesh_req_valid[slice] <= 1'b0;
  endtask

  task automatic wait_dn(input int slice, output tsp_dn_msg_t message, output bit seen);
    seen = 1'b0;
    for (int t = 0; t < RESPONSE_TIMEOUT; t++) begin
      @(posedge clk);
      if (mesh_dn_valid[slice] && mesh_dn_ready[slice]) begin
        message = mesh_dn[slice];
        seen = 1'b1;
        break;
      end
    end
  endtask

  // a line fill from memory: wait for AR on the slice's port, answer with data
  task automatic serve_read(input int slice, input tsp_line_t line, input tsp_line_data_t data,
                            input tsp_poison_t poison);
    int port;
    bit seen;
    port = slice / SLICES_PER_PORT;
    seen = 1'b0;
    for (int t = 0; t < RESPONSE_TIMEOUT; t++) begin
      @(posedge clk);
      if (arvalid[port] && arready[port]) begin
        seen = 1'b1;
        check(araddr[port] == expected_pa(line), $sformatf(
              "slice %0d AR address %h expected %h", slice, araddr[port], expected_pa(line)));
        check(arid[port][6:5] == 2'(slice % SLICES_PER_PORT), $sformatf(
              "slice %0d AR ID %h", slice, arid[port]));
        check(
            {arlen[port], arsize[port], arburst[port], arcache[port], arprot[port],
               arqos[port]} == {8'd0, 3'd6, 2'b01, 4'b0011, 3'd0, 4'd0},
            "AR attributes");
        rvalid[port] <= 1'b1;
        rid[port]    <= arid[port];
        rdata[port]  <= data;
        ruser[port]  <= poison;
        rresp[port]  <= 2'b00;
        rlast[port]  <= 1'b1;
        @(posedge clk);
        rvalid[port] <= 1'b0;
        break;
      end
    end
    check(seen, $sformatf("slice %0d sent no memory read", slice));
  endtask

  // ==========================================================================
  // Unknown values on the outputs
  // ==========================================================================

  localparam int unsigned CONTROL_BITS = 3 * NUM_SLICES + 6 * NUM_MEM_PORTS + 7;

  logic [CONTROL_BITS-1:0] controls;
  int                      known_cycles;
  int                      progress_cycles;

  assign controls = {mesh_req_ready, mesh_srsp_ready, mesh_dn_valid, awvalid, wvalid, bready,
                     arvalid, rready, s_awready, s_wready, s_bvalid, s_arready, s_rvalid, pready,
                     irq};

  // A netlist starts from unknown values, so every control output must be
  // known from the first edge after reset, and a message whenever its valid is.
  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      known_cycles++;
      if ($isunknown(controls)) check(1'b0, $sformatf("control outputs unknown: %b", controls));
      for (int k = 0; k < NUM_SLICES; k++) begin
        if (mesh_dn_valid[k] === 1'b1 && $isunknown(mesh_dn[k]))
          check(1'b0, $sformatf("slice %0d DN message unknown", k));
      end
      for (int p = 0; p < NUM_MEM_PORTS; p++) begin
        if (arvalid[p] === 1'b1 && $isunknown({arid[p], araddr[p], arlen[p], arsize[p], arburst[p]}))
          check(1'b0, $sformatf("port %0d AR unknown", p));
        if (awvalid[p] === 1'b1 && $isunknown({awid[p], awaddr[p], awlen[p], awsize[p], awburst[p]}))
          check(1'b0, $sformatf("port %0d AW unknown", p));
        if (wvalid[p] === 1'b1 && $isunknown({wstrb[p], wlast[p]}))
          check(1'b0, $sformatf("port %0d W unknown", p));
      end
      if (s_bvalid === 1'b1 && $isunknown({s_bid, s_bresp})) check(1'b0, "I/O B unknown");
      if (s_rvalid === 1'b1 && $isunknown({s_rid, s_rresp, s_rlast})) check(1'b0, "I/O R unknown");
      if (psel && penable && pready === 1'b1 && $isunknown({prdata, pslverr}))
        check(1'b0, "APB answer unknown");
    end
    if (progress_cycles > 0 && cycle % progress_cycles == 0)
      $display("%0t: cycle %0d, %0d passed, %0d failed", $time, cycle, passed, failed);
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================

  initial begin
    logic           [31:0] data;
    int                    init_cycles;
    bit                    seen;
    tsp_dn_msg_t           message;
    tsp_req_msg_t          request;
    tsp_line_t             line;
    tsp_line_data_t        fill;
    int                    slices      [4];

    passed = 0;
    failed = 0;
    known_cycles = 0;
    if (!$value$plusargs("PROGRESS=%d", progress_cycles)) progress_cycles = 0;
    rst_n = 1'b0;
    mesh_req_valid = '0;
    mesh_req = '0;
    mesh_srsp_valid = '0;
    mesh_srsp = '0;
    mesh_dn_ready = '1;
    awready = '1;
    wready = '1;
    arready = '1;
    bvalid = '0;
    bid = '0;
    bresp = '0;
    rvalid = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = '0;
    ruser = '0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    release_cycle = cycle;

    // initialization: nothing accepted, APB usable, INIT_DONE at the end
    repeat (20) @(posedge clk);
    apb_read(ADDR_STATUS, data);
    check(data[0] == 1'b0, "STATUS.INIT_DONE low during init");
    init_cycles = 0;
    request = '0;
    request.op = REQ_TT_LOOKUP;
    request.src = 4'd2;
    request.txn_id = 8'h22;
    mesh_req_valid[2] <= 1'b1;
    mesh_req[2] <= request;
    while (!mesh_req_ready[2]) begin
      @(posedge clk);
      init_cycles++;
      if (!mesh_req_ready[2]) begin
        check(
            !(|{mesh_srsp_ready, mesh_dn_valid, arvalid, awvalid, wvalid, rready, bready,
                  s_awready, s_wready, s_arready}),
            "port active during init");
      end
      if (init_cycles > 5000) break;
    end
    mesh_req_valid[2] <= 1'b0;
    // the table clears its 1,024 sets one per cycle after reset
    init_cycles = cycle - release_cycle;
    check(init_cycles >= 1024, $sformatf("init ended %0d cycles after reset", init_cycles));
    check(&mesh_srsp_ready, "SRSP accepted after init");
    apb_read(ADDR_STATUS, data);
    check(data[0] == 1'b1, "STATUS.INIT_DONE after init");
    // the lookup that waited through init is answered (page 0, color 0)
    wait_dn(2, message, seen);
    check(seen && message.op == DN_TT_RESP && message.txn_id == 8'h22 && message.color == 8'h00,
          "lookup held through init answered");
    repeat (50) @(posedge clk);

    $display("%0t: init done after %0d cycles", $time, init_cycles);

    // a miss per memory port, on names whose shadow differs from the color
    slices = '{0, 5, 10, 15};
    foreach (slices[i]) begin
      int k;
      k = slices[i];
      line = tsp_line_t'({8'h3C + 8'(k), 28'h0ABCDEF + 28'(k), 4'(k), 4'h9, 6'h15});
      for (int w = 0; w < LINE_BITS / 32; w++) fill[w*32+:32] = $urandom();
      request = '0;
      request.op = REQ_RD_SHARED;
      request.src = 4'(k);
      request.txn_id = 8'h40 + 8'(k);
      request.part = 4'd0;
      request.line = line;
      fork
        send_req(k, request);
        serve_read(k, line, fill, 8'h21);
      join
      wait_dn(k, message, seen);
      $display("%0t: miss on slice %0d answered %0d", $time, k, seen);
      check(seen, $sformatf("slice %0d gave no response", k));
      if (seen) begin
        check(
            message.op == DN_DATA && message.target == NUM_CORES'(1 << k) &&
              message.txn_id == 8'h40 + 8'(k) && message.grant == GRANT_E,
            $sformatf(
            "slice %0d response %0d target %h txn %h grant %0d",
            k,
            message.op,
            message.target,
            message.txn_id,
            message.grant
            ));
        check(message.data == fill && message.poison == 8'h21, $sformatf(
              "slice %0d data and poison", k));
      end
    end

    // TtLookup through a slice: an unmoved page answers its original color
    request = '0;
    request.op = REQ_TT_LOOKUP;
    request.src = 4'd7;
    request.txn_id = 8'h77;
    request.line = tsp_line_t'(42'h123_4567_89AB);
    send_req(7, request);
    wait_dn(7, message, seen);
    check(seen && message.op == DN_TT_RESP && message.txn_id == 8'h77 && message.color == 8'h26,
          $sformatf("TtLookup answer op %0d color %h", message.op, message.color));

    $display("%0t: TtLookup answered %0d", $time, seen);

    // TT_LOOKUP command through the control block
    apb_write(ADDR_CMD_ARG0, 32'h0004_56A7);
    apb_write(ADDR_CMD_PUSH, {16'd0, 8'h5E, 4'd0, 4'd2});
    data = '0;
    for (int t = 0; t < 50 && !data[31]; t++) apb_read(ADDR_CPL0, data);
    check(data[31] && data[19:16] == 4'd0 && data[11:8] == 4'd2 && data[7:0] == 8'h5E, $sformatf(
          "TT_LOOKUP completion %h", data));
    apb_read(ADDR_CPL1, data);
    check(data[8:0] == {1'b0, 8'hA7}, $sformatf("TT_LOOKUP result %h", data));
    apb_write(ADDR_CPL_POP, '0);

    check(known_cycles > 0, "control outputs sampled after reset");
    $display("%0t: control outputs checked on %0d cycles after reset", $time, known_cycles);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "tb_llc_top_smoke failed");
    $finish;
  end

  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("watchdog: %0d cycles", WATCHDOG_CYCLES);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "tb_llc_top_smoke timed out");
  end

endmodule
