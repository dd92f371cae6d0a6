// ============================================================================
// tsp_tb_if.sv : testbench view of the top-level ports
// ============================================================================

interface tsp_tb_if
  import tsp_pkg::*;
(
  input logic clk
);
  logic rst_n;

  // mesh
  logic          [NUM_SLICES-1:0] mesh_req_valid;
  logic          [NUM_SLICES-1:0] mesh_req_ready;
  tsp_req_msg_t  [NUM_SLICES-1:0] mesh_req;
  logic          [NUM_SLICES-1:0] mesh_srsp_valid;
  logic          [NUM_SLICES-1:0] mesh_srsp_ready;
  tsp_srsp_msg_t [NUM_SLICES-1:0] mesh_srsp;
  logic          [NUM_SLICES-1:0] mesh_dn_valid;
  logic          [NUM_SLICES-1:0] mesh_dn_ready;
  tsp_dn_msg_t   [NUM_SLICES-1:0] mesh_dn;

  // memory masters
  logic [NUM_MEM_PORTS-1:0]                     m_awvalid;
  logic [NUM_MEM_PORTS-1:0]                     m_awready;
  logic [NUM_MEM_PORTS-1:0][MEM_AXI_ID_W-1:0]   m_awid;
  logic [NUM_MEM_PORTS-1:0][PA_W-1:0]           m_awaddr;
  logic [NUM_MEM_PORTS-1:0][7:0]                m_awlen;
  logic [NUM_MEM_PORTS-1:0][2:0]                m_awsize;
  logic [NUM_MEM_PORTS-1:0][1:0]                m_awburst;
  logic [NUM_MEM_PORTS-1:0][3:0]                m_awcache;
  logic [NUM_MEM_PORTS-1:0][2:0]                m_awprot;
  logic [NUM_MEM_PORTS-1:0][3:0]                m_awqos;
  logic [NUM_MEM_PORTS-1:0]                     m_wvalid;
  logic [NUM_MEM_PORTS-1:0]                     m_wready;
  logic [NUM_MEM_PORTS-1:0][AXI_DATA_W-1:0]     m_wdata;
  logic [NUM_MEM_PORTS-1:0][AXI_STRB_W-1:0]     m_wstrb;
  logic [NUM_MEM_PORTS-1:0]                     m_wlast;
  logic [NUM_MEM_PORTS-1:0][MEM_AXI_USER_W-1:0] m_wuser;
  logic [NUM_MEM_PORTS-1:0]                     m_bvalid;
  logic [NUM_MEM_PORTS-1:0]                     m_bready;
  logic [NUM_MEM_PORTS-1:0][MEM_AXI_ID_W-1:0]   m_bid;
  logic [NUM_MEM_PORTS-1:0][1:0]                m_bresp;
  logic [NUM_MEM_PORTS-1:0]                     m_arvalid;
  logic [NUM_MEM_PORTS-1:0]                     m_arready;
  logic [NUM_MEM_PORTS-1:0][MEM_AXI_ID_W-1:0]   m_arid;
  logic [NUM_MEM_PORTS-1:0][PA_W-1:0]           m_araddr;
  logic [NUM_MEM_PORTS-1:0][7:0]                m_arlen;
  logic [NUM_MEM_PORTS-1:0][2:0]                m_arsize;
  logic [NUM_MEM_PORTS-1:0][1:0]                m_arburst;
  logic [NUM_MEM_PORTS-1:0][3:0]                m_arcache;
  logic [NUM_MEM_PORTS-1:0][2:0]                m_arprot;
  logic [NUM_MEM_PORTS-1:0][3:0]                m_arqos;
  logic [NUM_MEM_PORTS-1:0]                     m_rvalid;
  logic [NUM_MEM_PORTS-1:0]                     m_rready;
  logic [NUM_MEM_PORTS-1:0][MEM_AXI_ID_W-1:0]   m_rid;
  logic [NUM_MEM_PORTS-1:0][AXI_DATA_W-1:0]     m_rdata;
  logic [NUM_MEM_PORTS-1:0][1:0]                m_rresp;
  logic [NUM_MEM_PORTS-1:0]                     m_rlast;
  logic [NUM_MEM_PORTS-1:0][MEM_AXI_USER_W-1:0] m_ruser;

  // I/O slave
  logic                     s_awvalid;
  logic                     s_awready;
  logic [IO_AXI_ID_W-1:0]   s_awid;
  logic [PA_W-1:0]          s_awaddr;
  logic [7:0]               s_awlen;
  logic [2:0]               s_awsize;
  logic [1:0]               s_awburst;
  logic [IO_AXI_USER_W-1:0] s_awuser;
  logic                     s_wvalid;
  logic                     s_wready;
  logic [AXI_DATA_W-1:0]    s_wdata;
  logic [AXI_STRB_W-1:0]    s_wstrb;
  logic                     s_wlast;
  logic                     s_bvalid;
  logic                     s_bready;
  logic [IO_AXI_ID_W-1:0]   s_bid;
  logic [1:0]               s_bresp;
  logic                     s_arvalid;
  logic                     s_arready;
  logic [IO_AXI_ID_W-1:0]   s_arid;
  logic [PA_W-1:0]          s_araddr;
  logic [7:0]               s_arlen;
  logic [2:0]               s_arsize;
  logic [1:0]               s_arburst;
  logic [IO_AXI_USER_W-1:0] s_aruser;
  logic                     s_rvalid;
  logic                     s_rready;
  logic [IO_AXI_ID_W-1:0]   s_rid;
  logic [AXI_DATA_W-1:0]    s_rdata;
  logic [1:0]               s_rresp;
  logic                     s_rlast;
  logic [WORDS_PER_LINE-1:0] s_ruser;

  // APB
  logic                  psel;
  logic                  penable;
  logic                  pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [3:0]            pstrb;
  logic [2:0]            pprot;
  logic                  pready;
  logic [APB_DATA_W-1:0] prdata;
  logic                  pslverr;

  logic irq;

  // testbench events for cover points
  int unsigned victim_l1_writebacks = 0;
  // cover point events counted for tests
  int unsigned dma_write_moving_cycles = 0;
  int unsigned io_rd_wait_cycles[NUM_SLICES] = '{default: 0};
  int unsigned io_req_changes[NUM_SLICES] = '{default: 0};
  int unsigned egress_edge_writes[NUM_SLICES] = '{default: 0};
endinterface
