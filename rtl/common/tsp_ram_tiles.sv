// ============================================================================
// tsp_ram_tiles.sv : RAM built from tiled ASAP7 memory macros
// ============================================================================

`include "tsp_assert.svh"

module tsp_ram_tiles
  import tsp_pkg::*;
#(
    parameter  int unsigned DEPTH    = 256,
    parameter  int unsigned WIDTH    = 64,
    // 0: one-port SRAM macros, 1: register files with one read and one write port
    parameter  bit          TWO_PORT = 1'b0,
    // 1: every macro pin is driven from a flop, one cycle after the request (one-port only)
    parameter  bit          PIN_REG  = 1'b0,
    localparam int unsigned ADDR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk_i,
    /* verilator lint_off UNUSEDSIGNAL */  // only the one-port pin flops are reset
    input logic rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */

    // one-port request, or the write port of a register file
    /* verilator lint_off UNUSEDSIGNAL */  // req_i is the one-port request
    input logic              req_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic              we_i,
    input logic [ADDR_W-1:0] addr_i,
    input logic [ WIDTH-1:0] wdata_i,

    // read port of a register file
    /* verilator lint_off UNUSEDSIGNAL */  // one-port macros read at addr_i
    input logic              re_i,
    input logic [ADDR_W-1:0] raddr_i,
    /* verilator lint_on UNUSEDSIGNAL */

    output logic [WIDTH-1:0] rdata_o
);

  // ==========================================================================
  // Macro choice and tiling
  // ==========================================================================

  localparam ram_macro_e KIND = TWO_PORT ? ram_pick_macro(
      DEPTH, WIDTH, RF_32X46, RF_128X64
  ) : ram_pick_macro(
      DEPTH, WIDTH, RAM_64X256, RAM_2048X39
  );
  localparam int unsigned MACRO_DEPTH = ram_macro_depth(KIND);
  localparam int unsigned MACRO_WIDTH = ram_macro_width(KIND);
  localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam int unsigned ROWS = ram_tiles(DEPTH, MACRO_DEPTH);
  localparam int unsigned COLS = ram_tiles(WIDTH, MACRO_WIDTH);
  localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
  localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  logic [       PAD_W-1:0] wdata_pad;
  logic [MACRO_ADDR_W-1:0] macro_addr;
  /* verilator lint_off UNUSEDSIGNAL */  // read address of a register file only
  logic [MACRO_ADDR_W-1:0] macro_raddr;
  logic [       SEL_W-1:0] row_sel;
  logic [       SEL_W-1:0] rrow_sel;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       SEL_W-1:0] read_sel;
  logic [       SEL_W-1:0] row_sel_q;
  logic [       PAD_W-1:0] row_rdata   [ROWS];
  logic [       PAD_W-1:0] rdata_pad;
  logic [        ROWS-1:0] row_ce;
  logic [        ROWS-1:0] row_we;
  logic [        ROWS-1:0] row_re;
  logic [MACRO_ADDR_W-1:0] row_addr    [ROWS];
  logic [       PAD_W-1:0] row_wdata   [ROWS];
  logic                    read_now;

  assign wdata_pad   = PAD_W'(wdata_i);
  assign macro_addr  = MACRO_ADDR_W'(addr_i);
  assign macro_raddr = MACRO_ADDR_W'(raddr_i);

  if (ROWS > 1) begin : g_row_sel
    assign row_sel  = SEL_W'(addr_i >> MACRO_ADDR_W);
    assign rrow_sel = SEL_W'(raddr_i >> MACRO_ADDR_W);
  end else begin : g_one_row
    assign row_sel  = '0;
    assign rrow_sel = '0;
  end

  // ==========================================================================
  // Pins of each macro row
  // ==========================================================================

  if (TWO_PORT) begin : g_two_port
    for (genvar r = 0; r < ROWS; r++) begin : g_row_pins
      assign row_ce[r]    = we_i && (row_sel == SEL_W'(r));
      assign row_we[r]    = 1'b1;
      assign row_re[r]    = re_i && (rrow_sel == SEL_W'(r));
      assign row_addr[r]  = macro_addr;
      assign row_wdata[r] = wdata_pad;
    end

    assign read_now = re_i;
    assign read_sel = rrow_sel;
  end else if (PIN_REG) begin : g_pin_reg
    // The row decode is done here, a cycle ahead, into flops of the row's own,
    // so no decode or fan-out tree sits between a flop and a macro pin.
    logic             read_q;
    logic [SEL_W-1:0] read_sel_q;

    for (genvar r = 0; r < ROWS; r++) begin : g_row_pins
      logic                    ce_q;
      logic                    we_q;
      logic [MACRO_ADDR_W-1:0] addr_q;
      logic [       PAD_W-1:0] wdata_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          ce_q <= 1'b0;
        end else begin
          ce_q <= req_i && (row_sel == SEL_W'(r));
        end
      end

      always_ff @(posedge clk_i) begin
        we_q    <= we_i;
        addr_q  <= macro_addr;
        wdata_q <= wdata_pad;
      end

      assign row_ce[r]    = ce_q;
      assign row_we[r]    = we_q;
      assign row_re[r]    = 1'b0;
      assign row_addr[r]  = addr_q;
      assign row_wdata[r] = wdata_q;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_q <= 1'b0;
      end else begin
        read_q <= req_i && !we_i;
      end
    end

    always_ff @(posedge clk_i) begin
      read_sel_q <= row_sel;
    end

    assign read_now = read_q;
    assign read_sel = read_sel_q;
  end else begin : g_pin_direct
    for (genvar r = 0; r < ROWS; r++) begin : g_row_pins
      assign row_ce[r]    = req_i && (row_sel == SEL_W'(r));
      assign row_we[r]    = we_i;
      assign row_re[r]    = 1'b0;
      assign row_addr[r]  = macro_addr;
      assign row_wdata[r] = wdata_pad;
    end

    assign read_now = req_i && !we_i;
    assign read_sel = row_sel;
  end

  // Read row select, a datapath register like the macro outputs. A register
  // file's output is defined only in the cycle after a read, so its select loads
  // every cycle, which keeps the read enable off this path.
  always_ff @(posedge clk_i) begin
    if (read_now || TWO_PORT) begin
      row_sel_q <= read_sel;
    end
  end

  // ==========================================================================
  // Macros
  // ==========================================================================

  for (genvar r = 0; r < ROWS; r++) begin : g_row
    /* verilator lint_off UNUSEDSIGNAL */  // each family reads only its own pins
    logic row_ce_pin;
    logic row_we_pin;
    logic row_re_pin;
    /* verilator lint_on UNUSEDSIGNAL */

    assign row_ce_pin = row_ce[r];
    assign row_we_pin = row_we[r];
    assign row_re_pin = row_re[r];

    // no write mask is used: every write replaces the whole word
    for (genvar c = 0; c < COLS; c++) begin : g_col
      if (KIND == RAM_64X256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce_pin),
            .we_in  (row_we_pin),
            .addr_in(row_addr[r]),
            .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (KIND == RAM_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce_pin),
            .we_in  (row_we_pin),
            .addr_in(row_addr[r]),
            .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (KIND == RAM_128X64) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce_pin),
            .we_in  (row_we_pin),
            .addr_in(row_addr[r]),
            .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (KIND == RAM_256X32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce_pin),
            .we_in  (row_we_pin),
            .addr_in(row_addr[r]),
            .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (KIND == RAM_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk_i),
            .ce_in  (row_ce_pin),
            .we_in  (row_we_pin),
            .addr_in(row_addr[r]),
            .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end else if (KIND == RF_32X46) begin : g_32x46
        fakeregfile_32x46 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (row_re_pin),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_ce_pin),
            .waddr_in (row_addr[r]),
            .wdata_in (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
        );
      end else if (KIND == RF_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (row_re_pin),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_ce_pin),
            .waddr_in (row_addr[r]),
            .wdata_in (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
        );
      end else begin : g_128x64_rf
        fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .wclk     (clk_i),
            .ren_in   (row_re_pin),
            .raddr_in (macro_raddr),
            .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wen_in   (row_ce_pin),
            .waddr_in (row_addr[r]),
            .wdata_in (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ('1)
        );
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================

  // an AND-OR select, so a row count that is not a power of two reads no
  // missing entry
  always_comb begin
    rdata_pad = '0;
    for (int r = 0; r < ROWS; r++) begin
      if (row_sel_q == SEL_W'(r)) begin
        rdata_pad = row_rdata[r];
      end
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */  // padding bits of the last column
  logic [PAD_W-1:0] rdata_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign rdata_unused = rdata_pad;
  assign rdata_o      = rdata_pad[WIDTH-1:0];

  `TSP_ASSERT_KNOWN(ReadRowKnown_A, read_now, clk_i, 1'b1)

endmodule
