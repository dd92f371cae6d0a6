// ============================================================================
// tsp_mem_master.sv : AXI4 memory master for four slices
// ============================================================================

`include "tsp_assert.svh"

module tsp_mem_master
  import tsp_pkg::*;
#(
    parameter int unsigned ADDR_FIFO_DEPTH = 2,
    parameter int unsigned DATA_FIFO_DEPTH = 2
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    input  logic                                  init_done_i,
    // slice reads
    input  logic            [SLICES_PER_PORT-1:0] rd_valid_i,
    output logic            [SLICES_PER_PORT-1:0] rd_ready_o,
    input  tsp_mem_rd_req_t [SLICES_PER_PORT-1:0] rd_i,
    output logic            [SLICES_PER_PORT-1:0] rd_rsp_valid_o,
    output tsp_mem_rd_rsp_t [SLICES_PER_PORT-1:0] rd_rsp_o,
    // slice writes
    input  logic            [SLICES_PER_PORT-1:0] wr_valid_i,
    output logic            [SLICES_PER_PORT-1:0] wr_ready_o,
    input  tsp_mem_wr_req_t [SLICES_PER_PORT-1:0] wr_i,
    output logic            [SLICES_PER_PORT-1:0] wr_rsp_valid_o,
    output tsp_mem_wr_rsp_t [SLICES_PER_PORT-1:0] wr_rsp_o,
    // AXI4 write address
    output logic                                  m_axi_awvalid_o,
    input  logic                                  m_axi_awready_i,
    output logic            [   MEM_AXI_ID_W-1:0] m_axi_awid_o,
    output tsp_pa_t                               m_axi_awaddr_o,
    output logic            [                7:0] m_axi_awlen_o,
    output logic            [                2:0] m_axi_awsize_o,
    output logic            [                1:0] m_axi_awburst_o,
    output logic            [                3:0] m_axi_awcache_o,
    output logic            [                2:0] m_axi_awprot_o,
    output logic            [                3:0] m_axi_awqos_o,
    // AXI4 write data
    output logic                                  m_axi_wvalid_o,
    input  logic                                  m_axi_wready_i,
    output logic            [     AXI_DATA_W-1:0] m_axi_wdata_o,
    output logic            [     AXI_STRB_W-1:0] m_axi_wstrb_o,
    output logic                                  m_axi_wlast_o,
    output logic            [ MEM_AXI_USER_W-1:0] m_axi_wuser_o,
    // AXI4 write response
    input  logic                                  m_axi_bvalid_i,
    output logic                                  m_axi_bready_o,
    input  logic            [   MEM_AXI_ID_W-1:0] m_axi_bid_i,
    input  logic            [                1:0] m_axi_bresp_i,
    // AXI4 read address
    output logic                                  m_axi_arvalid_o,
    input  logic                                  m_axi_arready_i,
    output logic            [   MEM_AXI_ID_W-1:0] m_axi_arid_o,
    output tsp_pa_t                               m_axi_araddr_o,
    output logic            [                7:0] m_axi_arlen_o,
    output logic            [                2:0] m_axi_arsize_o,
    output logic            [                1:0] m_axi_arburst_o,
    output logic            [                3:0] m_axi_arcache_o,
    output logic            [                2:0] m_axi_arprot_o,
    output logic            [                3:0] m_axi_arqos_o,
    // AXI4 read data
    input  logic                                  m_axi_rvalid_i,
    output logic                                  m_axi_rready_o,
    input  logic            [   MEM_AXI_ID_W-1:0] m_axi_rid_i,
    input  logic            [     AXI_DATA_W-1:0] m_axi_rdata_i,
    input  logic            [                1:0] m_axi_rresp_i,
    input  logic                                  m_axi_rlast_i,
    input  logic            [ MEM_AXI_USER_W-1:0] m_axi_ruser_i
);

  // ==========================================================================
  // Constants
  // ==========================================================================

  localparam int unsigned NUM_IDS = 1 << MEM_AXI_ID_W;
  localparam int unsigned PENDING_W = $clog2(DATA_FIFO_DEPTH + 1);

  localparam logic [7:0] AX_LEN = 8'd0;
  localparam logic [2:0] AX_SIZE = 3'd6;
  localparam logic [1:0] AX_BURST_INCR = 2'b01;
  localparam logic [3:0] AX_CACHE = 4'b0011;
  localparam logic [2:0] AX_PROT = 3'b000;
  localparam logic [3:0] AX_QOS = 4'd0;
  localparam logic [1:0] RESP_EXOKAY = 2'b01;
  localparam int unsigned ADDR_COUNT_W = $clog2(ADDR_FIFO_DEPTH + 1);

  typedef logic [MEM_AXI_ID_W-1:0] axi_id_t;
  typedef logic [SLICE_IN_PORT_W-1:0] slice_sel_t;

  typedef struct packed {
    axi_id_t id;
    tsp_pa_t addr;
  } addr_beat_t;

  typedef struct packed {
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } data_beat_t;

  function automatic tsp_pa_t line_address(tsp_line_t line);
    return {line_to_pa(line), LINE_OFFSET_W'(0)};
  endfunction

  // FIFO fill levels are not needed, as the FIFO readies carry the back-pressure
  /* verilator lint_off UNUSEDSIGNAL */
  logic       [   ADDR_COUNT_W-1:0] ar_count;
  logic       [   ADDR_COUNT_W-1:0] aw_count;
  logic       [      PENDING_W-1:0] w_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // ==========================================================================
  // Read requests
  // ==========================================================================

  logic       [SLICES_PER_PORT-1:0] rd_req;
  logic       [SLICES_PER_PORT-1:0] rd_grant;
  slice_sel_t                       rd_grant_idx;
  logic                             rd_push;
  logic                             ar_fifo_ready;
  addr_beat_t                       ar_beat_in;
  addr_beat_t                       ar_beat_out;

  assign rd_req          = rd_valid_i & {SLICES_PER_PORT{init_done_i}};
  assign rd_push         = (|rd_req) && ar_fifo_ready;
  assign rd_ready_o      = rd_grant & {SLICES_PER_PORT{ar_fifo_ready}};

  assign ar_beat_in.id   = {rd_grant_idx, rd_i[rd_grant_idx].id};
  assign ar_beat_in.addr = line_address(rd_i[rd_grant_idx].line);

  tsp_rr_arb #(
      .N(SLICES_PER_PORT)
  ) u_rd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_req),
      .accept_i   (rd_push),
      .grant_o    (rd_grant),
      .grant_idx_o(rd_grant_idx)
  );

  tsp_fifo #(
      .T    (addr_beat_t),
      .DEPTH(ADDR_FIFO_DEPTH)
  ) u_ar_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_push),
      .in_ready_o (ar_fifo_ready),
      .in_data_i  (ar_beat_in),
      .out_valid_o(m_axi_arvalid_o),
      .out_ready_i(m_axi_arready_i),
      .out_data_o (ar_beat_out),
      .count_o    (ar_count)
  );

  assign m_axi_arid_o    = ar_beat_out.id;
  assign m_axi_araddr_o  = ar_beat_out.addr;
  assign m_axi_arlen_o   = AX_LEN;
  assign m_axi_arsize_o  = AX_SIZE;
  assign m_axi_arburst_o = AX_BURST_INCR;
  assign m_axi_arcache_o = AX_CACHE;
  assign m_axi_arprot_o  = AX_PROT;
  assign m_axi_arqos_o   = AX_QOS;

  // ==========================================================================
  // Write requests
  // ==========================================================================

  logic       [SLICES_PER_PORT-1:0] wr_req;
  logic       [SLICES_PER_PORT-1:0] wr_grant;
  slice_sel_t                       wr_grant_idx;
  logic                             wr_push;
  logic                             aw_fifo_ready;
  logic                             w_fifo_ready;
  logic                             w_fifo_valid;
  addr_beat_t                       aw_beat_in;
  addr_beat_t                       aw_beat_out;
  data_beat_t                       w_beat_in;
  data_beat_t                       w_beat_out;

  assign wr_req           = wr_valid_i & {SLICES_PER_PORT{init_done_i}};
  assign wr_push          = (|wr_req) && aw_fifo_ready && w_fifo_ready;
  assign wr_ready_o       = wr_grant & {SLICES_PER_PORT{aw_fifo_ready && w_fifo_ready}};

  assign aw_beat_in.id    = {wr_grant_idx, wr_i[wr_grant_idx].id};
  assign aw_beat_in.addr  = line_address(wr_i[wr_grant_idx].line);
  assign w_beat_in.poison = wr_i[wr_grant_idx].poison;
  assign w_beat_in.data   = wr_i[wr_grant_idx].data;

  tsp_rr_arb #(
      .N(SLICES_PER_PORT)
  ) u_wr_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (wr_req),
      .accept_i   (wr_push),
      .grant_o    (wr_grant),
      .grant_idx_o(wr_grant_idx)
  );

  tsp_fifo #(
      .T    (addr_beat_t),
      .DEPTH(ADDR_FIFO_DEPTH)
  ) u_aw_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_push),
      .in_ready_o (aw_fifo_ready),
      .in_data_i  (aw_beat_in),
      .out_valid_o(m_axi_awvalid_o),
      .out_ready_i(m_axi_awready_i),
      .out_data_o (aw_beat_out),
      .count_o    (aw_count)
  );

  tsp_fifo #(
      .T    (data_beat_t),
      .DEPTH(DATA_FIFO_DEPTH)
  ) u_w_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_push),
      .in_ready_o (w_fifo_ready),
      .in_data_i  (w_beat_in),
      .out_valid_o(w_fifo_valid),
      .out_ready_i(m_axi_wready_i && m_axi_wvalid_o),
      .out_data_o (w_beat_out),
      .count_o    (w_count)
  );

  assign m_axi_awid_o    = aw_beat_out.id;
  assign m_axi_awaddr_o  = aw_beat_out.addr;
  assign m_axi_awlen_o   = AX_LEN;
  assign m_axi_awsize_o  = AX_SIZE;
  assign m_axi_awburst_o = AX_BURST_INCR;
  assign m_axi_awcache_o = AX_CACHE;
  assign m_axi_awprot_o  = AX_PROT;
  assign m_axi_awqos_o   = AX_QOS;

  // ==========================================================================
  // AW before W
  // ==========================================================================

  // A W beat is presented no earlier than its own AW. When memory takes a W
  // beat ahead of its AW, the next beat waits until that AW has gone.
  logic                 aw_fire;
  logic                 w_fire;
  logic [PENDING_W-1:0] w_owed_q;
  logic [PENDING_W-1:0] w_owed_d;
  logic                 w_ahead_q;
  logic                 w_ahead_d;

  assign aw_fire = m_axi_awvalid_o && m_axi_awready_i;
  assign w_fire  = m_axi_wvalid_o && m_axi_wready_i;

  always_comb begin
    w_owed_d  = w_owed_q;
    w_ahead_d = w_ahead_q;
    if (aw_fire && !w_fire) begin
      if (w_ahead_q) begin
        w_ahead_d = 1'b0;
      end else begin
        w_owed_d = w_owed_q + 1'b1;
      end
    end else if (w_fire && !aw_fire) begin
      if (w_owed_q != '0) begin
        w_owed_d = w_owed_q - 1'b1;
      end else begin
        w_ahead_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_owed_q  <= '0;
      w_ahead_q <= 1'b0;
    end else begin
      w_owed_q  <= w_owed_d;
      w_ahead_q <= w_ahead_d;
    end
  end

  assign m_axi_wvalid_o = w_fifo_valid && !w_ahead_q;
  assign m_axi_wdata_o  = w_beat_out.data;
  assign m_axi_wuser_o  = w_beat_out.poison;
  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = 1'b1;

  // ==========================================================================
  // Read data and write responses
  // ==========================================================================

  logic                                  r_fire;
  logic                                  b_fire;
  slice_sel_t                            r_slice;
  slice_sel_t                            b_slice;
  logic            [SLICES_PER_PORT-1:0] rd_rsp_valid_q;
  logic            [SLICES_PER_PORT-1:0] wr_rsp_valid_q;
  tsp_mshr_id_t    [SLICES_PER_PORT-1:0] rd_rsp_id_q;
  logic            [SLICES_PER_PORT-1:0] rd_rsp_err_q;
  tsp_poison_t                           rd_rsp_poison_q;
  tsp_line_data_t                        rd_rsp_data_q;
  tsp_mem_wr_rsp_t                       wr_rsp_q;

  assign m_axi_rready_o = init_done_i;
  assign m_axi_bready_o = init_done_i;
  assign r_fire         = m_axi_rvalid_i && m_axi_rready_o;
  assign b_fire         = m_axi_bvalid_i && m_axi_bready_o;
  assign r_slice        = m_axi_rid_i[MSHR_ID_W+:SLICE_IN_PORT_W];
  assign b_slice        = m_axi_bid_i[WBB_ID_W+:SLICE_IN_PORT_W];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_rsp_valid_q <= '0;
      wr_rsp_valid_q <= '0;
    end else begin
      rd_rsp_valid_q <= '0;
      wr_rsp_valid_q <= '0;
      if (r_fire) begin
        rd_rsp_valid_q[r_slice] <= 1'b1;
      end
      if (b_fire) begin
        wr_rsp_valid_q[b_slice] <= 1'b1;
      end
    end
  end

  // response payloads
  // Each slice gets its own copy of the read ID and error, loaded only for its
  // own responses, because one copy driving the MSHR decode of four slices
  // missed the clock.
  always_ff @(posedge clk_i) begin
    for (int s = 0; s < SLICES_PER_PORT; s++) begin
      if (r_fire && (r_slice == slice_sel_t'(s))) begin
        rd_rsp_id_q[s]  <= m_axi_rid_i[0+:MSHR_ID_W];
        rd_rsp_err_q[s] <= m_axi_rresp_i[1];
      end
    end
    if (r_fire) begin
      rd_rsp_poison_q <= m_axi_ruser_i;
      rd_rsp_data_q   <= m_axi_rdata_i;
    end
    if (b_fire) begin
      wr_rsp_q.id  <= m_axi_bid_i[0+:WBB_ID_W];
      wr_rsp_q.err <= m_axi_bresp_i[1];
    end
  end

  assign rd_rsp_valid_o = rd_rsp_valid_q;
  assign wr_rsp_valid_o = wr_rsp_valid_q;
  assign wr_rsp_o       = {SLICES_PER_PORT{wr_rsp_q}};

  for (genvar s = 0; s < SLICES_PER_PORT; s++) begin : g_rd_rsp
    assign rd_rsp_o[s].id     = rd_rsp_id_q[s];
    assign rd_rsp_o[s].err    = rd_rsp_err_q[s];
    assign rd_rsp_o[s].poison = rd_rsp_poison_q;
    assign rd_rsp_o[s].data   = rd_rsp_data_q;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // one bit per ID, set when a slice request is taken and cleared by R or B
  logic    [NUM_IDS-1:0] rd_open_q;
  logic    [NUM_IDS-1:0] wr_open_q;
  axi_id_t               rd_push_id;
  axi_id_t               wr_push_id;

  assign rd_push_id = ar_beat_in.id;
  assign wr_push_id = aw_beat_in.id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_open_q <= '0;
      wr_open_q <= '0;
    end else begin
      if (rd_push) begin
        rd_open_q[rd_push_id] <= 1'b1;
      end
      if (r_fire) begin
        rd_open_q[m_axi_rid_i] <= 1'b0;
      end
      if (wr_push) begin
        wr_open_q[wr_push_id] <= 1'b1;
      end
      if (b_fire) begin
        wr_open_q[m_axi_bid_i] <= 1'b0;
      end
    end
  end

  `TSP_ASSERT(ReadIdFree_A, rd_push |-> !rd_open_q[rd_push_id])
  `TSP_ASSERT(WriteIdFree_A, wr_push |-> !wr_open_q[wr_push_id])
  `TSP_ASSERT(ArIdOpen_A, m_axi_arvalid_o |-> rd_open_q[m_axi_arid_o])
  `TSP_ASSERT(AwIdOpen_A, m_axi_awvalid_o |-> wr_open_q[m_axi_awid_o])
  `TSP_ASSERT(RMatchesRead_A, r_fire |-> rd_open_q[m_axi_rid_i])
  `TSP_ASSERT(BMatchesWrite_A, b_fire |-> wr_open_q[m_axi_bid_i])
`endif

  // AXI handshakes
  `TSP_ASSERT_HANDSHAKE(ArHandshake_A, m_axi_arvalid_o, m_axi_arready_i, {m_axi_arid_o,
                                                                          m_axi_araddr_o})
  `TSP_ASSERT_HANDSHAKE(AwHandshake_A, m_axi_awvalid_o, m_axi_awready_i, {m_axi_awid_o,
                                                                          m_axi_awaddr_o})
  `TSP_ASSERT_HANDSHAKE(WHandshake_A, m_axi_wvalid_o, m_axi_wready_i, {m_axi_wdata_o, m_axi_wuser_o
                        })
  `TSP_ASSERT(RBeforeInit_A, !init_done_i |-> !m_axi_rvalid_i)
  `TSP_ASSERT(BBeforeInit_A, !init_done_i |-> !m_axi_bvalid_i)

  // single beats and ordering
  `TSP_ASSERT(RLast_A, m_axi_rvalid_i |-> m_axi_rlast_i)
  `TSP_ASSERT(RNoExokay_A, m_axi_rvalid_i |-> m_axi_rresp_i != RESP_EXOKAY)
  `TSP_ASSERT(BNoExokay_A, m_axi_bvalid_i |-> m_axi_bresp_i != RESP_EXOKAY)
  `TSP_ASSERT(WNotPastAw_A, w_fire |-> !w_ahead_q)
  `TSP_ASSERT(WOwedBound_A, 32'(w_owed_q) <= DATA_FIFO_DEPTH)
  `TSP_ASSERT(NoIssueBeforeInit_A, !init_done_i |-> !(m_axi_arvalid_o || m_axi_awvalid_o))

  // slice side
  for (genvar s = 0; s < SLICES_PER_PORT; s++) begin : g_slice_assert
    `TSP_ASSERT_HANDSHAKE(RdReqHandshake_A, rd_valid_i[s], rd_ready_o[s], rd_i[s])
    `TSP_ASSERT_HANDSHAKE(WrReqHandshake_A, wr_valid_i[s], wr_ready_o[s], wr_i[s])
  end

  `TSP_ASSERT_ONEHOT0(RdRspOnehot_A, rd_rsp_valid_q)
  `TSP_ASSERT_ONEHOT0(WrRspOnehot_A, wr_rsp_valid_q)
  `TSP_ASSERT_KNOWN(RValidKnown_A, m_axi_rvalid_i)
  `TSP_ASSERT_KNOWN(BValidKnown_A, m_axi_bvalid_i)
  `TSP_ASSERT_KNOWN(RdValidKnown_A, rd_valid_i)
  `TSP_ASSERT_KNOWN(WrValidKnown_A, wr_valid_i)

endmodule
