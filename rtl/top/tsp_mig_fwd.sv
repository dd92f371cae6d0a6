// ============================================================================
// tsp_mig_fwd.sv : forward path of the migration engine
// ============================================================================

`include "tsp_assert.svh"

// Requests that S held cross the engine to D on a channel of their own: a
// forward buffer, loaded from the answer register, and a forward register with
// a valid per slice. The buffer takes one forward per cycle while D takes them.
module tsp_mig_fwd
  import tsp_pkg::*;
  import tsp_mig_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // a MIG_FORWARD response in the answer register
    input  logic                            load_i,
    input  tsp_mig_fwd_t                    load_fwd_i,
    // no room for the forward that the answer arbiter would take now
    output logic                            full_o,
    // D of each context
    input  tsp_slice_id_t [NUM_MIG_CTX-1:0] dst_slice_i,
    // a forward of the context is between the answer register and D
    output logic          [NUM_MIG_CTX-1:0] busy_o,

    // forward channel to the slices
    output logic          [ NUM_SLICES-1:0] fwd_valid_o,
    input  logic          [ NUM_SLICES-1:0] fwd_ready_i,
    output tsp_mig_fwd_t                    fwd_o
);

  localparam int unsigned BUF_CNT_W = $clog2(FWD_BUF_DEPTH + 1);

  logic                 buf_valid;
  tsp_mig_fwd_t         buf_head;
  logic [BUF_CNT_W-1:0] buf_count;
  logic                 fire;
  logic                 out_valid_q;
  tsp_mig_fwd_t         out_q;
  tsp_slice_id_t        out_slice_q;
  logic                 out_free;
  logic                 sent;

  // ==========================================================================
  // Forward buffer
  // ==========================================================================

  // A forward is taken from the slices while the buffer has room for it beside
  // the forward that the answer register may hold, so the take rule keeps room
  // for every load and the buffer's ready is not needed.
  assign full_o = (32'(buf_count) + 32'(load_i)) >= FWD_BUF_DEPTH;

  tsp_fifo #(
      .T    (tsp_mig_fwd_t),
      .DEPTH(FWD_BUF_DEPTH)
  ) u_buf (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (load_i),
      /* verilator lint_off PINCONNECTEMPTY */  // the take rule keeps room for every forward
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (load_fwd_i),
      .out_valid_o(buf_valid),
      .out_ready_i(fire),
      .out_data_o (buf_head),
      .count_o    (buf_count)
  );

  // ==========================================================================
  // Forward register
  // ==========================================================================

  // Loaded whenever it is empty or its forward is taken, and never waits for
  // the operation register.
  assign out_free = !out_valid_q || fwd_ready_i[out_slice_q];
  assign fire     = out_free && buf_valid;
  assign sent     = out_valid_q && fwd_ready_i[out_slice_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_slice_q <= '0;
    end else if (out_free) begin
      out_valid_q <= buf_valid;
      if (buf_valid) begin
        out_slice_q <= dst_slice_i[buf_head.ctx];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fire) begin
      out_q <= buf_head;
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_port
    assign fwd_valid_o[s] = out_valid_q && (out_slice_q == tsp_slice_id_t'(s));
  end

  assign fwd_o = out_q;

  // ==========================================================================
  // Forwards in the engine per context
  // ==========================================================================

  // D's RELEASE waits while a forward of its context is still in the engine,
  // from the answer register to the handshake with D.
  logic [NUM_MIG_CTX-1:0][FWD_CNT_W-1:0] count_q;

  for (genvar k = 0; k < NUM_MIG_CTX; k++) begin : g_count
    logic up;
    logic down;

    assign up   = load_i && (load_fwd_i.ctx == tsp_mig_ctx_t'(k));
    assign down = sent && (out_q.ctx == tsp_mig_ctx_t'(k));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[k] <= '0;
      end else begin
        count_q[k] <= count_q[k] + FWD_CNT_W'(up) - FWD_CNT_W'(down);
      end
    end

    assign busy_o[k] = up || (count_q[k] != '0);

    `TSP_ASSERT(CountBounded_A, 32'(count_q[k]) <= FWD_BUF_DEPTH + 2)
    `TSP_ASSERT(CountNoWrap_A, down |-> (count_q[k] != '0))
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_port_assert
    `TSP_ASSERT_HANDSHAKE(FwdHandshake_A, fwd_valid_o[s], fwd_ready_i[s], fwd_o)
  end

  `TSP_ASSERT(BufferRoom_A, load_i |-> 32'(buf_count) < FWD_BUF_DEPTH)
  `TSP_ASSERT(OneTarget_A, $onehot0(fwd_valid_o))
  `TSP_ASSERT_KNOWN(ValidKnown_A, fwd_valid_o)

endmodule
