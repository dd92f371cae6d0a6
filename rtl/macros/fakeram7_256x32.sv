// ============================================================================
// fakeram7_256x32.sv : simulation model of the ASAP7 256x32 fakeram
// ============================================================================

// One port, no write mask. rd_out changes only on a read and holds otherwise.
module fakeram7_256x32 (
    input  logic        clk,
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 7:0] addr_in,
    input  logic [31:0] wd_in,
    output logic [31:0] rd_out
);

  localparam int unsigned DEPTH = 256;
  localparam int unsigned WIDTH = 32;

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
