// ============================================================================
// tb_common_ram.sv : random RAM wrapper check
// ============================================================================

// One RAM wrapper against a reference memory, driven at random while run_i is high.
module tb_common_ram #(
    parameter int unsigned DEPTH   = 16,
    parameter int unsigned WIDTH   = 8,
    parameter bit          PIN_REG = 1'b0
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  bit   run_i,
    output int   passed_o,
    output int   failed_o
);

  localparam int unsigned ADDR_W = $clog2(DEPTH);

  logic              req;
  logic              we;
  logic [ADDR_W-1:0] addr;
  logic [ WIDTH-1:0] wdata;
  logic [ WIDTH-1:0] rdata;
  logic [ WIDTH-1:0] model       [DEPTH];
  bit                known       [DEPTH];
  bit                pending;
  bit                holding;
  logic [ WIDTH-1:0] expect_data;
  // the request as the RAM sees it, a cycle late behind the flops of the pins
  logic              seen_req;
  logic              seen_we;
  logic [ADDR_W-1:0] seen_addr;
  logic [ WIDTH-1:0] seen_wdata;
  logic              last_req;
  logic              last_we;
  logic [ADDR_W-1:0] last_addr;
  logic [ WIDTH-1:0] last_wdata;

  tsp_ram_1p #(
      .DEPTH  (DEPTH),
      .WIDTH  (WIDTH),
      .PIN_REG(PIN_REG)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  initial begin
    passed_o   = 0;
    failed_o   = 0;
    pending    = 1'b0;
    holding    = 1'b0;
    req        = 1'b0;
    we         = 1'b0;
    addr       = '0;
    wdata      = '0;
    last_req   = 1'b0;
    last_we    = 1'b0;
    last_addr  = '0;
    last_wdata = '0;
    forever begin
      @(negedge clk_i);
      req = run_i && ($urandom_range(0, 3) != 0);
      // few addresses in play, so most reads find written data
      we  = ($urandom_range(0, 2) == 0);
      case ($urandom_range(
          0, 3
      ))
        0:       addr = ADDR_W'(DEPTH - 1);
        1:       addr = ADDR_W'($urandom_range(0, 3) * 64);
        default: addr = ADDR_W'($urandom_range(0, DEPTH - 1));
      endcase
      if (32'(addr) >= DEPTH) addr = '0;
      for (int i = 0; i < WIDTH; i++) wdata[i] = 1'($urandom);
      #1;
      // read data, and the same data held through cycles without a read
      if (pending || holding) begin
        if (rdata === expect_data) passed_o++;
        else begin
          failed_o++;
          if (failed_o < 5) $display("FAIL %m %0t: read %h expected %h", $time, rdata, expect_data);
        end
      end
      @(posedge clk_i);
      if (PIN_REG) begin
        seen_req   = last_req;
        seen_we    = last_we;
        seen_addr  = last_addr;
        seen_wdata = last_wdata;
      end else begin
        seen_req   = req;
        seen_we    = we;
        seen_addr  = addr;
        seen_wdata = wdata;
      end
      last_req   = req && rst_ni;
      last_we    = we;
      last_addr  = addr;
      last_wdata = wdata;
      if (pending) holding = 1'b1;
      pending = 1'b0;
      if (seen_req && seen_we) begin
        model[seen_addr] = seen_wdata;
        known[seen_addr] = 1'b1;
      end else if (seen_req && known[seen_addr]) begin
        pending     = 1'b1;
        holding     = 1'b0;
        expect_data = model[seen_addr];
      end else if (seen_req) begin
        holding = 1'b0;
      end
    end
  end

endmodule
