// ============================================================================
// tsp_fifo.sv : synchronous valid/ready FIFO
// ============================================================================

`include "tsp_assert.svh"

module tsp_fifo #(
    parameter  type         T       = logic,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // push side
    input  logic               in_valid_i,
    output logic               in_ready_o,
    input  T                   in_data_i,
    // pop side
    output logic               out_valid_o,
    input  logic               out_ready_i,
    output T                   out_data_o,
    output logic [COUNT_W-1:0] count_o
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL_COUNT = COUNT_W'(DEPTH);

  // Packed, so synthesis keeps it as flops with per-entry enables, never as a memory.
  T     [  DEPTH-1:0] entry_q;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic               push;
  logic               pop;
  logic               full;
  logic               empty;

  assign full        = (count_q == FULL_COUNT);
  assign empty       = (count_q == '0);
  assign in_ready_o  = !full;
  assign out_valid_o = !empty;
  assign push        = in_valid_i && in_ready_o;
  assign pop         = out_valid_o && out_ready_i;
  assign count_o     = count_q;

  // ==========================================================================
  // Pointers and count
  // ==========================================================================

  always_comb begin
    count_d = count_q;
    if (push && !pop) begin
      count_d = count_q + 1'b1;
    end else if (pop && !push) begin
      count_d = count_q - 1'b1;
    end
  end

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
      count_q <= count_d;
    end
  end

  // ==========================================================================
  // Storage
  // ==========================================================================

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < DEPTH; i++) begin
      if (push && wr_ptr_q == PTR_W'(i)) begin
        entry_q[i] <= in_data_i;
      end
    end
  end

  // An AND-OR select reads no missing entry when DEPTH is not a power of two.
  always_comb begin
    out_data_o = '0;
    for (int i = 0; i < DEPTH; i++) begin
      if (rd_ptr_q == PTR_W'(i)) begin
        out_data_o = entry_q[i];
      end
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(NoPushWhenFull_A, push |-> !full)
  `TSP_ASSERT(NoPopWhenEmpty_A, pop |-> !empty)
  `TSP_ASSERT(PointersAgree_A, (count_q == '0 || count_q == FULL_COUNT) == (wr_ptr_q == rd_ptr_q))
  // the count width leaves room above DEPTH unless DEPTH + 1 is a power of two
  if ((1 << COUNT_W) != DEPTH + 1) begin : g_count_range
    `TSP_ASSERT(CountInRange_A, count_q <= FULL_COUNT)
  end

  `TSP_ASSERT_HANDSHAKE(InHandshake_A, in_valid_i, in_ready_o, in_data_i)
  `TSP_ASSERT_HANDSHAKE(OutHandshake_A, out_valid_o, out_ready_i, out_data_o)
  `TSP_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `TSP_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)

endmodule
