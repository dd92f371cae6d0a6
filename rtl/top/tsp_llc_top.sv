// ============================================================================
// tsp_llc_top.sv : Transept last-level cache top
// ============================================================================

`include "tsp_assert.svh"

module tsp_llc_top
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
  import tsp_ctrl_pkg::*;
(
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    // mesh, one set per slice
    input  logic          [   NUM_SLICES-1:0]                     mesh_req_valid_i,
    output logic          [   NUM_SLICES-1:0]                     mesh_req_ready_o,
    input  tsp_req_msg_t  [   NUM_SLICES-1:0]                     mesh_req_i,
    input  logic          [   NUM_SLICES-1:0]                     mesh_srsp_valid_i,
    output logic          [   NUM_SLICES-1:0]                     mesh_srsp_ready_o,
    input  tsp_srsp_msg_t [   NUM_SLICES-1:0]                     mesh_srsp_i,
    output logic          [   NUM_SLICES-1:0]                     mesh_dn_valid_o,
    input  logic          [   NUM_SLICES-1:0]                     mesh_dn_ready_i,
    output tsp_dn_msg_t   [   NUM_SLICES-1:0]                     mesh_dn_o,
    // AXI4 memory masters, indexed by port
    output logic          [NUM_MEM_PORTS-1:0]                     m_axi_awvalid_o,
    input  logic          [NUM_MEM_PORTS-1:0]                     m_axi_awready_i,
    output logic          [NUM_MEM_PORTS-1:0][  MEM_AXI_ID_W-1:0] m_axi_awid_o,
    output logic          [NUM_MEM_PORTS-1:0][          PA_W-1:0] m_axi_awaddr_o,
    output logic          [NUM_MEM_PORTS-1:0][               7:0] m_axi_awlen_o,
    output logic          [NUM_MEM_PORTS-1:0][               2:0] m_axi_awsize_o,
    output logic          [NUM_MEM_PORTS-1:0][               1:0] m_axi_awburst_o,
    output logic          [NUM_MEM_PORTS-1:0][               3:0] m_axi_awcache_o,
    output logic          [NUM_MEM_PORTS-1:0][               2:0] m_axi_awprot_o,
    output logic          [NUM_MEM_PORTS-1:0][               3:0] m_axi_awqos_o,
    output logic          [NUM_MEM_PORTS-1:0]                     m_axi_wvalid_o,
    input  logic          [NUM_MEM_PORTS-1:0]                     m_axi_wready_i,
    output logic          [NUM_MEM_PORTS-1:0][    AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic          [NUM_MEM_PORTS-1:0][    AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic          [NUM_MEM_PORTS-1:0]                     m_axi_wlast_o,
    output logic          [NUM_MEM_PORTS-1:0][MEM_AXI_USER_W-1:0] m_axi_wuser_o,
    input  logic          [NUM_MEM_PORTS-1:0]                     m_axi_bvalid_i,
    output logic          [NUM_MEM_PORTS-1:0]                     m_axi_bready_o,
    input  logic          [NUM_MEM_PORTS-1:0][  MEM_AXI_ID_W-1:0] m_axi_bid_i,
    input  logic          [NUM_MEM_PORTS-1:0][               1:0] m_axi_bresp_i,
    output logic          [NUM_MEM_PORTS-1:0]                     m_axi_arvalid_o,
    input  logic          [NUM_MEM_PORTS-1:0]                     m_axi_arready_i,
    output logic          [NUM_MEM_PORTS-1:0][  MEM_AXI_ID_W-1:0] m_axi_arid_o,
    output logic          [NUM_MEM_PORTS-1:0][          PA_W-1:0] m_axi_araddr_o,
    output logic          [NUM_MEM_PORTS-1:0][               7:0] m_axi_arlen_o,
    output logic          [NUM_MEM_PORTS-1:0][               2:0] m_axi_arsize_o,
    output logic          [NUM_MEM_PORTS-1:0][               1:0] m_axi_arburst_o,
    output logic          [NUM_MEM_PORTS-1:0][               3:0] m_axi_arcache_o,
    output logic          [NUM_MEM_PORTS-1:0][               2:0] m_axi_arprot_o,
    output logic          [NUM_MEM_PORTS-1:0][               3:0] m_axi_arqos_o,
    input  logic          [NUM_MEM_PORTS-1:0]                     m_axi_rvalid_i,
    output logic          [NUM_MEM_PORTS-1:0]                     m_axi_rready_o,
    input  logic          [NUM_MEM_PORTS-1:0][  MEM_AXI_ID_W-1:0] m_axi_rid_i,
    input  logic          [NUM_MEM_PORTS-1:0][    AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic          [NUM_MEM_PORTS-1:0][               1:0] m_axi_rresp_i,
    input  logic          [NUM_MEM_PORTS-1:0]                     m_axi_rlast_i,
    input  logic          [NUM_MEM_PORTS-1:0][MEM_AXI_USER_W-1:0] m_axi_ruser_i,
    // AXI4 I/O slave
    input  logic                                                  s_axi_awvalid_i,
    output logic                                                  s_axi_awready_o,
    input  logic          [  IO_AXI_ID_W-1:0]                     s_axi_awid_i,
    input  logic          [         PA_W-1:0]                     s_axi_awaddr_i,
    input  logic          [              7:0]                     s_axi_awlen_i,
    input  logic          [              2:0]                     s_axi_awsize_i,
    input  logic          [              1:0]                     s_axi_awburst_i,
    input  logic          [IO_AXI_USER_W-1:0]                     s_axi_awuser_i,
    input  logic                                                  s_axi_wvalid_i,
    output logic                                                  s_axi_wready_o,
    input  logic          [   AXI_DATA_W-1:0]                     s_axi_wdata_i,
    input  logic          [   AXI_STRB_W-1:0]                     s_axi_wstrb_i,
    input  logic                                                  s_axi_wlast_i,
    output logic                                                  s_axi_bvalid_o,
    input  logic                                                  s_axi_bready_i,
    output logic          [  IO_AXI_ID_W-1:0]                     s_axi_bid_o,
    output logic          [              1:0]                     s_axi_bresp_o,
    input  logic                                                  s_axi_arvalid_i,
    output logic                                                  s_axi_arready_o,
    input  logic          [  IO_AXI_ID_W-1:0]                     s_axi_arid_i,
    input  logic          [         PA_W-1:0]                     s_axi_araddr_i,
    input  logic          [              7:0]                     s_axi_arlen_i,
    input  logic          [              2:0]                     s_axi_arsize_i,
    input  logic          [              1:0]                     s_axi_arburst_i,
    input  logic          [IO_AXI_USER_W-1:0]                     s_axi_aruser_i,
    output logic                                                  s_axi_rvalid_o,
    input  logic                                                  s_axi_rready_i,
    output logic          [  IO_AXI_ID_W-1:0]                     s_axi_rid_o,
    output logic          [   AXI_DATA_W-1:0]                     s_axi_rdata_o,
    output logic          [              1:0]                     s_axi_rresp_o,
    output logic                                                  s_axi_rlast_o,
    output tsp_poison_t                                           s_axi_ruser_o,
    // APB4
    input  logic                                                  psel_i,
    input  logic                                                  penable_i,
    input  logic                                                  pwrite_i,
    input  logic          [   APB_ADDR_W-1:0]                     paddr_i,
    input  logic          [   APB_DATA_W-1:0]                     pwdata_i,
    input  logic          [              3:0]                     pstrb_i,
    input  logic          [              2:0]                     pprot_i,
    output logic                                                  pready_o,
    output logic          [   APB_DATA_W-1:0]                     prdata_o,
    output logic                                                  pslverr_o,
    output logic                                                  irq_o
);

  // ==========================================================================
  // Reset and initialization
  // ==========================================================================

  /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
  logic                  rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic [NUM_SLICES-1:0] slice_init_done;
  logic                  tt_init_done;
  logic                  init_done_q;

  tsp_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if ((&slice_init_done) && tt_init_done) begin
      init_done_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Mesh ports
  // ==========================================================================

  logic [NUM_SLICES-1:0] slice_req_valid;
  logic [NUM_SLICES-1:0] slice_req_ready;
  logic [NUM_SLICES-1:0] slice_srsp_valid;
  logic [NUM_SLICES-1:0] slice_srsp_ready;
  logic [NUM_SLICES-1:0] slice_dn_valid;
  logic [NUM_SLICES-1:0] slice_dn_ready;

  assign slice_req_valid   = mesh_req_valid_i & {NUM_SLICES{init_done_q}};
  assign mesh_req_ready_o  = slice_req_ready & {NUM_SLICES{init_done_q}};
  assign slice_srsp_valid  = mesh_srsp_valid_i & {NUM_SLICES{init_done_q}};
  assign mesh_srsp_ready_o = slice_srsp_ready & {NUM_SLICES{init_done_q}};
  assign mesh_dn_valid_o   = slice_dn_valid & {NUM_SLICES{init_done_q}};
  assign slice_dn_ready    = mesh_dn_ready_i & {NUM_SLICES{init_done_q}};

  // ==========================================================================
  // Slices
  // ==========================================================================

  logic            [NUM_SLICES-1:0]                 io_req_valid;
  logic            [NUM_SLICES-1:0]                 io_req_ready;
  tsp_io_req_t     [NUM_SLICES-1:0]                 io_req;
  logic            [NUM_SLICES-1:0]                 io_rsp_valid;
  logic            [NUM_SLICES-1:0]                 io_rsp_ready;
  tsp_io_rsp_t     [NUM_SLICES-1:0]                 io_rsp;
  logic            [NUM_SLICES-1:0]                 tt_lookup_valid;
  logic            [NUM_SLICES-1:0]                 tt_lookup_ready;
  tsp_tt_lookup_t  [NUM_SLICES-1:0]                 tt_lookup;
  logic            [NUM_SLICES-1:0]                 tt_answer_valid;
  logic            [NUM_SLICES-1:0]                 tt_answer_ready;
  tsp_tt_answer_t  [NUM_SLICES-1:0]                 tt_answer;
  logic            [NUM_SLICES-1:0]                 mem_rd_valid;
  logic            [NUM_SLICES-1:0]                 mem_rd_ready;
  tsp_mem_rd_req_t [NUM_SLICES-1:0]                 mem_rd;
  logic            [NUM_SLICES-1:0]                 mem_rd_rsp_valid;
  tsp_mem_rd_rsp_t [NUM_SLICES-1:0]                 mem_rd_rsp;
  logic            [NUM_SLICES-1:0]                 mem_wr_valid;
  logic            [NUM_SLICES-1:0]                 mem_wr_ready;
  tsp_mem_wr_req_t [NUM_SLICES-1:0]                 mem_wr;
  logic            [NUM_SLICES-1:0]                 mem_wr_rsp_valid;
  tsp_mem_wr_rsp_t [NUM_SLICES-1:0]                 mem_wr_rsp;
  logic            [NUM_SLICES-1:0]                 fault_valid;
  logic            [NUM_SLICES-1:0]                 fault_ready;
  tsp_fault_t      [NUM_SLICES-1:0]                 fault;
  /* verilator lint_off UNUSEDSIGNAL */  // FAULT_LOST adds the count, which the pulse only flags
  logic            [NUM_SLICES-1:0]                 fault_lost;
  /* verilator lint_on UNUSEDSIGNAL */
  tsp_fault_lost_t [NUM_SLICES-1:0]                 fault_lost_count;
  logic            [NUM_SLICES-1:0]                 trk_lookup_valid;
  tsp_page_t                                        trk_lookup_page;
  logic            [NUM_SLICES-1:0]                 trk_rsp_valid;
  logic            [NUM_SLICES-1:0]                 trk_rsp_found;
  tsp_trk_counts_t [NUM_SLICES-1:0]                 trk_rsp_counts;
  logic            [NUM_SLICES-1:0]                 trk_rd_valid;
  tsp_trk_addr_t                                    trk_rd_addr;
  tsp_trk_word_t   [NUM_SLICES-1:0]                 trk_rd_data;
  tsp_usage_row_t  [NUM_SLICES-1:0]                 snap_usage;
  logic            [NUM_SLICES-1:0]                 mon_rd_valid;
  tsp_mon_addr_t                                    mon_rd_addr;
  logic            [NUM_SLICES-1:0][          31:0] mon_rd_data;
  logic            [ NUM_PARTS-1:0][NUM_COLORS-1:0] part_mask;
  logic                                             snapshot;

  logic            [NUM_SLICES-1:0]                 mig_valid;
  logic            [NUM_SLICES-1:0]                 mig_ready;
  tsp_mig_op_t     [NUM_SLICES-1:0]                 mig_op;
  logic            [NUM_SLICES-1:0]                 mig_rsp_valid;
  logic            [NUM_SLICES-1:0]                 mig_rsp_ready;
  tsp_mig_rsp_t    [NUM_SLICES-1:0]                 mig_rsp;
  logic            [NUM_SLICES-1:0]                 mig_fwd_valid;
  logic            [NUM_SLICES-1:0]                 mig_fwd_ready;
  tsp_mig_fwd_t                                     mig_fwd;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_slice
    tsp_slice u_slice (
        .clk_i             (clk_i),
        .rst_ni            (rst_n),
        .slice_id_i        (tsp_slice_id_t'(k)),
        .init_done_o       (slice_init_done[k]),
        .req_valid_i       (slice_req_valid[k]),
        .req_ready_o       (slice_req_ready[k]),
        .req_i             (mesh_req_i[k]),
        .srsp_valid_i      (slice_srsp_valid[k]),
        .srsp_ready_o      (slice_srsp_ready[k]),
        .srsp_i            (mesh_srsp_i[k]),
        .dn_valid_o        (slice_dn_valid[k]),
        .dn_ready_i        (slice_dn_ready[k]),
        .dn_o              (mesh_dn_o[k]),
        .io_req_valid_i    (io_req_valid[k]),
        .io_req_ready_o    (io_req_ready[k]),
        .io_req_i          (io_req[k]),
        .io_rsp_valid_o    (io_rsp_valid[k]),
        .io_rsp_ready_i    (io_rsp_ready[k]),
        .io_rsp_o          (io_rsp[k]),
        .tt_lookup_valid_o (tt_lookup_valid[k]),
        .tt_lookup_ready_i (tt_lookup_ready[k]),
        .tt_lookup_o       (tt_lookup[k]),
        .tt_answer_valid_i (tt_answer_valid[k]),
        .tt_answer_ready_o (tt_answer_ready[k]),
        .tt_answer_i       (tt_answer[k]),
        .mem_rd_valid_o    (mem_rd_valid[k]),
        .mem_rd_ready_i    (mem_rd_ready[k]),
        .mem_rd_o          (mem_rd[k]),
        .mem_rd_rsp_valid_i(mem_rd_rsp_valid[k]),
        .mem_rd_rsp_i      (mem_rd_rsp[k]),
        .mem_wr_valid_o    (mem_wr_valid[k]),
        .mem_wr_ready_i    (mem_wr_ready[k]),
        .mem_wr_o          (mem_wr[k]),
        .mem_wr_rsp_valid_i(mem_wr_rsp_valid[k]),
        .mem_wr_rsp_i      (mem_wr_rsp[k]),
        .mig_valid_i       (mig_valid[k]),
        .mig_ready_o       (mig_ready[k]),
        .mig_i             (mig_op[k]),
        .mig_rsp_valid_o   (mig_rsp_valid[k]),
        .mig_rsp_ready_i   (mig_rsp_ready[k]),
        .mig_rsp_o         (mig_rsp[k]),
        .mig_fwd_valid_i   (mig_fwd_valid[k]),
        .mig_fwd_ready_o   (mig_fwd_ready[k]),
        .mig_fwd_i         (mig_fwd),
        .part_mask_i       (part_mask),
        .snapshot_i        (snapshot),
        .mon_rd_valid_i    (mon_rd_valid[k]),
        .mon_rd_addr_i     (mon_rd_addr),
        .mon_rd_data_o     (mon_rd_data[k]),
        .fault_valid_o     (fault_valid[k]),
        .fault_ready_i     (fault_ready[k]),
        .fault_o           (fault[k]),
        .fault_lost_o      (fault_lost[k]),
        .fault_lost_count_o(fault_lost_count[k]),
        .trk_lookup_valid_i(trk_lookup_valid[k]),
        .trk_lookup_page_i (trk_lookup_page),
        .trk_rsp_valid_o   (trk_rsp_valid[k]),
        .trk_rsp_found_o   (trk_rsp_found[k]),
        .trk_rsp_counts_o  (trk_rsp_counts[k]),
        .trk_rd_valid_i    (trk_rd_valid[k]),
        .trk_rd_addr_i     (trk_rd_addr),
        .trk_rd_data_o     (trk_rd_data[k]),
        .snap_usage_o      (snap_usage[k])
    );
  end

  // ==========================================================================
  // Memory masters
  // ==========================================================================

  for (genvar p = 0; p < NUM_MEM_PORTS; p++) begin : g_port
    localparam int unsigned FIRST = p * SLICES_PER_PORT;

    tsp_mem_master u_mem_master (
        .clk_i          (clk_i),
        .rst_ni         (rst_n),
        .init_done_i    (init_done_q),
        .rd_valid_i     (mem_rd_valid[FIRST+:SLICES_PER_PORT]),
        .rd_ready_o     (mem_rd_ready[FIRST+:SLICES_PER_PORT]),
        .rd_i           (mem_rd[FIRST+:SLICES_PER_PORT]),
        .rd_rsp_valid_o (mem_rd_rsp_valid[FIRST+:SLICES_PER_PORT]),
        .rd_rsp_o       (mem_rd_rsp[FIRST+:SLICES_PER_PORT]),
        .wr_valid_i     (mem_wr_valid[FIRST+:SLICES_PER_PORT]),
        .wr_ready_o     (mem_wr_ready[FIRST+:SLICES_PER_PORT]),
        .wr_i           (mem_wr[FIRST+:SLICES_PER_PORT]),
        .wr_rsp_valid_o (mem_wr_rsp_valid[FIRST+:SLICES_PER_PORT]),
        .wr_rsp_o       (mem_wr_rsp[FIRST+:SLICES_PER_PORT]),
        .m_axi_awvalid_o(m_axi_awvalid_o[p]),
        .m_axi_awready_i(m_axi_awready_i[p]),
        .m_axi_awid_o   (m_axi_awid_o[p]),
        .m_axi_awaddr_o (m_axi_awaddr_o[p]),
        .m_axi_awlen_o  (m_axi_awlen_o[p]),
        .m_axi_awsize_o (m_axi_awsize_o[p]),
        .m_axi_awburst_o(m_axi_awburst_o[p]),
        .m_axi_awcache_o(m_axi_awcache_o[p]),
        .m_axi_awprot_o (m_axi_awprot_o[p]),
        .m_axi_awqos_o  (m_axi_awqos_o[p]),
        .m_axi_wvalid_o (m_axi_wvalid_o[p]),
        .m_axi_wready_i (m_axi_wready_i[p]),
        .m_axi_wdata_o  (m_axi_wdata_o[p]),
        .m_axi_wstrb_o  (m_axi_wstrb_o[p]),
        .m_axi_wlast_o  (m_axi_wlast_o[p]),
        .m_axi_wuser_o  (m_axi_wuser_o[p]),
        .m_axi_bvalid_i (m_axi_bvalid_i[p]),
        .m_axi_bready_o (m_axi_bready_o[p]),
        .m_axi_bid_i    (m_axi_bid_i[p]),
        .m_axi_bresp_i  (m_axi_bresp_i[p]),
        .m_axi_arvalid_o(m_axi_arvalid_o[p]),
        .m_axi_arready_i(m_axi_arready_i[p]),
        .m_axi_arid_o   (m_axi_arid_o[p]),
        .m_axi_araddr_o (m_axi_araddr_o[p]),
        .m_axi_arlen_o  (m_axi_arlen_o[p]),
        .m_axi_arsize_o (m_axi_arsize_o[p]),
        .m_axi_arburst_o(m_axi_arburst_o[p]),
        .m_axi_arcache_o(m_axi_arcache_o[p]),
        .m_axi_arprot_o (m_axi_arprot_o[p]),
        .m_axi_arqos_o  (m_axi_arqos_o[p]),
        .m_axi_rvalid_i (m_axi_rvalid_i[p]),
        .m_axi_rready_o (m_axi_rready_o[p]),
        .m_axi_rid_i    (m_axi_rid_i[p]),
        .m_axi_rdata_i  (m_axi_rdata_i[p]),
        .m_axi_rresp_i  (m_axi_rresp_i[p]),
        .m_axi_rlast_i  (m_axi_rlast_i[p]),
        .m_axi_ruser_i  (m_axi_ruser_i[p])
    );
  end

  // ==========================================================================
  // Translation table
  // ==========================================================================

  logic               tt_io_req_valid;
  logic               tt_io_req_ready;
  tsp_pa_page_t       tt_io_req_page;
  logic               tt_io_rsp_valid;
  logic               tt_io_rsp_moving;
  logic               tt_io_rsp_err;
  tsp_color_t         tt_io_rsp_color;
  logic               tt_cmd_valid;
  logic               tt_cmd_ready;
  logic               tt_cmd_permit;
  tsp_pa_page_t       tt_cmd_page;
  logic               tt_cmd_permitted;
  logic               tt_cmd_rsp_valid;
  logic               tt_cmd_rsp_present;
  logic               tt_cmd_rsp_moving;
  logic               tt_cmd_rsp_err;
  tsp_color_t         tt_cmd_rsp_color;
  logic               tt_fault_valid;
  logic               tt_fault_ready;
  tsp_fault_t         tt_fault;

  logic               tt_upd_valid;
  logic               tt_upd_ready;
  tsp_tt_update_t     tt_upd;
  logic               tt_upd_rsp_valid;
  tsp_tt_update_rsp_t tt_upd_rsp;

  tsp_tt u_tt (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .init_done_o        (tt_init_done),
      .core_valid_i       (tt_lookup_valid),
      .core_ready_o       (tt_lookup_ready),
      .core_lookup_i      (tt_lookup),
      .core_answer_valid_o(tt_answer_valid),
      .core_answer_ready_i(tt_answer_ready),
      .core_answer_o      (tt_answer),
      .io_req_valid_i     (tt_io_req_valid),
      .io_req_ready_o     (tt_io_req_ready),
      .io_req_page_i      (tt_io_req_page),
      .io_rsp_valid_o     (tt_io_rsp_valid),
      .io_rsp_moving_o    (tt_io_rsp_moving),
      .io_rsp_err_o       (tt_io_rsp_err),
      .io_rsp_color_o     (tt_io_rsp_color),
      .cmd_valid_i        (tt_cmd_valid),
      .cmd_ready_o        (tt_cmd_ready),
      .cmd_permit_i       (tt_cmd_permit),
      .cmd_page_i         (tt_cmd_page),
      .cmd_permitted_i    (tt_cmd_permitted),
      .cmd_rsp_valid_o    (tt_cmd_rsp_valid),
      .cmd_rsp_present_o  (tt_cmd_rsp_present),
      .cmd_rsp_moving_o   (tt_cmd_rsp_moving),
      .cmd_rsp_err_o      (tt_cmd_rsp_err),
      .cmd_rsp_color_o    (tt_cmd_rsp_color),
      .upd_valid_i        (tt_upd_valid),
      .upd_ready_o        (tt_upd_ready),
      .upd_i              (tt_upd),
      .upd_rsp_valid_o    (tt_upd_rsp_valid),
      .upd_rsp_o          (tt_upd_rsp),
      .fault_valid_o      (tt_fault_valid),
      .fault_ready_i      (tt_fault_ready),
      .fault_o            (tt_fault)
  );

  // ==========================================================================
  // I/O bridge
  // ==========================================================================

  logic                            io_fault_valid;
  logic                            io_fault_ready;
  tsp_fault_t                      io_fault;
  logic                            rename_valid;
  logic                            rename_ready;
  tsp_slice_id_t                   rename_slice;
  logic          [  MIG_CTX_W-1:0] rename_ctx;
  logic          [NUM_MIG_CTX-1:0] rename_ack;
  logic                            s_axi_awready;
  logic                            s_axi_wready;
  logic                            s_axi_arready;

  assign s_axi_awready_o = s_axi_awready && init_done_q;
  assign s_axi_wready_o  = s_axi_wready && init_done_q;
  assign s_axi_arready_o = s_axi_arready && init_done_q;

  tsp_io_bridge u_io_bridge (
      .clk_i          (clk_i),
      .rst_ni         (rst_n),
      .init_done_i    (init_done_q),
      .s_axi_awvalid_i(s_axi_awvalid_i && init_done_q),
      .s_axi_awready_o(s_axi_awready),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awuser_i (s_axi_awuser_i),
      .s_axi_wvalid_i (s_axi_wvalid_i && init_done_q),
      .s_axi_wready_o (s_axi_wready),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_arvalid_i(s_axi_arvalid_i && init_done_q),
      .s_axi_arready_o(s_axi_arready),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_aruser_i (s_axi_aruser_i),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .s_axi_rid_o    (s_axi_rid_o),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .s_axi_rlast_o  (s_axi_rlast_o),
      .s_axi_ruser_o  (s_axi_ruser_o),
      .tt_req_valid_o (tt_io_req_valid),
      .tt_req_ready_i (tt_io_req_ready),
      .tt_req_page_o  (tt_io_req_page),
      .tt_rsp_valid_i (tt_io_rsp_valid),
      .tt_rsp_moving_i(tt_io_rsp_moving),
      .tt_rsp_err_i   (tt_io_rsp_err),
      .tt_rsp_color_i (tt_io_rsp_color),
      .rename_valid_i (rename_valid),
      .rename_ready_o (rename_ready),
      .rename_slice_i (rename_slice),
      .rename_ctx_i   (rename_ctx),
      .rename_ack_o   (rename_ack),
      .io_req_valid_o (io_req_valid),
      .io_req_ready_i (io_req_ready),
      .io_req_o       (io_req),
      .io_rsp_valid_i (io_rsp_valid),
      .io_rsp_ready_o (io_rsp_ready),
      .io_rsp_i       (io_rsp),
      .fault_valid_o  (io_fault_valid),
      .fault_ready_i  (io_fault_ready),
      .fault_o        (io_fault)
  );

  // ==========================================================================
  // Control
  // ==========================================================================

  logic                              snapshot_pulse;
  logic                       [31:0] token_rate;
  logic                       [31:0] token_depth;
  /* verilator lint_off UNUSEDSIGNAL */  // the advisor reads its weights inside the control block
  logic                       [31:0] adv_weights;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              mig_cmd_valid;
  logic                              mig_cmd_ready;
  tsp_ctrl_pkg::tsp_mig_cmd_t        mig_cmd;
  logic                              mig_cpl_valid;
  logic                              mig_cpl_ready;
  tsp_ctrl_pkg::tsp_cpl_t            mig_cpl;

  tsp_ctrl u_ctrl (
      .clk_i               (clk_i),
      .rst_ni              (rst_n),
      .init_done_i         (init_done_q),
      .psel_i              (psel_i),
      .penable_i           (penable_i),
      .pwrite_i            (pwrite_i),
      .paddr_i             (paddr_i),
      .pwdata_i            (pwdata_i),
      .pstrb_i             (pstrb_i),
      .pprot_i             (pprot_i),
      .pready_o            (pready_o),
      .prdata_o            (prdata_o),
      .pslverr_o           (pslverr_o),
      .irq_o               (irq_o),
      .slice_fault_valid_i (fault_valid),
      .slice_fault_ready_o (fault_ready),
      .slice_fault_i       (fault),
      .slice_fault_lost_i  (fault_lost_count),
      .tt_fault_valid_i    (tt_fault_valid),
      .tt_fault_ready_o    (tt_fault_ready),
      .tt_fault_i          (tt_fault),
      .io_fault_valid_i    (io_fault_valid),
      .io_fault_ready_o    (io_fault_ready),
      .io_fault_i          (io_fault),
      .tt_cmd_valid_o      (tt_cmd_valid),
      .tt_cmd_ready_i      (tt_cmd_ready),
      .tt_cmd_permit_o     (tt_cmd_permit),
      .tt_cmd_page_o       (tt_cmd_page),
      .tt_cmd_permitted_o  (tt_cmd_permitted),
      .tt_cmd_rsp_valid_i  (tt_cmd_rsp_valid),
      .tt_cmd_rsp_present_i(tt_cmd_rsp_present),
      .tt_cmd_rsp_moving_i (tt_cmd_rsp_moving),
      .tt_cmd_rsp_err_i    (tt_cmd_rsp_err),
      .tt_cmd_rsp_color_i  (tt_cmd_rsp_color),
      .trk_lookup_valid_o  (trk_lookup_valid),
      .trk_lookup_page_o   (trk_lookup_page),
      .trk_rsp_valid_i     (trk_rsp_valid),
      .trk_rsp_found_i     (trk_rsp_found),
      .trk_rsp_counts_i    (trk_rsp_counts),
      .trk_rd_valid_o      (trk_rd_valid),
      .trk_rd_addr_o       (trk_rd_addr),
      .trk_rd_data_i       (trk_rd_data),
      .usage_i             (snap_usage),
      .mig_cmd_valid_o     (mig_cmd_valid),
      .mig_cmd_ready_i     (mig_cmd_ready),
      .mig_cmd_o           (mig_cmd),
      .mig_cpl_valid_i     (mig_cpl_valid),
      .mig_cpl_ready_o     (mig_cpl_ready),
      .mig_cpl_i           (mig_cpl),
      .mon_rd_valid_o      (mon_rd_valid),
      .mon_rd_addr_o       (mon_rd_addr),
      .mon_rd_data_i       (mon_rd_data),
      .part_mask_o         (part_mask),
      .snapshot_o          (snapshot_pulse),
      .token_rate_o        (token_rate),
      .token_depth_o       (token_depth),
      .adv_weights_o       (adv_weights)
  );

  assign snapshot = snapshot_pulse;

  // ==========================================================================
  // Migration engine
  // ==========================================================================

  tsp_mig_engine u_mig_engine (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .cmd_valid_i       (mig_cmd_valid),
      .cmd_ready_o       (mig_cmd_ready),
      .cmd_i             (mig_cmd),
      .cpl_valid_o       (mig_cpl_valid),
      .cpl_ready_i       (mig_cpl_ready),
      .cpl_o             (mig_cpl),
      .token_rate_i      (token_rate),
      .token_depth_i     (token_depth),
      .mig_valid_o       (mig_valid),
      .mig_ready_i       (mig_ready),
      .mig_o             (mig_op),
      .mig_rsp_valid_i   (mig_rsp_valid),
      .mig_rsp_ready_o   (mig_rsp_ready),
      .mig_rsp_i         (mig_rsp),
      .mig_fwd_valid_o   (mig_fwd_valid),
      .mig_fwd_ready_i   (mig_fwd_ready),
      .mig_fwd_o         (mig_fwd),
      .tt_upd_valid_o    (tt_upd_valid),
      .tt_upd_ready_i    (tt_upd_ready),
      .tt_upd_o          (tt_upd),
      .tt_upd_rsp_valid_i(tt_upd_rsp_valid),
      .tt_upd_rsp_i      (tt_upd_rsp),
      .rename_valid_o    (rename_valid),
      .rename_ready_i    (rename_ready),
      .rename_slice_o    (rename_slice),
      .rename_ctx_o      (rename_ctx),
      .rename_ack_i      (rename_ack)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(InitDoneStays_A, init_done_q |=> init_done_q, clk_i, rst_n)
  `TSP_ASSERT(InitDoneAfterUnits_A, init_done_q |-> (&slice_init_done) && tt_init_done, clk_i,
              rst_n)
  `TSP_ASSERT(
      NothingBeforeInit_A,
      !init_done_q |-> !(|{mesh_req_ready_o, mesh_srsp_ready_o, mesh_dn_valid_o, m_axi_arvalid_o, m_axi_awvalid_o, m_axi_wvalid_o, m_axi_rready_o, m_axi_bready_o, s_axi_awready_o, s_axi_wready_o, s_axi_arready_o}),
      clk_i, rst_n)
  `TSP_ASSERT_KNOWN(InitDoneKnown_A, init_done_q, clk_i, rst_n)
  `TSP_ASSERT_KNOWN(MeshValidKnown_A, {mesh_req_valid_i, mesh_srsp_valid_i, mesh_dn_ready_i},
                    clk_i, rst_n)

endmodule
