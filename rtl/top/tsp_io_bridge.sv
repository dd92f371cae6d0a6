// ============================================================================
// tsp_io_bridge.sv : I/O-coherent AXI4 slave to slice line requests
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_bridge
  import tsp_pkg::*;
  import tsp_io_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    // AXI4 slave
    input  logic                            s_axi_awvalid_i,
    output logic                            s_axi_awready_o,
    input  logic        [  IO_AXI_ID_W-1:0] s_axi_awid_i,
    input  tsp_pa_t                         s_axi_awaddr_i,
    input  logic        [    AXI_LEN_W-1:0] s_axi_awlen_i,
    input  logic        [   AXI_SIZE_W-1:0] s_axi_awsize_i,
    input  logic        [  AXI_BURST_W-1:0] s_axi_awburst_i,
    input  logic        [IO_AXI_USER_W-1:0] s_axi_awuser_i,
    input  logic                            s_axi_wvalid_i,
    output logic                            s_axi_wready_o,
    input  logic        [   AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic        [   AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                            s_axi_wlast_i,
    output logic                            s_axi_bvalid_o,
    input  logic                            s_axi_bready_i,
    output logic        [  IO_AXI_ID_W-1:0] s_axi_bid_o,
    output logic        [   AXI_RESP_W-1:0] s_axi_bresp_o,
    input  logic                            s_axi_arvalid_i,
    output logic                            s_axi_arready_o,
    input  logic        [  IO_AXI_ID_W-1:0] s_axi_arid_i,
    input  tsp_pa_t                         s_axi_araddr_i,
    input  logic        [    AXI_LEN_W-1:0] s_axi_arlen_i,
    input  logic        [   AXI_SIZE_W-1:0] s_axi_arsize_i,
    input  logic        [  AXI_BURST_W-1:0] s_axi_arburst_i,
    input  logic        [IO_AXI_USER_W-1:0] s_axi_aruser_i,
    output logic                            s_axi_rvalid_o,
    input  logic                            s_axi_rready_i,
    output logic        [  IO_AXI_ID_W-1:0] s_axi_rid_o,
    output logic        [   AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic        [   AXI_RESP_W-1:0] s_axi_rresp_o,
    output logic                            s_axi_rlast_o,
    output tsp_poison_t                     s_axi_ruser_o,

    // translation table lookup
    output logic         tt_req_valid_o,
    input  logic         tt_req_ready_i,
    output tsp_pa_page_t tt_req_page_o,
    input  logic         tt_rsp_valid_i,
    input  logic         tt_rsp_moving_i,
    input  logic         tt_rsp_err_i,
    input  tsp_color_t   tt_rsp_color_i,

    // rename notice from the migration engine
    input  logic                            rename_valid_i,
    output logic                            rename_ready_o,
    input  tsp_slice_id_t                   rename_slice_i,
    input  logic          [  MIG_CTX_W-1:0] rename_ctx_i,
    output logic          [NUM_MIG_CTX-1:0] rename_ack_o,

    // slices
    output logic        [NUM_SLICES-1:0] io_req_valid_o,
    input  logic        [NUM_SLICES-1:0] io_req_ready_i,
    output tsp_io_req_t [NUM_SLICES-1:0] io_req_o,
    input  logic        [NUM_SLICES-1:0] io_rsp_valid_i,
    output logic        [NUM_SLICES-1:0] io_rsp_ready_o,
    input  tsp_io_rsp_t [NUM_SLICES-1:0] io_rsp_i,

    // unsupported burst records
    output logic       fault_valid_o,
    input  logic       fault_ready_i,
    output tsp_fault_t fault_o
);

  // ==========================================================================
  // Unsupported burst records
  // ==========================================================================

  logic       rd_fault_valid;
  tsp_fault_t rd_fault;
  logic       rd_fault_take;
  logic       wr_fault_valid;
  tsp_fault_t wr_fault;
  logic       wr_fault_take;
  logic       fault_valid_q;
  tsp_fault_t fault_q;
  logic       fault_load;

  // one record waits per channel, so a bad burst never stalls the other channel
  assign fault_load    = (!fault_valid_q || fault_ready_i) && (wr_fault_valid || rd_fault_valid);
  assign wr_fault_take = fault_load && wr_fault_valid;
  assign rd_fault_take = fault_load && !wr_fault_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
    end else begin
      if (fault_load) begin
        fault_valid_q <= 1'b1;
      end else if (fault_ready_i) begin
        fault_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fault_load) begin
      fault_q <= wr_fault_valid ? wr_fault : rd_fault;
    end
  end

  assign fault_valid_o = fault_valid_q;
  assign fault_o       = fault_q;

  // ==========================================================================
  // Read and write paths
  // ==========================================================================

  logic                                rd_lk_want;
  tsp_io_burst_idx_t                   rd_lk_idx;
  tsp_pa_page_t                        rd_lk_page;
  logic                                wr_lk_want;
  tsp_io_burst_idx_t                   wr_lk_idx;
  tsp_pa_page_t                        wr_lk_page;
  logic                                rd_lk_take;
  logic                                wr_lk_take;
  logic                                rd_answer;
  logic                                wr_answer;
  tsp_io_burst_idx_t                   answer_idx;
  tsp_io_slot_t                        answer_slot;
  logic                                rd_slk_want;
  tsp_io_slot_t                        rd_slk_slot;
  tsp_pa_page_t                        rd_slk_page;
  logic                                wr_slk_want;
  tsp_io_slot_t                        wr_slk_slot;
  tsp_pa_page_t                        wr_slk_page;
  logic                                rd_slk_take;
  logic                                wr_slk_take;
  logic                                rd_slot_answer;
  logic                                wr_slot_answer;
  logic                                renamed;

  tsp_pa_line_t                        rd_cand_pa;
  tsp_pa_line_t                        wr_cand_pa;
  logic                                rd_line_busy;
  logic                                wr_line_busy;
  logic                                wr_load_ready;
  logic                                wr_out_free;
  tsp_io_slot_e      [IO_RD_SLOTS-1:0] rd_state;
  tsp_io_slot_e      [IO_WR_SLOTS-1:0] wr_state;
  tsp_line_t         [IO_RD_SLOTS-1:0] rd_name;
  tsp_line_t         [IO_WR_SLOTS-1:0] wr_name;

  logic                                rd_out_valid;
  tsp_io_slot_t                        rd_out_slot;
  tsp_slice_id_t                       rd_out_target;
  tsp_line_t                           rd_out_name;
  tsp_part_t                           rd_out_part;
  logic                                rd_out_fire;
  logic                                wr_out_valid;
  tsp_io_slot_t                        wr_out_slot;
  tsp_slice_id_t                       wr_out_target;
  tsp_line_t                           wr_out_name;
  tsp_part_t                           wr_out_part;
  tsp_byte_mask_t                      wr_out_strb;
  tsp_line_data_t                      wr_out_data;
  logic                                wr_out_fire;

  logic                                rsp_valid_q;
  tsp_io_rsp_t                         rsp_q;
  logic                                rsp_write;
  tsp_io_slot_t                        rsp_slot;
  logic                                rsp_retry;
  logic                                rsp_err;

  tsp_io_rd_path u_rd_path (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .s_axi_arvalid_i    (s_axi_arvalid_i),
      .s_axi_arready_o    (s_axi_arready_o),
      .s_axi_arid_i       (s_axi_arid_i),
      .s_axi_araddr_i     (s_axi_araddr_i),
      .s_axi_arlen_i      (s_axi_arlen_i),
      .s_axi_arsize_i     (s_axi_arsize_i),
      .s_axi_arburst_i    (s_axi_arburst_i),
      .s_axi_aruser_i     (s_axi_aruser_i),
      .fault_valid_o      (rd_fault_valid),
      .fault_take_i       (rd_fault_take),
      .fault_o            (rd_fault),
      .lookup_want_o      (rd_lk_want),
      .lookup_idx_o       (rd_lk_idx),
      .lookup_page_o      (rd_lk_page),
      .lookup_take_i      (rd_lk_take),
      .answer_valid_i     (rd_answer),
      .answer_idx_i       (answer_idx),
      .answer_moving_i    (tt_rsp_moving_i),
      .answer_err_i       (tt_rsp_err_i),
      .answer_color_i     (tt_rsp_color_i),
      .slot_lookup_want_o (rd_slk_want),
      .slot_lookup_slot_o (rd_slk_slot),
      .slot_lookup_page_o (rd_slk_page),
      .slot_lookup_take_i (rd_slk_take),
      .slot_answer_valid_i(rd_slot_answer),
      .slot_answer_slot_i (answer_slot),
      .renamed_i          (renamed),
      .renamed_slice_i    (rename_slice_i),
      .cand_pa_o          (rd_cand_pa),
      .line_busy_i        (rd_line_busy),
      .slot_state_o       (rd_state),
      .slot_name_o        (rd_name),
      .out_valid_o        (rd_out_valid),
      .out_slot_o         (rd_out_slot),
      .out_target_o       (rd_out_target),
      .out_name_o         (rd_out_name),
      .out_part_o         (rd_out_part),
      .out_fire_i         (rd_out_fire),
      .rsp_valid_i        (rsp_valid_q && !rsp_write),
      .rsp_slot_i         (rsp_slot),
      .rsp_retry_i        (rsp_retry),
      .rsp_err_i          (rsp_err),
      .rsp_poison_i       (rsp_q.poison),
      .rsp_data_i         (rsp_q.data),
      .s_axi_rvalid_o     (s_axi_rvalid_o),
      .s_axi_rready_i     (s_axi_rready_i),
      .s_axi_rid_o        (s_axi_rid_o),
      .s_axi_rdata_o      (s_axi_rdata_o),
      .s_axi_rresp_o      (s_axi_rresp_o),
      .s_axi_rlast_o      (s_axi_rlast_o),
      .s_axi_ruser_o      (s_axi_ruser_o)
  );

  tsp_io_wr_path u_wr_path (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_done_i        (init_done_i),
      .s_axi_awvalid_i    (s_axi_awvalid_i),
      .s_axi_awready_o    (s_axi_awready_o),
      .s_axi_awid_i       (s_axi_awid_i),
      .s_axi_awaddr_i     (s_axi_awaddr_i),
      .s_axi_awlen_i      (s_axi_awlen_i),
      .s_axi_awsize_i     (s_axi_awsize_i),
      .s_axi_awburst_i    (s_axi_awburst_i),
      .s_axi_awuser_i     (s_axi_awuser_i),
      .fault_valid_o      (wr_fault_valid),
      .fault_take_i       (wr_fault_take),
      .fault_o            (wr_fault),
      .lookup_want_o      (wr_lk_want),
      .lookup_idx_o       (wr_lk_idx),
      .lookup_page_o      (wr_lk_page),
      .lookup_take_i      (wr_lk_take),
      .answer_valid_i     (wr_answer),
      .answer_idx_i       (answer_idx),
      .answer_moving_i    (tt_rsp_moving_i),
      .answer_err_i       (tt_rsp_err_i),
      .answer_color_i     (tt_rsp_color_i),
      .slot_lookup_want_o (wr_slk_want),
      .slot_lookup_slot_o (wr_slk_slot),
      .slot_lookup_page_o (wr_slk_page),
      .slot_lookup_take_i (wr_slk_take),
      .slot_answer_valid_i(wr_slot_answer),
      .slot_answer_slot_i (answer_slot),
      .renamed_i          (renamed),
      .renamed_slice_i    (rename_slice_i),
      .cand_pa_o          (wr_cand_pa),
      .line_busy_i        (wr_line_busy),
      .load_ready_o       (wr_load_ready),
      .out_free_o         (wr_out_free),
      .slot_state_o       (wr_state),
      .slot_name_o        (wr_name),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (s_axi_wready_o),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_wlast_i      (s_axi_wlast_i),
      .out_valid_o        (wr_out_valid),
      .out_slot_o         (wr_out_slot),
      .out_target_o       (wr_out_target),
      .out_name_o         (wr_out_name),
      .out_part_o         (wr_out_part),
      .out_strb_o         (wr_out_strb),
      .out_data_o         (wr_out_data),
      .out_fire_i         (wr_out_fire),
      .rsp_valid_i        (rsp_valid_q && rsp_write),
      .rsp_slot_i         (rsp_slot),
      .rsp_retry_i        (rsp_retry),
      .rsp_err_i          (rsp_err),
      .s_axi_bvalid_o     (s_axi_bvalid_o),
      .s_axi_bready_i     (s_axi_bready_i),
      .s_axi_bid_o        (s_axi_bid_o),
      .s_axi_bresp_o      (s_axi_bresp_o)
  );

  // ==========================================================================
  // Page lookups
  // ==========================================================================

  tsp_io_lookup u_lookup (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .rd_slot_want_i    (rd_slk_want),
      .rd_slot_i         (rd_slk_slot),
      .rd_slot_page_i    (rd_slk_page),
      .rd_slot_take_o    (rd_slk_take),
      .wr_slot_want_i    (wr_slk_want),
      .wr_slot_i         (wr_slk_slot),
      .wr_slot_page_i    (wr_slk_page),
      .wr_slot_take_o    (wr_slk_take),
      .rd_burst_want_i   (rd_lk_want),
      .rd_burst_idx_i    (rd_lk_idx),
      .rd_burst_page_i   (rd_lk_page),
      .rd_burst_take_o   (rd_lk_take),
      .wr_burst_want_i   (wr_lk_want),
      .wr_burst_idx_i    (wr_lk_idx),
      .wr_burst_page_i   (wr_lk_page),
      .wr_burst_take_o   (wr_lk_take),
      .tt_req_valid_o    (tt_req_valid_o),
      .tt_req_ready_i    (tt_req_ready_i),
      .tt_req_page_o     (tt_req_page_o),
      .tt_rsp_valid_i    (tt_rsp_valid_i),
      .rd_slot_answer_o  (rd_slot_answer),
      .wr_slot_answer_o  (wr_slot_answer),
      .rd_burst_answer_o (rd_answer),
      .wr_burst_answer_o (wr_answer),
      .answer_slot_o     (answer_slot),
      .answer_burst_idx_o(answer_idx)
  );

  // ==========================================================================
  // Same-line check
  // ==========================================================================

  logic rd_busy_line;
  logic wr_busy_line;

  // A line with a request still waiting for its final response (a retried one
  // included) takes no new request, so requests to one line never overlap.
  always_comb begin
    rd_busy_line = 1'b0;
    wr_busy_line = 1'b0;
    for (int i = 0; i < IO_RD_SLOTS; i++) begin
      if (rd_state[i] inside {SLOT_SENT, SLOT_RESEND}) begin
        rd_busy_line |= (line_to_pa(rd_name[i]) == rd_cand_pa);
        wr_busy_line |= (line_to_pa(rd_name[i]) == wr_cand_pa);
      end
    end
    for (int i = 0; i < IO_WR_SLOTS; i++) begin
      if (wr_state[i] inside {SLOT_SENT, SLOT_RESEND}) begin
        rd_busy_line |= (line_to_pa(wr_name[i]) == rd_cand_pa);
        wr_busy_line |= (line_to_pa(wr_name[i]) == wr_cand_pa);
      end
    end
  end

  // A write to the same line in the same cycle goes first. Its load is
  // formed again here from the write path's terms, so that the read path's
  // choice does not wait for the write path's widely buffered load.
  logic wr_same_ready;
  logic wr_same_load;

  assign wr_same_ready = wr_load_ready && (wr_cand_pa == rd_cand_pa);
  assign wr_same_load  = s_axi_wvalid_i && wr_out_free && wr_same_ready;
  assign wr_line_busy  = wr_busy_line;
  assign rd_line_busy  = rd_busy_line || wr_same_load;

  // ==========================================================================
  // Output stages
  // ==========================================================================

  tsp_io_req_out u_req_out (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rd_valid_i    (rd_out_valid),
      .rd_slot_i     (rd_out_slot),
      .rd_target_i   (rd_out_target),
      .rd_name_i     (rd_out_name),
      .rd_part_i     (rd_out_part),
      .rd_fire_o     (rd_out_fire),
      .wr_valid_i    (wr_out_valid),
      .wr_slot_i     (wr_out_slot),
      .wr_target_i   (wr_out_target),
      .wr_name_i     (wr_out_name),
      .wr_part_i     (wr_out_part),
      .wr_strb_i     (wr_out_strb),
      .wr_data_i     (wr_out_data),
      .wr_fire_o     (wr_out_fire),
      .io_req_valid_o(io_req_valid_o),
      .io_req_ready_i(io_req_ready_i),
      .io_req_o      (io_req_o)
  );

  // ==========================================================================
  // Slice responses
  // ==========================================================================

  logic [NUM_SLICES-1:0] rsp_grant;
  logic [NUM_SLICES-1:0] rsp_sel;

  tsp_rr_arb_flat #(
      .N(NUM_SLICES)
  ) u_rsp_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (io_rsp_valid_i),
      .accept_i(|io_rsp_valid_i),
      .grant_o (rsp_grant)
  );

  // A second arbiter of the same order selects the response data, so the
  // ready outputs do not drive the wide select.
  tsp_rr_arb_flat #(
      .N(NUM_SLICES)
  ) u_rsp_sel_arb (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .req_i   (io_rsp_valid_i),
      .accept_i(|io_rsp_valid_i),
      .grant_o (rsp_sel)
  );

  assign io_rsp_ready_o = rsp_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= |io_rsp_valid_i;
    end
  end

  // AND-OR select on the one-hot grant
  always_ff @(posedge clk_i) begin
    if (|io_rsp_valid_i) begin
      rsp_q <= '0;
      for (int i = 0; i < NUM_SLICES; i++) begin
        if (rsp_sel[i]) begin
          rsp_q <= io_rsp_i[i];
        end
      end
    end
  end

  assign rsp_write      = tag_write(rsp_q.tag);
  assign rsp_slot       = tag_slot(rsp_q.tag);
  assign rsp_retry      = (rsp_q.status == IO_RSP_RETRY);
  assign rsp_err        = (rsp_q.status != IO_RSP_OKAY);

  // ==========================================================================
  // Rename notices
  // ==========================================================================

  assign rename_ready_o = 1'b1;
  assign renamed        = rename_valid_i;

  tsp_io_notice u_notice (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .rename_valid_i(rename_valid_i),
      .rename_slice_i(rename_slice_i),
      .rename_ctx_i  (rename_ctx_i),
      .rename_ack_o  (rename_ack_o),
      .rd_state_i    (rd_state),
      .rd_name_i     (rd_name),
      .wr_state_i    (wr_state),
      .wr_name_i     (wr_name),
      .rsp_valid_i   (rsp_valid_q),
      .rsp_write_i   (rsp_write),
      .rsp_slot_i    (rsp_slot)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_HANDSHAKE(RHandshake_A, s_axi_rvalid_o, s_axi_rready_i, {
                        s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o, s_axi_ruser_o})
  `TSP_ASSERT_HANDSHAKE(BHandshake_A, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `TSP_ASSERT_HANDSHAKE(FaultHandshake_A, fault_valid_o, fault_ready_i, fault_o)
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_req_assert
    `TSP_ASSERT(IoRspTagSent_A,
                (io_rsp_valid_i[s] && io_rsp_ready_o[s]) |-> (tag_write(
                    io_rsp_i[s].tag
                ) ? (wr_state[tag_slot(
                    io_rsp_i[s].tag
                )] == SLOT_SENT) : (rd_state[tag_slot(
                    io_rsp_i[s].tag
                )] == SLOT_SENT)))
  end
  `TSP_ASSERT(NothingBeforeInit_A, !init_done_i |-> !(s_axi_awready_o || s_axi_arready_o))
  `TSP_ASSERT(
      RspWhileSent_A,
      rsp_valid_q |-> (rsp_write ? (wr_state[rsp_slot] == SLOT_SENT) : (rd_state[rsp_slot] == SLOT_SENT)))
  `TSP_ASSERT_ONEHOT0(RspGrantOnehot_A, io_rsp_ready_o)
  `TSP_ASSERT(RspSelMatches_A, rsp_sel == rsp_grant)
  `TSP_ASSERT_KNOWN(AxiValidKnown_A, {s_axi_rvalid_o, s_axi_bvalid_o, s_axi_awready_o,
                                      s_axi_arready_o, s_axi_wready_o})

`ifndef SYNTHESIS
  // no two outstanding requests ever name one line
  logic line_overlap;
  always_comb begin
    tsp_pa_line_t pa_list  [IO_RD_SLOTS+IO_WR_SLOTS];
    logic         busy_list[IO_RD_SLOTS+IO_WR_SLOTS];
    for (int i = 0; i < IO_RD_SLOTS; i++) begin
      pa_list[i]   = line_to_pa(rd_name[i]);
      busy_list[i] = rd_state[i] inside {SLOT_SENT, SLOT_RESEND};
    end
    for (int i = 0; i < IO_WR_SLOTS; i++) begin
      pa_list[IO_RD_SLOTS+i]   = line_to_pa(wr_name[i]);
      busy_list[IO_RD_SLOTS+i] = wr_state[i] inside {SLOT_SENT, SLOT_RESEND};
    end
    line_overlap = 1'b0;
    for (int i = 0; i < IO_RD_SLOTS + IO_WR_SLOTS; i++) begin
      for (int j = i + 1; j < IO_RD_SLOTS + IO_WR_SLOTS; j++) begin
        if (busy_list[i] && busy_list[j] && (pa_list[i] == pa_list[j])) begin
          line_overlap = 1'b1;
        end
      end
    end
  end
  `TSP_ASSERT(OneRequestPerLine_A, !line_overlap)
`endif

endmodule
