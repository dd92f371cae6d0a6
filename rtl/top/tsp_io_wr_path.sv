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
    output logic                           load_ready_o,
    output logic                           out_free_o,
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
    output tsp_slice_id_t  out_target_o,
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
  tsp_line_t      [IO_WR_SLOTS-1:0] slot_name;
  tsp_part_t      [IO_WR_SLOTS-1:0] slot_part;
  tsp_byte_mask_t [IO_WR_SLOTS-1:0] slot_strb;

  assign slot_state_o = state_q;
  assign slot_name_o  = slot_name;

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
  logic         [AXI_LEN_W-1:0] beat_step;
  tsp_pa_line_t                 cand_pa_q;
  tsp_pa_line_t                 cand_hold_pa;
  tsp_pa_line_t                 cand_step_pa;
  tsp_pa_line_t                 cand_pop_pa;
  logic                         cand_last;

  assign cand_last = (beat_q == head.len);
  assign cand_pa_o = cand_pa_q;

  // next candidates for a held, a stepped and a popped head
  assign beat_step    = beat_q + 1'b1;
  assign cand_hold_pa = beat_pa(head.page, head.first, beat_q[LINE_IN_PAGE_W-1:0]);
  assign cand_step_pa = beat_pa(head.page, head.first, beat_step[LINE_IN_PAGE_W-1:0]);
  assign cand_pop_pa  = beat_pa(next_page, next_first, '0);

  // ==========================================================================
  // Retry lookups and resend choice
  // ==========================================================================

  logic          [IO_WR_SLOTS-1:0] resend_mask;
  tsp_slice_id_t [IO_WR_SLOTS-1:0] slot_slice;
  logic                            retry_valid;
  logic                            resend_any;
  tsp_io_slot_t                    resend_slot;
  tsp_pa_line_t                    answer_pa;
  tsp_slice_id_t                   answer_target;
  logic                            slot_named;
  logic                            slot_failed;

  for (genvar i = 0; i < IO_WR_SLOTS; i++) begin : g_slot_view
    assign resend_mask[i] = (state_q[i] == SLOT_RESEND);
    assign slot_slice[i]  = line_slice(slot_name[i]);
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

  assign slot_lookup_page_o = page_of(slot_name[slot_lookup_slot_o]);
  assign answer_pa          = line_to_pa(slot_name[slot_answer_slot_i]);
  assign answer_target      = line_slice(pa_to_line(answer_pa, answer_color_i));

  // An uncorrectable set gives no color, so the slot completes with an error
  // and is never resent.
  assign slot_named  = slot_answer_valid_i && !answer_moving_i && !answer_err_i;
  assign slot_failed = slot_answer_valid_i && answer_err_i;

  // ==========================================================================
  // Output stage
  // ==========================================================================

  logic          out_valid_q;
  tsp_io_slot_t  out_slot_q;
  tsp_slice_id_t out_target_q;
  tsp_slice_id_t resend_target;
  logic          out_free;
  logic          load_ready;
  logic          load_resend;
  logic          w_fire;

  assign out_free = !out_valid_q || out_fire_i;

  // a W beat becomes a line request
  assign load_ready = !head.bad && !resend_any && slot_free && !line_busy_i;
  assign s_axi_wready_o = head_valid && (head.bad || (out_free && load_ready));
  assign w_fire = s_axi_wvalid_i && s_axi_wready_o;
  assign load_resend = out_free && resend_any;
  assign load_new = w_fire && !head.bad;
  assign split_pop = w_fire && cand_last;
  assign load_ready_o = head_valid && load_ready;
  assign out_free_o = out_free;

  // the target follows every rename of the slot that it stands for
  assign resend_target = (slot_named && (slot_answer_slot_i == resend_slot)) ? answer_target :
                                                                               slot_slice[resend_slot];

  // The candidate line is formed a cycle ahead, for the head and beat that
  // follow this cycle's step, so that the same-line check starts at a register.
  // The three next candidates are summed from registers, and the late W beat
  // only selects among them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_slot_q   <= '0;
      out_target_q <= '0;
      beat_q       <= '0;
      cand_pa_q    <= '0;
    end else begin
      if (load_resend) begin
        out_valid_q  <= 1'b1;
        out_slot_q   <= resend_slot;
        out_target_q <= resend_target;
      end else if (load_new) begin
        out_valid_q  <= 1'b1;
        out_slot_q   <= alloc_slot;
        out_target_q <= line_slice(pa_to_line(cand_pa_q, head_color));
      end else begin
        if (out_fire_i) begin
          out_valid_q <= 1'b0;
        end
        if (slot_named && (slot_answer_slot_i == out_slot_q)) begin
          out_target_q <= answer_target;
        end
      end
      if (split_pop) begin
        beat_q    <= '0;
        cand_pa_q <= cand_pop_pa;
      end else if (w_fire) begin
        beat_q    <= beat_step;
        cand_pa_q <= cand_step_pa;
      end else begin
        cand_pa_q <= cand_hold_pa;
      end
    end
  end

  assign out_valid_o  = out_valid_q;
  assign out_slot_o   = out_slot_q;
  assign out_target_o = out_target_q;
  assign out_name_o   = slot_name[out_slot_q];
  assign out_part_o   = slot_part[out_slot_q];
  assign out_strb_o   = slot_strb[out_slot_q];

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

  // A new slot's fields are written a cycle after its load, from registers
  // taken in every cycle, so the late load never drives the wide enables of
  // the slots. In that cycle the slot is read from those registers.
  logic           [IO_WR_SLOTS-1:0] new_sel_q;
  tsp_line_t                        new_name_q;
  tsp_part_t                        new_part_q;
  tsp_byte_mask_t                   new_strb_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_sel_q <= '0;
    end else begin
      for (int i = 0; i < IO_WR_SLOTS; i++) begin
        new_sel_q[i] <= load_new && (alloc_slot == tsp_io_slot_t'(i));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    new_name_q <= pa_to_line(cand_pa_q, head_color);
    new_part_q <= head.part;
    new_strb_q <= s_axi_wstrb_i;
  end

  for (genvar i = 0; i < IO_WR_SLOTS; i++) begin : g_slot_fields
    assign slot_name[i] = new_sel_q[i] ? new_name_q : name_q[i];
    assign slot_part[i] = new_sel_q[i] ? new_part_q : part_q[i];
    assign slot_strb[i] = new_sel_q[i] ? new_strb_q : strb_q[i];
  end

  // a fresh name of the same cycle goes last, as it did after the load
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < IO_WR_SLOTS; i++) begin
      if (new_sel_q[i]) begin
        name_q[i] <= new_name_q;
        part_q[i] <= new_part_q;
        strb_q[i] <= new_strb_q;
      end
    end
    if (slot_named) begin
      name_q[slot_answer_slot_i] <= pa_to_line(answer_pa, answer_color_i);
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
                ($stable(slot_name[i]) && (state_q[i] == SLOT_DONE)))
  end

  `TSP_ASSERT_ONEHOT0(NewSlotOnehot_A, new_sel_q)
  `TSP_ASSERT(NewSlotLoaded_A, (|new_sel_q) == $past(load_new))

  for (genvar i = 0; i < IO_WR_SLOTS; i++) begin : g_new_slot
    `TSP_ASSERT(NewSlotFields_A,
                new_sel_q[i] |-> ({slot_name[i], slot_part[i]} == $past(
                    {pa_to_line(cand_pa_q, head_color), head.part}
                )))
    `TSP_ASSERT(NewSlotSent_A, new_sel_q[i] |-> (state_q[i] == SLOT_SENT))
  end

  `TSP_ASSERT(OutTargetMatches_A, out_valid_q |-> (out_target_q == slot_slice[out_slot_q]))
  `TSP_ASSERT(LoadReadyMatches_A, load_new == (s_axi_wvalid_i && out_free_o && load_ready_o))
  `TSP_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
