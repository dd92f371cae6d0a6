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

  localparam int unsigned LK_CNT_W = $clog2(IO_TT_OUTSTANDING + 1);
  localparam logic [LK_CNT_W-1:0] LK_MAX = LK_CNT_W'(IO_TT_OUTSTANDING);

  localparam int unsigned REF_IDX_W = (IO_SLOT_W > IO_BURST_IDX_W) ? IO_SLOT_W : IO_BURST_IDX_W;
  localparam int unsigned NUM_SLOTS = IO_RD_SLOTS + IO_WR_SLOTS;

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
  lookup_ref_t                         answer_ref;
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
  logic                                wr_load_new;
  tsp_io_slot_e      [IO_RD_SLOTS-1:0] rd_state;
  tsp_io_slot_e      [IO_WR_SLOTS-1:0] wr_state;
  tsp_line_t         [IO_RD_SLOTS-1:0] rd_name;
  tsp_line_t         [IO_WR_SLOTS-1:0] wr_name;

  logic                                rd_out_valid;
  tsp_io_slot_t                        rd_out_slot;
  tsp_line_t                           rd_out_name;
  tsp_part_t                           rd_out_part;
  logic                                rd_out_fire;
  logic                                wr_out_valid;
  tsp_io_slot_t                        wr_out_slot;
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
      .answer_idx_i       (tsp_io_burst_idx_t'(answer_ref.idx)),
      .answer_moving_i    (tt_rsp_moving_i),
      .answer_err_i       (tt_rsp_err_i),
      .answer_color_i     (tt_rsp_color_i),
      .slot_lookup_want_o (rd_slk_want),
      .slot_lookup_slot_o (rd_slk_slot),
      .slot_lookup_page_o (rd_slk_page),
      .slot_lookup_take_i (rd_slk_take),
      .slot_answer_valid_i(rd_slot_answer),
      .slot_answer_slot_i (tsp_io_slot_t'(answer_ref.idx)),
      .renamed_i          (renamed),
      .renamed_slice_i    (rename_slice_i),
      .cand_pa_o          (rd_cand_pa),
      .line_busy_i        (rd_line_busy),
      .slot_state_o       (rd_state),
      .slot_name_o        (rd_name),
      .out_valid_o        (rd_out_valid),
      .out_slot_o         (rd_out_slot),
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
      .answer_idx_i       (tsp_io_burst_idx_t'(answer_ref.idx)),
      .answer_moving_i    (tt_rsp_moving_i),
      .answer_err_i       (tt_rsp_err_i),
      .answer_color_i     (tt_rsp_color_i),
      .slot_lookup_want_o (wr_slk_want),
      .slot_lookup_slot_o (wr_slk_slot),
      .slot_lookup_page_o (wr_slk_page),
      .slot_lookup_take_i (wr_slk_take),
      .slot_answer_valid_i(wr_slot_answer),
      .slot_answer_slot_i (tsp_io_slot_t'(answer_ref.idx)),
      .renamed_i          (renamed),
      .renamed_slice_i    (rename_slice_i),
      .cand_pa_o          (wr_cand_pa),
      .line_busy_i        (wr_line_busy),
      .load_new_o         (wr_load_new),
      .slot_state_o       (wr_state),
      .slot_name_o        (wr_name),
      .s_axi_wvalid_i     (s_axi_wvalid_i),
      .s_axi_wready_o     (s_axi_wready_o),
      .s_axi_wdata_i      (s_axi_wdata_i),
      .s_axi_wstrb_i      (s_axi_wstrb_i),
      .s_axi_wlast_i      (s_axi_wlast_i),
      .out_valid_o        (wr_out_valid),
      .out_slot_o         (wr_out_slot),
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

  assign lk_want = {wr_lk_want, rd_lk_want, wr_slk_want, rd_slk_want};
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

  assign rd_slk_take = lk_load && lk_grant[LK_RD_SLOT];
  assign wr_slk_take = lk_load && lk_grant[LK_WR_SLOT];
  assign rd_lk_take  = lk_load && lk_grant[LK_RD_BURST];
  assign wr_lk_take  = lk_load && lk_grant[LK_WR_BURST];

  always_comb begin
    lk_ref_d  = '0;
    lk_page_d = rd_lk_page;
    unique case (lk_src)
      LK_RD_SLOT: begin
        lk_ref_d  = '{slot: 1'b1, write: 1'b0, idx: REF_IDX_W'(rd_slk_slot)};
        lk_page_d = rd_slk_page;
      end
      LK_WR_SLOT: begin
        lk_ref_d  = '{slot: 1'b1, write: 1'b1, idx: REF_IDX_W'(wr_slk_slot)};
        lk_page_d = wr_slk_page;
      end
      LK_RD_BURST: begin
        lk_ref_d  = '{slot: 1'b0, write: 1'b0, idx: REF_IDX_W'(rd_lk_idx)};
        lk_page_d = rd_lk_page;
      end
      default: begin
        lk_ref_d  = '{slot: 1'b0, write: 1'b1, idx: REF_IDX_W'(wr_lk_idx)};
        lk_page_d = wr_lk_page;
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
      if (lk_load && !tt_rsp_valid_i) begin
        lk_inuse_q <= lk_inuse_q + 1'b1;
      end else if (!lk_load && tt_rsp_valid_i) begin
        lk_inuse_q <= lk_inuse_q - 1'b1;
      end
    end
  end

  assign tt_req_valid_o = lk_valid;
  assign tt_req_page_o  = lk_out.page;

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

  assign rd_answer      = tt_rsp_valid_i && !answer_ref.slot && !answer_ref.write;
  assign wr_answer      = tt_rsp_valid_i && !answer_ref.slot && answer_ref.write;
  assign rd_slot_answer = tt_rsp_valid_i && answer_ref.slot && !answer_ref.write;
  assign wr_slot_answer = tt_rsp_valid_i && answer_ref.slot && answer_ref.write;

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

  // a write to the same line in the same cycle goes first
  assign wr_line_busy = wr_busy_line;
  assign rd_line_busy = rd_busy_line || (wr_load_new && (wr_cand_pa == rd_cand_pa));

  // ==========================================================================
  // Output stages
  // ==========================================================================

  logic          rd_stall_q;
  logic          wr_stall_q;
  logic          out_prio_wr_q;
  tsp_slice_id_t rd_target;
  tsp_slice_id_t wr_target;
  logic          same_target;
  logic          rd_offer;
  logic          wr_offer;

  assign rd_target = line_slice(rd_out_name);
  assign wr_target = line_slice(wr_out_name);
  assign same_target = rd_out_valid && wr_out_valid && (rd_target == wr_target);

  // a request offered and not taken stays on its port until it is taken
  assign rd_offer = rd_out_valid && (!same_target || rd_stall_q || (!wr_stall_q && !out_prio_wr_q));
  assign wr_offer = wr_out_valid && !(same_target && rd_offer);
  assign rd_out_fire = rd_offer && io_req_ready_i[rd_target];
  assign wr_out_fire = wr_offer && io_req_ready_i[wr_target];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_stall_q    <= 1'b0;
      wr_stall_q    <= 1'b0;
      out_prio_wr_q <= 1'b0;
    end else begin
      rd_stall_q <= rd_offer && !io_req_ready_i[rd_target];
      wr_stall_q <= wr_offer && !io_req_ready_i[wr_target];
      if (rd_out_fire) begin
        out_prio_wr_q <= 1'b1;
      end else if (wr_out_fire) begin
        out_prio_wr_q <= 1'b0;
      end
    end
  end

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_out
    logic rd_here;
    logic wr_here;
    assign rd_here           = rd_offer && (rd_target == tsp_slice_id_t'(s));
    assign wr_here           = wr_offer && (wr_target == tsp_slice_id_t'(s));
    assign io_req_valid_o[s] = rd_here || wr_here;
    assign io_req_o[s].write = wr_here;
    assign io_req_o[s].tag   = wr_here ? io_tag(1'b1, wr_out_slot) : io_tag(1'b0, rd_out_slot);
    assign io_req_o[s].part  = wr_here ? wr_out_part : rd_out_part;
    assign io_req_o[s].line  = wr_here ? wr_out_name : rd_out_name;
    assign io_req_o[s].strb  = wr_here ? wr_out_strb : '0;
    // reads ignore data, so every port shares the write path's data
    assign io_req_o[s].data  = wr_out_data;
  end

  // ==========================================================================
  // Slice responses
  // ==========================================================================

  logic [NUM_SLICES-1:0] rsp_grant;
  logic [   SLICE_W-1:0] rsp_grant_idx;

  tsp_rr_arb #(
      .N(NUM_SLICES)
  ) u_rsp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (io_rsp_valid_i),
      .accept_i   (|io_rsp_valid_i),
      .grant_o    (rsp_grant),
      .grant_idx_o(rsp_grant_idx)
  );

  assign io_rsp_ready_o = rsp_grant;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= |io_rsp_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|io_rsp_valid_i) begin
      rsp_q <= io_rsp_i[rsp_grant_idx];
    end
  end

  assign rsp_write = tag_write(rsp_q.tag);
  assign rsp_slot  = tag_slot(rsp_q.tag);
  assign rsp_retry = (rsp_q.status == IO_RSP_RETRY);
  assign rsp_err   = (rsp_q.status != IO_RSP_OKAY);

  // ==========================================================================
  // Rename notices
  // ==========================================================================

  // A notice is answered once every line request that was sent to the old
  // slice before it has its response. Its wait set is taken one cycle late,
  // so that a line loaded in the notice's own cycle, before its burst was
  // sent back for a lookup, is counted too. A request still waiting in the
  // output stage counts as sent, because it already carries the old name.
  logic                                           notice_valid_q;
  tsp_slice_id_t                                  notice_slice_q;
  logic          [  MIG_CTX_W-1:0]                notice_ctx_q;
  logic          [  NUM_SLOTS-1:0]                to_renamed;
  logic          [  NUM_SLOTS-1:0]                rsp_clear;
  logic          [NUM_MIG_CTX-1:0][NUM_SLOTS-1:0] notice_wait_q;
  logic          [NUM_MIG_CTX-1:0]                notice_open_q;
  logic          [NUM_MIG_CTX-1:0]                rename_ack_q;

  for (genvar i = 0; i < IO_RD_SLOTS; i++) begin : g_rd_renamed
    assign to_renamed[i] = (rd_state[i] == SLOT_SENT) && (line_slice(rd_name[i]) == notice_slice_q);
  end

  for (genvar i = 0; i < IO_WR_SLOTS; i++) begin : g_wr_renamed
    assign to_renamed[IO_RD_SLOTS+i] = (wr_state[i] == SLOT_SENT) && (line_slice(
        wr_name[i]
    ) == notice_slice_q);
  end

  always_comb begin
    rsp_clear = '0;
    if (rsp_valid_q) begin
      rsp_clear[rsp_write?(IO_RD_SLOTS+32'(rsp_slot)) : 32'(rsp_slot)] = 1'b1;
    end
  end

  assign rename_ready_o = 1'b1;
  assign renamed        = rename_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_valid_q <= 1'b0;
      notice_slice_q <= '0;
      notice_ctx_q   <= '0;
      notice_wait_q  <= '0;
      notice_open_q  <= '0;
      rename_ack_q   <= '0;
    end else begin
      notice_valid_q <= rename_valid_i;
      if (rename_valid_i) begin
        notice_slice_q <= rename_slice_i;
        notice_ctx_q   <= rename_ctx_i;
      end
      for (int k = 0; k < NUM_MIG_CTX; k++) begin
        rename_ack_q[k] <= 1'b0;
        if (notice_valid_q && (notice_ctx_q == MIG_CTX_W'(k))) begin
          notice_open_q[k] <= 1'b1;
          notice_wait_q[k] <= to_renamed & ~rsp_clear;
        end else if (notice_open_q[k]) begin
          notice_wait_q[k] <= notice_wait_q[k] & ~rsp_clear;
          if (notice_wait_q[k] == '0) begin
            notice_open_q[k] <= 1'b0;
            rename_ack_q[k]  <= 1'b1;
          end
        end
      end
    end
  end

  assign rename_ack_o = rename_ack_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSUME(TtAnswerExpected_M, tt_rsp_valid_i |-> (lk_inuse_q != '0))
  `TSP_ASSERT_HANDSHAKE(RHandshake_A, s_axi_rvalid_o, s_axi_rready_i, {
                        s_axi_rid_o, s_axi_rdata_o, s_axi_rresp_o, s_axi_rlast_o, s_axi_ruser_o})
  `TSP_ASSERT_HANDSHAKE(BHandshake_A, s_axi_bvalid_o, s_axi_bready_i, {s_axi_bid_o, s_axi_bresp_o})
  `TSP_ASSERT_HANDSHAKE(TtReqHandshake_A, tt_req_valid_o, tt_req_ready_i, tt_req_page_o)
  `TSP_ASSERT_HANDSHAKE(FaultHandshake_A, fault_valid_o, fault_ready_i, fault_o)
  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_req_assert
    `TSP_ASSERT_HANDSHAKE(IoReqHandshake_A, io_req_valid_o[s], io_req_ready_i[s], {
                          io_req_o[s].write, io_req_o[s].tag, io_req_o[s].line, io_req_o[s].part})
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
  `TSP_ASSERT(LookupOrderRoom_A, lk_fire |-> order_push_ready)
  `TSP_ASSERT(AnswerExpected_A, tt_rsp_valid_i |-> order_valid)
  `TSP_ASSERT(LookupInUse_A, lk_inuse_q <= LK_MAX)
  `TSP_ASSERT(NoticeWhileClosed_A, rename_valid_i |-> !notice_open_q[rename_ctx_i])
  `TSP_ASSERT(AckAfterNotice_A, |rename_ack_o |-> $past(|notice_open_q))
  `TSP_ASSERT(
      RspWhileSent_A,
      rsp_valid_q |-> (rsp_write ? (wr_state[rsp_slot] == SLOT_SENT) : (rd_state[rsp_slot] == SLOT_SENT)))
  `TSP_ASSERT_ONEHOT0(RspGrantOnehot_A, io_rsp_ready_o)
  `TSP_ASSERT_KNOWN(IoReqValidKnown_A, io_req_valid_o)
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
