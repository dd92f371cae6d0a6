// ============================================================================
// tb_top.sv : top-level testbench around tsp_llc_top
// ============================================================================

module tb_top;
  import tsp_pkg::*;
  import tsp_tb_pkg::*;
  import tsp_tests_pkg::*;

  logic clk;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tsp_tb_if tb_if (.clk(clk));

  // ==========================================================================
  // Design
  // ==========================================================================
  tsp_llc_top u_dut (
    .clk_i             (clk),
    .rst_ni            (tb_if.rst_n),
    .mesh_req_valid_i  (tb_if.mesh_req_valid),
    .mesh_req_ready_o  (tb_if.mesh_req_ready),
    .mesh_req_i        (tb_if.mesh_req),
    .mesh_srsp_valid_i (tb_if.mesh_srsp_valid),
    .mesh_srsp_ready_o (tb_if.mesh_srsp_ready),
    .mesh_srsp_i       (tb_if.mesh_srsp),
    .mesh_dn_valid_o   (tb_if.mesh_dn_valid),
    .mesh_dn_ready_i   (tb_if.mesh_dn_ready),
    .mesh_dn_o         (tb_if.mesh_dn),
    .m_axi_awvalid_o   (tb_if.m_awvalid),
    .m_axi_awready_i   (tb_if.m_awready),
    .m_axi_awid_o      (tb_if.m_awid),
    .m_axi_awaddr_o    (tb_if.m_awaddr),
    .m_axi_awlen_o     (tb_if.m_awlen),
    .m_axi_awsize_o    (tb_if.m_awsize),
    .m_axi_awburst_o   (tb_if.m_awburst),
    .m_axi_awcache_o   (tb_if.m_awcache),
    .m_axi_awprot_o    (tb_if.m_awprot),
    .m_axi_awqos_o     (tb_if.m_awqos),
    .m_axi_wvalid_o    (tb_if.m_wvalid),
    .m_axi_wready_i    (tb_if.m_wready),
    .m_axi_wdata_o     (tb_if.m_wdata),
    .m_axi_wstrb_o     (tb_if.m_wstrb),
    .m_axi_wlast_o     (tb_if.m_wlast),
    .m_axi_wuser_o     (tb_if.m_wuser),
    .m_axi_bvalid_i    (tb_if.m_bvalid),
    .m_axi_bready_o    (tb_if.m_bready),
    .m_axi_bid_i       (tb_if.m_bid),
    .m_axi_bresp_i     (tb_if.m_bresp),
    .m_axi_arvalid_o   (tb_if.m_arvalid),
    .m_axi_arready_i   (tb_if.m_arready),
    .m_axi_arid_o      (tb_if.m_arid),
    .m_axi_araddr_o    (tb_if.m_araddr),
    .m_axi_arlen_o     (tb_if.m_arlen),
    .m_axi_arsize_o    (tb_if.m_arsize),
    .m_axi_arburst_o   (tb_if.m_arburst),
    .m_axi_arcache_o   (tb_if.m_arcache),
    .m_axi_arprot_o    (tb_if.m_arprot),
    .m_axi_arqos_o     (tb_if.m_arqos),
    .m_axi_rvalid_i    (tb_if.m_rvalid),
    .m_axi_rready_o    (tb_if.m_rready),
    .m_axi_rid_i       (tb_if.m_rid),
    .m_axi_rdata_i     (tb_if.m_rdata),
    .m_axi_rresp_i     (tb_if.m_rresp),
    .m_axi_rlast_i     (tb_if.m_rlast),
    .m_axi_ruser_i     (tb_if.m_ruser),
    .s_axi_awvalid_i   (tb_if.s_awvalid),
    .s_axi_awready_o   (tb_if.s_awready),
    .s_axi_awid_i      (tb_if.s_awid),
    .s_axi_awaddr_i    (tb_if.s_awaddr),
    .s_axi_awlen_i     (tb_if.s_awlen),
    .s_axi_awsize_i    (tb_if.s_awsize),
    .s_axi_awburst_i   (tb_if.s_awburst),
    .s_axi_awuser_i    (tb_if.s_awuser),
    .s_axi_wvalid_i    (tb_if.s_wvalid),
    .s_axi_wready_o    (tb_if.s_wready),
    .s_axi_wdata_i     (tb_if.s_wdata),
    .s_axi_wstrb_i     (tb_if.s_wstrb),
    .s_axi_wlast_i     (tb_if.s_wlast),
    .s_axi_bvalid_o    (tb_if.s_bvalid),
    .s_axi_bready_i    (tb_if.s_bready),
    .s_axi_bid_o       (tb_if.s_bid),
    .s_axi_bresp_o     (tb_if.s_bresp),
    .s_axi_arvalid_i   (tb_if.s_arvalid),
    .s_axi_arready_o   (tb_if.s_arready),
    .s_axi_arid_i      (tb_if.s_arid),
    .s_axi_araddr_i    (tb_if.s_araddr),
    .s_axi_arlen_i     (tb_if.s_arlen),
    .s_axi_arsize_i    (tb_if.s_arsize),
    .s_axi_arburst_i   (tb_if.s_arburst),
    .s_axi_aruser_i    (tb_if.s_aruser),
    .s_axi_rvalid_o    (tb_if.s_rvalid),
    .s_axi_rready_i    (tb_if.s_rready),
    .s_axi_rid_o       (tb_if.s_rid),
    .s_axi_rdata_o     (tb_if.s_rdata),
    .s_axi_rresp_o     (tb_if.s_rresp),
    .s_axi_rlast_o     (tb_if.s_rlast),
    .s_axi_ruser_o     (tb_if.s_ruser),
    .psel_i            (tb_if.psel),
    .penable_i         (tb_if.penable),
    .pwrite_i          (tb_if.pwrite),
    .paddr_i           (tb_if.paddr),
    .pwdata_i          (tb_if.pwdata),
    .pstrb_i           (tb_if.pstrb),
    .pprot_i           (tb_if.pprot),
    .pready_o          (tb_if.pready),
    .prdata_o          (tb_if.prdata),
    .pslverr_o         (tb_if.pslverr),
    .irq_o             (tb_if.irq)
  );

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    tsp_env  env;
    tsp_test test;
    string   name;
    // a falling reset edge before the first clock edge, whatever the start state
    tb_if.rst_n = 1'b1;
    #1;
    tb_if.rst_n = 1'b0;
    env = new(tb_if);
    env.drive_idle();
    if (!$value$plusargs("TEST=%s", name)) name = "smoke";
    tsp_log::trace_moves = $test$plusargs("MIG_TRACE");
    test = tsp_tests_pkg::create_test(name, env);
    if (test == null) begin
      $display("unknown test %s", name);
      $display("0 passed, 1 failed");
      $fatal(1, "unknown test");
    end
    $display("test %s", name);
    fork
      env.run();
    join_none
    test.run();
    env.finish();
  end
endmodule
