// ============================================================================
// tsp_io_lookup.sv : I/O bridge page lookup port
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_lookup
  import tsp_pkg::*;
  import tsp_io_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // lookups of retried line requests
    input  logic         rd_slot_want_i,
    input  tsp_io_slot_t rd_slot_i,
    input  tsp_pa_page_t rd_slot_page_i,
    output logic         rd_slot_take_o,
    input  logic         wr_slot_want_i,
    input  tsp_io_slot_t wr_slot_i,
    input  tsp_pa_page_t wr_slot_page_i,
    output logic         wr_slot_take_o,

    // lookups of bursts
    input  logic              rd_burst_want_i,
    input  tsp_io_burst_idx_t rd_burst_idx_i,
    input  tsp_pa_page_t      rd_burst_page_i,
    output logic              rd_burst_take_o,
    input  logic              wr_burst_want_i,
    input  tsp_io_burst_idx_t wr_burst_idx_i,
    input  tsp_pa_page_t      wr_burst_page_i,
    output logic              wr_burst_take_o,

    // translation table lookup
    output logic         tt_req_valid_o,
    input  logic         tt_req_ready_i,
    output tsp_pa_page_t tt_req_page_o,
    input  logic         tt_rsp_valid_i,

    // owner of each answer
    output logic              rd_slot_answer_o,
    output logic              wr_slot_answer_o,
    output logic              rd_burst_answer_o,
    output logic              wr_burst_answer_o,
    output tsp_io_slot_t      answer_slot_o,
    output tsp_io_burst_idx_t answer_burst_idx_o
);

  localparam int unsigned LK_CNT_W = $clog2(IO_TT_OUTSTANDING + 1);
  localparam logic [LK_CNT_W-1:0] LK_MAX = LK_CNT_W'(IO_TT_OUTSTANDING);
  localparam int unsigned REF_IDX_W = (IO_SLOT_W > IO_BURST_IDX_W) ? IO_SLOT_W : IO_BURST_IDX_W;

  // slot: a retried line request's lookup, idx its slot; else a burst's
  typedef struct packed {
    logic                 slot;
    logic                 write;
    logic [REF_IDX_W-1:0] idx;
  } lookup_ref_t;

  typedef struct packed {
    lookup_ref_t  owner;
    tsp_pa_page_t page;
  } lookup_t;

  typedef enum logic [1:0] {
    LK_RD_SLOT  = 2'd0,
    LK_WR_SLOT  = 2'd1,
    LK_RD_BURST = 2'd2,
    LK_WR_BURST = 2'd3
  } lookup_src_e;

  // ==========================================================================
  // Choice and queue
  // ==========================================================================

  // Retried requests, reads and writes take turns for the one lookup port.
  // Chosen lookups wait in a two-entry queue, so the choice depends on the
  // queue's room and not on the table's ready, which arrives late.
  logic                        lk_valid;
  logic                        lk_room;
  lookup_t                     lk_in;
  lookup_t                     lk_out;
  logic         [LK_CNT_W-1:0] lk_inuse_q;
  logic                        lk_fire;
  logic                        lk_load;
  logic         [         3:0] lk_want;
  logic         [         3:0] lk_grant;
  logic         [         1:0] lk_grant_idx;
  lookup_src_e                 lk_src;
  lookup_ref_t                 lk_ref_d;
  tsp_pa_page_t                lk_page_d;
  logic                        order_valid;
  logic                        order_push_ready;
  lookup_ref_t                 answer_ref;

  assign lk_want = {wr_burst_want_i, rd_burst_want_i, wr_slot_want_i, rd_slot_want_i};
  assign lk_fire = lk_valid && tt_req_ready_i;
  assign lk_load = lk_room && (lk_inuse_q < LK_MAX) && (|lk_want);
  assign lk_src  = lookup_src_e'(lk_grant_idx);

  tsp_rr_arb #(
      .N(4)
  ) u_lookup_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (lk_want),
      .accept_i   (lk_load),
      .grant_o    (lk_grant),
      .grant_idx_o(lk_grant_idx)
  );

  assign rd_slot_take_o  = lk_load && lk_grant[LK_RD_SLOT];
  assign wr_slot_take_o  = lk_load && lk_grant[LK_WR_SLOT];
  assign rd_burst_take_o = lk_load && lk_grant[LK_RD_BURST];
  assign wr_burst_take_o = lk_load && lk_grant[LK_WR_BURST];

  always_comb begin
    lk_ref_d  = '0;
    lk_page_d = rd_burst_page_i;
    unique case (lk_src)
      LK_RD_SLOT: begin
        lk_ref_d  = '{slot: 1'b1, write: 1'b0, idx: REF_IDX_W'(rd_slot_i)};
        lk_page_d = rd_slot_page_i;
      end
      LK_WR_SLOT: begin
        lk_ref_d  = '{slot: 1'b1, write: 1'b1, idx: REF_IDX_W'(wr_slot_i)};
        lk_page_d = wr_slot_page_i;
      end
      LK_RD_BURST: begin
        lk_ref_d  = '{slot: 1'b0, write: 1'b0, idx: REF_IDX_W'(rd_burst_idx_i)};
        lk_page_d = rd_burst_page_i;
      end
      default: begin
        lk_ref_d  = '{slot: 1'b0, write: 1'b1, idx: REF_IDX_W'(wr_burst_idx_i)};
        lk_page_d = wr_burst_page_i;
      end
    endcase
  end

  assign lk_in.owner = lk_ref_d;
  assign lk_in.page  = lk_page_d;

  tsp_fifo #(
      .T    (lookup_t),
      .DEPTH(2)
  ) u_lookup_q (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_load),
      .in_ready_o (lk_room),
      .in_data_i  (lk_in),
      .out_valid_o(lk_valid),
      .out_ready_i(tt_req_ready_i),
      .out_data_o (lk_out),
      /* verilator lint_off PINCONNECTEMPTY */  // the lookup count is kept in lk_inuse_q
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_inuse_q <= '0;
    end else begin
      if (lk_load != tt_rsp_valid_i) begin
        lk_inuse_q <= lk_load ? lk_inuse_q + 1'b1 : lk_inuse_q - 1'b1;
      end
    end
  end

  assign tt_req_valid_o = lk_valid;
  assign tt_req_page_o  = lk_out.page;

  // ==========================================================================
  // Answers
  // ==========================================================================

  // answers come back in request order
  tsp_fifo #(
      .T    (lookup_ref_t),
      .DEPTH(IO_TT_OUTSTANDING)
  ) u_lookup_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_fire),
      .in_ready_o (order_push_ready),
      .in_data_i  (lk_out.owner),
      .out_valid_o(order_valid),
      .out_ready_i(tt_rsp_valid_i),
      .out_data_o (answer_ref),
      /* verilator lint_off PINCONNECTEMPTY */  // the lookup count is kept in lk_inuse_q
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rd_burst_answer_o  = tt_rsp_valid_i && !answer_ref.slot && !answer_ref.write;
  assign wr_burst_answer_o  = tt_rsp_valid_i && !answer_ref.slot && answer_ref.write;
  assign rd_slot_answer_o   = tt_rsp_valid_i && answer_ref.slot && !answer_ref.write;
  assign wr_slot_answer_o   = tt_rsp_valid_i && answer_ref.slot && answer_ref.write;
  assign answer_slot_o      = tsp_io_slot_t'(answer_ref.idx);
  assign answer_burst_idx_o = tsp_io_burst_idx_t'(answer_ref.idx);

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSUME(TtAnswerExpected_M, tt_rsp_valid_i |-> (lk_inuse_q != '0))
  `TSP_ASSERT_HANDSHAKE(TtReqHandshake_A, tt_req_valid_o, tt_req_ready_i, tt_req_page_o)
  `TSP_ASSERT(LookupOrderRoom_A, lk_fire |-> order_push_ready)
  `TSP_ASSERT(AnswerExpected_A, tt_rsp_valid_i |-> order_valid)
  `TSP_ASSERT(LookupInUse_A, lk_inuse_q <= LK_MAX)
  `TSP_ASSERT_ONEHOT0(OneTake_A, {rd_slot_take_o, wr_slot_take_o, rd_burst_take_o, wr_burst_take_o})
  `TSP_ASSERT(TakeWanted_A, (lk_load |-> (lk_want & lk_grant) != '0))

endmodule
