// ============================================================================
// tsp_io_notice.sv : I/O bridge rename notice acknowledgement
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_notice
  import tsp_pkg::*;
  import tsp_io_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // rename notice from the migration engine
    input  logic                            rename_valid_i,
    input  tsp_slice_id_t                   rename_slice_i,
    input  logic          [  MIG_CTX_W-1:0] rename_ctx_i,
    output logic          [NUM_MIG_CTX-1:0] rename_ack_o,

    // line request slots
    input tsp_io_slot_e [IO_RD_SLOTS-1:0] rd_state_i,
    input tsp_line_t    [IO_RD_SLOTS-1:0] rd_name_i,
    input tsp_io_slot_e [IO_WR_SLOTS-1:0] wr_state_i,
    input tsp_line_t    [IO_WR_SLOTS-1:0] wr_name_i,

    // slice response
    input logic         rsp_valid_i,
    input logic         rsp_write_i,
    input tsp_io_slot_t rsp_slot_i
);

  localparam int unsigned NUM_SLOTS = IO_RD_SLOTS + IO_WR_SLOTS;

  // A notice is answered once every line request that was sent to the old
  // slice before it has its response. Its wait set is taken one cycle late,
  // so that a line loaded in the notice's own cycle, before its burst was
  // sent back for a lookup, is counted too. A request still waiting in the
  // output stage counts as sent, because it already carries the old name.
  logic                                           notice_valid_q;
  tsp_slice_id_t                                  notice_slice_q;
  logic          [  MIG_CTX_W-1:0]                notice_ctx_q;
  logic          [  NUM_SLOTS-1:0]                to_renamed;
  logic          [  NUM_SLOTS-1:0]                rsp_clear;
  logic          [NUM_MIG_CTX-1:0][NUM_SLOTS-1:0] notice_wait_q;
  logic          [NUM_MIG_CTX-1:0]                notice_open_q;
  logic          [NUM_MIG_CTX-1:0]                rename_ack_q;

  // ==========================================================================
  // Wait set
  // ==========================================================================

  for (genvar i = 0; i < IO_RD_SLOTS; i++) begin : g_rd_renamed
    assign to_renamed[i] = (rd_state_i[i] == SLOT_SENT) && (line_slice(
        rd_name_i[i]
    ) == notice_slice_q);
  end

  for (genvar i = 0; i < IO_WR_SLOTS; i++) begin : g_wr_renamed
    assign to_renamed[IO_RD_SLOTS+i] = (wr_state_i[i] == SLOT_SENT) && (line_slice(
        wr_name_i[i]
    ) == notice_slice_q);
  end

  always_comb begin
    rsp_clear = '0;
    if (rsp_valid_i) begin
      rsp_clear[rsp_write_i?(IO_RD_SLOTS+32'(rsp_slot_i)) : 32'(rsp_slot_i)] = 1'b1;
    end
  end

  // ==========================================================================
  // Notices
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_valid_q <= 1'b0;
      notice_slice_q <= '0;
      notice_ctx_q   <= '0;
      notice_wait_q  <= '0;
      notice_open_q  <= '0;
      rename_ack_q   <= '0;
    end else begin
      notice_valid_q <= rename_valid_i;
      if (rename_valid_i) begin
        notice_slice_q <= rename_slice_i;
        notice_ctx_q   <= rename_ctx_i;
      end
      for (int k = 0; k < NUM_MIG_CTX; k++) begin
        rename_ack_q[k] <= 1'b0;
        if (notice_valid_q && (notice_ctx_q == MIG_CTX_W'(k))) begin
          notice_open_q[k] <= 1'b1;
          notice_wait_q[k] <= to_renamed & ~rsp_clear;
        end else if (notice_open_q[k]) begin
          notice_wait_q[k] <= notice_wait_q[k] & ~rsp_clear;
          if (notice_wait_q[k] == '0) begin
            notice_open_q[k] <= 1'b0;
            rename_ack_q[k]  <= 1'b1;
          end
        end
      end
    end
  end

  assign rename_ack_o = rename_ack_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(NoticeWhileClosed_A, rename_valid_i |-> !notice_open_q[rename_ctx_i])
  `TSP_ASSERT(AckAfterNotice_A, |rename_ack_o |-> $past(|notice_open_q))
  for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_notice_assert
    `TSP_ASSERT(WaitWhileOpen_A, (notice_wait_q[k] != '0) |-> notice_open_q[k])
    `TSP_ASSERT(AckClosesNotice_A, rename_ack_o[k] |-> !notice_open_q[k])
  end

endmodule
