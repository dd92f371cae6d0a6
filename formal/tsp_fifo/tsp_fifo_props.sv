// ============================================================================
// tsp_fifo_props.sv : FIFO order, loss and flag properties
// ============================================================================

module tsp_fifo_props #(
    parameter  int unsigned DEPTH   = 3,
    parameter  int unsigned DATA_W  = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               in_valid_i,
    input  logic [ DATA_W-1:0] in_data_i,
    input  logic               out_ready_i,
    input  logic               track_i,
    // seen by the testbench
    output logic               in_ready_o,
    output logic               out_valid_o,
    output logic [ DATA_W-1:0] out_data_o,
    output logic [COUNT_W-1:0] count_o
);

  tsp_fifo #(
      .T    (logic [DATA_W-1:0]),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_data_i),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data_o),
      .count_o    (count_o)
  );

  // ==========================================================================
  // Reference count and tracked entry
  // ==========================================================================

  logic                push;
  logic                pop;
  logic [COUNT_W-1:0]  count_q;
  logic                tracking_q;
  logic [COUNT_W-1:0]  ahead_q;
  logic [ DATA_W-1:0]  tracked_q;
  logic                take;

  assign push = in_valid_i && in_ready_o;
  assign pop  = out_valid_o && out_ready_i;
  assign take = !tracking_q && track_i && push;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q    <= '0;
      tracking_q <= 1'b0;
      ahead_q    <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(pop);
      if (take) begin
        tracking_q <= 1'b1;
        ahead_q    <= count_q - COUNT_W'(pop);
      end else if (tracking_q && pop) begin
        if (ahead_q == '0) begin
          tracking_q <= 1'b0;
        end else begin
          ahead_q <= ahead_q - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      tracked_q <= in_data_i;
    end
  end

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  AsmResetFirst: assume property (@(posedge clk_i) started_q || !rst_ni);

  // ==========================================================================
  // Properties, one-expression form for the proofs
  // ==========================================================================

  CountExact: assert property (@(posedge clk_i) !rst_ni || count_o == count_q);
  ReadyWhenRoom:
  assert property (@(posedge clk_i) !rst_ni || in_ready_o == (count_q != COUNT_W'(DEPTH)));
  ValidWhenHeld: assert property (@(posedge clk_i) !rst_ni || out_valid_o == (count_q != '0));
  // the tracked entry leaves after exactly the entries ahead of it
  InOrder:
  assert property (@(posedge clk_i) !rst_ni || !(tracking_q && ahead_q == '0) ||
                   (out_valid_o && out_data_o == tracked_q));
  StillHeld: assert property (@(posedge clk_i) !rst_ni || !tracking_q || ahead_q < count_q);

  // ==========================================================================
  // Properties, concurrent form for simulation
  // ==========================================================================

`ifndef FORMAL
  int unsigned fail_count[5];

  CountExact_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push || pop) |=> count_o == count_q)
  else fail_count[0]++;
  NotReadyWhenFull_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q == COUNT_W'(DEPTH)) |-> !in_ready_o)
  else fail_count[1]++;
  ReadyWhenRoom_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q != COUNT_W'(DEPTH)) |-> in_ready_o)
  else fail_count[1]++;
  ValidWhenHeld_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (count_q != '0) |-> out_valid_o)
  else fail_count[2]++;
  InOrder_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (tracking_q && ahead_q == '0) |-> out_valid_o && out_data_o == tracked_q)
  else fail_count[3]++;
  StillHeld_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |=> ahead_q < count_q)
  else fail_count[4]++;
`endif

endmodule
