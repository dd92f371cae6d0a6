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

    localparam tsp_pkg::ram_macro_e KIND =
        tsp_pkg::ram_pick_macro(DEPTH, WIDTH, tsp_pkg::RAM_64X256, tsp_pkg::RAM_2048X39);
    localparam int unsigned MACRO_DEPTH = tsp_pkg::ram_macro_depth(KIND);
    localparam int unsigned MACRO_WIDTH = tsp_pkg::ram_macro_width(KIND);
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned ROWS = tsp_pkg::ram_tiles(DEPTH, MACRO_DEPTH);
    localparam int unsigned COLS = tsp_pkg::ram_tiles(WIDTH, MACRO_WIDTH);
    localparam int unsigned PAD_W = COLS * MACRO_WIDTH;
    localparam int unsigned SEL_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [       PAD_W-1:0] wdata_pad;
    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [       SEL_W-1:0] row_sel;
    logic [       SEL_W-1:0] read_sel;
    logic [       SEL_W-1:0] row_sel_q;
    logic [       PAD_W-1:0] row_rdata  [ROWS];
    logic [       PAD_W-1:0] rdata_pad;
    logic [        ROWS-1:0] row_ce;
    logic [        ROWS-1:0] row_we;
    logic [MACRO_ADDR_W-1:0] row_addr   [ROWS];
    logic [       PAD_W-1:0] row_wdata  [ROWS];
    logic                    read_now;

    assign wdata_pad  = PAD_W'(wdata_i);
    assign macro_addr = MACRO_ADDR_W'(addr_i);

    if (ROWS > 1) begin : g_row_sel
      assign row_sel = SEL_W'(addr_i >> MACRO_ADDR_W);
    end else begin : g_one_row
      assign row_sel = '0;
    end

    // Pins of each macro row. With PIN_REG the row decode is done here, a
    // cycle ahead, into flops of the row's own, so no decode or fan-out tree
    // sits between a flop and a macro pin.
    if (PIN_REG) begin : g_pin_reg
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
        assign row_addr[r]  = macro_addr;
        assign row_wdata[r] = wdata_pad;
      end

      assign read_now = req_i && !we_i;
      assign read_sel = row_sel;
    end

    // read row select, a datapath register like the macro outputs
    always_ff @(posedge clk_i) begin
      if (read_now) begin
        row_sel_q <= read_sel;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (KIND == tsp_pkg::RAM_64X256) begin : g_64x256
          fakeram7_64x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == tsp_pkg::RAM_256X256) begin : g_256x256
          fakeram7_256x256 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == tsp_pkg::RAM_128X64) begin : g_128x64
          fakeram7_128x64 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else if (KIND == tsp_pkg::RAM_256X32) begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk_i),
              .ce_in  (row_ce[r]),
              .we_in  (row_we[r]),
              .addr_in(row_addr[r]),
              .wd_in  (row_wdata[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
              .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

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
