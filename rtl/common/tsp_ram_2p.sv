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

    localparam tsp_pkg::ram_macro_e KIND =
        tsp_pkg::ram_pick_macro(DEPTH, WIDTH, tsp_pkg::RF_32X46, tsp_pkg::RF_128X64);
    localparam int unsigned MACRO_DEPTH = tsp_pkg::ram_macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = tsp_pkg::ram_macro_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = tsp_pkg::ram_tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLS = tsp_pkg::ram_tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [       PAD_W-1:0] wdata_pad;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [       SEL_W-1:0] wrow;
    logic [       SEL_W-1:0] rrow;
    logic [       SEL_W-1:0] rrow_q;
    logic [       PAD_W-1:0] row_rdata   [ROWS];
    logic [       PAD_W-1:0] rdata_pad;

    assign wdata_pad   = PAD_W'(wdata_i);
    assign macro_waddr = MACRO_ADDR_W'(waddr_i);
    assign macro_raddr = MACRO_ADDR_W'(raddr_i);

    if (ROWS > 1) begin : g_row_sel
      assign wrow = SEL_W'(waddr_i >> MACRO_ADDR_W);
      assign rrow = SEL_W'(raddr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign wrow = '0;
      assign rrow = '0;
    end

    always_ff @(posedge clk_i) begin
      if (re_i) begin
        rrow_q <= rrow;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic wen;
      logic ren;
      assign wen = we_i && (wrow == SEL_W'(r));
      assign ren = re_i && (rrow == SEL_W'(r));

      // no write mask is used: every write replaces the whole word
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == tsp_pkg::RF_32X46) begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else if (KIND == tsp_pkg::RF_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk_i),
              .wclk     (clk_i),
              .ren_in   (ren),
              .raddr_in (macro_raddr),
              .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wen_in   (wen),
              .waddr_in (macro_waddr),
              .wdata_in (wdata_pad[c*MACRO_WIDTH+:MACRO_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    always_comb begin
      rdata_pad = '0;
      for (int r = 0; r < ROWS; r++) begin
        if (rrow_q == SEL_W'(r)) begin
          rdata_pad = row_rdata[r];
        end
      end
    end

    /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last column
    logic [PAD_W-1:0] rdata_unused;
    /* verilator lint_on UNUSEDSIGNAL */
    assign rdata_unused = rdata_pad;
    assign rdata_o      = rdata_pad[WIDTH-1:0];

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
