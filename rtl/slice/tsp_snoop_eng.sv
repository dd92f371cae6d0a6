// ============================================================================
// tsp_snoop_eng.sv : snoop issue, acknowledgement counting, data capture
// ============================================================================

`include "tsp_assert.svh"

module tsp_snoop_eng
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          init_done_i,
    // MSHR snoops
    input  logic          mshr_snp_valid_i,
    output logic          mshr_snp_ready_o,
    input  tsp_snp_req_t  mshr_snp_i,
    output logic          mshr_done_valid_o,
    output tsp_snp_done_t mshr_done_o,
    // writeback buffer snoops, done id is the writeback entry
    input  logic          wbb_snp_valid_i,
    output logic          wbb_snp_ready_o,
    input  tsp_snp_req_t  wbb_snp_i,
    output logic          wbb_done_valid_o,
    output tsp_snp_done_t wbb_done_o,
    // snoop responses
    input  logic          srsp_valid_i,
    output logic          srsp_ready_o,
    input  tsp_srsp_msg_t srsp_i,
    // snoop messages toward egress
    output logic          snp_valid_o,
    input  logic          snp_ready_i,
    output tsp_dn_msg_t   snp_o,
    // entries with acknowledgements outstanding
    output logic          busy_o
);

  localparam int unsigned NUM_OWNERS = 2;
  localparam int unsigned NUM_ENTRIES = NUM_OWNERS * NUM_MSHR;
  localparam int unsigned ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int unsigned ACK_CNT_W = $clog2(NUM_CORES + 1);
  localparam int unsigned PAYLOAD_W = $bits(tsp_poison_t) + $bits(tsp_line_data_t);
  localparam int unsigned SNP_FIFO_DEPTH = 2;

  typedef logic [ENTRY_W-1:0] entry_idx_t;
  typedef logic [ACK_CNT_W-1:0] ack_cnt_t;

  typedef struct packed {
    tsp_poison_t    poison;
    tsp_line_data_t data;
  } payload_t;

  // MSHR entries first, writeback entries above them
  function automatic entry_idx_t tag_index(tsp_snp_tag_t tag);
    return {tag.owner == SNP_OWNER_WBB, tag.entry};
  endfunction

  function automatic ack_cnt_t popcount(tsp_core_vec_t vec);
    ack_cnt_t sum;
    sum = '0;
    for (int i = 0; i < NUM_CORES; i++) begin
      sum = sum + ack_cnt_t'(vec[i]);
    end
    return sum;
  endfunction

  // ==========================================================================
  // Request intake
  // ==========================================================================

  logic         [                         1:0] req_valid;
  logic         [                         1:0] req_grant;
  logic                                        req_grant_idx;
  logic                                        req_take;
  tsp_snp_req_t                                req_sel;
  logic                                        fifo_in_ready;
  logic                                        fifo_out_valid;
  tsp_snp_req_t                                fifo_out;
  logic         [$clog2(SNP_FIFO_DEPTH+1)-1:0] fifo_count;

  assign req_valid = {wbb_snp_valid_i, mshr_snp_valid_i};
  assign req_take = (|req_valid) && fifo_in_ready;
  assign req_sel = req_grant_idx ? wbb_snp_i : mshr_snp_i;

  assign mshr_snp_ready_o = fifo_in_ready && req_grant[0];
  assign wbb_snp_ready_o = fifo_in_ready && req_grant[1];

  tsp_rr_arb #(
      .N(2)
  ) u_req_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (req_valid),
      .accept_i   (req_take),
      .grant_o    (req_grant),
      .grant_idx_o(req_grant_idx)
  );

  tsp_fifo #(
      .T    (tsp_snp_req_t),
      .DEPTH(SNP_FIFO_DEPTH)
  ) u_req_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (req_take),
      .in_ready_o (fifo_in_ready),
      .in_data_i  (req_sel),
      .out_valid_o(fifo_out_valid),
      .out_ready_i(snp_ready_i),
      .out_data_o (fifo_out),
      .count_o    (fifo_count)
  );

  // ==========================================================================
  // Snoop message
  // ==========================================================================

  always_comb begin
    snp_o         = '0;
    snp_o.op      = fifo_out.op;
    snp_o.target  = fifo_out.targets;
    snp_o.snp_tag = fifo_out.tag;
    snp_o.grant   = GRANT_I;
    snp_o.line    = fifo_out.line;
  end

  assign snp_valid_o = fifo_out_valid;

  // ==========================================================================
  // Response register
  // ==========================================================================

  logic          rsp_valid_q;
  /* verilator lint_off UNUSEDSIGNAL */  // the responding core is not needed
  tsp_srsp_msg_t rsp_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign srsp_ready_o = init_done_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= srsp_valid_i && srsp_ready_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (srsp_valid_i && srsp_ready_o) begin
      rsp_q <= srsp_i;
    end
  end

  // ==========================================================================
  // Acknowledgement counters
  // ==========================================================================

  ack_cnt_t   [NUM_ENTRIES-1:0] ack_cnt_q;
  logic       [NUM_ENTRIES-1:0] data_held_q;
  entry_idx_t                   req_idx;
  entry_idx_t                   send_idx;
  logic                         send;
  entry_idx_t                   rsp_idx;
  logic                         rsp_known;
  logic                         rsp_last;
  logic                         rsp_data_held;

  assign req_idx = tag_index(req_sel.tag);
  assign send_idx = tag_index(fifo_out.tag);
  assign send = snp_valid_o && snp_ready_i;
  assign rsp_idx = tag_index(rsp_q.snp_tag);
  assign rsp_known = rsp_valid_q && (rsp_q.snp_tag.owner inside {SNP_OWNER_MSHR, SNP_OWNER_WBB});
  assign rsp_last = rsp_known && (ack_cnt_q[rsp_idx] == ack_cnt_t'(1));
  assign rsp_data_held = data_held_q[rsp_idx];

  // A count is loaded when its snoop leaves for DN, which is before any
  // response can come back, and keeps the popcount off the intake path.
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry
    logic load;
    logic ack;

    assign load = send && (send_idx == entry_idx_t'(e));
    assign ack  = rsp_known && (rsp_idx == entry_idx_t'(e)) && (ack_cnt_q[e] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ack_cnt_q[e]   <= '0;
        data_held_q[e] <= 1'b0;
      end else if (load) begin
        ack_cnt_q[e]   <= popcount(fifo_out.targets);
        data_held_q[e] <= 1'b0;
      end else if (ack) begin
        ack_cnt_q[e] <= ack_cnt_q[e] - 1'b1;
        if (ack_cnt_q[e] == ack_cnt_t'(1)) begin
          data_held_q[e] <= 1'b0;
        end else if (rsp_q.has_data) begin
          data_held_q[e] <= 1'b1;
        end
      end
    end
  end

  assign busy_o = (ack_cnt_q != '0) || fifo_out_valid || rsp_valid_q;

  // ==========================================================================
  // Data capture
  // ==========================================================================

  // One port is enough: a response either writes its data (not the last one),
  // reads the held data (last, without data) or passes its own data straight
  // to the completion (last, with data).
  logic     ram_req;
  logic     ram_we;
  payload_t ram_wdata;
  payload_t ram_rdata;

  assign ram_we    = rsp_known && rsp_q.has_data && !rsp_last;
  assign ram_req   = ram_we || (rsp_last && !rsp_q.has_data && rsp_data_held);
  assign ram_wdata = '{poison: rsp_q.poison, data: rsp_q.data};

  tsp_ram_1p #(
      .DEPTH(NUM_ENTRIES),
      .WIDTH(PAYLOAD_W)
  ) u_data_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (rsp_idx),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Completion
  // ==========================================================================

  logic         done_valid_q;
  logic         done_wbb_q;
  tsp_mshr_id_t done_id_q;
  logic         done_has_data_q;
  logic         done_from_ram_q;
  payload_t     done_bypass_q;
  payload_t     done_payload;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q    <= 1'b0;
      done_wbb_q      <= 1'b0;
      done_id_q       <= '0;
      done_has_data_q <= 1'b0;
      done_from_ram_q <= 1'b0;
    end else begin
      done_valid_q    <= rsp_last;
      done_wbb_q      <= rsp_q.snp_tag.owner == SNP_OWNER_WBB;
      done_id_q       <= rsp_q.snp_tag.entry;
      done_has_data_q <= rsp_q.has_data || rsp_data_held;
      done_from_ram_q <= !rsp_q.has_data;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_last && rsp_q.has_data) begin
      done_bypass_q <= '{poison: rsp_q.poison, data: rsp_q.data};
    end
  end

  always_comb begin
    done_payload = '0;
    if (done_has_data_q) begin
      done_payload = done_from_ram_q ? ram_rdata : done_bypass_q;
    end
  end

  always_comb begin
    mshr_done_o          = '0;
    mshr_done_o.id       = done_id_q;
    mshr_done_o.has_data = done_has_data_q;
    mshr_done_o.poison   = done_payload.poison;
    mshr_done_o.data     = done_payload.data;
  end

  assign wbb_done_o        = mshr_done_o;
  assign mshr_done_valid_o = done_valid_q && !done_wbb_q;
  assign wbb_done_valid_o  = done_valid_q && done_wbb_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  /* verilator lint_off UNUSEDSIGNAL */  // FIFO count serves the assertions only
  logic [$clog2(SNP_FIFO_DEPTH+1)-1:0] fifo_count_unused;
  /* verilator lint_on UNUSEDSIGNAL */
  assign fifo_count_unused = fifo_count;

  `TSP_ASSERT(RspForOutstanding_A, rsp_valid_q |-> rsp_known && (ack_cnt_q[rsp_idx] != '0))
  `TSP_ASSERT(OneDataPerSnoop_A, (rsp_known && rsp_q.has_data) |-> !rsp_data_held)
  `TSP_ASSERT(RequestForIdle_A, req_take |-> (ack_cnt_q[req_idx] == '0))
  `TSP_ASSERT(RequestHasTargets_A, req_take |-> (req_sel.targets != '0))
  `TSP_ASSERT(RequestIsSnoop_A, req_take |-> (req_sel.op inside {DN_SNP_INV, DN_SNP_SHR}))
  `TSP_ASSERT(RequestOwner_A,
              req_take |-> (req_sel.tag.owner == (req_grant_idx ? SNP_OWNER_WBB : SNP_OWNER_MSHR)))
  `TSP_ASSERT(NoRspBeforeInit_A, srsp_valid_i |-> init_done_i)
  `TSP_ASSERT(NoSendAndLast_A, !(send && rsp_last && send_idx == rsp_idx))
  `TSP_ASSERT(SendForIdle_A, send |-> (ack_cnt_q[send_idx] == '0))
  `TSP_ASSERT(FifoCountInRange_A, 32'(fifo_count) <= SNP_FIFO_DEPTH)
  // The flag is cleared again at the next issue, so a flag left set on an
  // idle entry shows only in the done payload while done is low.
  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_entry_assert
    `TSP_ASSERT(IdleHoldsNoData_A, (ack_cnt_q[e] == '0) |-> !data_held_q[e])
  end
  `TSP_ASSERT_HANDSHAKE(MshrSnp_A, mshr_snp_valid_i, mshr_snp_ready_o, mshr_snp_i)
  `TSP_ASSERT_HANDSHAKE(WbbSnp_A, wbb_snp_valid_i, wbb_snp_ready_o, wbb_snp_i)
  `TSP_ASSERT_HANDSHAKE(SnpOut_A, snp_valid_o, snp_ready_i, snp_o)
  `TSP_ASSERT_KNOWN(SrspValidKnown_A, srsp_valid_i)
  `TSP_ASSERT_KNOWN(SnpReadyKnown_A, snp_ready_i)
  `TSP_ASSERT_KNOWN(DoneValidKnown_A, done_valid_q)

endmodule
