// ============================================================================
// fakeregfile_128x64.sv : simulation model of the ASAP7 128x64 register file
// ============================================================================

// One read and one write port on one clock. A bit is written where its mask
// bit is set. rdata_out is unknown after a cycle without a read.
module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        wclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned DEPTH = 128;
  localparam int unsigned WIDTH = 64;

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_q[waddr_in] <= (mem_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_q[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
