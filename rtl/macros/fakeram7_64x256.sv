// ============================================================================
// fakeram7_64x256.sv : simulation model of the ASAP7 64x256 fakeram
// ============================================================================

// One port, no write mask. rd_out changes only on a read and holds otherwise.
module fakeram7_64x256 (
    input  logic         clk,
    input  logic         ce_in,
    input  logic         we_in,
    input  logic [  5:0] addr_in,
    input  logic [255:0] wd_in,
    output logic [255:0] rd_out
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned WIDTH = 256;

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
