// ============================================================================
// tsp_snoop_eng_props.sv : snoop acknowledgement counting properties
// ============================================================================

module tsp_snoop_eng_props
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          mshr_snp_valid_i,
    input  tsp_snp_req_t  mshr_snp_i,
    input  logic          wbb_snp_valid_i,
    input  tsp_snp_req_t  wbb_snp_i,
    input  logic          srsp_valid_i,
    input  tsp_srsp_msg_t srsp_i,
    input  logic          snp_ready_i,
    // seen by the testbench
    output logic          mshr_snp_ready_o,
    output logic          wbb_snp_ready_o,
    output logic          snp_valid_o,
    output tsp_dn_msg_t   snp_o,
    output logic          mshr_done_valid_o,
    output logic          wbb_done_valid_o,
    output tsp_snp_done_t done_o
);

  localparam int unsigned NUM_ENTRIES = 2 * NUM_MSHR;
  localparam int unsigned ENTRY_W = $clog2(NUM_ENTRIES);
  localparam int unsigned ACK_CNT_W = $clog2(NUM_CORES + 1);

  typedef logic [ENTRY_W-1:0] entry_idx_t;

  function automatic entry_idx_t tag_index(tsp_snp_tag_t tag);
    return {tag.owner == SNP_OWNER_WBB, tag.entry};
  endfunction

  // ==========================================================================
  // Design
  // ==========================================================================

  logic          srsp_ready;
  tsp_snp_done_t wbb_done;
  logic          busy;

  tsp_snoop_eng u_dut (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (1'b1),
      .mshr_snp_valid_i (mshr_snp_valid_i),
      .mshr_snp_ready_o (mshr_snp_ready_o),
      .mshr_snp_i       (mshr_snp_i),
      .mshr_done_valid_o(mshr_done_valid_o),
      .mshr_done_o      (done_o),
      .wbb_snp_valid_i  (wbb_snp_valid_i),
      .wbb_snp_ready_o  (wbb_snp_ready_o),
      .wbb_snp_i        (wbb_snp_i),
      .wbb_done_valid_o (wbb_done_valid_o),
      .wbb_done_o       (wbb_done),
      .srsp_valid_i     (srsp_valid_i),
      .srsp_ready_o     (srsp_ready),
      .srsp_i           (srsp_i),
      .snp_valid_o      (snp_valid_o),
      .snp_ready_i      (snp_ready_i),
      .snp_o            (snp_o),
      .busy_o           (busy)
  );

  // ==========================================================================
  // Reference entries
  // ==========================================================================

  // An entry is open from the intake of its snoop until its completion. Its
  // pending vector holds the cores that received the snoop and have not
  // answered yet.
  logic          [NUM_ENTRIES-1:0] open_q;
  logic          [NUM_ENTRIES-1:0] sent_q;
  logic          [NUM_ENTRIES-1:0] dirty_q;
  tsp_snp_req_t  [NUM_ENTRIES-1:0] req_q;
  tsp_core_vec_t [NUM_ENTRIES-1:0] pending_q;

  // completion expected two cycles after the last acknowledgement
  logic          [            1:0] expect_q;
  entry_idx_t    [            1:0] expect_idx_q;
  logic          [            1:0] expect_data_q;

  logic                            mshr_take;
  logic                            wbb_take;
  entry_idx_t                      mshr_idx;
  entry_idx_t                      wbb_idx;
  logic                            send;
  entry_idx_t                      send_idx;
  logic                            ack;
  entry_idx_t                      ack_idx;
  tsp_core_vec_t                   ack_core;
  logic                            ack_last;

  assign mshr_take = mshr_snp_valid_i && mshr_snp_ready_o;
  assign wbb_take  = wbb_snp_valid_i && wbb_snp_ready_o;
  assign mshr_idx  = tag_index(mshr_snp_i.tag);
  assign wbb_idx   = tag_index(wbb_snp_i.tag);
  assign send      = snp_valid_o && snp_ready_i;
  assign send_idx  = tag_index(snp_o.snp_tag);
  assign ack       = srsp_valid_i;
  assign ack_idx   = tag_index(srsp_i.snp_tag);

  always_comb begin
    ack_core = '0;
    ack_core[srsp_i.src] = 1'b1;
  end

  assign ack_last = ack && (pending_q[ack_idx] == ack_core);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q    <= '0;
      sent_q    <= '0;
      dirty_q   <= '0;
      pending_q <= '0;
      req_q     <= '0;
      expect_q      <= '0;
      expect_idx_q  <= '0;
      expect_data_q <= '0;
    end else begin
      if (mshr_take) begin
        open_q[mshr_idx]  <= 1'b1;
        sent_q[mshr_idx]  <= 1'b0;
        dirty_q[mshr_idx]   <= 1'b0;
        pending_q[mshr_idx] <= '0;
        req_q[mshr_idx]     <= mshr_snp_i;
      end
      if (wbb_take) begin
        open_q[wbb_idx]  <= 1'b1;
        sent_q[wbb_idx]  <= 1'b0;
        dirty_q[wbb_idx]   <= 1'b0;
        pending_q[wbb_idx] <= '0;
        req_q[wbb_idx]     <= wbb_snp_i;
      end
      if (send) begin
        sent_q[send_idx]    <= 1'b1;
        pending_q[send_idx] <= snp_o.target;
      end
      if (ack) begin
        pending_q[ack_idx] <= pending_q[ack_idx] & ~ack_core;
        if (srsp_i.has_data) begin
          dirty_q[ack_idx] <= 1'b1;
        end
        if (ack_last) begin
          open_q[ack_idx] <= 1'b0;
          sent_q[ack_idx] <= 1'b0;
        end
      end
      expect_q[0]      <= ack_last;
      expect_idx_q[0]  <= ack_idx;
      expect_data_q[0] <= dirty_q[ack_idx] || srsp_i.has_data;
      expect_q[1]      <= expect_q[0];
      expect_idx_q[1]  <= expect_idx_q[0];
      expect_data_q[1] <= expect_data_q[0];
    end
  end

  logic       done_valid;
  logic       done_wbb;
  entry_idx_t done_idx;

  assign done_valid = mshr_done_valid_o || wbb_done_valid_o;
  assign done_wbb   = wbb_done_valid_o;
  assign done_idx   = {done_wbb, done_o.id};

  // ==========================================================================
  // Reset and requester rules
  // ==========================================================================

  logic         started_q = 1'b0;
  logic         mshr_stall_q;
  logic         wbb_stall_q;
  tsp_snp_req_t mshr_held_q;
  tsp_snp_req_t wbb_held_q;

  always_ff @(posedge clk_i) begin
    started_q   <= 1'b1;
    mshr_held_q <= mshr_snp_i;
    wbb_held_q  <= wbb_snp_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_stall_q <= 1'b0;
      wbb_stall_q  <= 1'b0;
    end else begin
      mshr_stall_q <= mshr_snp_valid_i && !mshr_snp_ready_o;
      wbb_stall_q  <= wbb_snp_valid_i && !wbb_snp_ready_o;
    end
  end

  function automatic logic good_request(tsp_snp_req_t req, tsp_snp_owner_e owner);
    return req.tag.owner == owner && req.targets != '0 && req.op inside {DN_SNP_INV, DN_SNP_SHR};
  endfunction

  AsmResetFirst: assume property (@(posedge clk_i) started_q || !rst_ni);
  AsmMshrHold:
  assume property (@(posedge clk_i) !rst_ni || !mshr_stall_q ||
                   (mshr_snp_valid_i && mshr_snp_i == mshr_held_q));
  AsmWbbHold:
  assume property (@(posedge clk_i) !rst_ni || !wbb_stall_q ||
                   (wbb_snp_valid_i && wbb_snp_i == wbb_held_q));
  // an owner snoops again only after its completion
  logic mshr_idle;
  logic wbb_idle;

  assign mshr_idle = !open_q[mshr_idx] && !(expect_q[0] && expect_idx_q[0] == mshr_idx) &&
      !(expect_q[1] && expect_idx_q[1] == mshr_idx);
  assign wbb_idle = !open_q[wbb_idx] && !(expect_q[0] && expect_idx_q[0] == wbb_idx) &&
      !(expect_q[1] && expect_idx_q[1] == wbb_idx);

  AsmMshrRequest:
  assume property (@(posedge clk_i) !rst_ni || !mshr_snp_valid_i ||
                   (good_request(mshr_snp_i, SNP_OWNER_MSHR) && mshr_idle));
  AsmWbbRequest:
  assume property (@(posedge clk_i) !rst_ni || !wbb_snp_valid_i ||
                   (good_request(wbb_snp_i, SNP_OWNER_WBB) && wbb_idle));
  // each core that received the snoop answers it once, and at most one has data
  AsmAckOnce:
  assume property (@(posedge clk_i) !rst_ni || !srsp_valid_i ||
                   (srsp_i.snp_tag.owner inside {SNP_OWNER_MSHR, SNP_OWNER_WBB} &&
                    sent_q[ack_idx] && pending_q[ack_idx][srsp_i.src]));
  AsmOneDirty:
  assume property (@(posedge clk_i) !rst_ni || !srsp_valid_i || !srsp_i.has_data ||
                   !dirty_q[ack_idx]);

  // ==========================================================================
  // Properties, one-expression form for the proofs
  // ==========================================================================

  // the snoop message is sent once, for an open entry, with its request
  SendOnce:
  assert property (@(posedge clk_i) !rst_ni || !send ||
                   (open_q[send_idx] && !sent_q[send_idx] &&
                    snp_o.target == req_q[send_idx].targets && snp_o.op == req_q[send_idx].op &&
                    snp_o.line == req_q[send_idx].line));
  // completion exactly once, two cycles after the last acknowledgement
  DoneAfterLastAck: assert property (@(posedge clk_i) !rst_ni || done_valid == expect_q[1]);
  DoneEntry:
  assert property (@(posedge clk_i) !rst_ni || !expect_q[1] || done_idx == expect_idx_q[1]);
  DoneOneOwner:
  assert property (@(posedge clk_i) !rst_ni || !(mshr_done_valid_o && wbb_done_valid_o));
  // dirty data of any acknowledgement is reported
  DoneHasData:
  assert property (@(posedge clk_i) !rst_ni || !done_valid || done_o.has_data == expect_data_q[1]);

  // ==========================================================================
  // Induction strengthening
  // ==========================================================================

`ifdef FORMAL
  logic [1:0] fifo_open;

  always_comb begin
    fifo_open = '0;
    for (int e = 0; e < NUM_ENTRIES; e++) begin
      fifo_open = fifo_open + 2'(open_q[e] && !sent_q[e]);
    end
  end

  HelpFifoCount: assert property (@(posedge clk_i) !rst_ni || u_dut.fifo_count == fifo_open);

  // the intake FIFO holds the open entries not yet sent, each once
  for (genvar k = 0; k < 2; k++) begin : g_fifo
    tsp_snp_req_t fifo_entry;
    logic         fifo_held;

    assign fifo_entry = u_dut.u_req_fifo.entry_q[k];
    assign fifo_held  = {1'b0, 1'(k) ^ u_dut.u_req_fifo.rd_ptr_q} < u_dut.fifo_count;

    HelpFifoEntry:
    assert property (@(posedge clk_i) !rst_ni || !fifo_held ||
                     (open_q[tag_index(fifo_entry.tag)] && !sent_q[tag_index(fifo_entry.tag)] &&
                      fifo_entry == req_q[tag_index(fifo_entry.tag)]));
  end

  // the two completion stages
  logic       rsp_stage_known;
  entry_idx_t rsp_stage_idx;

  assign rsp_stage_idx = tag_index(u_dut.rsp_q.snp_tag);
  assign rsp_stage_known = u_dut.rsp_q.snp_tag.owner inside {SNP_OWNER_MSHR, SNP_OWNER_WBB};

  HelpRspStage:
  assert property (@(posedge clk_i) !rst_ni || !u_dut.rsp_valid_q ||
                   (rsp_stage_known && (open_q[rsp_stage_idx] ||
                                        (expect_q[0] && expect_idx_q[0] == rsp_stage_idx))));
  HelpExpect0:
  assert property (@(posedge clk_i) !rst_ni ||
                   (expect_q[0] == u_dut.rsp_last && (!expect_q[0] ||
                    (expect_idx_q[0] == rsp_stage_idx &&
                     expect_data_q[0] == (u_dut.rsp_q.has_data || u_dut.rsp_data_held)))));
  HelpExpect1:
  assert property (@(posedge clk_i) !rst_ni ||
                   (expect_q[1] == u_dut.done_valid_q && (!expect_q[1] ||
                    (expect_idx_q[1] == {u_dut.done_wbb_q, u_dut.done_id_q} &&
                     expect_data_q[1] == u_dut.done_has_data_q))));
  HelpFifoPointers:
  assert property (@(posedge clk_i) !rst_ni ||
                   (u_dut.u_req_fifo.wr_ptr_q == (u_dut.u_req_fifo.rd_ptr_q ^ u_dut.fifo_count[0]) &&
                    u_dut.fifo_count <= 2'd2));
  HelpFifoDistinct:
  assert property (@(posedge clk_i) !rst_ni || u_dut.fifo_count != 2'd2 ||
                   u_dut.u_req_fifo.entry_q[0].tag != u_dut.u_req_fifo.entry_q[1].tag);

  for (genvar e = 0; e < NUM_ENTRIES; e++) begin : g_help
    logic [ACK_CNT_W-1:0] pending_count;
    logic                 rsp_here;

    always_comb begin
      pending_count = '0;
      for (int c = 0; c < NUM_CORES; c++) begin
        pending_count = pending_count + ACK_CNT_W'(pending_q[e][c]);
      end
    end

    assign rsp_here = u_dut.rsp_valid_q && tag_index(u_dut.rsp_q.snp_tag) == entry_idx_t'(e);

    HelpCount:
    assert property (@(posedge clk_i) !rst_ni ||
                     u_dut.ack_cnt_q[e] == (open_q[e] && sent_q[e] ? pending_count : '0) +
                     ACK_CNT_W'(rsp_here));
    HelpPendingSubset:
    assert property (@(posedge clk_i) !rst_ni || ((pending_q[e] & ~req_q[e].targets) == '0 &&
                                                  (open_q[e] && sent_q[e] || pending_q[e] == '0)));
    HelpPendingNonzero:
    assert property (@(posedge clk_i) !rst_ni || !open_q[e] || !sent_q[e] || pending_q[e] != '0);
    HelpTargets:
    assert property (@(posedge clk_i) !rst_ni || !open_q[e] ||
                     (req_q[e].targets != '0 && (sent_q[e] || !dirty_q[e])));
    HelpSentOpen: assert property (@(posedge clk_i) !rst_ni || !sent_q[e] || open_q[e]);
    HelpDirty:
    assert property (@(posedge clk_i) !rst_ni ||
                     (rsp_here ? (u_dut.data_held_q[e] == (dirty_q[e] && !u_dut.rsp_q.has_data) &&
                                  (!u_dut.rsp_q.has_data || dirty_q[e])) :
                                 u_dut.data_held_q[e] == (open_q[e] && dirty_q[e])));
  end
`endif

  // ==========================================================================
  // Properties, concurrent form for simulation
  // ==========================================================================

`ifndef FORMAL
  int unsigned fail_count[5];

  SendOnce_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   send |-> open_q[send_idx] && !sent_q[send_idx] &&
                   snp_o.target == req_q[send_idx].targets && snp_o.line == req_q[send_idx].line)
  else fail_count[0]++;
  DoneAfterLastAck_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_last |-> ##2 done_valid)
  else fail_count[1]++;
  NoDoneEarly_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) (ack && !ack_last) |-> ##2 !done_valid)
  else fail_count[1]++;
  DoneEntry_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ack_last |-> ##2 done_idx == $past(ack_idx, 2))
  else fail_count[2]++;
  DoneOneOwner_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_done_valid_o |-> !wbb_done_valid_o)
  else fail_count[3]++;
  DoneHasData_A:
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid |-> done_o.has_data == expect_data_q[1])
  else fail_count[4]++;
`endif

endmodule
