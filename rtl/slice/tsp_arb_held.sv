// ============================================================================
// tsp_arb_held.sv : reservations held by ops in flight
// ============================================================================

module tsp_arb_held
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_arb_pkg::*;
(
    input  logic    clk_i,
    input  logic    rst_ni,
    // op entering T1, and the ops leaving T3 and E
    input  flight_t enter_i,
    /* verilator lint_off UNUSEDSIGNAL */  // each leaving stage moves only the counts it ends
    input  flight_t leave_tag_i,
    input  flight_t leave_all_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output held_t   held_o
);

  // The counts are kept in flops and moved by the op that enters T1 and the
  // one that leaves the counted stages, so that the credit checks of the
  // next issue start at flops instead of at a sum over every stage.
  held_t     held_q;
  held_t     held_left;
  held_t     held_next;
  tsp_bank_t enter_bank;
  tsp_bank_t all_bank;

  assign enter_bank = enter_i.set[BANK_W-1:0];
  assign all_bank   = leave_all_i.set[BANK_W-1:0];

  // Leaving ops are taken off first, from flops only. The entering op, which
  // comes late from the grant, then only selects between a count and the
  // count plus one.
  always_comb begin
    held_left = held_q;

    // every stage
    held_left.core = held_left.core -
        EGRESS_CREDIT_W'(leave_all_i.valid && leave_all_i.dest == DEST_CORE);
    held_left.io = held_left.io - IO_CNT_W'(leave_all_i.valid && leave_all_i.dest == DEST_IO);
    if (leave_all_i.valid && leave_all_i.data_wr) begin
      held_left.data[all_bank] = held_left.data[all_bank] - 1'b1;
    end

    // T1 .. T3
    held_left.req = held_left.req -
        (MSHR_ID_W + 1)'(leave_tag_i.valid && leave_tag_i.req_class);
    held_left.wbb = held_left.wbb - (WBB_ID_W + 1)'(leave_tag_i.valid && leave_tag_i.wbb_class);
    held_left.fresh = held_left.fresh -
        (REPLAY_ID_W + 1)'(leave_tag_i.valid && leave_tag_i.req_new);
  end

  always_comb begin
    held_next = held_left;
    if (enter_i.valid && enter_i.dest == DEST_CORE) begin
      held_next.core = held_left.core + 1'b1;
    end
    if (enter_i.valid && enter_i.dest == DEST_IO) begin
      held_next.io = held_left.io + 1'b1;
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (enter_i.valid && enter_i.data_wr && enter_bank == BANK_W'(b)) begin
        held_next.data[b] = held_left.data[b] + 1'b1;
      end
    end
    if (enter_i.valid && enter_i.req_class) begin
      held_next.req = held_left.req + 1'b1;
    end
    if (enter_i.valid && enter_i.wbb_class) begin
      held_next.wbb = held_left.wbb + 1'b1;
    end
    if (enter_i.valid && enter_i.req_new) begin
      held_next.fresh = held_left.fresh + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= '0;
    end else begin
      held_q <= held_next;
    end
  end

  assign held_o = held_q;

endmodule
