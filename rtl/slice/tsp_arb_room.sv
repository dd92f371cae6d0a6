// ============================================================================
// tsp_arb_room.sv : queue room and credits for the next issue
// ============================================================================

module tsp_arb_room
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_arb_pkg::*;
(
    input  logic                                                                clk_i,
    input  logic                                                                rst_ni,
    // ops in flight and their reservations
    /* verilator lint_off UNUSEDSIGNAL */  // the queues read the bank of each stage up to D1
    input  flight_t        [                 NUM_STAGES-1:0]                    flight_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  held_t                                                               held_i,
    // write queues of the arrays and free resources
    input  logic           [                  NUM_BANKS-1:0][ TAG_WQ_CNT_W-1:0] tag_wq_count_i,
    input  logic           [                  NUM_BANKS-1:0][DATA_WQ_CNT_W-1:0] data_wq_count_i,
    input  logic           [            EGRESS_CREDIT_W-1:0]                    egress_credit_i,
    input  logic           [$clog2(IO_RSP_FIFO_DEPTH+1)-1:0]                    io_rsp_free_i,
    input  logic           [                    MSHR_ID_W:0]                    mshr_free_i,
    input  logic           [                     WBB_ID_W:0]                    wbb_free_i,
    input  logic           [                  REPLAY_ID_W:0]                    replay_free_i,
    // room in both forms, the tag queue room for an op issued now, and the
    // ops of each bank in T1..D1
    output room_t          [                            1:0]                    room_o,
    output logic           [                  NUM_BANKS-1:0]                    tag_room_o,
    output logic           [                  NUM_BANKS-1:0][TAG_WRITE_STAGE:0] tag_bank_ops_o
);

  // ==========================================================================
  // Tag queue use per bank
  // ==========================================================================

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int s = 0; s <= TAG_WRITE_STAGE; s++) begin
        tag_bank_ops_o[b][s] = flight_i[s].valid && flight_i[s].set[BANK_W-1:0] == BANK_W'(b);
      end
    end
  end

  // ==========================================================================
  // Room checks
  // ==========================================================================

  // Every room check is made one cycle ahead from flops, in two forms: [0]
  // for the case that the op issued now takes none of the resource, [1] for
  // the case that it takes one. The issue cycle picks the form with the
  // record of that op, now in flight_q[0]. Ops that leave meanwhile are not
  // counted, which only delays an issue by a cycle.
  room_t [1:0] room_d;
  room_t [1:0] room_q;

  always_comb begin
    for (int k = 0; k < 2; k++) begin
      room_d[k].core  = ({1'b0, held_i.core} + (EGRESS_CREDIT_W + 1)'(k + 1)) <=
          {1'b0, egress_credit_i};
      room_d[k].io    = ({1'b0, held_i.io} + (IO_CNT_W + 1)'(k + 1)) <= {1'b0, io_rsp_free_i};
      room_d[k].req   = ({1'b0, held_i.req} + (MSHR_ID_W + 2)'(k + 1)) <= {1'b0, mshr_free_i};
      room_d[k].fresh = ({1'b0, held_i.fresh} + (REPLAY_ID_W + 2)'(k + 1)) <= {1'b0, replay_free_i};
      room_d[k].wbb   = ({1'b0, held_i.wbb} + (WBB_ID_W + 2)'(k + 1)) <= {1'b0, wbb_free_i};
      for (int b = 0; b < NUM_BANKS; b++) begin
        room_d[k].tag[b] = tag_queue_room_next(tag_wq_count_i[b], tag_bank_ops_o[b], 1'(k));
        room_d[k].data[b] = (32'(data_wq_count_i[b]) + 32'(held_i.data[b]) + 32'(k + 1)) <=
            DATA_WQ_DEPTH;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= '0;
    end else begin
      room_q <= room_d;
    end
  end

  assign room_o = room_q;

  // the reserves of the other writers in tsp_arb_pkg count on this one register
  if (ROOM_LEAD != 1) begin : g_bad_lead
    $error("ROOM_LEAD must equal the one register of the room checks");
  end

  // room of each bank's tag queue for an op issued now
  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      tag_room_o[b] = room_q[flight_i[0].valid && flight_i[0].set[BANK_W-1:0] == BANK_W'(b)].tag[b];
    end
  end

endmodule
