// ============================================================================
// tsp_filter_dn.sv : Retry and SnpRename queue of the page filter
// ============================================================================

`include "tsp_assert.svh"

module tsp_filter_dn
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
#(
    parameter int unsigned DEPTH = 2
) (
    input  logic                 clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                 rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    output logic                 room_o,
    // Retry of a request at the filter check
    input  logic                 check_retry_i,
    input  tsp_core_id_t         check_src_i,
    input  tsp_txn_id_t          check_txn_id_i,
    input  tsp_line_t            check_line_i,
    // SnpRename of a context
    input  logic                 rename_i,
    input  logic [MIG_CTX_W-1:0] rename_ctx_i,
    input  tsp_line_t            rename_line_i,
    input  tsp_color_t           rename_color_i,
    // to egress
    output logic                 dn_valid_o,
    input  logic                 dn_ready_i,
    output tsp_dn_msg_t          dn_o
);

  tsp_dn_msg_t dn_in;

  always_comb begin
    dn_in = '0;
    if (check_retry_i) begin
      dn_in.op     = DN_RETRY;
      dn_in.target = core_onehot(check_src_i);
      dn_in.txn_id = check_txn_id_i;
      dn_in.line   = check_line_i;
    end else begin
      dn_in.op            = DN_SNP_RENAME;
      dn_in.target        = '1;
      dn_in.snp_tag.owner = SNP_OWNER_RENAME;
      dn_in.snp_tag.entry = MSHR_ID_W'(rename_ctx_i);
      dn_in.line          = rename_line_i;
      dn_in.color         = rename_color_i;
    end
  end

  tsp_fifo #(
      .T    (tsp_dn_msg_t),
      .DEPTH(DEPTH)
  ) u_dn_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (check_retry_i || rename_i),
      .in_ready_o (room_o),
      .in_data_i  (dn_in),
      .out_valid_o(dn_valid_o),
      .out_ready_i(dn_ready_i),
      .out_data_o (dn_o),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed, ready covers it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  `TSP_ASSERT_HANDSHAKE(Dn_A, dn_valid_o, dn_ready_i, dn_o)
  `TSP_ASSERT(PushWithRoom_A, (check_retry_i || rename_i) |-> room_o)
  `TSP_ASSERT(OnePush_A, !(check_retry_i && rename_i))

endmodule
