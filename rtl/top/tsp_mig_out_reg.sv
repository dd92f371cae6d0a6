// ============================================================================
// tsp_mig_out_reg.sv : arbitrated output register of the engine
// ============================================================================

`include "tsp_assert.svh"

module tsp_mig_out_reg #(
    parameter  type         T          = logic,
    parameter  int unsigned N          = 4,
    // 0 leaves the payload without reset, and only the valid is reset
    parameter  bit          RESET_DATA = 1'b1,
    localparam int unsigned IDX_W      = (N > 1) ? $clog2(N) : 1
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // one payload per source
    input  logic [    N-1:0] want_i,
    input  T     [    N-1:0] data_i,
    output logic [    N-1:0] grant_o,
    output logic [IDX_W-1:0] grant_idx_o,

    // output channel
    output logic             valid_o,
    input  logic             ready_i,
    output T                 data_o
);

  logic             valid_q;
  T                 data_q;
  logic             free;
  logic             load;
  logic [  N-1:0]   arb_grant;
  logic [IDX_W-1:0] grant_idx;

  assign free    = !valid_q || ready_i;
  assign load    = free && (|want_i);
  assign grant_o = load ? arb_grant : '0;

  tsp_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (want_i),
      .accept_i   (load),
      .grant_o    (arb_grant),
      .grant_idx_o(grant_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
    end else if (free) begin
      valid_q <= load;
    end
  end

  if (RESET_DATA) begin : g_data_reset
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        data_q <= '0;
      end else if (load) begin
        data_q <= data_i[grant_idx];
      end
    end
  end else begin : g_data
    always_ff @(posedge clk_i) begin
      if (load) begin
        data_q <= data_i[grant_idx];
      end
    end
  end

  assign grant_idx_o = grant_idx;
  assign valid_o     = valid_q;
  assign data_o      = data_q;

  `TSP_ASSERT_HANDSHAKE(OutHandshake_A, valid_o, ready_i, data_o)
  `TSP_ASSERT(GrantOne_A, $onehot0(grant_o))
  `TSP_ASSERT(GrantWanted_A, (grant_o & ~want_i) == '0)

endmodule
