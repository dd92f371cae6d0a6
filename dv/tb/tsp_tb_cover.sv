// ============================================================================
// tsp_tb_cover.sv : cover points of the top-level test plan
// ============================================================================

// The scoreboard's covergroups live in classes, which Verilator does not count,
// so the test plan's points are written here as cover properties. Names match
// the point names of doc/test_plan.rst and dv/coverage/cover_points.tsv.
module tsp_tb_cover
  import tsp_pkg::*;
  import tsp_mig_pkg::*;
(
    input logic clk_i,
    input logic rst_ni
);

  // ==========================================================================
  // Design signals
  // ==========================================================================

  logic                                rst_n;
  logic            [   NUM_SLICES-1:0] req_fire;
  logic            [   NUM_SLICES-1:0] srsp_fire;
  logic            [   NUM_SLICES-1:0] dn_fire;
  tsp_req_msg_t    [   NUM_SLICES-1:0] req;
  tsp_srsp_msg_t   [   NUM_SLICES-1:0] srsp;
  tsp_dn_msg_t     [   NUM_SLICES-1:0] dn;
  logic            [   NUM_SLICES-1:0] fault_fire;
  tsp_fault_t      [   NUM_SLICES-1:0] fault;
  logic            [   NUM_SLICES-1:0] io_req_fire;
  logic            [   NUM_SLICES-1:0] io_req_wait;
  tsp_io_req_t     [   NUM_SLICES-1:0] io_req;
  logic            [   NUM_SLICES-1:0] io_wr_fire;
  logic            [   NUM_SLICES-1:0] io_rd_wait;
  logic            [   NUM_SLICES-1:0] egress_edge;
  logic            [   NUM_SLICES-1:0] tt_answer_fire;
  tsp_tt_answer_t  [   NUM_SLICES-1:0] tt_answer;
  logic            [   NUM_SLICES-1:0] mig_fwd_fire;
  logic            [   NUM_SLICES-1:0] mshr_none_free;
  logic            [   NUM_SLICES-1:0] hold_full_retry;
  logic            [   NUM_SLICES-1:0] mon_count_at_snapshot;
  logic            [   NUM_SLICES-1:0] trk_count_at_snapshot;
  tsp_mig_phase_e  [  NUM_MIG_CTX-1:0] phase;
  logic            [  NUM_MIG_CTX-1:0] move_valid;
  logic            [  NUM_MIG_CTX-1:0] victim;
  tsp_slice_id_t   [  NUM_MIG_CTX-1:0] src_slice;
  tsp_slice_id_t   [  NUM_MIG_CTX-1:0] dst_slice;
  tsp_page_t       [  NUM_MIG_CTX-1:0] src_page;
  tsp_page_t       [  NUM_MIG_CTX-1:0] dst_page;
  tsp_color_t      [  NUM_MIG_CTX-1:0] from_color;
  tsp_color_t      [  NUM_MIG_CTX-1:0] to_color;

  assign rst_n = tb_top.u_dut.rst_n;

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign req_fire[s]       = tb_top.u_dut.mesh_req_valid_i[s] && tb_top.u_dut.mesh_req_ready_o[s];
    assign srsp_fire[s]      = tb_top.u_dut.mesh_srsp_valid_i[s] && tb_top.u_dut.mesh_srsp_ready_o[s];
    assign dn_fire[s]        = tb_top.u_dut.mesh_dn_valid_o[s] && tb_top.u_dut.mesh_dn_ready_i[s];
    assign req[s]            = tb_top.u_dut.mesh_req_i[s];
    assign srsp[s]           = tb_top.u_dut.mesh_srsp_i[s];
    assign dn[s]             = tb_top.u_dut.mesh_dn_o[s];
    assign fault_fire[s]     = tb_top.u_dut.fault_valid[s] && tb_top.u_dut.fault_ready[s];
    assign fault[s]          = tb_top.u_dut.fault[s];
    assign io_req_fire[s]    = tb_top.u_dut.io_req_valid[s] && tb_top.u_dut.io_req_ready[s];
    assign io_req_wait[s]    = tb_top.u_dut.io_req_valid[s] && !tb_top.u_dut.io_req_ready[s];
    assign io_req[s]         = tb_top.u_dut.io_req[s];
    assign tt_answer_fire[s] = tb_top.u_dut.tt_answer_valid[s] && tb_top.u_dut.tt_answer_ready[s];
    assign tt_answer[s]      = tb_top.u_dut.tt_answer[s];
    assign mig_fwd_fire[s]   = tb_top.u_dut.mig_fwd_valid[s] && tb_top.u_dut.mig_fwd_ready[s];
    assign mshr_none_free[s] = tb_top.u_dut.g_slice[s].u_slice.mshr_free_count == '0;
    assign hold_full_retry[s] = tb_top.u_dut.g_slice[s].u_slice.u_page_filter.take_retry;
    assign mon_count_at_snapshot[s] = tb_top.u_dut.g_slice[s].u_slice.u_color_mon.snapshot_i &&
        tb_top.u_dut.g_slice[s].u_slice.u_color_mon.evt_valid_i;
    assign trk_count_at_snapshot[s] = tb_top.u_dut.g_slice[s].u_slice.u_hot_tracker.snapshot_i &&
        tb_top.u_dut.g_slice[s].u_slice.u_hot_tracker.upd_valid_i;
    // a side message enters egress at the last slot above the reserve of 10
    // of its 16 slots, beside a response, while DN is stopped
    assign egress_edge[s] = tb_top.u_dut.g_slice[s].u_slice.u_egress.side_push &&
        tb_top.u_dut.g_slice[s].u_slice.u_egress.rsp_valid_i && !tb_top.u_dut.mesh_dn_ready_i[s] &&
        (tb_top.u_dut.g_slice[s].u_slice.u_egress.count_q == 5'd5);
  end

  for (genvar c = 0; c < NUM_MIG_CTX; c++) begin : g_ctx
    assign phase[c]      = tb_top.u_dut.u_mig_engine.phase[c];
    assign move_valid[c] = tb_top.u_dut.u_mig_engine.move_valid[c];
    assign victim[c]     = tb_top.u_dut.u_mig_engine.g_ctx[c].u_ctx.victim_q;
    assign src_slice[c]  = tb_top.u_dut.u_mig_engine.src_slice[c];
    assign dst_slice[c]  = tb_top.u_dut.u_mig_engine.dst_slice[c];
    assign src_page[c]   = tb_top.u_dut.u_mig_engine.src_page[c];
    assign dst_page[c]   = tb_top.u_dut.u_mig_engine.dst_page[c];
    assign from_color[c] = tb_top.u_dut.u_mig_engine.g_ctx[c].u_ctx.from_color_q;
    assign to_color[c]   = tb_top.u_dut.u_mig_engine.g_ctx[c].u_ctx.to_color_q;
  end

  // ==========================================================================
  // Events of one cycle, over every slice
  // ==========================================================================

  logic [       7:0] req_op_seen;
  logic [       7:0] dn_op_seen;
  logic [       3:0] data_grant_seen;
  logic              snoop_one;
  logic              snoop_few;
  logic              snoop_many;
  logic              srsp_data;
  logic              srsp_no_data;
  logic              srsp_poison;
  logic              dn_data_poison;
  logic              wbb_snoop_data;
  logic [      15:0] fault_seen;
  logic              part_viol_core;
  logic              part_viol_io;
  logic              tt_lookup_retry;
  logic              one_slice_move;
  logic              two_slice_move;
  logic              victim_move;
  logic              swap_moves;
  logic              old_name_late;
  logic              dma_write_moving;
  logic              ce_on_moving;
  int unsigned       snoop_targets;

  always_comb begin
    req_op_seen      = '0;
    dn_op_seen       = '0;
    data_grant_seen  = '0;
    snoop_one        = 1'b0;
    snoop_few        = 1'b0;
    snoop_many       = 1'b0;
    srsp_data        = 1'b0;
    srsp_no_data     = 1'b0;
    srsp_poison      = 1'b0;
    dn_data_poison   = 1'b0;
    wbb_snoop_data   = 1'b0;
    fault_seen       = '0;
    part_viol_core   = 1'b0;
    part_viol_io     = 1'b0;
    tt_lookup_retry  = 1'b0;
    old_name_late    = 1'b0;
    dma_write_moving = 1'b0;
    ce_on_moving     = 1'b0;
    snoop_targets    = 0;

    for (int s = 0; s < NUM_SLICES; s++) begin
      if (req_fire[s]) begin
        req_op_seen[req[s].op] = 1'b1;
      end

      if (dn_fire[s]) begin
        dn_op_seen[dn[s].op] = 1'b1;
        if (dn[s].op == DN_DATA) begin
          data_grant_seen[dn[s].grant] = 1'b1;
          dn_data_poison = dn_data_poison || (dn[s].poison != '0);
        end
        if (dn_is_snoop(dn[s].op)) begin
          snoop_targets = $countones(dn[s].target);
          snoop_one  = snoop_one || (snoop_targets == 1);
          snoop_few  = snoop_few || (snoop_targets inside {[2 : 4]});
          snoop_many = snoop_many || (snoop_targets >= 5);
        end
      end

      if (srsp_fire[s]) begin
        srsp_data    = srsp_data || srsp[s].has_data;
        srsp_no_data = srsp_no_data || !srsp[s].has_data;
        srsp_poison  = srsp_poison || (srsp[s].has_data && (srsp[s].poison != '0));
        wbb_snoop_data = wbb_snoop_data ||
            (srsp[s].has_data && (srsp[s].snp_tag.owner == SNP_OWNER_WBB));
      end

      if (fault_fire[s]) begin
        fault_seen[fault[s].kind] = 1'b1;
        part_viol_core = part_viol_core || (fault[s].kind == FAULT_PART_VIOL && !fault[s].from_io);
        part_viol_io   = part_viol_io || (fault[s].kind == FAULT_PART_VIOL && fault[s].from_io);
      end

      if (tt_answer_fire[s] && tt_answer[s].retry) begin
        tt_lookup_retry = 1'b1;
      end

      // page matches against every open move
      for (int c = 0; c < NUM_MIG_CTX; c++) begin
        if (move_valid[c]) begin
          if (req_fire[s] && !(req[s].op inside {REQ_RENAME_ACK, REQ_TT_LOOKUP}) &&
              (line_page(req[s].line) == src_page[c]) &&
              (phase[c] inside {[MC_COMMIT : MC_RELEASE_S_WAIT]})) begin
            old_name_late = 1'b1;
          end
          if (io_req_fire[s] && io_req[s].write &&
              ((line_page(io_req[s].line) == src_page[c]) ||
               (line_page(io_req[s].line) == dst_page[c])) &&
              (phase[c] inside {[MC_FILTER_S : MC_RELEASE_D_WAIT]})) begin
            dma_write_moving = 1'b1;
          end
          if (fault_fire[s] && (fault[s].kind == FAULT_DATA_CE) &&
              (line_page(fault[s].line) == src_page[c]) &&
              (phase[c] inside {[MC_FILTER_S : MC_COMMIT]})) begin
            ce_on_moving = 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    one_slice_move = 1'b0;
    two_slice_move = 1'b0;
    victim_move    = 1'b0;
    swap_moves     = 1'b0;

    for (int c = 0; c < NUM_MIG_CTX; c++) begin
      if (move_valid[c] && (phase[c] == MC_MOVE)) begin
        victim_move    = victim_move || victim[c];
        one_slice_move = one_slice_move || (src_slice[c] == dst_slice[c]);
        two_slice_move = two_slice_move || (src_slice[c] != dst_slice[c]);
      end

      for (int other = 0; other < NUM_MIG_CTX; other++) begin
        if ((other != c) && move_valid[c] && move_valid[other] &&
            (phase[c] != MC_IDLE) && (phase[other] != MC_IDLE) &&
            (from_color[c] == to_color[other]) && (to_color[c] == from_color[other])) begin
          swap_moves = 1'b1;
        end
      end
    end
  end

  // an I/O read line request waits at its slice while another slice takes a write
  always_comb begin
    for (int s = 0; s < NUM_SLICES; s++) io_wr_fire[s] = io_req_fire[s] && io_req[s].write;
    for (int s = 0; s < NUM_SLICES; s++) begin
      io_rd_wait[s] = io_req_wait[s] && !io_req[s].write &&
          ((io_wr_fire & ~(NUM_SLICES'(1) << s)) != '0);
    end
  end

  // ==========================================================================
  // Mesh requests
  // ==========================================================================

  cover_req_rd_shared : cover property (@(posedge clk_i) disable iff (!rst_n) req_op_seen[REQ_RD_SHARED]);
  cover_req_rd_unique : cover property (@(posedge clk_i) disable iff (!rst_n) req_op_seen[REQ_RD_UNIQUE]);
  cover_req_upgrade   : cover property (@(posedge clk_i) disable iff (!rst_n) req_op_seen[REQ_UPGRADE]);
  cover_req_writeback : cover property (@(posedge clk_i) disable iff (!rst_n) req_op_seen[REQ_WRITEBACK]);
  cover_req_evict     : cover property (@(posedge clk_i) disable iff (!rst_n) req_op_seen[REQ_EVICT]);
  cover_req_rename_ack: cover property (@(posedge clk_i) disable iff (!rst_n) req_op_seen[REQ_RENAME_ACK]);
  cover_req_tt_lookup : cover property (@(posedge clk_i) disable iff (!rst_n) req_op_seen[REQ_TT_LOOKUP]);

  // ==========================================================================
  // Mesh responses and snoops
  // ==========================================================================

  cover_dn_data      : cover property (@(posedge clk_i) disable iff (!rst_n) dn_op_seen[DN_DATA]);
  cover_dn_ack       : cover property (@(posedge clk_i) disable iff (!rst_n) dn_op_seen[DN_ACK]);
  cover_dn_error     : cover property (@(posedge clk_i) disable iff (!rst_n) dn_op_seen[DN_ERROR]);
  cover_dn_retry     : cover property (@(posedge clk_i) disable iff (!rst_n) dn_op_seen[DN_RETRY]);
  cover_dn_tt_resp   : cover property (@(posedge clk_i) disable iff (!rst_n) dn_op_seen[DN_TT_RESP]);
  cover_dn_snp_inv   : cover property (@(posedge clk_i) disable iff (!rst_n) dn_op_seen[DN_SNP_INV]);
  cover_dn_snp_shr   : cover property (@(posedge clk_i) disable iff (!rst_n) dn_op_seen[DN_SNP_SHR]);
  cover_dn_snp_rename: cover property (@(posedge clk_i) disable iff (!rst_n) dn_op_seen[DN_SNP_RENAME]);
  cover_data_grant_s : cover property (@(posedge clk_i) disable iff (!rst_n) data_grant_seen[GRANT_S]);
  cover_data_grant_e : cover property (@(posedge clk_i) disable iff (!rst_n) data_grant_seen[GRANT_E]);
  cover_data_grant_m : cover property (@(posedge clk_i) disable iff (!rst_n) data_grant_seen[GRANT_M]);
  cover_snoop_one    : cover property (@(posedge clk_i) disable iff (!rst_n) snoop_one);
  cover_snoop_few    : cover property (@(posedge clk_i) disable iff (!rst_n) snoop_few);
  cover_snoop_many   : cover property (@(posedge clk_i) disable iff (!rst_n) snoop_many);
  cover_srsp_data    : cover property (@(posedge clk_i) disable iff (!rst_n) srsp_data);
  cover_srsp_no_data : cover property (@(posedge clk_i) disable iff (!rst_n) srsp_no_data);
  cover_srsp_poison  : cover property (@(posedge clk_i) disable iff (!rst_n) srsp_poison);

  // ==========================================================================
  // Errors and resources
  // ==========================================================================

  cover_part_viol_core : cover property (@(posedge clk_i) disable iff (!rst_n) part_viol_core);
  cover_part_viol_io   : cover property (@(posedge clk_i) disable iff (!rst_n) part_viol_io);
  cover_tag_ce         : cover property (@(posedge clk_i) disable iff (!rst_n) fault_seen[FAULT_TAG_CE]);
  cover_data_ce        : cover property (@(posedge clk_i) disable iff (!rst_n) fault_seen[FAULT_DATA_CE]);
  cover_data_ue        : cover property (@(posedge clk_i) disable iff (!rst_n) fault_seen[FAULT_DATA_UE]);
  cover_mem_rd_err     : cover property (@(posedge clk_i) disable iff (!rst_n) fault_seen[FAULT_MEM_RD_ERR]);
  cover_dn_data_poison : cover property (@(posedge clk_i) disable iff (!rst_n) dn_data_poison);
  cover_mshr_all_busy  : cover property (@(posedge clk_i) disable iff (!rst_n) |mshr_none_free);
  cover_victim_back_inv: cover property (@(posedge clk_i) disable iff (!rst_n) wbb_snoop_data);
  cover_io_rd_wait     : cover property (@(posedge clk_i) disable iff (!rst_n) |io_rd_wait);
  cover_egress_edge    : cover property (@(posedge clk_i) disable iff (!rst_n) |egress_edge);

  // The team simulator reports no cover properties, so a test reads this
  // count, and beside it the offers that changed or left while they waited.
  logic        [NUM_SLICES-1:0] io_held;
  tsp_io_req_t [NUM_SLICES-1:0] io_held_req;

  always_ff @(posedge clk_i) begin
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (rst_n && io_rd_wait[s]) tb_top.tb_if.io_rd_wait_cycles[s] <= tb_top.tb_if.io_rd_wait_cycles[s] + 1;
      if (rst_n && egress_edge[s]) tb_top.tb_if.egress_edge_writes[s] <= tb_top.tb_if.egress_edge_writes[s] + 1;
      if (rst_n && io_held[s] && (!(io_req_wait[s] || io_req_fire[s]) || io_req[s] != io_held_req[s]))
        tb_top.tb_if.io_req_changes[s] <= tb_top.tb_if.io_req_changes[s] + 1;
      io_held[s]     <= rst_n && io_req_wait[s];
      io_held_req[s] <= io_req[s];
    end
  end

  // Both points sample the port reset, so they have no disable clause.
  cover_reset_mid_traffic: cover property (@(posedge clk_i) (rst_ni && rst_n && (|req_fire)) ##1 !rst_ni);
  cover_reset_mid_move   : cover property (@(posedge clk_i) (rst_ni && rst_n && (|move_valid)) ##1 !rst_ni);

  // ==========================================================================
  // Epoch snapshots
  // ==========================================================================

  cover_mon_count_at_snapshot: cover property (@(posedge clk_i) disable iff (!rst_n) |mon_count_at_snapshot);
  cover_trk_count_at_snapshot: cover property (@(posedge clk_i) disable iff (!rst_n) |trk_count_at_snapshot);

  // ==========================================================================
  // Page moves
  // ==========================================================================

  // The testbench counts WriteBacks, under the new name, of lines that a core
  // held in M when a victim move renamed their page.
  int unsigned victim_l1_writebacks_seen = 0;

  always_ff @(posedge clk_i) victim_l1_writebacks_seen <= tb_top.tb_if.victim_l1_writebacks;

  // The team simulator reports no cover properties, so a test reads this count.
  always_ff @(posedge clk_i) begin
    if (rst_n && dma_write_moving) tb_top.tb_if.dma_write_moving_cycles <= tb_top.tb_if.dma_write_moving_cycles + 1;
  end

  cover_move_two_slice    : cover property (@(posedge clk_i) disable iff (!rst_n) two_slice_move);
  cover_move_one_slice    : cover property (@(posedge clk_i) disable iff (!rst_n) one_slice_move);
  cover_move_victim       : cover property (@(posedge clk_i) disable iff (!rst_n) victim_move);
  cover_victim_l1_data    : cover property (@(posedge clk_i) disable iff (!rst_n)
                                            tb_top.tb_if.victim_l1_writebacks != victim_l1_writebacks_seen);
  cover_move_swap         : cover property (@(posedge clk_i) disable iff (!rst_n) swap_moves);
  cover_old_name_late     : cover property (@(posedge clk_i) disable iff (!rst_n) old_name_late);
  cover_held_forwarded    : cover property (@(posedge clk_i) disable iff (!rst_n) |mig_fwd_fire);
  cover_hold_full_retry   : cover property (@(posedge clk_i) disable iff (!rst_n) |hold_full_retry);
  cover_tt_lookup_retry   : cover property (@(posedge clk_i) disable iff (!rst_n) tt_lookup_retry);
  cover_dma_write_moving  : cover property (@(posedge clk_i) disable iff (!rst_n) dma_write_moving);
  cover_ce_on_moving_line : cover property (@(posedge clk_i) disable iff (!rst_n) ce_on_moving);

endmodule

bind tb_top tsp_tb_cover u_tb_cover (
    .clk_i (clk),
    .rst_ni(tb_if.rst_n)
);
