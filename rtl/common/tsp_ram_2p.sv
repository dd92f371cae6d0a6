// ============================================================================
// tsp_ram_2p.sv : one-read one-write RAM wrapper
// ============================================================================

`include "tsp_assert.svh"

module tsp_ram_2p #(
    parameter  int unsigned DEPTH  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic              clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic              rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic              we_i,
    input  logic [ADDR_W-1:0] waddr_i,
    input  logic [ WIDTH-1:0] wdata_i,
    input  logic              re_i,
    input  logic [ADDR_W-1:0] raddr_i,
    // valid only in the cycle after a read
    output logic [ WIDTH-1:0] rdata_o
);

  // The register-file macros do not hold their read data, so neither does the
  // behavioral model: after a cycle without a read its output is unknown.
`ifndef TSP_ASAP7_MACROS

  logic [WIDTH-1:0] mem_q[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  always_ff @(posedge clk_i) begin
    if (we_i) begin
      mem_q[waddr_i] <= wdata_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rdata_q <= mem_q[raddr_i];
    end else begin
      rdata_q <= 'x;
    end
  end

  assign rdata_o = rdata_q;

`else

  localparam bit USE_MACRO = (DEPTH * WIDTH > tsp_pkg::RAM_MACRO_MIN_BITS);

  // ==========================================================================
  // Storage
  // ==========================================================================

  if (!USE_MACRO) begin : g_flops

    logic [WIDTH-1:0] mem_q[DEPTH];
    logic [WIDTH-1:0] rdata_q;

    always_ff @(posedge clk_i) begin
      if (we_i) begin
        mem_q[waddr_i] <= wdata_i;
      end
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;

  end else begin : g_macro

    tsp_ram_tiles #(
        .DEPTH   (DEPTH),
        .WIDTH   (WIDTH),
        .TWO_PORT(1'b1),
        .PIN_REG (1'b0)
    ) u_tiles (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (we_i),
        .we_i   (we_i),
        .addr_i (waddr_i),
        .wdata_i(wdata_i),
        .re_i   (re_i),
        .raddr_i(raddr_i),
        .rdata_o(rdata_o)
    );

  end

`endif

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // A word read in the cycle it is written has no defined value.
  `TSP_ASSERT_KNOWN(WeKnown_A, we_i)
  `TSP_ASSERT_KNOWN(ReKnown_A, re_i)
  `TSP_ASSERT(WaddrInRange_A, we_i |-> (32'(waddr_i) < DEPTH))
  `TSP_ASSERT(RaddrInRange_A, re_i |-> (32'(raddr_i) < DEPTH))
  `TSP_ASSERT(NoReadOfWrittenWord_A, we_i && re_i |-> waddr_i != raddr_i)

endmodule
