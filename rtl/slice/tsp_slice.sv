// ============================================================================
// tsp_slice.sv : one LLC slice
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_adv_pkg::*;
(
    input  logic                                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tsp_slice_id_t                                   slice_id_i,
    output logic                                            init_done_o,
    // mesh
    input  logic                                            req_valid_i,
    output logic                                            req_ready_o,
    input  tsp_req_msg_t                                    req_i,
    input  logic                                            srsp_valid_i,
    output logic                                            srsp_ready_o,
    input  tsp_srsp_msg_t                                   srsp_i,
    output logic                                            dn_valid_o,
    input  logic                                            dn_ready_i,
    output tsp_dn_msg_t                                     dn_o,
    // I/O bridge
    input  logic                                            io_req_valid_i,
    output logic                                            io_req_ready_o,
    input  tsp_io_req_t                                     io_req_i,
    output logic                                            io_rsp_valid_o,
    input  logic                                            io_rsp_ready_i,
    output tsp_io_rsp_t                                     io_rsp_o,
    // translation table
    output logic                                            tt_lookup_valid_o,
    input  logic                                            tt_lookup_ready_i,
    output tsp_tt_lookup_t                                  tt_lookup_o,
    input  logic                                            tt_answer_valid_i,
    output logic                                            tt_answer_ready_o,
    input  tsp_tt_answer_t                                  tt_answer_i,
    // memory master
    output logic                                            mem_rd_valid_o,
    input  logic                                            mem_rd_ready_i,
    output tsp_mem_rd_req_t                                 mem_rd_o,
    input  logic                                            mem_rd_rsp_valid_i,
    input  tsp_mem_rd_rsp_t                                 mem_rd_rsp_i,
    output logic                                            mem_wr_valid_o,
    input  logic                                            mem_wr_ready_i,
    output tsp_mem_wr_req_t                                 mem_wr_o,
    input  logic                                            mem_wr_rsp_valid_i,
    input  tsp_mem_wr_rsp_t                                 mem_wr_rsp_i,
    // migration class
    input  logic                                            mig_valid_i,
    output logic                                            mig_ready_o,
    input  tsp_mig_op_t                                     mig_i,
    output logic                                            mig_rsp_valid_o,
    input  logic                                            mig_rsp_ready_i,
    output tsp_mig_rsp_t                                    mig_rsp_o,
    input  logic                                            mig_fwd_valid_i,
    output logic                                            mig_fwd_ready_o,
    input  tsp_mig_fwd_t                                    mig_fwd_i,
    // configuration and monitors
    input  logic            [NUM_PARTS-1:0][NUM_COLORS-1:0] part_mask_i,
    input  logic                                            snapshot_i,
    input  logic                                            mon_rd_valid_i,
    input  tsp_mon_addr_t                                   mon_rd_addr_i,
    output logic            [         31:0]                 mon_rd_data_o,
    // fault records
    output logic                                            fault_valid_o,
    input  logic                                            fault_ready_i,
    output tsp_fault_t                                      fault_o,
    output logic                                            fault_lost_o,
    output tsp_fault_lost_t                                 fault_lost_count_o,
    // hot-page tracker and snapshot usage
    input  logic                                            trk_lookup_valid_i,
    input  tsp_page_t                                       trk_lookup_page_i,
    output logic                                            trk_rsp_valid_o,
    output logic                                            trk_rsp_found_o,
    output tsp_trk_counts_t                                 trk_rsp_counts_o,
    input  logic                                            trk_rd_valid_i,
    input  tsp_trk_addr_t                                   trk_rd_addr_i,
    output tsp_trk_word_t                                   trk_rd_data_o,
    output tsp_usage_row_t                                  snap_usage_o
);

  localparam int unsigned IO_CNT_W = $clog2(IO_RSP_FIFO_DEPTH + 1);

  // ==========================================================================
  // Arrays
  // ==========================================================================

  logic                                                   tag_init_done;
  logic                                                   data_init_done;
  logic                                                   init_done;
  logic                                                   tag_rd_valid;
  tsp_set_t                                               tag_rd_set;
  logic                                                   tag_rd_valid_out;
  tsp_tag_row_t                                           tag_row;
  tsp_tag_t                                               tag_rd_tag;
  logic           [      NUM_WAYS-1:0]                    tag_match;
  tsp_tag_t       [    NUM_FILTER-1:0]                    tag_cmp_tag;
  logic           [      NUM_WAYS-1:0][   NUM_FILTER-1:0] tag_cmp;
  logic           [      NUM_WAYS-1:0]                    tag_ce;
  logic           [      NUM_WAYS-1:0]                    tag_ue;
  logic                                                   tag_wr_valid;
  tsp_set_t                                               tag_wr_set;
  tsp_tag_row_t                                           tag_wr_row;
  logic           [     NUM_BANKS-1:0][ TAG_WQ_CNT_W-1:0] tag_wq_count;
  logic           [     NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0] tag_wq_valid;
  tsp_set_t       [     NUM_BANKS-1:0][ TAG_WQ_DEPTH-1:0] tag_wq_set;

  logic                                                   data_rd_valid;
  tsp_set_t                                               data_rd_set;
  tsp_way_t                                               data_rd_way;
  logic                                                   data_rd_valid_out;
  tsp_line_data_t                                         data_rd_data;
  tsp_poison_t                                            data_rd_poison;
  logic           [WORDS_PER_LINE-1:0]                    data_rd_ce;
  logic                                                   data_wr_valid;
  tsp_set_t                                               data_wr_set;
  tsp_way_t                                               data_wr_way;
  tsp_line_data_t                                         data_wr_data;
  tsp_poison_t                                            data_wr_poison;
  logic           [     NUM_BANKS-1:0][DATA_WQ_CNT_W-1:0] data_wq_count;
  logic           [     NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_valid;
  tsp_set_t       [     NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_set;

  tsp_tag_array #(
      .WQ_DEPTH(TAG_WQ_DEPTH)
  ) u_tag_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(tag_init_done),
      .rd_valid_i (tag_rd_valid),
      .rd_set_i   (tag_rd_set),
      .rd_valid_o (tag_rd_valid_out),
      .rd_row_o   (tag_row),
      .rd_ce_o    (tag_ce),
      .rd_ue_o    (tag_ue),
      .rd_tag_i   (tag_rd_tag),
      .rd_match_o (tag_match),
      .rd_cmp_tag_i(tag_cmp_tag),
      .rd_cmp_o   (tag_cmp),
      .wr_valid_i (tag_wr_valid),
      .wr_set_i   (tag_wr_set),
      .wr_row_i   (tag_wr_row),
      .wq_count_o (tag_wq_count),
      .wq_valid_o (tag_wq_valid),
      .wq_set_o   (tag_wq_set)
  );

  tsp_data_array #(
      .WQ_DEPTH(DATA_WQ_DEPTH)
  ) u_data_array (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .init_done_o(data_init_done),
      .rd_valid_i (data_rd_valid),
      .rd_set_i   (data_rd_set),
      .rd_way_i   (data_rd_way),
      .rd_valid_o (data_rd_valid_out),
      .rd_data_o  (data_rd_data),
      .rd_poison_o(data_rd_poison),
      .rd_ce_o    (data_rd_ce),
      .wr_valid_i (data_wr_valid),
      .wr_set_i   (data_wr_set),
      .wr_way_i   (data_wr_way),
      .wr_data_i  (data_wr_data),
      .wr_poison_i(data_wr_poison),
      .wq_count_o (data_wq_count),
      .wq_valid_o (data_wq_valid),
      .wq_set_o   (data_wq_set)
  );

  assign init_done_o = init_done;

  // ==========================================================================
  // Ingress
  // ==========================================================================

  logic                                in_valid;
  logic                                in_ready;
  tsp_slice_op_t                       in_op;
  logic                                in_next_valid;
  tsp_slice_op_t                       in_next_op;
  logic                                ing_rsp_valid;
  logic                                ing_rsp_ready;
  tsp_slice_rsp_t                      ing_rsp;
  logic                                ing_io_rsp_valid;
  logic                                ing_io_rsp_ready;
  tsp_io_rsp_t                         ing_io_rsp;
  logic           [NUM_FAULT_SRCS-1:0] fault_src_valid;
  tsp_fault_t     [NUM_FAULT_SRCS-1:0] fault_src;

  tsp_slice_ingress u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (slice_id_i),
      .init_done_i      (init_done),
      .part_mask_i      (part_mask_i),
      .req_valid_i      (req_valid_i),
      .req_ready_o      (req_ready_o),
      .req_i            (req_i),
      .io_req_valid_i   (io_req_valid_i),
      .io_req_ready_o   (io_req_ready_o),
      .io_req_i         (io_req_i),
      .op_valid_o       (in_valid),
      .op_ready_i       (in_ready),
      .op_o             (in_op),
      .next_valid_o     (in_next_valid),
      .next_o           (in_next_op),
      .tt_lookup_valid_o(tt_lookup_valid_o),
      .tt_lookup_ready_i(tt_lookup_ready_i),
      .tt_lookup_o      (tt_lookup_o),
      .rsp_valid_o      (ing_rsp_valid),
      .rsp_ready_i      (ing_rsp_ready),
      .rsp_o            (ing_rsp),
      .io_rsp_valid_o   (ing_io_rsp_valid),
      .io_rsp_ready_i   (ing_io_rsp_ready),
      .io_rsp_o         (ing_io_rsp),
      .req_fault_valid_o(fault_src_valid[FSRC_INGRESS]),
      .req_fault_o      (fault_src[FSRC_INGRESS]),
      .io_fault_valid_o (fault_src_valid[FSRC_IO_INGRESS]),
      .io_fault_o       (fault_src[FSRC_IO_INGRESS])
  );

  // ==========================================================================
  // Arbiter
  // ==========================================================================

  logic                                 cmp_valid;
  logic                                 cmp_ready;
  tsp_slice_op_t                        cmp_op;
  logic                                 rq_valid;
  logic                                 rq_ready;
  tsp_slice_op_t                        rq_op;
  logic           [EGRESS_CREDIT_W-1:0] egress_credit;
  logic           [       IO_CNT_W-1:0] io_rsp_count;
  logic           [       IO_CNT_W-1:0] io_rsp_free;
  logic           [       IO_CNT_W-1:0] io_inflight;
  logic           [        MSHR_ID_W:0] mshr_free_count;
  logic           [         WBB_ID_W:0] wbb_free_count;
  logic           [      REPLAY_ID_W:0] replay_free_count;
  logic                                 issue_valid;
  tsp_slice_op_t                        issue_op;
  logic                                 req_cand_valid;
  tsp_slice_op_t                        req_cand_op;
  logic           [     NUM_FILTER-1:0] req_cand_match;
  logic           [     NUM_FILTER-1:0] filter_ent_valid;
  tsp_page_t      [     NUM_FILTER-1:0] filter_ent_page;
  logic           [     NUM_FILTER-1:0] filter_ent_change;
  logic                                 hold_hit;
  logic                                 hold_ok;
  logic                                 hold_take;
  logic                                 rq_drop_valid;
  tsp_replay_id_t                       rq_drop_id;
  logic                                 mig_cand_valid;
  logic                                 mig_cand_ready;
  tsp_slice_op_t                        mig_cand_op;
  logic                                 mig_next_valid;
  tsp_slice_op_t                        mig_next_op;

  tsp_slice_arb u_arb (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .init_done_i     (init_done),
      .cmp_valid_i     (cmp_valid),
      .cmp_ready_o     (cmp_ready),
      .cmp_op_i        (cmp_op),
      .rq_valid_i      (rq_valid),
      .rq_ready_o      (rq_ready),
      .rq_op_i         (rq_op),
      .in_valid_i      (in_valid),
      .in_ready_o      (in_ready),
      .in_op_i         (in_op),
      .in_next_valid_i (in_next_valid),
      .in_next_op_i    (in_next_op),
      .ent_valid_i     (filter_ent_valid),
      .ent_page_i      (filter_ent_page),
      .ent_change_i    (filter_ent_change),
      .req_cand_valid_o(req_cand_valid),
      .req_cand_op_o   (req_cand_op),
      .req_cand_match_o(req_cand_match),
      .hold_hit_i      (hold_hit),
      .hold_ok_i       (hold_ok),
      .hold_take_o     (hold_take),
      .rq_drop_valid_o (rq_drop_valid),
      .rq_drop_id_o    (rq_drop_id),
      .mig_valid_i     (mig_cand_valid),
      .mig_ready_o     (mig_cand_ready),
      .mig_op_i        (mig_cand_op),
      .mig_next_valid_i(mig_next_valid),
      .mig_next_op_i   (mig_next_op),
      .tag_wq_count_i  (tag_wq_count),
      .data_wq_count_i (data_wq_count),
      .data_wq_valid_i (data_wq_valid),
      .data_wq_set_i   (data_wq_set),
      .egress_credit_i (egress_credit),
      .io_rsp_free_i   (io_rsp_free),
      .mshr_free_i     (mshr_free_count),
      .wbb_free_i      (wbb_free_count),
      .replay_free_i   (replay_free_count),
      .issue_valid_o   (issue_valid),
      .issue_op_o      (issue_op),
      .io_inflight_o   (io_inflight)
  );

  // first lookup of a core read or upgrade, for the hot-page tracker
  logic          first_lookup_valid;
  /* verilator lint_off UNUSEDSIGNAL */  // the tracker takes only the line and the requester
  tsp_slice_op_t first_lookup_op;
  /* verilator lint_on UNUSEDSIGNAL */


  // ==========================================================================
  // Tag and directory stages
  // ==========================================================================

  tsp_set_t                        cam_set;
  tsp_line_t                       cam_line;
  logic             [NUM_WAYS-1:0] way_owner_valid;
  tsp_mshr_id_t     [NUM_WAYS-1:0] way_owner_id;
  logic                            replay_cam_hit;
  logic                            wbb_lookup_hit;
  tsp_wbb_id_t                     wbb_lookup_id;
  logic                            wbb_lookup_snooped;
  logic                            wbb_retire_valid;
  tsp_wbb_id_t                     wbb_retire_id;
  logic                            wbb_done_valid;
  tsp_snp_done_t                   wbb_done;
  tsp_wbb_id_t                     wbb_done_id;
  logic                            epoch_valid;
  logic                            mshr_alloc_valid;
  tsp_mshr_alloc_t                 mshr_alloc;
  tsp_mshr_id_t                    mshr_free_id;
  logic                            mshr_retire_in_valid;
  tsp_mshr_id_t                    mshr_retire_in_id;
  logic                            mshr_retire_valid;
  tsp_mshr_retire_t                mshr_retire;
  logic                            wbb_alloc_valid;
  tsp_wbb_alloc_t                  wbb_alloc;
  tsp_wbb_id_t                     wbb_free_id;
  logic                            rq_enq_load;
  logic                            rq_enq_valid;
  tsp_slice_op_t                   rq_enq_op;
  tsp_dep_t                        rq_enq_dep;
  tsp_replay_id_t                  rq_free_id;
  logic                            rq_done_valid;
  tsp_replay_id_t                  rq_done_id;
  logic                            mon_evt_valid;
  tsp_mon_evt_t                    mon_evt;
  logic                            mon_lost_valid;
  logic             [NUM_WAYS-1:0] mon_lost_ways;
  tsp_part_t        [NUM_WAYS-1:0] mon_lost_part;
  logic                            epoch_set_valid;
  logic                            d1_valid;
  tsp_dstage_t                     d1;
  logic             [NUM_WAYS-1:0] filter_ways;

  tsp_slice_pipe_tag u_pipe_tag (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .slice_id_i         (slice_id_i),
      .snapshot_i         (snapshot_i),
      .issue_valid_i      (issue_valid),
      .issue_op_i         (issue_op),
      .tag_rd_valid_o     (tag_rd_valid),
      .tag_rd_set_o       (tag_rd_set),
      .tag_rd_valid_i     (tag_rd_valid_out),
      .tag_rd_tag_o       (tag_rd_tag),
      .tag_match_i        (tag_match),
      .tag_row_i          (tag_row),
      .tag_ce_i           (tag_ce),
      .tag_ue_i           (tag_ue),
      .tag_wr_valid_o     (tag_wr_valid),
      .tag_wr_set_o       (tag_wr_set),
      .tag_wr_row_o       (tag_wr_row),
      .cam_set_o          (cam_set),
      .cam_line_o         (cam_line),
      .way_owner_valid_i  (way_owner_valid),
      .way_owner_id_i     (way_owner_id),
      .replay_cam_hit_i   (replay_cam_hit),
      .wbb_hit_i          (wbb_lookup_hit),
      .wbb_id_i           (wbb_lookup_id),
      .wbb_snooped_i      (wbb_lookup_snooped),
      .wbb_retire_valid_i (wbb_retire_valid),
      .wbb_retire_id_i    (wbb_retire_id),
      .wbb_snoop_done_valid_i(wbb_done_valid),
      .wbb_snoop_done_id_i(wbb_done_id),
      .epoch_valid_i      (epoch_valid),
      .exclude_i          (filter_ways),
      .mshr_alloc_valid_o (mshr_alloc_valid),
      .mshr_alloc_o       (mshr_alloc),
      .mshr_free_id_i     (mshr_free_id),
      .mshr_retire_valid_o(mshr_retire_in_valid),
      .mshr_retire_id_o   (mshr_retire_in_id),
      .wbb_alloc_valid_o  (wbb_alloc_valid),
      .wbb_alloc_o        (wbb_alloc),
      .wbb_free_id_i      (wbb_free_id),
      .rq_enq_load_o      (rq_enq_load),
      .rq_enq_valid_o     (rq_enq_valid),
      .rq_enq_op_o        (rq_enq_op),
      .rq_enq_dep_o       (rq_enq_dep),
      .rq_free_id_i       (rq_free_id),
      .rq_done_valid_o    (rq_done_valid),
      .rq_done_id_o       (rq_done_id),
      .mon_evt_valid_o    (mon_evt_valid),
      .mon_evt_o          (mon_evt),
      .mon_lost_valid_o   (mon_lost_valid),
      .mon_lost_ways_o    (mon_lost_ways),
      .mon_lost_part_o    (mon_lost_part),
      .epoch_set_valid_o  (epoch_set_valid),
      .first_lookup_valid_o(first_lookup_valid),
      .first_lookup_op_o  (first_lookup_op),
      .fault_valid_o      (fault_src_valid[FSRC_TAG]),
      .fault_o            (fault_src[FSRC_TAG]),
      .d1_valid_o         (d1_valid),
      .d1_o               (d1)
  );

  // ==========================================================================
  // Data stages
  // ==========================================================================

  logic           pipe_rsp_valid;
  tsp_slice_rsp_t pipe_rsp;
  logic           pipe_io_rsp_valid;
  tsp_io_rsp_t    pipe_io_rsp;
  logic           wbb_data_valid;
  tsp_wbb_id_t    wbb_data_id;
  tsp_line_data_t wbb_data;
  tsp_poison_t    wbb_poison;
  logic           pipe_mig_rsp_valid;
  tsp_slice_op_t  pipe_e_op;
  tsp_mig_rsp_t   pipe_mig_rsp;

  tsp_slice_pipe_data u_pipe_data (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .d1_valid_i      (d1_valid),
      .d1_i            (d1),
      .data_rd_valid_o (data_rd_valid),
      .data_rd_set_o   (data_rd_set),
      .data_rd_way_o   (data_rd_way),
      .data_rd_valid_i (data_rd_valid_out),
      .data_rd_data_i  (data_rd_data),
      .data_rd_poison_i(data_rd_poison),
      .data_rd_ce_i    (data_rd_ce),
      .data_wr_valid_o (data_wr_valid),
      .data_wr_set_o   (data_wr_set),
      .data_wr_way_o   (data_wr_way),
      .data_wr_data_o  (data_wr_data),
      .data_wr_poison_o(data_wr_poison),
      .rsp_valid_o     (pipe_rsp_valid),
      .rsp_o           (pipe_rsp),
      .io_rsp_valid_o  (pipe_io_rsp_valid),
      .io_rsp_o        (pipe_io_rsp),
      .wbb_data_valid_o(wbb_data_valid),
      .wbb_data_id_o   (wbb_data_id),
      .wbb_data_o      (wbb_data),
      .wbb_poison_o    (wbb_poison),
      .e_op_o          (pipe_e_op),
      .mig_rsp_valid_o (pipe_mig_rsp_valid),
      .mig_rsp_o       (pipe_mig_rsp),
      .fault_valid_o   (fault_src_valid[FSRC_DATA]),
      .fault_o         (fault_src[FSRC_DATA])
  );

  // ==========================================================================
  // I/O responses
  // ==========================================================================

  // the writers' select and room check are in tsp_slice_link
  logic        io_fifo_valid;
  tsp_io_rsp_t io_fifo_in;
  logic        filt_io_rsp_valid;
  logic        filt_io_rsp_ready;
  tsp_io_rsp_t filt_io_rsp;

  tsp_slice_io_rsp u_io_rsp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (io_fifo_valid),
      .in_data_i  (io_fifo_in),
      .out_valid_o(io_rsp_valid_o),
      .out_ready_i(io_rsp_ready_i),
      .out_data_o (io_rsp_o),
      .count_o    (io_rsp_count)
  );

  // ==========================================================================
  // MSHRs and replay queue
  // ==========================================================================

  logic                           mshr_snp_valid;
  logic                           mshr_snp_ready;
  tsp_snp_req_t                   mshr_snp;
  logic                           mshr_done_valid;
  tsp_snp_done_t                  mshr_done;
  logic          [  NUM_MSHR-1:0] mshr_entry_valid;
  tsp_line_t     [  NUM_MSHR-1:0] mshr_entry_line;
  logic          [NUM_REPLAY-1:0] replay_entry_valid;
  tsp_line_t     [NUM_REPLAY-1:0] replay_entry_line;

  tsp_mshr u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slice_id_i        (slice_id_i),
      .alloc_valid_i     (mshr_alloc_valid),
      .alloc_i           (mshr_alloc),
      .free_id_o         (mshr_free_id),
      .free_count_o      (mshr_free_count),
      .cam_set_i         (cam_set),
      .way_owner_valid_o (way_owner_valid),
      .way_owner_id_o    (way_owner_id),
      .mem_rd_valid_o    (mem_rd_valid_o),
      .mem_rd_ready_i    (mem_rd_ready_i),
      .mem_rd_o          (mem_rd_o),
      .mem_rd_rsp_valid_i(mem_rd_rsp_valid_i),
      .mem_rd_rsp_i      (mem_rd_rsp_i),
      .snp_valid_o       (mshr_snp_valid),
      .snp_ready_i       (mshr_snp_ready),
      .snp_o             (mshr_snp),
      .snp_done_valid_i  (mshr_done_valid),
      .snp_done_i        (mshr_done),
      .cmp_valid_o       (cmp_valid),
      .cmp_ready_i       (cmp_ready),
      .cmp_op_o          (cmp_op),
      .retire_valid_i    (mshr_retire_in_valid),
      .retire_id_i       (mshr_retire_in_id),
      .retire_valid_o    (mshr_retire_valid),
      .retire_o          (mshr_retire),
      .fault_valid_o     (fault_src_valid[FSRC_MSHR]),
      .fault_o           (fault_src[FSRC_MSHR]),
      .entry_valid_o     (mshr_entry_valid),
      .entry_line_o      (mshr_entry_line)
  );

  tsp_replay_q u_replay_q (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .enq_load_i         (rq_enq_load),
      .enq_valid_i        (rq_enq_valid),
      .enq_op_i           (rq_enq_op),
      .enq_dep_i          (rq_enq_dep),
      .done_valid_i       (rq_done_valid),
      .done_id_i          (rq_done_id),
      .drop_valid_i       (rq_drop_valid),
      .drop_id_i          (rq_drop_id),
      .free_id_o          (rq_free_id),
      .free_count_o       (replay_free_count),
      .cam_set_i          (cam_set),
      .cam_hit_o          (replay_cam_hit),
      .mshr_retire_valid_i(mshr_retire_valid),
      .mshr_retire_i      (mshr_retire),
      .wbb_retire_valid_i (wbb_retire_valid),
      .wbb_retire_id_i    (wbb_retire_id),
      .wbb_snoop_done_valid_i(wbb_done_valid),
      .wbb_snoop_done_id_i(wbb_done_id),
      .out_valid_o        (rq_valid),
      .out_ready_i        (rq_ready),
      .out_op_o           (rq_op),
      .entry_valid_o      (replay_entry_valid),
      .entry_line_o       (replay_entry_line)
  );

  // ==========================================================================
  // Writeback buffer and snoop engine
  // ==========================================================================

  assign wbb_done_id = tsp_wbb_id_t'(wbb_done.id);

  logic                        wbb_snp_valid;
  logic                        wbb_snp_ready;
  tsp_snp_req_t                wbb_snp;
  logic                        dn_snp_valid;
  logic                        dn_snp_ready;
  tsp_dn_msg_t                 dn_snp;
  logic          [NUM_WBB-1:0] wbb_busy;
  tsp_line_t     [NUM_WBB-1:0] wbb_line;

  tsp_wbb u_wbb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (wbb_alloc_valid),
      .alloc_i           (wbb_alloc),
      /* verilator lint_off PINCONNECTEMPTY */  // the credit uses the free count
      .free_valid_o      (),
      /* verilator lint_on PINCONNECTEMPTY */
      .free_id_o         (wbb_free_id),
      .free_count_o      (wbb_free_count),
      .data_valid_i      (wbb_data_valid),
      .data_id_i         (wbb_data_id),
      .data_i            (wbb_data),
      .poison_i          (wbb_poison),
      .lookup_line_i     (cam_line),
      .lookup_hit_o      (wbb_lookup_hit),
      .lookup_id_o       (wbb_lookup_id),
      .lookup_snooped_o  (wbb_lookup_snooped),
      .retire_valid_o    (wbb_retire_valid),
      .retire_id_o       (wbb_retire_id),
      .snp_valid_o       (wbb_snp_valid),
      .snp_ready_i       (wbb_snp_ready),
      .snp_o             (wbb_snp),
      .snp_done_valid_i  (wbb_done_valid),
      .snp_done_i        (wbb_done),
      .mem_wr_valid_o    (mem_wr_valid_o),
      .mem_wr_ready_i    (mem_wr_ready_i),
      .mem_wr_o          (mem_wr_o),
      .mem_wr_rsp_valid_i(mem_wr_rsp_valid_i),
      .mem_wr_rsp_i      (mem_wr_rsp_i),
      .fault_valid_o     (fault_src_valid[FSRC_WBB]),
      .fault_o           (fault_src[FSRC_WBB]),
      .busy_o            (wbb_busy),
      .line_o            (wbb_line)
  );

  // rename answers share SRSP but belong to the page filter
  logic snoop_rsp_valid;

  tsp_snoop_eng u_snoop_eng (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .init_done_i      (init_done),
      .mshr_snp_valid_i (mshr_snp_valid),
      .mshr_snp_ready_o (mshr_snp_ready),
      .mshr_snp_i       (mshr_snp),
      .mshr_done_valid_o(mshr_done_valid),
      .mshr_done_o      (mshr_done),
      .wbb_snp_valid_i  (wbb_snp_valid),
      .wbb_snp_ready_o  (wbb_snp_ready),
      .wbb_snp_i        (wbb_snp),
      .wbb_done_valid_o (wbb_done_valid),
      .wbb_done_o       (wbb_done),
      .srsp_valid_i     (snoop_rsp_valid),
      .srsp_ready_o     (srsp_ready_o),
      .srsp_i           (srsp_i),
      .snp_valid_o      (dn_snp_valid),
      .snp_ready_i      (dn_snp_ready),
      .snp_o            (dn_snp),
      /* verilator lint_off PINCONNECTEMPTY */  // snoops belong to MSHR and WBB entries, which the drain checks
      .busy_o           ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Page filter
  // ==========================================================================

  // rename answers from SRSP, registered on their way to the filter
  logic         ack_valid;
  tsp_core_id_t ack_src;
  tsp_snp_tag_t ack_tag;

  logic          filt_dn_valid;
  logic          filt_dn_ready;
  tsp_dn_msg_t   filt_dn;
  logic          rsp_check_valid;
  tsp_slice_op_t rsp_check_op;
  tsp_dn_op_e    rsp_check_dn;
  logic          filter_set_s_valid;
  tsp_page_t     filter_set_s_page;

  // responses written at E, core and I/O, for the filter's invariant checks
  assign rsp_check_op = pipe_e_op;

  tsp_page_filter u_page_filter (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .mig_valid_i      (mig_valid_i),
      .mig_ready_o      (mig_ready_o),
      .mig_i            (mig_i),
      .mig_rsp_valid_o  (mig_rsp_valid_o),
      .mig_rsp_ready_i  (mig_rsp_ready_i),
      .mig_rsp_o        (mig_rsp_o),
      .fwd_valid_i      (mig_fwd_valid_i),
      .fwd_ready_o      (mig_fwd_ready_o),
      .fwd_i            (mig_fwd_i),
      .ent_valid_o      (filter_ent_valid),
      .ent_page_o       (filter_ent_page),
      .ent_change_o     (filter_ent_change),
      .cand_valid_i     (req_cand_valid),
      .cand_op_i        (req_cand_op),
      .cand_match_i     (req_cand_match),
      .cand_hit_o       (hold_hit),
      .cand_ok_o        (hold_ok),
      .cand_take_i      (hold_take),
      .op_valid_o       (mig_cand_valid),
      .op_ready_i       (mig_cand_ready),
      .op_o             (mig_cand_op),
      .op_next_valid_o  (mig_next_valid),
      .op_next_o        (mig_next_op),
      .issue_valid_i    (issue_valid),
      .issue_op_i       (issue_op),
      .cmp_tag_o        (tag_cmp_tag),
      .t3_cmp_i         (tag_cmp),
      .exclude_o        (filter_ways),
      .pipe_rsp_valid_i (pipe_mig_rsp_valid),
      .pipe_rsp_i       (pipe_mig_rsp),
      .mshr_valid_i     (mshr_entry_valid),
      .mshr_line_i      (mshr_entry_line),
      .wbb_busy_i       (wbb_busy),
      .wbb_line_i       (wbb_line),
      .replay_valid_i   (replay_entry_valid),
      .replay_line_i    (replay_entry_line),
      .tag_wq_valid_i   (tag_wq_valid),
      .tag_wq_set_i     (tag_wq_set),
      .data_wq_valid_i  (data_wq_valid),
      .data_wq_set_i    (data_wq_set),
      .ack_valid_i      (ack_valid),
      .ack_src_i        (ack_src),
      .ack_tag_i        (ack_tag),
      .dn_valid_o       (filt_dn_valid),
      .dn_ready_i       (filt_dn_ready),
      .dn_o             (filt_dn),
      .io_rsp_valid_o   (filt_io_rsp_valid),
      .io_rsp_ready_i   (filt_io_rsp_ready),
      .io_rsp_o         (filt_io_rsp),
      .rsp_check_valid_i(rsp_check_valid),
      .rsp_check_op_i   (rsp_check_op),
      .rsp_check_dn_i   (rsp_check_dn),
      .set_s_valid_o    (filter_set_s_valid),
      .set_s_page_o     (filter_set_s_page)
  );

  // ==========================================================================
  // Egress
  // ==========================================================================

  tsp_slice_egress #(
      .DEPTH      (EGRESS_DEPTH),
      .PIPE_STAGES(tsp_arb_pkg::NUM_STAGES),
      .RSP_RESERVE(tsp_arb_pkg::EGRESS_RSP_RESERVE)
  ) u_egress (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .rsp_valid_i (pipe_rsp_valid),
      .rsp_i       (pipe_rsp),
      .rsp_credit_o(egress_credit),
      .snp_valid_i (dn_snp_valid),
      .snp_ready_o (dn_snp_ready),
      .snp_i       (dn_snp),
      .tt_valid_i  (tt_answer_valid_i),
      .tt_ready_o  (tt_answer_ready_o),
      .tt_i        (tt_answer_i),
      .ing_valid_i (ing_rsp_valid),
      .ing_ready_o (ing_rsp_ready),
      .ing_i       (ing_rsp),
      .mig_valid_i (filt_dn_valid),
      .mig_ready_o (filt_dn_ready),
      .mig_i       (filt_dn),
      .dn_valid_o  (dn_valid_o),
      .dn_ready_i  (dn_ready_i),
      .dn_o        (dn_o)
  );

  // ==========================================================================
  // Monitors and faults
  // ==========================================================================

  tsp_color_mon u_color_mon (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .evt_valid_i      (mon_evt_valid),
      .evt_i            (mon_evt),
      .lost_valid_i     (mon_lost_valid),
      .lost_color_i     (mon_evt.color),
      .lost_ways_i      (mon_lost_ways),
      .lost_part_i      (mon_lost_part),
      .epoch_set_i      (cam_set),
      .epoch_valid_o    (epoch_valid),
      .epoch_set_valid_i(epoch_set_valid),
      .snapshot_i       (snapshot_i),
      .rd_valid_i       (mon_rd_valid_i),
      .rd_addr_i        (mon_rd_addr_i),
      .rd_data_o        (mon_rd_data_o),
      .snap_usage_o     (snap_usage_o)
  );

  tsp_hot_tracker u_hot_tracker (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .upd_valid_i       (first_lookup_valid),
      .upd_page_i        (line_page(first_lookup_op.line)),
      .upd_core_i        (first_lookup_op.src),
      .snapshot_i        (snapshot_i),
      .free_valid_i      (filter_set_s_valid),
      .free_page_i       (filter_set_s_page),
      .lookup_valid_i    (trk_lookup_valid_i),
      .lookup_page_i     (trk_lookup_page_i),
      .lookup_rsp_valid_o(trk_rsp_valid_o),
      .lookup_found_o    (trk_rsp_found_o),
      .lookup_counts_o   (trk_rsp_counts_o),
      .rd_valid_i        (trk_rd_valid_i),
      .rd_addr_i         (trk_rd_addr_i),
      .rd_data_o         (trk_rd_data_o)
  );

  // fault records, registered in tsp_slice_link
  logic       [NUM_FAULT_SRCS-1:0] fault_src_valid_q;
  tsp_fault_t [NUM_FAULT_SRCS-1:0] fault_src_q;

  tsp_fault_merge u_fault_merge (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .slice_id_i        (slice_id_i),
      .evt_valid_i       (fault_src_valid_q),
      .evt_i             (fault_src_q),
      .fault_valid_o     (fault_valid_o),
      .fault_ready_i     (fault_ready_i),
      .fault_o           (fault_o),
      .fault_lost_o      (fault_lost_o),
      .fault_lost_count_o(fault_lost_count_o)
  );

  // ==========================================================================
  // Links between the units
  // ==========================================================================

  tsp_slice_link u_link (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .tag_init_done_i    (tag_init_done),
      .data_init_done_i   (data_init_done),
      .init_done_o        (init_done),
      .pipe_io_rsp_valid_i(pipe_io_rsp_valid),
      .pipe_io_rsp_i      (pipe_io_rsp),
      .ing_io_rsp_valid_i (ing_io_rsp_valid),
      .ing_io_rsp_ready_o (ing_io_rsp_ready),
      .ing_io_rsp_i       (ing_io_rsp),
      .filt_io_rsp_valid_i(filt_io_rsp_valid),
      .filt_io_rsp_ready_o(filt_io_rsp_ready),
      .filt_io_rsp_i      (filt_io_rsp),
      .io_inflight_i      (io_inflight),
      .io_rsp_count_i     (io_rsp_count),
      .io_rsp_free_o      (io_rsp_free),
      .io_fifo_valid_o    (io_fifo_valid),
      .io_fifo_o          (io_fifo_in),
      .srsp_valid_i       (srsp_valid_i),
      .srsp_ready_i       (srsp_ready_o),
      .srsp_kind_i        (srsp_i.kind),
      .srsp_src_i         (srsp_i.src),
      .srsp_snp_tag_i     (srsp_i.snp_tag),
      .snoop_rsp_valid_o  (snoop_rsp_valid),
      .ack_valid_o        (ack_valid),
      .ack_src_o          (ack_src),
      .ack_tag_o          (ack_tag),
      .pipe_rsp_valid_i   (pipe_rsp_valid),
      .pipe_rsp_op_i      (pipe_rsp.op),
      .rsp_check_valid_o  (rsp_check_valid),
      .rsp_check_dn_o     (rsp_check_dn),
      .fault_valid_i      (fault_src_valid),
      .fault_i            (fault_src),
      .fault_valid_o      (fault_src_valid_q),
      .fault_o            (fault_src_q)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(IoRspNeverRefused_A, io_fifo_valid |-> io_rsp_count < IO_CNT_W'(IO_RSP_FIFO_DEPTH))

`ifndef SYNTHESIS
  // responses owed after a side write: T1..E, the op in A and the next issue
  logic              io_side_write;
  logic [IO_CNT_W:0] io_rsp_owed;

  assign io_side_write = (ing_io_rsp_valid && ing_io_rsp_ready) ||
                         (filt_io_rsp_valid && filt_io_rsp_ready);

  assign io_rsp_owed = {1'b0, io_inflight} +
      (IO_CNT_W + 1)'(issue_valid && issue_op.dest == DEST_IO) + (IO_CNT_W + 1)'(1);

  `TSP_ASSERT(IoSideLeavesRoom_A, io_side_write |-> io_rsp_owed < {1'b0, io_rsp_free})
`endif

  `TSP_ASSERT(OneIoWriter_A, !(pipe_io_rsp_valid && ing_io_rsp_valid && ing_io_rsp_ready))
  `TSP_ASSERT(OneIoSideWriter_A,
              !(ing_io_rsp_valid && ing_io_rsp_ready && filt_io_rsp_valid && filt_io_rsp_ready))
  `TSP_ASSERT_HANDSHAKE(MigOp_A, mig_valid_i, mig_ready_o, mig_i)
  `TSP_ASSERT_HANDSHAKE(MigRsp_A, mig_rsp_valid_o, mig_rsp_ready_i, mig_rsp_o)
  `TSP_ASSERT(MeshQuietInInit_A, !init_done |-> !req_ready_o && !io_req_ready_o && !dn_valid_o)
  `TSP_ASSERT_HANDSHAKE(Dn_A, dn_valid_o, dn_ready_i, dn_o)
  `TSP_ASSERT_HANDSHAKE(IoRsp_A, io_rsp_valid_o, io_rsp_ready_i, io_rsp_o)
  `TSP_ASSERT_HANDSHAKE(MemRd_A, mem_rd_valid_o, mem_rd_ready_i, mem_rd_o)
  `TSP_ASSERT_HANDSHAKE(MemWr_A, mem_wr_valid_o, mem_wr_ready_i, mem_wr_o)
  `TSP_ASSERT_HANDSHAKE(Fault_A, fault_valid_o, fault_ready_i, fault_o)
  `TSP_ASSERT_HANDSHAKE(TtLookup_A, tt_lookup_valid_o, tt_lookup_ready_i, tt_lookup_o)
  `TSP_ASSERT_HANDSHAKE(MigFwd_A, mig_fwd_valid_i, mig_fwd_ready_o, mig_fwd_i)
  `TSP_ASSERT_HANDSHAKE(Srsp_A, srsp_valid_i, srsp_ready_o, srsp_i)
  // offers into the slice arbiter: completions, replays, new requests, migration class
  `TSP_ASSERT_HANDSHAKE(CmpOffer_A, cmp_valid, cmp_ready, cmp_op)
  `TSP_ASSERT_HANDSHAKE(ReplayOffer_A, rq_valid, rq_ready, rq_op)
  `TSP_ASSERT_HANDSHAKE(InOffer_A, in_valid, in_ready, in_op)
  `TSP_ASSERT_HANDSHAKE(MigOffer_A, mig_cand_valid, mig_cand_ready, mig_cand_op)
  // offers into egress and the I/O response FIFO
  `TSP_ASSERT_HANDSHAKE(SnpOffer_A, dn_snp_valid, dn_snp_ready, dn_snp)
  `TSP_ASSERT_HANDSHAKE(IngRspOffer_A, ing_rsp_valid, ing_rsp_ready, ing_rsp)
  `TSP_ASSERT_HANDSHAKE(FiltDnOffer_A, filt_dn_valid, filt_dn_ready, filt_dn)
  `TSP_ASSERT_HANDSHAKE(IngIoRspOffer_A, ing_io_rsp_valid, ing_io_rsp_ready, ing_io_rsp)
  `TSP_ASSERT_HANDSHAKE(FiltIoRspOffer_A, filt_io_rsp_valid, filt_io_rsp_ready, filt_io_rsp)

endmodule
