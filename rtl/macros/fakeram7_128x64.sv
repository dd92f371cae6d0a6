// ============================================================================
// fakeram7_128x64.sv : simulation model of the ASAP7 128x64 fakeram
// ============================================================================

// One port, no write mask. rd_out changes only on a read and holds otherwise.
module fakeram7_128x64 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  localparam int unsigned DEPTH = 128;
  localparam int unsigned WIDTH = 64;

  logic [WIDTH-1:0] mem_q[DEPTH];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_q[addr_in] <= wd_in;
      end else begin
        rd_out <= mem_q[addr_in];
      end
    end
  end

endmodule
