// ============================================================================
// tsp_slice_arb_props.sv : set busy rule of the slice arbiter
// ============================================================================

module tsp_slice_arb_props
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                                               clk_i,
    input  logic                                               rst_ni,
    input  logic                                               cmp_valid_i,
    input  tsp_slice_op_t                                      cmp_op_i,
    input  logic                                               rq_valid_i,
    input  tsp_slice_op_t                                      rq_op_i,
    input  logic                                               in_next_valid_i,
    input  tsp_slice_op_t                                      in_next_op_i,
    input  logic                                               mig_next_valid_i,
    input  tsp_slice_op_t                                      mig_next_op_i,
    input  logic          [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0]   data_wq_valid_i,
    input  tsp_set_t      [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0]   data_wq_set_i,
    // seen by the testbench
    output logic                                               issue_valid_o,
    output tsp_slice_op_t                                      issue_op_o
);

  // T1 .. T3 and D1 .. E, with the stages of the macro pins
  localparam int unsigned NUM_STAGES = TAG_RD_LATENCY + DATA_RD_LATENCY + 2;

  // ==========================================================================
  // Design
  // ==========================================================================

  // Credits are left wide open: this proof is about sets only.
  logic                                           cmp_ready;
  logic                                           rq_ready;
  logic                                           in_ready;
  logic                                           mig_ready;
  logic [$clog2(IO_RSP_FIFO_DEPTH+1)-1:0]         io_inflight;
  logic [NUM_BANKS-1:0][ TAG_WQ_CNT_W-1:0]        tag_wq_count;
  logic [NUM_BANKS-1:0][DATA_WQ_CNT_W-1:0]        data_wq_count;

  assign tag_wq_count  = '0;
  assign data_wq_count = '0;

  // The ingress and the migration class offer their candidates from
  // registers, which take the next op whenever the candidate leaves or is
  // empty, as the arbiter's check ahead expects.
  logic          in_valid_q;
  tsp_slice_op_t in_op_q;
  logic          mig_valid_q;
  tsp_slice_op_t mig_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q  <= 1'b0;
      in_op_q     <= '0;
      mig_valid_q <= 1'b0;
      mig_op_q    <= '0;
    end else begin
      if (!in_valid_q || in_ready) begin
        in_valid_q <= in_next_valid_i;
        in_op_q    <= in_next_op_i;
      end
      if (!mig_valid_q || mig_ready) begin
        mig_valid_q <= mig_next_valid_i;
        mig_op_q    <= mig_next_op_i;
      end
    end
  end

  tsp_slice_arb u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (1'b1),
      .cmp_valid_i    (cmp_valid_i),
      .cmp_ready_o    (cmp_ready),
      .cmp_op_i       (cmp_op_i),
      .rq_valid_i     (rq_valid_i),
      .rq_ready_o     (rq_ready),
      .rq_op_i        (rq_op_i),
      .in_valid_i     (in_valid_q),
      .in_ready_o     (in_ready),
      .in_op_i        (in_op_q),
      .in_next_valid_i(in_next_valid_i),
      .in_next_op_i   (in_next_op_i),
      // A request taken by the page filter is not issued, so the busy rule
      // does not see it; the filter stays out of this harness.
      .ent_valid_i    ('0),
      .ent_page_i     ('0),
      .ent_change_i   ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .req_cand_valid_o(),
      .req_cand_op_o  (),
      .req_cand_match_o(),
      /* verilator lint_on PINCONNECTEMPTY */
      .hold_hit_i     (1'b0),
      .hold_ok_i      (1'b0),
      /* verilator lint_off PINCONNECTEMPTY */
      .hold_take_o    (),
      .rq_drop_valid_o(),
      .rq_drop_id_o   (),
      /* verilator lint_on PINCONNECTEMPTY */
      .mig_valid_i    (mig_valid_q),
      .mig_ready_o    (mig_ready),
      .mig_op_i       (mig_op_q),
      .mig_next_valid_i(mig_next_valid_i),
      .mig_next_op_i  (mig_next_op_i),
      .tag_wq_count_i (tag_wq_count),
      .data_wq_count_i(data_wq_count),
      .data_wq_valid_i(data_wq_valid_i),
      .data_wq_set_i  (data_wq_set_i),
      .egress_credit_i('1),
      .io_rsp_free_i  ('1),
      .mshr_free_i    ('1),
      .wbb_free_i     ('1),
      .replay_free_i  ('1),
      .issue_valid_o  (issue_valid_o),
      .issue_op_o     (issue_op_o),
      .io_inflight_o  (io_inflight)
  );

  // ==========================================================================
  // Sets in flight, rebuilt from the issue port
  // ==========================================================================

  // An op queues its tag row in D1 and may write a data row at E, unless it
  // is an I/O read, a core request other than WriteBack, a failed fill or a
  // snoop completion without data.
  function automatic logic may_write_data(tsp_slice_op_t op);
    case (op.kind)
      OPK_IO_RD: return 1'b0;
      OPK_CORE:  return op.req_op == REQ_WRITEBACK;
      OPK_FILL:  return !op.err;
      OPK_SNOOP: return op.has_data;
      OPK_MIG:   return op.mig.op == MIG_LINE_INSTALL;
      default:   return 1'b1;
    endcase
  endfunction

  // An older op holds its set in T1 only, because the tag array hands a
  // younger read of the set the older row write up to the read's T2.
  localparam int unsigned SET_HOLD_STAGE = 0;

  logic     [NUM_STAGES-1:0] stage_valid_q;
  tsp_set_t [NUM_STAGES-1:0] stage_set_q;
  logic     [NUM_STAGES-1:0] stage_wr_q;
  tsp_set_t                  issue_set;
  logic                      set_in_flight;
  logic                      set_queued;

  assign issue_set = line_set(issue_op_o.line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      stage_set_q   <= '0;
      stage_wr_q    <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[NUM_STAGES-2:0], issue_valid_o};
      stage_set_q   <= {stage_set_q[NUM_STAGES-2:0], issue_set};
      stage_wr_q    <= {stage_wr_q[NUM_STAGES-2:0], may_write_data(issue_op_o)};
    end
  end

  // an older op of the set in T1 or still to queue its data write, and a
  // queued data write of the set
  always_comb begin
    set_in_flight = 1'b0;
    set_queued    = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      set_in_flight |= stage_valid_q[s] && stage_set_q[s] == issue_set &&
          (s <= SET_HOLD_STAGE || stage_wr_q[s]);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < DATA_WQ_DEPTH; e++) begin
        set_queued |= data_wq_valid_i[b][e] && data_wq_set_i[b][e] == issue_set;
      end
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
  // Data write queues, fed only by the operations in flight
  // ==========================================================================

  // A data write enters its queue from E, so a set queued now was queued in
  // the last cycle or left the flight there. The arbiter's checks taken a
  // cycle ahead rely on this.
  logic     [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_valid_q;
  tsp_set_t [NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_set_q;
  logic                                        data_from_q;
  tsp_set_t                                    data_from_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_valid_q <= '0;
      data_from_q  <= 1'b0;
    end else begin
      data_valid_q <= data_wq_valid_i;
      data_from_q  <= stage_valid_q[NUM_STAGES-1] && stage_wr_q[NUM_STAGES-1];
    end
  end

  always_ff @(posedge clk_i) begin
    data_set_q      <= data_wq_set_i;
    data_from_set_q <= stage_set_q[NUM_STAGES-1];
  end

  // Entries keep their place here, which the real queues do not, but the
  // arbiter reads a queue only as a set of sets.
  logic queues_fed;

  always_comb begin
    queues_fed = 1'b1;
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < DATA_WQ_DEPTH; e++) begin
        queues_fed &= !data_wq_valid_i[b][e] ||
            (data_valid_q[b][e] && data_set_q[b][e] == data_wq_set_i[b][e]) ||
            (data_from_q && data_from_set_q == data_wq_set_i[b][e]);
      end
    end
  end

  AsmQueuesFed: assume property (@(posedge clk_i) !rst_ni || queues_fed);

  // ==========================================================================
  // Properties, one-expression form for the proofs
  // ==========================================================================

  // no op issues to a set with an older op in T1 or with a data write still to
  // queue, or with a queued data write
  NoIssueInFlight: assert property (@(posedge clk_i) !rst_ni || !issue_valid_o || !set_in_flight);
  NoIssueQueued: assert property (@(posedge clk_i) !rst_ni || !issue_valid_o || !set_queued);
`ifdef FORMAL
  // a head whose check passes is free by the check taken now
  function automatic logic busy_now(tsp_set_t set);
    logic busy;
    busy = 1'b0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      busy |= stage_valid_q[s] && stage_set_q[s] == set && (s <= SET_HOLD_STAGE || stage_wr_q[s]);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < DATA_WQ_DEPTH; e++) begin
        busy |= data_wq_valid_i[b][e] && data_wq_set_i[b][e] == set;
      end
    end
    return busy;
  endfunction

  HelpCmp:
  assert property (@(posedge clk_i) !rst_ni || !(u_dut.cmp_valid && u_dut.cmp_checked_q) ||
                   !u_dut.set_free(u_dut.cmp_hazard_q, line_set(u_dut.cmp_op.line), u_dut.last) ||
                   !busy_now(line_set(u_dut.cmp_op.line)));
  HelpReplay:
  assert property (@(posedge clk_i) !rst_ni || !(u_dut.rq_valid && u_dut.rq_checked_q) ||
                   !u_dut.set_free(u_dut.rq_hazard_q, line_set(u_dut.rq_op.line), u_dut.last) ||
                   !busy_now(line_set(u_dut.rq_op.line)));
  HelpNew:
  assert property (@(posedge clk_i) !rst_ni || !in_valid_q ||
                   !u_dut.set_free(u_dut.in_hazard_q, line_set(in_op_q.line), u_dut.last) ||
                   !busy_now(line_set(in_op_q.line)));
  HelpMig:
  assert property (@(posedge clk_i) !rst_ni || !mig_valid_q ||
                   !u_dut.set_free(u_dut.mig_hazard_q, line_set(mig_op_q.line), u_dut.last) ||
                   !busy_now(line_set(mig_op_q.line)));
  for (genvar s = 0; s < NUM_STAGES; s++) begin : g_help
    HelpStage:
    assert property (@(posedge clk_i) !rst_ni ||
                     (u_dut.flight_q[s].valid == stage_valid_q[s] &&
                      (!stage_valid_q[s] || (u_dut.flight_q[s].set == stage_set_q[s] &&
                                             u_dut.flight_q[s].data_wr == stage_wr_q[s]))));
  end
`endif

  // ==========================================================================
  // Properties, concurrent form for simulation
  // ==========================================================================

`ifndef FORMAL
  int unsigned fail_count[2];

  NoIssueInFlight_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o |-> !set_in_flight)
  else fail_count[0]++;
  NoIssueQueued_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_valid_o |-> !set_queued)
  else fail_count[1]++;
`endif

endmodule
