// ============================================================================
// tsp_ram_1p.sv : single-port RAM wrapper
// ============================================================================

`include "tsp_assert.svh"

module tsp_ram_1p #(
    parameter  int unsigned DEPTH   = 256,
    parameter  int unsigned WIDTH   = 64,
    // 1: every pin is driven from a flop, one cycle after the request
    parameter  bit          PIN_REG = 1'b0,
    localparam int unsigned ADDR_W  = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    /* verilator lint_off UNUSEDSIGNAL */  // resets only the flops of the pins
    input  logic              rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              req_i,
    input  logic              we_i,
    input  logic [ADDR_W-1:0] addr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    // 1 + PIN_REG cycles after a read; holds through write and idle cycles
    output logic [ WIDTH-1:0] rdata_o
);

  // The behavioral model keeps mem_q at the top of the wrapper, where the
  // testbench reaches it as a backdoor.
`ifndef TSP_ASAP7_MACROS

  logic [ WIDTH-1:0] mem_q     [DEPTH];
  logic [ WIDTH-1:0] rdata_q;
  logic              ram_req;
  logic              ram_we;
  logic [ADDR_W-1:0] ram_addr;
  logic [ WIDTH-1:0] ram_wdata;

  if (PIN_REG) begin : g_pin_reg
    logic              req_q;
    logic              we_q;
    logic [ADDR_W-1:0] addr_q;
    logic [ WIDTH-1:0] wdata_q;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        req_q <= 1'b0;
      end else begin
        req_q <= req_i;
      end
    end

    always_ff @(posedge clk_i) begin
      we_q    <= we_i;
      addr_q  <= addr_i;
      wdata_q <= wdata_i;
    end

    assign ram_req   = req_q;
    assign ram_we    = we_q;
    assign ram_addr  = addr_q;
    assign ram_wdata = wdata_q;
  end else begin : g_pin_direct
    assign ram_req   = req_i;
    assign ram_we    = we_i;
    assign ram_addr  = addr_i;
    assign ram_wdata = wdata_i;
  end

  always_ff @(posedge clk_i) begin
    if (ram_req && ram_we) begin
      mem_q[ram_addr] <= ram_wdata;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ram_req && !ram_we) begin
      rdata_q <= mem_q[ram_addr];
    end
  end

  assign rdata_o = rdata_q;

`else

  localparam bit USE_MACRO = (DEPTH * WIDTH > tsp_pkg::RAM_MACRO_MIN_BITS);

  // ==========================================================================
  // Storage
  // ==========================================================================

  if (!USE_MACRO) begin : g_flops

    logic [ WIDTH-1:0] mem_q     [DEPTH];
    logic [ WIDTH-1:0] rdata_q;
    logic              ram_req;
    logic              ram_we;
    logic [ADDR_W-1:0] ram_addr;
    logic [ WIDTH-1:0] ram_wdata;

    if (PIN_REG) begin : g_pin_reg
      logic              req_q;
      logic              we_q;
      logic [ADDR_W-1:0] addr_q;
      logic [ WIDTH-1:0] wdata_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          req_q <= 1'b0;
        end else begin
          req_q <= req_i;
        end
      end

      always_ff @(posedge clk_i) begin
        we_q    <= we_i;
        addr_q  <= addr_i;
        wdata_q <= wdata_i;
      end

      assign ram_req   = req_q;
      assign ram_we    = we_q;
      assign ram_addr  = addr_q;
      assign ram_wdata = wdata_q;
    end else begin : g_pin_direct
      assign ram_req   = req_i;
      assign ram_we    = we_i;
      assign ram_addr  = addr_i;
      assign ram_wdata = wdata_i;
    end

    always_ff @(posedge clk_i) begin
      if (ram_req && ram_we) begin
        mem_q[ram_addr] <= ram_wdata;
      end
    end

    always_ff @(posedge clk_i) begin
      if (ram_req && !ram_we) begin
        rdata_q <= mem_q[ram_addr];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    tsp_ram_tiles #(
        .DEPTH   (DEPTH),
        .WIDTH   (WIDTH),
        .TWO_PORT(1'b0),
        .PIN_REG (PIN_REG)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (req_i),
        .we_i   (we_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .re_i   (1'b0),
        .raddr_i(addr_i),
        .rdata_o(rdata_o)
    );

  end

`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // These are checked in reset too, when the flops of the pins take the requests.
  `TSP_ASSERT_KNOWN(ReqKnown_A, req_i, clk_i, 1'b1)
  `TSP_ASSERT(AddrInRange_A, req_i |-> (32'(addr_i) < DEPTH), clk_i, 1'b1)
  `TSP_ASSERT(CtrlKnown_A, req_i |-> !$isunknown({we_i, addr_i}), clk_i, 1'b1)

endmodule
