// ============================================================================
// tb_common_ram2p.sv : random two-port RAM wrapper check
// ============================================================================

// One two-port RAM wrapper against a reference memory, driven at random while
// run_i is high. Read data is checked in the cycle after each read.
module tb_common_ram2p #(
    parameter int unsigned DEPTH = 16,
    parameter int unsigned WIDTH = 8
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  bit   run_i,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              we;
  logic [ADDR_W-1:0] waddr;
  logic [ WIDTH-1:0] wdata;
  logic              re;
  logic [ADDR_W-1:0] raddr;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model       [DEPTH];
  bit                known       [DEPTH];
  bit                pending;
  logic [ WIDTH-1:0] expect_data;

  tsp_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (we),
      .waddr_i(waddr),
      .wdata_i(wdata),
      .re_i   (re),
      .raddr_i(raddr),
      .rdata_o(rdata)
  );

  initial begin
    passed_o = 0;
    failed_o = 0;
    pending  = 1'b0;
    we       = 1'b0;
    re       = 1'b0;
    waddr    = '0;
    raddr    = '0;
    wdata    = '0;
    forever begin
      @(negedge clk_i);
      we    = run_i && ($urandom_range(0, 2) != 0);
      re    = run_i && ($urandom_range(0, 2) != 0);
      waddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      raddr = ADDR_W'($urandom_range(0, DEPTH - 1));
      // a word is never read in the cycle it is written
      if (we && re && raddr == waddr) re = 1'b0;
      for (int i = 0; i < WIDTH; i++) wdata[i] = 1'($urandom);
      #1;
      if (pending) begin
        if (rdata === expect_data) passed_o++;
        else begin
          failed_o++;
          if (failed_o < 5) $display("FAIL %m %0t: read %h expected %h", $time, rdata, expect_data);
        end
      end
      @(posedge clk_i);
      pending = re && known[raddr];
      if (pending) expect_data = model[raddr];
      if (we) begin
        model[waddr] = wdata;
        known[waddr] = 1'b1;
      end
    end
  end

endmodule
