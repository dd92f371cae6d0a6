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
    // room for a Retry taken now, and for a SnpRename pushed now
    output logic                 retry_room_o,
    output logic                 rename_room_o,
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

  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

  // ==========================================================================
  // Retry register
  // ==========================================================================

  // A Retry enters the queue one cycle after its filter check, from this
  // register, because the check is taken late in the cycle by the slice
  // arbiter's grant. The message is captured in every cycle, so the grant
  // drives only the valid flop.
  logic        retry_valid_q;
  tsp_dn_msg_t retry_q;
  tsp_dn_msg_t retry_msg;

  always_comb begin
    retry_msg        = '0;
    retry_msg.op     = DN_RETRY;
    retry_msg.target = core_onehot(check_src_i);
    retry_msg.txn_id = check_txn_id_i;
    retry_msg.line   = check_line_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_valid_q <= 1'b0;
    end else begin
      retry_valid_q <= check_retry_i;
    end
  end

  always_ff @(posedge clk_i) begin
    retry_q <= retry_msg;
  end

  // ==========================================================================
  // Queue
  // ==========================================================================

  tsp_dn_msg_t        dn_in;
  logic               fifo_ready;
  logic [COUNT_W-1:0] fifo_count;

  always_comb begin
    if (retry_valid_q) begin
      dn_in = retry_q;
    end else begin
      dn_in               = '0;
      dn_in.op            = DN_SNP_RENAME;
      dn_in.target        = '1;
      dn_in.snp_tag.owner = SNP_OWNER_RENAME;
      dn_in.snp_tag.entry = MSHR_ID_W'(rename_ctx_i);
      dn_in.line          = rename_line_i;
      dn_in.color         = rename_color_i;
    end
  end

  // the registered Retry holds its place from the check on
  assign retry_room_o  = 32'(fifo_count) + 32'(retry_valid_q) < DEPTH;
  assign rename_room_o = fifo_ready && !retry_valid_q;

  tsp_fifo #(
      .T    (tsp_dn_msg_t),
      .DEPTH(DEPTH)
  ) u_dn_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (retry_valid_q || rename_i),
      .in_ready_o (fifo_ready),
      .in_data_i  (dn_in),
      .out_valid_o(dn_valid_o),
      .out_ready_i(dn_ready_i),
      .out_data_o (dn_o),
      .count_o    (fifo_count)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_HANDSHAKE(Dn_A, dn_valid_o, dn_ready_i, dn_o)
  `TSP_ASSERT(RetryWithRoom_A, check_retry_i |-> retry_room_o)
  `TSP_ASSERT(RetryLands_A, retry_valid_q |-> fifo_ready)
  `TSP_ASSERT(RenameWithRoom_A, rename_i |-> rename_room_o)
  `TSP_ASSERT(OnePush_A, !(check_retry_i && rename_i))

endmodule
