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
    // SnpRename of a context, wanted and pushed
    input  logic                 rename_want_i,
    input  logic                 rename_i,
    input  logic [MIG_CTX_W-1:0] rename_ctx_i,
    input  tsp_line_t            rename_line_i,
    input  tsp_color_t           rename_color_i,
    // to egress
    output logic                 dn_valid_o,
    input  logic                 dn_ready_i,
    output tsp_dn_msg_t          dn_o
);

  localparam int unsigned PTR_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  // ==========================================================================
  // Message
  // ==========================================================================

  // A Retry is taken only while no SnpRename is wanted, so the message is
  // chosen by the wish, from flops, and not by the late grant of the Retry.
  tsp_dn_msg_t dn_in;

  always_comb begin
    dn_in = '0;
    if (!rename_want_i) begin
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

  // ==========================================================================
  // Queue
  // ==========================================================================

  // The message is written into the free entry at the write pointer in every
  // cycle with room, so the grant of a Retry moves only the pointer and the
  // count. The free entry is not offered, so writing it changes no output.
  tsp_dn_msg_t [  DEPTH-1:0] entry_q;
  logic        [  PTR_W-1:0] wr_ptr_q;
  logic        [  PTR_W-1:0] rd_ptr_q;
  logic        [COUNT_W-1:0] count_q;
  logic                      push;
  logic                      pop;

  assign room_o     = count_q != COUNT_W'(DEPTH);
  assign dn_valid_o = count_q != '0;
  assign push       = (check_retry_i || rename_i) && room_o;
  assign pop        = dn_valid_o && dn_ready_i;
  assign dn_o       = entry_q[rd_ptr_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (room_o) begin
      entry_q[wr_ptr_q] <= dn_in;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_HANDSHAKE(Dn_A, dn_valid_o, dn_ready_i, dn_o)
  `TSP_ASSERT(PushWithRoom_A, push |-> room_o)
  `TSP_ASSERT(OnePush_A, !(check_retry_i && rename_i))
  `TSP_ASSERT(RetryNotWanted_A, check_retry_i |-> !rename_want_i)
  `TSP_ASSERT(RenameWanted_A, rename_i |-> rename_want_i)
  `TSP_ASSERT(CountInRange_A, 32'(count_q) <= DEPTH)
  `TSP_ASSERT(PointersAgree_A, (count_q == '0 || count_q == COUNT_W'(DEPTH)) == (wr_ptr_q == rd_ptr_q))

endmodule
