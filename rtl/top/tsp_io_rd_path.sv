// ============================================================================
// tsp_io_rd_path.sv : I/O read bursts, line request slots and R channel
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_rd_path
  import tsp_pkg::*;
  import tsp_io_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic init_done_i,

    // AR channel
    input  logic                        s_axi_arvalid_i,
    output logic                        s_axi_arready_o,
    input  logic    [  IO_AXI_ID_W-1:0] s_axi_arid_i,
    input  tsp_pa_t                     s_axi_araddr_i,
    input  logic    [    AXI_LEN_W-1:0] s_axi_arlen_i,
    input  logic    [   AXI_SIZE_W-1:0] s_axi_arsize_i,
    input  logic    [  AXI_BURST_W-1:0] s_axi_arburst_i,
    input  logic    [IO_AXI_USER_W-1:0] s_axi_aruser_i,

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
    output tsp_io_slot_e [IO_RD_SLOTS-1:0] slot_state_o,
    output tsp_line_t    [IO_RD_SLOTS-1:0] slot_name_o,

    // line request
    output logic          out_valid_o,
    output tsp_io_slot_t  out_slot_o,
    output tsp_slice_id_t out_target_o,
    output tsp_line_t     out_name_o,
    output tsp_part_t     out_part_o,
    input  logic          out_fire_i,

    // slice responses to read slots
    input logic           rsp_valid_i,
    input tsp_io_slot_t   rsp_slot_i,
    input logic           rsp_retry_i,
    input logic           rsp_err_i,
    input tsp_poison_t    rsp_poison_i,
    input tsp_line_data_t rsp_data_i,

    // R channel
    output logic                          s_axi_rvalid_o,
    input  logic                          s_axi_rready_i,
    output logic        [IO_AXI_ID_W-1:0] s_axi_rid_o,
    output logic        [ AXI_DATA_W-1:0] s_axi_rdata_o,
    output logic        [ AXI_RESP_W-1:0] s_axi_rresp_o,
    output logic                          s_axi_rlast_o,
    output tsp_poison_t                   s_axi_ruser_o
);

  // ==========================================================================
  // Line request slots
  // ==========================================================================

  tsp_io_slot_e   [IO_RD_SLOTS-1:0] state_q;
  tsp_line_t      [IO_RD_SLOTS-1:0] name_q;
  tsp_part_t      [IO_RD_SLOTS-1:0] part_q;
  logic           [IO_RD_SLOTS-1:0] err_q;
  tsp_poison_t    [IO_RD_SLOTS-1:0] poison_q;
  // A response and an R beat can meet in one cycle, which a one-port RAM
  // cannot serve, so the line buffer is packed and built as flops.
  tsp_line_data_t [IO_RD_SLOTS-1:0] data_q;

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
  logic [IO_RD_SLOTS-1:0] resp_slots;
  logic                   load_new;
  logic                   r_retire;

  tsp_io_accept #(
      .NUM_SLOTS(IO_RD_SLOTS)
  ) u_accept (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done_i),
      .addr_valid_i     (s_axi_arvalid_i),
      .addr_ready_o     (s_axi_arready_o),
      .addr_id_i        (s_axi_arid_i),
      .addr_i           (s_axi_araddr_i),
      .addr_len_i       (s_axi_arlen_i),
      .addr_size_i      (s_axi_arsize_i),
      .addr_burst_i     (s_axi_arburst_i),
      .addr_user_i      (s_axi_aruser_i),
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
      .slot_retire_i    (r_retire),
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
  logic                         cand_valid;

  assign cand_last  = (beat_q == head.len);
  assign cand_valid = head_valid && !head.bad;
  assign cand_pa_o  = cand_pa_q;

  // next candidates for a held, a stepped and a popped head
  assign beat_step    = beat_q + 1'b1;
  assign cand_hold_pa = beat_pa(head.page, head.first, beat_q[LINE_IN_PAGE_W-1:0]);
  assign cand_step_pa = beat_pa(head.page, head.first, beat_step[LINE_IN_PAGE_W-1:0]);
  assign cand_pop_pa  = beat_pa(next_page, next_first, '0);

  // ==========================================================================
  // Retry lookups and resend choice
  // ==========================================================================

  logic          [IO_RD_SLOTS-1:0] resend_mask;
  tsp_slice_id_t [IO_RD_SLOTS-1:0] slot_slice;
  logic                            retry_valid;
  logic                            resend_any;
  tsp_io_slot_t                    resend_slot;
  tsp_pa_line_t                    answer_pa;
  tsp_slice_id_t                   answer_target;
  logic                            slot_named;
  logic                            slot_failed;

  for (genvar i = 0; i < IO_RD_SLOTS; i++) begin : g_slot_view
    assign resend_mask[i] = (state_q[i] == SLOT_RESEND);
    assign slot_slice[i]  = line_slice(name_q[i]);
  end

  assign retry_valid = rsp_valid_i && rsp_retry_i;

  tsp_io_relook #(
      .NUM_SLOTS(IO_RD_SLOTS)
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
  assign answer_target      = line_slice(pa_to_line(answer_pa, answer_color_i));

  // An uncorrectable set gives no color, so the slot completes with an error
  // and zero data and is never resent.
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
  logic          load_resend;

  assign out_free    = !out_valid_q || out_fire_i;
  assign load_resend = out_free && resend_any;
  assign load_new    = out_free && !resend_any && cand_valid && slot_free && !line_busy_i;
  assign split_pop   = (head_valid && head.bad) || (load_new && cand_last);

  // the target follows every rename of the slot that it stands for
  assign resend_target = (slot_named && (slot_answer_slot_i == resend_slot)) ? answer_target :
                                                                               slot_slice[resend_slot];

  // The candidate line is formed a cycle ahead, for the head and beat that
  // follow this cycle's step, so that the same-line check starts at a register.
  // A head that turned bad pops at any beat, so every pop clears the count.
  // The three next candidates are summed from registers, and the late load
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
      end else if (load_new) begin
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
  assign out_name_o   = name_q[out_slot_q];
  assign out_part_o   = part_q[out_slot_q];

  // ==========================================================================
  // R channel
  // ==========================================================================

  logic           [AXI_LEN_W-1:0] r_beat_q;
  logic                           r_last;
  logic                           r_from_slot;
  logic                           r_ready_beat;
  logic                           r_load;
  logic                           rvalid_q;
  logic                           r_zero_q;
  tsp_line_data_t                 r_data_q;
  tsp_poison_t                    r_poison_q;

  // A bad burst still answers from the slots of the lines it sent before it
  // turned bad, and gives SLVERR for the beats after them.
  assign r_last = (r_beat_q == resp.len);
  assign r_from_slot = !resp.bad || resp_slots[retire_slot];
  assign r_ready_beat = r_from_slot ? (state_q[retire_slot] == SLOT_DONE) : resp_split_done;
  assign r_load = resp_valid && r_ready_beat && (!rvalid_q || s_axi_rready_i);
  assign r_retire = r_load && r_from_slot;
  assign resp_pop = r_load && r_last;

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

  // A beat past a bad burst's lines gives zero data. The zero is applied
  // behind the register, so the late choice of the beat's source does not
  // drive the wide data select.
  always_ff @(posedge clk_i) begin
    if (r_load) begin
      s_axi_rid_o   <= resp.id;
      s_axi_rlast_o <= r_last;
      r_zero_q      <= !r_from_slot;
      r_data_q      <= data_q[retire_slot];
      r_poison_q    <= poison_q[retire_slot];
      if (!r_from_slot) begin
        s_axi_rresp_o <= AXI_RESP_SLVERR;
      end else begin
        s_axi_rresp_o <= (err_q[retire_slot] || (|poison_q[retire_slot])) ?
            AXI_RESP_SLVERR : AXI_RESP_OKAY;
      end
    end
  end

  assign s_axi_rvalid_o = rvalid_q;
  assign s_axi_rdata_o  = r_zero_q ? '0 : r_data_q;
  assign s_axi_ruser_o  = r_zero_q ? '0 : r_poison_q;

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
      if (r_retire) begin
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

  // denied or failed reads return zero data
  always_ff @(posedge clk_i) begin
    if (slot_named) begin
      name_q[slot_answer_slot_i] <= pa_to_line(answer_pa, answer_color_i);
    end
    if (load_new) begin
      name_q[alloc_slot] <= pa_to_line(cand_pa_q, head_color);
      part_q[alloc_slot] <= head.part;
    end
    if (rsp_valid_i && !rsp_retry_i) begin
      poison_q[rsp_slot_i] <= rsp_err_i ? '0 : rsp_poison_i;
      data_q[rsp_slot_i]   <= rsp_err_i ? '0 : rsp_data_i;
    end
    if (slot_failed) begin
      poison_q[slot_answer_slot_i] <= '0;
      data_q[slot_answer_slot_i]   <= '0;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(CandMatchesHead_A,
              (head_valid && !head.bad) |->
              (cand_pa_q == beat_pa(head.page, head.first, beat_q[LINE_IN_PAGE_W-1:0])))

  `TSP_ASSERT_HANDSHAKE(OutHandshake_A, out_valid_o, out_fire_i, {
                        out_slot_o, out_name_o, out_part_o})
  `TSP_ASSERT(RdAllocFree_A, load_new |-> (state_q[alloc_slot] == SLOT_FREE))
  `TSP_ASSERT(RdRspWhileSent_A, rsp_valid_i |-> (state_q[rsp_slot_i] == SLOT_SENT))
  `TSP_ASSERT(RdRetireOwn_A, r_retire |-> resp_slots[retire_slot])
  `TSP_ASSERT(RdGoodFromSlot_A,
              (resp_valid && !resp.bad && (state_q[retire_slot] != SLOT_FREE)) |->
              resp_slots[retire_slot])
  `TSP_ASSERT(SplitPopClean_A, split_pop |=> (beat_q == '0))

  for (genvar i = 0; i < IO_RD_SLOTS; i++) begin : g_failed_slot
    `TSP_ASSERT(FailedNotNamed_A,
                (slot_failed && (slot_answer_slot_i == tsp_io_slot_t'(i))) |=>
                ($stable(name_q[i]) && (state_q[i] == SLOT_DONE)))
  end

  `TSP_ASSERT(RespPopClean_A,
              resp_pop |->
              ((resp_slots & ~(IO_RD_SLOTS'(r_retire) << retire_slot)) == '0) ##1 (r_beat_q == '0))
  `TSP_ASSERT(ZeroBeatSlverr_A, (s_axi_rvalid_o && r_zero_q) |-> (s_axi_rresp_o == AXI_RESP_SLVERR))
  `TSP_ASSERT(OutTargetMatches_A, out_valid_q |-> (out_target_q == slot_slice[out_slot_q]))
  `TSP_ASSERT_KNOWN(OutValidKnown_A, out_valid_o)

endmodule
