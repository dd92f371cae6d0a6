// ============================================================================
// tsp_io_wr_path.sv : I/O write bursts, line request slots and B channel
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_wr_path
  import tsp_pkg::*;
  import tsp_io_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic init_done_i,

    // AW channel
    input  logic                        s_axi_awvalid_i,
    output logic                        s_axi_awready_o,
    input  logic    [  IO_AXI_ID_W-1:0] s_axi_awid_i,
    input  tsp_pa_t                     s_axi_awaddr_i,
    input  logic    [    AXI_LEN_W-1:0] s_axi_awlen_i,
    input  logic    [   AXI_SIZE_W-1:0] s_axi_awsize_i,
    input  logic    [  AXI_BURST_W-1:0] s_axi_awburst_i,
    input  logic    [IO_AXI_USER_W-1:0] s_axi_awuser_i,

    // unsupported burst record
    output logic       fault_valid_o,
    input  logic       fault_take_i,
    output tsp_fault_t fault_o,

    // page lookup
    output logic              lookup_want_o,
    output tsp_io_burst_idx_t lookup_idx_o,
    output tsp_pa_page_t      lookup_page_o,
    input  logic              lookup_take_i,
    input  logic              answer_valid_i,
    input  tsp_io_burst_idx_t answer_idx_i,
    input  logic              answer_moving_i,
    input  logic              answer_err_i,
    input  tsp_color_t        answer_color_i,

    // lookups of retried line requests
    output logic         slot_lookup_want_o,
    output tsp_io_slot_t slot_lookup_slot_o,
    output tsp_pa_page_t slot_lookup_page_o,
    input  logic         slot_lookup_take_i,
    input  logic         slot_answer_valid_i,
    input  tsp_io_slot_t slot_answer_slot_i,

    // rename notice
    input logic          renamed_i,
    input tsp_slice_id_t renamed_slice_i,

    // same-line check
    output tsp_pa_line_t                   cand_pa_o,
    input  logic                           line_busy_i,
    output logic                           load_new_o,
    output tsp_io_slot_e [IO_WR_SLOTS-1:0] slot_state_o,
    output tsp_line_t    [IO_WR_SLOTS-1:0] slot_name_o,

    // W channel
    input  logic                  s_axi_wvalid_i,
    output logic                  s_axi_wready_o,
    input  logic [AXI_DATA_W-1:0] s_axi_wdata_i,
    input  logic [AXI_STRB_W-1:0] s_axi_wstrb_i,
    input  logic                  s_axi_wlast_i,

    // line request
    output logic           out_valid_o,
    output tsp_io_slot_t   out_slot_o,
    output tsp_line_t      out_name_o,
    output tsp_part_t      out_part_o,
    output tsp_byte_mask_t out_strb_o,
    output tsp_line_data_t out_data_o,
    input  logic           out_fire_i,

    // slice responses to write slots
    input logic         rsp_valid_i,
    input tsp_io_slot_t rsp_slot_i,
    input logic         rsp_retry_i,
    input logic         rsp_err_i,

    // B channel
    output logic                   s_axi_bvalid_o,
    input  logic                   s_axi_bready_i,
    output logic [IO_AXI_ID_W-1:0] s_axi_bid_o,
    output logic [ AXI_RESP_W-1:0] s_axi_bresp_o
);

  // ==========================================================================
  // Line request slots
  // ==========================================================================

  tsp_io_slot_e   [IO_WR_SLOTS-1:0] state_q;
  tsp_line_t      [IO_WR_SLOTS-1:0] name_q;
  tsp_part_t      [IO_WR_SLOTS-1:0] part_q;
  logic           [IO_WR_SLOTS-1:0] err_q;
  tsp_byte_mask_t [IO_WR_SLOTS-1:0] strb_q;

  assign slot_state_o = state_q;
  assign slot_name_o  = name_q;

  // ==========================================================================
  // Address acceptance and burst table
  // ==========================================================================

  logic          head_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the split side does not need the ID
  tsp_io_burst_t head;
  /* verilator lint_on UNUSEDSIGNAL */
  tsp_color_t    head_color;
  logic          split_pop;
  logic          resp_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the response side needs only id, len and bad
  tsp_io_burst_t resp;
  /* verilator lint_on UNUSEDSIGNAL */
  logic          resp_split_done;
  logic          resp_pop;
  tsp_pa_page_t     next_page;
  tsp_io_line_idx_t next_first;

  tsp_io_slot_t           alloc_slot;
  tsp_io_slot_t           retire_slot;
  logic                   slot_free;
  logic [IO_WR_SLOTS-1:0] resp_slots;
  logic                   load_new;
  logic                   b_retire;

  tsp_io_accept #(
      .NUM_SLOTS(IO_WR_SLOTS)
  ) u_accept (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_i),
      .addr_valid_i     (s_axi_awvalid_i),
      .addr_ready_o     (s_axi_awready_o),
      .addr_id_i        (s_axi_awid_i),
      .addr_i           (s_axi_awaddr_i),
      .addr_len_i       (s_axi_awlen_i),
      .addr_size_i      (s_axi_awsize_i),
      .addr_burst_i     (s_axi_awburst_i),
      .addr_user_i      (s_axi_awuser_i),
      .fault_valid_o    (fault_valid_o),
      .fault_take_i     (fault_take_i),
      .fault_o          (fault_o),
      .lookup_want_o    (lookup_want_o),
      .lookup_idx_o     (lookup_idx_o),
      .lookup_page_o    (lookup_page_o),
      .lookup_take_i    (lookup_take_i),
      .answer_valid_i   (answer_valid_i),
      .answer_idx_i     (answer_idx_i),
      .answer_moving_i  (answer_moving_i),
      .answer_err_i     (answer_err_i),
      .answer_color_i   (answer_color_i),
      .renamed_i        (renamed_i),
      .renamed_slice_i  (renamed_slice_i),
      .split_valid_o    (head_valid),
      .split_burst_o    (head),
      .split_color_o    (head_color),
      .split_pop_i      (split_pop),
      .next_page_o      (next_page),
      .next_first_o     (next_first),
      .resp_valid_o     (resp_valid),
      .resp_burst_o     (resp),
      .resp_split_done_o(resp_split_done),
      .resp_pop_i       (resp_pop),
      .slot_alloc_i     (load_new),
      .slot_retire_i    (b_retire),
      .alloc_slot_o     (alloc_slot),
      .retire_slot_o    (retire_slot),
      .slot_free_o      (slot_free),
      .slot_state_i     (state_q),
      .resp_slots_o     (resp_slots)
  );

  // ==========================================================================
  // Line candidate
  // ==========================================================================

  logic         [AXI_LEN_W-1:0] beat_q;
  logic         [AXI_LEN_W-1:0] beat_d;
  tsp_pa_line_t                 cand_pa_q;
  logic                         cand_last;

  assign cand_last = (beat_q == head.len);
  assign cand_pa_o = cand_pa_q;

  // ==========================================================================
  // Retry lookups and resend choice
  // ==========================================================================

  logic          [IO_WR_SLOTS-1:0] resend_mask;
  tsp_slice_id_t [IO_WR_SLOTS-1:0] slot_slice;
  logic                            retry_valid;
  logic                            resend_any;
  tsp_io_slot_t                    resend_slot;
  tsp_pa_line_t                    answer_pa;
  logic                            slot_named;
  logic                            slot_failed;

  for (genvar i = 0; i < IO_WR_SLOTS; i++) begin : g_slot_view
    assign resend_mask[i] = (state_q[i] == SLOT_RESEND);
    assign slot_slice[i]  = line_slice(name_q[i]);
  end

  assign retry_valid = rsp_valid_i && rsp_retry_i;

  tsp_io_relook #(
      .NUM_SLOTS(IO_WR_SLOTS)
  ) u_relook (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .resend_i       (resend_mask),
      .slot_slice_i   (slot_slice),
      .lookup_want_o  (slot_lookup_want_o),
      .lookup_slot_o  (slot_lookup_slot_o),
      .lookup_take_i  (slot_lookup_take_i),
      .answer_valid_i (slot_answer_valid_i),
      .answer_slot_i  (slot_answer_slot_i),
      .answer_moving_i(answer_moving_i),
      .answer_err_i   (answer_err_i),
      .retry_valid_i  (retry_valid),
      .retry_slot_i   (rsp_slot_i),
      .renamed_i      (renamed_i),
      .renamed_slice_i(renamed_slice_i),
      .resend_any_o   (resend_any),
      .resend_slot_o  (resend_slot)
  );

  assign slot_lookup_page_o = page_of(name_q[slot_lookup_slot_o]);
  assign answer_pa          = line_to_pa(name_q[slot_answer_slot_i]);

  // An uncorrectable set gives no color, so the slot completes with an error
  // and is never resent.
  assign slot_named  = slot_answer_valid_i && !answer_moving_i && !answer_err_i;
  assign slot_failed = slot_answer_valid_i && answer_err_i;

  // ==========================================================================
  // Output stage
  // ==========================================================================

  logic         out_valid_q;
  tsp_io_slot_t out_slot_q;
  logic         out_free;
  logic         load_resend;
  logic         w_fire;

  assign out_free = !out_valid_q || out_fire_i;

  // a W beat becomes a line request
  assign s_axi_wready_o = head_valid &&
                          (head.bad || (out_free && !resend_any && slot_free && !line_busy_i));
  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign load_resend = out_free && resend_any;
  assign load_new = w_fire && !head.bad;
  assign split_pop = w_fire && cand_last;
  assign load_new_o = load_new;

  // The candidate line is formed a cycle ahead, for the head and beat that
  // follow this cycle's step, so that the same-line check starts at a register.
  always_comb begin
    beat_d = beat_q;
    if (w_fire) begin
      beat_d = cand_last ? '0 : beat_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      out_slot_q  <= '0;
      beat_q      <= '0;
      cand_pa_q   <= '0;
    end else begin
      if (load_resend) begin
        out_valid_q <= 1'b1;
        out_slot_q  <= resend_slot;
      end else if (load_new) begin
        out_valid_q <= 1'b1;
        out_slot_q  <= alloc_slot;
      end else if (out_fire_i) begin
        out_valid_q <= 1'b0;
      end
      beat_q    <= beat_d;
      cand_pa_q <= split_pop ? beat_pa(next_page, next_first, beat_d[LINE_IN_PAGE_W-1:0]) :
                               beat_pa(head.page, head.first, beat_d[LINE_IN_PAGE_W-1:0]);
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_slot_o  = out_slot_q;
  assign out_name_o  = name_q[out_slot_q];
  assign out_part_o  = part_q[out_slot_q];
  assign out_strb_o  = strb_q[out_slot_q];

  // ==========================================================================
  // Write data
  // ==========================================================================

  // A new beat's data goes out from the bypass register while the RAM takes
  // its write. Only a resend reads the RAM. A resend and a new beat never load
  // in one cycle, and the RAM output holds until the next read, which waits
  // for the port to free, so one port serves both.
  logic           ram_req;
  logic           ram_we;
  tsp_io_slot_t   ram_addr;
  tsp_line_data_t ram_rdata;
  tsp_line_data_t out_data_q;
  logic           out_resend_q;

  assign ram_req  = load_new || load_resend;
  assign ram_we   = load_new;
  assign ram_addr = load_new ? alloc_slot : resend_slot;

  tsp_ram_1p #(
      .DEPTH(IO_WR_SLOTS),
      .WIDTH(LINE_BITS)
  ) u_data_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(s_axi_wdata_i),
      .rdata_o(ram_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_resend_q <= 1'b0;
    end else begin
      if (load_resend) begin
        out_resend_q <= 1'b1;
      end else if (load_new) begin
        out_resend_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_new) begin
      out_data_q <= s_axi_wdata_i;
    end
  end

  assign out_data_o = out_resend_q ? ram_rdata : out_data_q;

  // ==========================================================================
  // B channel
  // ==========================================================================

  logic [AXI_LEN_W-1:0] b_beat_q;
  logic                 b_err_q;
  logic                 b_last;
  logic                 b_out_free;
  logic                 b_cut_done;
  logic                 b_load;
  logic                 bvalid_q;

  // A bad burst first retires the slots of the lines it sent before it
  // turned bad, then answers SLVERR once its split has passed and none of
  // its slots is left.
  assign b_last = !resp.bad && (b_beat_q == resp.len);
  assign b_out_free = !bvalid_q || s_axi_bready_i;
  assign b_retire = resp_valid && resp_slots[retire_slot] && (state_q[retire_slot] == SLOT_DONE) &&
                    (!b_last || b_out_free);
  assign b_cut_done = resp_valid && resp.bad && resp_split_done && (resp_slots == '0) && b_out_free;
  assign b_load = (b_retire && b_last) || b_cut_done;
  assign resp_pop = b_load;

  // every pop clears the count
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
      if (b_load) begin
        b_beat_q <= '0;
        b_err_q  <= 1'b0;
      end else if (b_retire) begin
        b_beat_q <= b_beat_q + 1'b1;
        b_err_q  <= b_err_q || err_q[retire_slot];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (b_load) begin
      s_axi_bid_o <= resp.id;
      s_axi_bresp_o <= (resp.bad || b_err_q || err_q[retire_slot]) ?
          AXI_RESP_SLVERR : AXI_RESP_OKAY;
    end
  end

  assign s_axi_bvalid_o = bvalid_q;

  // ==========================================================================
  // Slot state
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '{default: SLOT_FREE};
      err_q    <= '0;
    end else begin
      if (load_new) begin
        state_q[alloc_slot] <= SLOT_SENT;
      end
      if (load_resend) begin
        state_q[resend_slot] <= SLOT_SENT;
      end
      if (b_retire) begin
        state_q[retire_slot] <= SLOT_FREE;
      end
      if (rsp_valid_i) begin
        state_q[rsp_slot_i] <= rsp_retry_i ? SLOT_RESEND : SLOT_DONE;
        err_q[rsp_slot_i]   <= rsp_err_i && !rsp_retry_i;
      end
      if (slot_failed) begin
        state_q[slot_answer_slot_i] <= SLOT_DONE;
        err_q[slot_answer_slot_i]   <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (slot_named) begin
      name_q[slot_answer_slot_i] <= pa_to_line(answer_pa, answer_color_i);
    end
    if (load_new) begin
      name_q[alloc_slot] <= pa_to_line(cand_pa_q, head_color);
      part_q[alloc_slot] <= head.part;
      strb_q[alloc_slot] <= s_axi_wstrb_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(CandMatchesHead_A,
              (head_valid && !head.bad) |->
              (cand_pa_q == beat_pa(head.page, head.first, beat_q[LINE_IN_PAGE_W-1:0])))

  `TSP_ASSUME(WHandshake_M, (s_axi_wvalid_i && !s_axi_wready_o) |=> (s_axi_wvalid_i && $stable
                            ({s_axi_wdata_i, s_axi_wstrb_i, s_axi_wlast_i})))
  `TSP_ASSERT_HANDSHAKE(OutHandshake_A, out_valid_o, out_fire_i, {
                        out_slot_o, out_name_o, out_part_o, out_strb_o, out_data_o})
  `TSP_ASSERT(WrAllocFree_A, load_new |-> (state_q[alloc_slot] == SLOT_FREE))
  `TSP_ASSERT(WrRspWhileSent_A, rsp_valid_i |-> (state_q[rsp_slot_i] == SLOT_SENT))
  `TSP_ASSERT(WlastMatches_A, (w_fire && head_valid) |-> (s_axi_wlast_i == cand_last))
  `TSP_ASSERT(DataRamOnePort_A, !(load_new && load_resend))
  `TSP_ASSERT(WrGoodFromSlot_A,
              (resp_valid && !resp.bad && (state_q[retire_slot] != SLOT_FREE)) |->
              resp_slots[retire_slot])
  `TSP_ASSERT(WrSplitPopClean_A, split_pop |=> (beat_q == '0))
  `TSP_ASSERT(WrRespPopClean_A,
              resp_pop |->
              ((resp_slots & ~(IO_WR_SLOTS'(b_retire) << retire_slot)) == '0) ##1
              ((b_beat_q == '0) && !b_err_q))

  for (genvar i = 0; i < IO_WR_SLOTS; i++) begin : g_failed_slot
    `TSP_ASSERT(FailedNotNamed_A,
                (slot_failed && (slot_answer_slot_i == tsp_io_slot_t'(i))) |=>
                ($stable(name_q[i]) && (state_q[i] == SLOT_DONE)))
  end

  `TSP_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
