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
    input  tsp_color_t   tt_rsp_color_i,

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

  localparam int unsigned SLOT_PTR_W = IO_SLOT_W + 1;
  localparam int unsigned LK_CNT_W = $clog2(IO_TT_OUTSTANDING + 1);
  localparam logic [LK_CNT_W-1:0] LK_MAX = LK_CNT_W'(IO_TT_OUTSTANDING);
  localparam logic [SLOT_PTR_W-1:0] RD_SLOTS_CNT = SLOT_PTR_W'(IO_RD_SLOTS);
  localparam logic [SLOT_PTR_W-1:0] WR_SLOTS_CNT = SLOT_PTR_W'(IO_WR_SLOTS);

  typedef struct packed {
    logic              write;
    tsp_io_burst_idx_t idx;
  } lookup_ref_t;

  // ==========================================================================
  // Burst checks
  // ==========================================================================

  function automatic logic burst_bad(logic [PAGE_OFFSET_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                     logic [AXI_SIZE_W-1:0] size, logic [AXI_BURST_W-1:0] burst);
    logic [AXI_LEN_W:0] end_line;
    end_line = (AXI_LEN_W + 1)'(addr[PAGE_OFFSET_W-1:LINE_OFFSET_W]) + (AXI_LEN_W + 1)'(len);
    return (size != AXI_SIZE_LINE) || (burst != AXI_BURST_INCR) ||
           (addr[LINE_OFFSET_W-1:0] != '0) || (end_line >= (AXI_LEN_W + 1)'(LINES_PER_PAGE));
  endfunction

  function automatic tsp_io_burst_t make_burst(logic [IO_AXI_ID_W-1:0] id, tsp_pa_line_t addr,
                                               logic [AXI_LEN_W-1:0] len,
                                               logic [IO_AXI_USER_W-1:0] user, logic bad);
    tsp_io_burst_t burst;
    burst.id    = id;
    burst.page  = addr[PA_LINE_W-1:LINE_IN_PAGE_W];
    burst.first = addr[LINE_IN_PAGE_W-1:0];
    burst.len   = len;
    burst.part  = tsp_part_t'(user);
    burst.bad   = bad;
    return burst;
  endfunction

  function automatic tsp_fault_t burst_fault(tsp_pa_line_t addr, logic [IO_AXI_USER_W-1:0] user);
    tsp_fault_t rec;
    rec.kind    = FAULT_IO_BURST;
    rec.unit    = (SLICE_W + 1)'(FAULT_SRC_IO);
    rec.from_io = 1'b1;
    rec.core    = '0;
    rec.part    = tsp_part_t'(user);
    rec.line    = pa_to_line(addr, addr[COLOR_LSB-LINE_OFFSET_W+:COLOR_W]);
    return rec;
  endfunction

  // a good burst stays in its page, so the line index never wraps
  function automatic tsp_pa_line_t beat_pa(tsp_pa_page_t page, tsp_io_line_idx_t first,
                                           tsp_io_line_idx_t beat);
    tsp_io_line_idx_t line;
    line = first + beat;
    return {page, line};
  endfunction

  // ==========================================================================
  // Address acceptance
  // ==========================================================================

  logic       aw_bad;
  logic       ar_bad;
  logic       aw_fire;
  logic       ar_fire;
  logic       wr_q_full;
  logic       rd_q_full;
  logic       aw_hold_valid_q;
  logic       ar_hold_valid_q;
  tsp_fault_t aw_hold_q;
  tsp_fault_t ar_hold_q;
  logic       fault_valid_q;
  tsp_fault_t fault_q;
  logic       fault_load;

  assign aw_bad = burst_bad(
      s_axi_awaddr_i[PAGE_OFFSET_W-1:0], s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i
  );
  assign ar_bad = burst_bad(
      s_axi_araddr_i[PAGE_OFFSET_W-1:0], s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i
  );

  assign s_axi_awready_o = init_done_i && !wr_q_full && !aw_hold_valid_q;
  assign s_axi_arready_o = init_done_i && !rd_q_full && !ar_hold_valid_q;
  assign aw_fire = s_axi_awvalid_i && s_axi_awready_o;
  assign ar_fire = s_axi_arvalid_i && s_axi_arready_o;

  // one record waits per channel, so a bad burst never stalls the other channel
  assign fault_load = (!fault_valid_q || fault_ready_i) && (aw_hold_valid_q || ar_hold_valid_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_hold_valid_q <= 1'b0;
      ar_hold_valid_q <= 1'b0;
      fault_valid_q   <= 1'b0;
    end else begin
      if (fault_load) begin
        fault_valid_q <= 1'b1;
      end else if (fault_ready_i) begin
        fault_valid_q <= 1'b0;
      end
      if (aw_fire && aw_bad) begin
        aw_hold_valid_q <= 1'b1;
      end else if (fault_load && aw_hold_valid_q) begin
        aw_hold_valid_q <= 1'b0;
      end
      if (ar_fire && ar_bad) begin
        ar_hold_valid_q <= 1'b1;
      end else if (fault_load && !aw_hold_valid_q) begin
        ar_hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_fire && aw_bad) begin
      aw_hold_q <= burst_fault(s_axi_awaddr_i[PA_W-1:LINE_OFFSET_W], s_axi_awuser_i);
    end
    if (ar_fire && ar_bad) begin
      ar_hold_q <= burst_fault(s_axi_araddr_i[PA_W-1:LINE_OFFSET_W], s_axi_aruser_i);
    end
    if (fault_load) begin
      fault_q <= aw_hold_valid_q ? aw_hold_q : ar_hold_q;
    end
  end

  assign fault_valid_o = fault_valid_q;
  assign fault_o       = fault_q;

  // ==========================================================================
  // Burst tables
  // ==========================================================================

  logic              rd_lk_want;
  tsp_io_burst_idx_t rd_lk_idx;
  tsp_pa_page_t      rd_lk_page;
  logic              wr_lk_want;
  tsp_io_burst_idx_t wr_lk_idx;
  tsp_pa_page_t      wr_lk_page;
  logic              rd_lk_take;
  logic              wr_lk_take;
  logic              rd_answer;
  logic              wr_answer;
  lookup_ref_t       answer_ref;

  logic              rd_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the split side does not need the ID
  tsp_io_burst_t     rd_head;
  /* verilator lint_on UNUSEDSIGNAL */
  tsp_color_t        rd_head_color;
  logic              rd_split_pop;
  logic              rd_resp_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the response side needs only id, len and bad
  tsp_io_burst_t     rd_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              rd_resp_split_done;
  logic              rd_resp_pop;

  logic              wr_head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the split side does not need the ID
  tsp_io_burst_t     wr_head;
  /* verilator lint_on UNUSEDSIGNAL */
  tsp_color_t        wr_head_color;
  logic              wr_split_pop;
  logic              wr_resp_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the response side needs only id, len and bad
  tsp_io_burst_t     wr_resp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic              wr_resp_split_done;
  logic              wr_resp_pop;

  tsp_io_burst_q u_rd_bursts (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_i(ar_fire),
      .alloc_burst_i(make_burst(
          s_axi_arid_i, s_axi_araddr_i[PA_W-1:LINE_OFFSET_W], s_axi_arlen_i, s_axi_aruser_i, ar_bad
      )),
      .full_o(rd_q_full),
      .lookup_want_o(rd_lk_want),
      .lookup_idx_o(rd_lk_idx),
      .lookup_page_o(rd_lk_page),
      .lookup_take_i(rd_lk_take),
      .answer_valid_i(rd_answer),
      .answer_idx_i(answer_ref.idx),
      .answer_moving_i(tt_rsp_moving_i),
      .answer_color_i(tt_rsp_color_i),
      .split_valid_o(rd_head_valid),
      .split_burst_o(rd_head),
      .split_color_o(rd_head_color),
      .split_pop_i(rd_split_pop),
      .resp_valid_o(rd_resp_valid),
      .resp_burst_o(rd_resp),
      .resp_split_done_o(rd_resp_split_done),
      .resp_pop_i(rd_resp_pop)
  );

  tsp_io_burst_q u_wr_bursts (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_i(aw_fire),
      .alloc_burst_i(make_burst(
          s_axi_awid_i, s_axi_awaddr_i[PA_W-1:LINE_OFFSET_W], s_axi_awlen_i, s_axi_awuser_i, aw_bad
      )),
      .full_o(wr_q_full),
      .lookup_want_o(wr_lk_want),
      .lookup_idx_o(wr_lk_idx),
      .lookup_page_o(wr_lk_page),
      .lookup_take_i(wr_lk_take),
      .answer_valid_i(wr_answer),
      .answer_idx_i(answer_ref.idx),
      .answer_moving_i(tt_rsp_moving_i),
      .answer_color_i(tt_rsp_color_i),
      .split_valid_o(wr_head_valid),
      .split_burst_o(wr_head),
      .split_color_o(wr_head_color),
      .split_pop_i(wr_split_pop),
      .resp_valid_o(wr_resp_valid),
      .resp_burst_o(wr_resp),
      .resp_split_done_o(wr_resp_split_done),
      .resp_pop_i(wr_resp_pop)
  );

  // ==========================================================================
  // Page lookups
  // ==========================================================================

  logic                             lk_valid_q;
  logic                             lk_write_q;
  tsp_io_burst_idx_t                lk_idx_q;
  tsp_pa_page_t                     lk_page_q;
  logic              [LK_CNT_W-1:0] lk_inuse_q;
  logic                             lk_prio_wr_q;
  logic                             lk_fire;
  logic                             lk_load;
  logic                             lk_pick_wr;
  logic                             order_valid;
  logic                             order_push_ready;

  assign lk_fire = lk_valid_q && tt_req_ready_i;
  assign lk_pick_wr = wr_lk_want && (!rd_lk_want || lk_prio_wr_q);
  assign lk_load    = (!lk_valid_q || tt_req_ready_i) && (lk_inuse_q < LK_MAX) &&
                      (rd_lk_want || wr_lk_want);
  assign rd_lk_take = lk_load && !lk_pick_wr;
  assign wr_lk_take = lk_load && lk_pick_wr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lk_valid_q   <= 1'b0;
      lk_write_q   <= 1'b0;
      lk_idx_q     <= '0;
      lk_inuse_q   <= '0;
      lk_prio_wr_q <= 1'b0;
    end else begin
      if (lk_load) begin
        lk_valid_q   <= 1'b1;
        lk_write_q   <= lk_pick_wr;
        lk_idx_q     <= lk_pick_wr ? wr_lk_idx : rd_lk_idx;
        lk_prio_wr_q <= !lk_pick_wr;
      end else if (lk_fire) begin
        lk_valid_q <= 1'b0;
      end
      if (lk_load && !tt_rsp_valid_i) begin
        lk_inuse_q <= lk_inuse_q + 1'b1;
      end else if (!lk_load && tt_rsp_valid_i) begin
        lk_inuse_q <= lk_inuse_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lk_load) begin
      lk_page_q <= lk_pick_wr ? wr_lk_page : rd_lk_page;
    end
  end

  assign tt_req_valid_o = lk_valid_q;
  assign tt_req_page_o  = lk_page_q;

  // answers come back in request order
  tsp_fifo #(
      .T    (lookup_ref_t),
      .DEPTH(IO_TT_OUTSTANDING)
  ) u_lookup_order (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (lk_fire),
      .in_ready_o (order_push_ready),
      .in_data_i  ('{write: lk_write_q, idx: lk_idx_q}),
      .out_valid_o(order_valid),
      .out_ready_i(tt_rsp_valid_i),
      .out_data_o (answer_ref),
      /* verilator lint_off PINCONNECTEMPTY */  // the lookup count is kept in lk_inuse_q
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign rd_answer = tt_rsp_valid_i && !answer_ref.write;
  assign wr_answer = tt_rsp_valid_i && answer_ref.write;

  // ==========================================================================
  // Line request slots
  // ==========================================================================

  tsp_io_slot_e   [IO_RD_SLOTS-1:0] rd_state_q;
  tsp_line_t                        rd_name_q      [IO_RD_SLOTS];
  tsp_part_t                        rd_part_q      [IO_RD_SLOTS];
  logic           [IO_RD_SLOTS-1:0] rd_err_q;
  tsp_poison_t                      rd_poison_q    [IO_RD_SLOTS];
  tsp_line_data_t                   rd_data_q      [IO_RD_SLOTS];
  logic           [ SLOT_PTR_W-1:0] rd_alloc_q;
  logic           [ SLOT_PTR_W-1:0] rd_retire_q;

  tsp_io_slot_e   [IO_WR_SLOTS-1:0] wr_state_q;
  tsp_line_t                        wr_name_q      [IO_WR_SLOTS];
  tsp_part_t                        wr_part_q      [IO_WR_SLOTS];
  logic           [IO_WR_SLOTS-1:0] wr_err_q;
  tsp_byte_mask_t                   wr_strb_q      [IO_WR_SLOTS];
  tsp_line_data_t                   wr_data_q      [IO_WR_SLOTS];
  logic           [ SLOT_PTR_W-1:0] wr_alloc_q;
  logic           [ SLOT_PTR_W-1:0] wr_retire_q;

  tsp_io_slot_t                     rd_alloc_slot;
  tsp_io_slot_t                     rd_retire_slot;
  tsp_io_slot_t                     wr_alloc_slot;
  tsp_io_slot_t                     wr_retire_slot;
  logic                             rd_slot_free;
  logic                             wr_slot_free;

  assign rd_alloc_slot  = rd_alloc_q[IO_SLOT_W-1:0];
  assign rd_retire_slot = rd_retire_q[IO_SLOT_W-1:0];
  assign wr_alloc_slot  = wr_alloc_q[IO_SLOT_W-1:0];
  assign wr_retire_slot = wr_retire_q[IO_SLOT_W-1:0];
  assign rd_slot_free   = (SLOT_PTR_W'(rd_alloc_q - rd_retire_q) < RD_SLOTS_CNT);
  assign wr_slot_free   = (SLOT_PTR_W'(wr_alloc_q - wr_retire_q) < WR_SLOTS_CNT);

  // ==========================================================================
  // Line candidates and the same-line check
  // ==========================================================================

  logic         [AXI_LEN_W-1:0] rd_beat_q;
  logic         [AXI_LEN_W-1:0] wr_beat_q;
  tsp_pa_line_t                 rd_cand_pa;
  tsp_pa_line_t                 wr_cand_pa;
  logic                         rd_cand_last;
  logic                         wr_cand_last;
  logic                         rd_cand_valid;
  logic                         rd_busy_line;
  logic                         wr_busy_line;

  assign rd_cand_pa    = beat_pa(rd_head.page, rd_head.first, rd_beat_q[LINE_IN_PAGE_W-1:0]);
  assign wr_cand_pa    = beat_pa(wr_head.page, wr_head.first, wr_beat_q[LINE_IN_PAGE_W-1:0]);
  assign rd_cand_last  = (rd_beat_q == rd_head.len);
  assign wr_cand_last  = (wr_beat_q == wr_head.len);
  assign rd_cand_valid = rd_head_valid && !rd_head.bad;

  // A line with a request still waiting for its final response (a retried one
  // included) takes no new request, so requests to one line never overlap.
  always_comb begin
    rd_busy_line = 1'b0;
    wr_busy_line = 1'b0;
    for (int i = 0; i < IO_RD_SLOTS; i++) begin
      if (rd_state_q[i] inside {SLOT_SENT, SLOT_RESEND}) begin
        rd_busy_line |= (line_to_pa(rd_name_q[i]) == rd_cand_pa);
        wr_busy_line |= (line_to_pa(rd_name_q[i]) == wr_cand_pa);
      end
    end
    for (int i = 0; i < IO_WR_SLOTS; i++) begin
      if (wr_state_q[i] inside {SLOT_SENT, SLOT_RESEND}) begin
        rd_busy_line |= (line_to_pa(wr_name_q[i]) == rd_cand_pa);
        wr_busy_line |= (line_to_pa(wr_name_q[i]) == wr_cand_pa);
      end
    end
  end

  // ==========================================================================
  // Resend choice
  // ==========================================================================

  logic         rd_resend_any;
  tsp_io_slot_t rd_resend_slot;
  logic         wr_resend_any;
  tsp_io_slot_t wr_resend_slot;

  always_comb begin
    rd_resend_any  = 1'b0;
    rd_resend_slot = '0;
    for (int i = IO_RD_SLOTS - 1; i >= 0; i--) begin
      if (rd_state_q[i] == SLOT_RESEND) begin
        rd_resend_any  = 1'b1;
        rd_resend_slot = tsp_io_slot_t'(i);
      end
    end
    wr_resend_any  = 1'b0;
    wr_resend_slot = '0;
    for (int i = IO_WR_SLOTS - 1; i >= 0; i--) begin
      if (wr_state_q[i] == SLOT_RESEND) begin
        wr_resend_any  = 1'b1;
        wr_resend_slot = tsp_io_slot_t'(i);
      end
    end
  end

  // ==========================================================================
  // Output stages
  // ==========================================================================

  logic          rd_out_valid_q;
  tsp_io_slot_t  rd_out_slot_q;
  logic          wr_out_valid_q;
  tsp_io_slot_t  wr_out_slot_q;
  logic          rd_stall_q;
  logic          wr_stall_q;
  logic          out_prio_wr_q;
  tsp_slice_id_t rd_target;
  tsp_slice_id_t wr_target;
  logic          same_target;
  logic          rd_offer;
  logic          wr_offer;
  logic          rd_out_fire;
  logic          wr_out_fire;
  logic          rd_out_free;
  logic          wr_out_free;
  logic          rd_load_resend;
  logic          rd_load_new;
  logic          wr_load_resend;
  logic          wr_load_new;
  logic          w_fire;

  assign rd_target = line_slice(rd_name_q[rd_out_slot_q]);
  assign wr_target = line_slice(wr_name_q[wr_out_slot_q]);
  assign same_target = rd_out_valid_q && wr_out_valid_q && (rd_target == wr_target);

  // a request offered and not taken stays on its port until it is taken
  assign rd_offer    = rd_out_valid_q &&
                       (!same_target || rd_stall_q || (!wr_stall_q && !out_prio_wr_q));
  assign wr_offer = wr_out_valid_q && !(same_target && rd_offer);
  assign rd_out_fire = rd_offer && io_req_ready_i[rd_target];
  assign wr_out_fire = wr_offer && io_req_ready_i[wr_target];
  assign rd_out_free = !rd_out_valid_q || rd_out_fire;
  assign wr_out_free = !wr_out_valid_q || wr_out_fire;

  // write side: a W beat becomes a line request
  assign s_axi_wready_o = wr_head_valid &&
                          (wr_head.bad ||
                           (wr_out_free && !wr_resend_any && wr_slot_free && !wr_busy_line));
  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign wr_load_resend = wr_out_free && wr_resend_any;
  assign wr_load_new = w_fire && !wr_head.bad;
  assign wr_split_pop = w_fire && wr_cand_last;

  // read side; a write to the same line in the same cycle goes first
  assign rd_load_resend = rd_out_free && rd_resend_any;
  assign rd_load_new    = rd_out_free && !rd_resend_any && rd_cand_valid && rd_slot_free &&
                          !rd_busy_line && !(wr_load_new && (wr_cand_pa == rd_cand_pa));
  assign rd_split_pop = (rd_head_valid && rd_head.bad) || (rd_load_new && rd_cand_last);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_out_valid_q <= 1'b0;
      rd_out_slot_q  <= '0;
      wr_out_valid_q <= 1'b0;
      wr_out_slot_q  <= '0;
      rd_stall_q     <= 1'b0;
      wr_stall_q     <= 1'b0;
      out_prio_wr_q  <= 1'b0;
      rd_beat_q      <= '0;
      wr_beat_q      <= '0;
    end else begin
      if (rd_load_resend) begin
        rd_out_valid_q <= 1'b1;
        rd_out_slot_q  <= rd_resend_slot;
      end else if (rd_load_new) begin
        rd_out_valid_q <= 1'b1;
        rd_out_slot_q  <= rd_alloc_slot;
      end else if (rd_out_fire) begin
        rd_out_valid_q <= 1'b0;
      end
      if (wr_load_resend) begin
        wr_out_valid_q <= 1'b1;
        wr_out_slot_q  <= wr_resend_slot;
      end else if (wr_load_new) begin
        wr_out_valid_q <= 1'b1;
        wr_out_slot_q  <= wr_alloc_slot;
      end else if (wr_out_fire) begin
        wr_out_valid_q <= 1'b0;
      end
      rd_stall_q <= rd_offer && !io_req_ready_i[rd_target];
      wr_stall_q <= wr_offer && !io_req_ready_i[wr_target];
      if (rd_out_fire) begin
        out_prio_wr_q <= 1'b1;
      end else if (wr_out_fire) begin
        out_prio_wr_q <= 1'b0;
      end
      if (rd_load_new) begin
        rd_beat_q <= rd_cand_last ? '0 : rd_beat_q + 1'b1;
      end
      if (w_fire) begin
        wr_beat_q <= wr_cand_last ? '0 : wr_beat_q + 1'b1;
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
    assign io_req_o[s].tag   = wr_here ? io_tag(1'b1, wr_out_slot_q) : io_tag(1'b0, rd_out_slot_q);
    assign io_req_o[s].part  = wr_here ? wr_part_q[wr_out_slot_q] : rd_part_q[rd_out_slot_q];
    assign io_req_o[s].line  = wr_here ? wr_name_q[wr_out_slot_q] : rd_name_q[rd_out_slot_q];
    assign io_req_o[s].strb  = wr_here ? wr_strb_q[wr_out_slot_q] : '0;
    // reads ignore data, so every port shares the write slot's data
    assign io_req_o[s].data  = wr_data_q[wr_out_slot_q];
  end

  // ==========================================================================
  // Slice responses
  // ==========================================================================

  logic         [NUM_SLICES-1:0] rsp_grant;
  logic         [   SLICE_W-1:0] rsp_grant_idx;
  logic                          rsp_valid_q;
  tsp_io_rsp_t                   rsp_q;
  logic                          rsp_write;
  tsp_io_slot_t                  rsp_slot;
  logic                          rsp_retry;
  logic                          rsp_err;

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
  // R channel
  // ==========================================================================

  logic [AXI_LEN_W-1:0] r_beat_q;
  logic                 r_last;
  logic                 r_ready_beat;
  logic                 r_load;
  logic                 r_retire;
  logic                 rvalid_q;

  assign r_last = (r_beat_q == rd_resp.len);
  assign r_ready_beat = rd_resp.bad ? rd_resp_split_done : (rd_state_q[rd_retire_slot] == SLOT_DONE);
  assign r_load = rd_resp_valid && r_ready_beat && (!rvalid_q || s_axi_rready_i);
  assign r_retire = r_load && !rd_resp.bad;
  assign rd_resp_pop = r_load && r_last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rvalid_q <= 1'b0;
      r_beat_q <= '0;
    end else begin
      if (r_load) begin
        rvalid_q <= 1'b1;
        r_beat_q <= r_last ? '0 : r_beat_q + 1'b1;
      end else if (s_axi_rready_i) begin
        rvalid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_load) begin
      s_axi_rid_o   <= rd_resp.id;
      s_axi_rlast_o <= r_last;
      if (rd_resp.bad) begin
        s_axi_rdata_o <= '0;
        s_axi_ruser_o <= '0;
        s_axi_rresp_o <= AXI_RESP_SLVERR;
      end else begin
        s_axi_rdata_o <= rd_data_q[rd_retire_slot];
        s_axi_ruser_o <= rd_poison_q[rd_retire_slot];
        s_axi_rresp_o <= (rd_err_q[rd_retire_slot] || (|rd_poison_q[rd_retire_slot])) ?
            AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  assign s_axi_rvalid_o = rvalid_q;

  // ==========================================================================
  // B channel
  // ==========================================================================

  logic [AXI_LEN_W-1:0] b_beat_q;
  logic                 b_err_q;
  logic                 b_last;
  logic                 b_out_free;
  logic                 b_retire;
  logic                 b_load;
  logic                 bvalid_q;

  assign b_last = (b_beat_q == wr_resp.len);
  assign b_out_free = !bvalid_q || s_axi_bready_i;
  assign b_retire    = wr_resp_valid && !wr_resp.bad && (wr_state_q[wr_retire_slot] == SLOT_DONE) &&
                       (!b_last || b_out_free);
  assign b_load      = (b_retire && b_last) ||
                       (wr_resp_valid && wr_resp.bad && wr_resp_split_done && b_out_free);
  assign wr_resp_pop = b_load;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bvalid_q <= 1'b0;
      b_beat_q <= '0;
      b_err_q  <= 1'b0;
    end else begin
      if (b_load) begin
        bvalid_q <= 1'b1;
      end else if (s_axi_bready_i) begin
        bvalid_q <= 1'b0;
      end
      if (b_retire) begin
        b_beat_q <= b_last ? '0 : b_beat_q + 1'b1;
        b_err_q  <= b_last ? 1'b0 : (b_err_q || wr_err_q[wr_retire_slot]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      s_axi_bid_o <= wr_resp.id;
      s_axi_bresp_o <= (wr_resp.bad || b_err_q || wr_err_q[wr_retire_slot]) ?
          AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign s_axi_bvalid_o = bvalid_q;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_state_q  <= '{default: SLOT_FREE};
      wr_state_q  <= '{default: SLOT_FREE};
      rd_err_q    <= '0;
      wr_err_q    <= '0;
      rd_alloc_q  <= '0;
      rd_retire_q <= '0;
      wr_alloc_q  <= '0;
      wr_retire_q <= '0;
    end else begin
      if (rd_load_new) begin
        rd_state_q[rd_alloc_slot] <= SLOT_SENT;
        rd_alloc_q                <= rd_alloc_q + 1'b1;
      end
      if (rd_load_resend) begin
        rd_state_q[rd_resend_slot] <= SLOT_SENT;
      end
      if (r_retire) begin
        rd_state_q[rd_retire_slot] <= SLOT_FREE;
        rd_retire_q                <= rd_retire_q + 1'b1;
      end
      if (wr_load_new) begin
        wr_state_q[wr_alloc_slot] <= SLOT_SENT;
        wr_alloc_q                <= wr_alloc_q + 1'b1;
      end
      if (wr_load_resend) begin
        wr_state_q[wr_resend_slot] <= SLOT_SENT;
      end
      if (b_retire) begin
        wr_state_q[wr_retire_slot] <= SLOT_FREE;
        wr_retire_q                <= wr_retire_q + 1'b1;
      end
      if (rsp_valid_q && !rsp_write) begin
        rd_state_q[rsp_slot] <= rsp_retry ? SLOT_RESEND : SLOT_DONE;
        rd_err_q[rsp_slot]   <= rsp_err && !rsp_retry;
      end
      if (rsp_valid_q && rsp_write) begin
        wr_state_q[rsp_slot] <= rsp_retry ? SLOT_RESEND : SLOT_DONE;
        wr_err_q[rsp_slot]   <= rsp_err && !rsp_retry;
      end
    end
  end

  // denied or failed reads return zero data
  always_ff @(posedge clk_i) begin
    if (rd_load_new) begin
      rd_name_q[rd_alloc_slot] <= pa_to_line(rd_cand_pa, rd_head_color);
      rd_part_q[rd_alloc_slot] <= rd_head.part;
    end
    if (wr_load_new) begin
      wr_name_q[wr_alloc_slot] <= pa_to_line(wr_cand_pa, wr_head_color);
      wr_part_q[wr_alloc_slot] <= wr_head.part;
      wr_strb_q[wr_alloc_slot] <= s_axi_wstrb_i;
      wr_data_q[wr_alloc_slot] <= s_axi_wdata_i;
    end
    if (rsp_valid_q && !rsp_write && !rsp_retry) begin
      rd_poison_q[rsp_slot] <= rsp_err ? '0 : rsp_q.poison;
      rd_data_q[rsp_slot]   <= rsp_err ? '0 : rsp_q.data;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSUME(
      AwHandshake_M,
      (s_axi_awvalid_i && !s_axi_awready_o) |=> (s_axi_awvalid_i && $stable
      ({s_axi_awid_i, s_axi_awaddr_i, s_axi_awlen_i, s_axi_awsize_i, s_axi_awburst_i, s_axi_awuser_i}
          )))
  `TSP_ASSUME(
      ArHandshake_M,
      (s_axi_arvalid_i && !s_axi_arready_o) |=> (s_axi_arvalid_i && $stable
      ({s_axi_arid_i, s_axi_araddr_i, s_axi_arlen_i, s_axi_arsize_i, s_axi_arburst_i, s_axi_aruser_i}
          )))
  `TSP_ASSUME(WHandshake_M, (s_axi_wvalid_i && !s_axi_wready_o) |=> (s_axi_wvalid_i && $stable
                            ({s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i})))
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
                ) ? (wr_state_q[tag_slot(
                    io_rsp_i[s].tag
                )] == SLOT_SENT) : (rd_state_q[tag_slot(
                    io_rsp_i[s].tag
                )] == SLOT_SENT)))
  end
  `TSP_ASSERT(NothingBeforeInit_A, !init_done_i |-> !(s_axi_awready_o || s_axi_arready_o))
  `TSP_ASSERT(LookupOrderRoom_A, lk_fire |-> order_push_ready)
  `TSP_ASSERT(AnswerExpected_A, tt_rsp_valid_i |-> order_valid)
  `TSP_ASSERT(LookupInUse_A, lk_inuse_q <= LK_MAX)
  `TSP_ASSERT(RdSlotsInRange_A, SLOT_PTR_W'(rd_alloc_q - rd_retire_q) <= RD_SLOTS_CNT)
  `TSP_ASSERT(WrSlotsInRange_A, SLOT_PTR_W'(wr_alloc_q - wr_retire_q) <= WR_SLOTS_CNT)
  `TSP_ASSERT(RdAllocFree_A, rd_load_new |-> (rd_state_q[rd_alloc_slot] == SLOT_FREE))
  `TSP_ASSERT(WrAllocFree_A, wr_load_new |-> (wr_state_q[wr_alloc_slot] == SLOT_FREE))
  `TSP_ASSERT(
      RspWhileSent_A,
      rsp_valid_q |-> (rsp_write ? (wr_state_q[rsp_slot] == SLOT_SENT) : (rd_state_q[rsp_slot] == SLOT_SENT)))
  `TSP_ASSERT(WlastMatches_A, (w_fire && wr_head_valid) |-> (s_axi_wlast_i == wr_cand_last))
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
      pa_list[i]   = line_to_pa(rd_name_q[i]);
      busy_list[i] = rd_state_q[i] inside {SLOT_SENT, SLOT_RESEND};
    end
    for (int i = 0; i < IO_WR_SLOTS; i++) begin
      pa_list[IO_RD_SLOTS+i]   = line_to_pa(wr_name_q[i]);
      busy_list[IO_RD_SLOTS+i] = wr_state_q[i] inside {SLOT_SENT, SLOT_RESEND};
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
