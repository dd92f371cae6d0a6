// ============================================================================
// tb_slice.sv : slice testbench harness and test selection
// ============================================================================

module tb_slice;

  import tsp_pkg::*;

  // ==========================================================================
  // Clock, reset and strap
  // ==========================================================================

  localparam realtime HalfPeriod = 1.3ns;

  logic          clk;
  logic          rst_n;
  tsp_slice_id_t slice_id;
  longint        cyc;

  initial clk = 1'b0;
  always #(HalfPeriod) clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // ==========================================================================
  // Device under test
  // ==========================================================================

  logic                                   init_done;
  logic                                   req_valid;
  logic                                   req_ready;
  tsp_req_msg_t                           req_msg;
  logic                                   srsp_valid;
  logic                                   srsp_ready;
  tsp_srsp_msg_t                          srsp_msg;
  logic                                   dn_valid;
  logic                                   dn_ready;
  tsp_dn_msg_t                            dn_msg;
  logic                                   io_req_valid;
  logic                                   io_req_ready;
  tsp_io_req_t                            io_req;
  logic                                   io_rsp_valid;
  logic                                   io_rsp_ready;
  tsp_io_rsp_t                            io_rsp;
  logic                                   tt_lookup_valid;
  logic                                   tt_lookup_ready;
  tsp_tt_lookup_t                         tt_lookup;
  logic                                   tt_answer_valid;
  logic                                   tt_answer_ready;
  tsp_tt_answer_t                         tt_answer;
  logic                                   mem_rd_valid;
  logic                                   mem_rd_ready;
  tsp_mem_rd_req_t                        mem_rd;
  logic                                   mem_rd_rsp_valid;
  tsp_mem_rd_rsp_t                        mem_rd_rsp;
  logic                                   mem_wr_valid;
  logic                                   mem_wr_ready;
  tsp_mem_wr_req_t                        mem_wr;
  logic                                   mem_wr_rsp_valid;
  tsp_mem_wr_rsp_t                        mem_wr_rsp;
  logic                                   mig_valid;
  logic                                   mig_ready;
  tsp_mig_op_t                            mig_op;
  logic                                   mig_rsp_valid;
  logic                                   mig_rsp_ready;
  tsp_mig_rsp_t                           mig_rsp;
  logic                                   mig_fwd_valid;
  logic                                   mig_fwd_ready;
  tsp_mig_fwd_t                           mig_fwd;
  logic [NUM_PARTS-1:0][NUM_COLORS-1:0]   part_mask;
  logic                                   snapshot;
  logic                                   mon_rd_valid;
  tsp_mon_addr_t                          mon_rd_addr;
  logic [31:0]                            mon_rd_data;
  logic                                   fault_valid;
  logic                                   fault_ready;
  tsp_fault_t                             fault;
  logic                                   fault_lost;

  tsp_slice dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .slice_id_i       (slice_id),
    .init_done_o      (init_done),
    .req_valid_i      (req_valid),
    .req_ready_o      (req_ready),
    .req_i            (req_msg),
    .srsp_valid_i     (srsp_valid),
    .srsp_ready_o     (srsp_ready),
    .srsp_i           (srsp_msg),
    .dn_valid_o       (dn_valid),
    .dn_ready_i       (dn_ready),
    .dn_o             (dn_msg),
    .io_req_valid_i   (io_req_valid),
    .io_req_ready_o   (io_req_ready),
    .io_req_i         (io_req),
    .io_rsp_valid_o   (io_rsp_valid),
    .io_rsp_ready_i   (io_rsp_ready),
    .io_rsp_o         (io_rsp),
    .tt_lookup_valid_o(tt_lookup_valid),
    .tt_lookup_ready_i(tt_lookup_ready),
    .tt_lookup_o      (tt_lookup),
    .tt_answer_valid_i(tt_answer_valid),
    .tt_answer_ready_o(tt_answer_ready),
    .tt_answer_i      (tt_answer),
    .mem_rd_valid_o   (mem_rd_valid),
    .mem_rd_ready_i   (mem_rd_ready),
    .mem_rd_o         (mem_rd),
    .mem_rd_rsp_valid_i(mem_rd_rsp_valid),
    .mem_rd_rsp_i     (mem_rd_rsp),
    .mem_wr_valid_o   (mem_wr_valid),
    .mem_wr_ready_i   (mem_wr_ready),
    .mem_wr_o         (mem_wr),
    .mem_wr_rsp_valid_i(mem_wr_rsp_valid),
    .mem_wr_rsp_i     (mem_wr_rsp),
    .mig_valid_i      (mig_valid),
    .mig_ready_o      (mig_ready),
    .mig_i            (mig_op),
    .mig_rsp_valid_o  (mig_rsp_valid),
    .mig_rsp_ready_i  (mig_rsp_ready),
    .mig_rsp_o        (mig_rsp),
    .mig_fwd_valid_i  (mig_fwd_valid),
    .mig_fwd_ready_o  (mig_fwd_ready),
    .mig_fwd_i        (mig_fwd),
    .part_mask_i      (part_mask),
    .snapshot_i       (snapshot),
    .mon_rd_valid_i   (mon_rd_valid),
    .mon_rd_addr_i    (mon_rd_addr),
    .mon_rd_data_o    (mon_rd_data),
    .fault_valid_o    (fault_valid),
    .fault_ready_i    (fault_ready),
    .fault_o          (fault),
    .fault_lost_o     (fault_lost),
    .trk_lookup_valid_i(1'b0),
    .trk_lookup_page_i('0),
    .trk_rd_valid_i   (1'b0),
    .trk_rd_addr_i    ('0)
  );

  assign mon_rd_valid  = 1'b0;
  assign mon_rd_addr   = '0;

  // ==========================================================================
  // Agents, models and checkers
  // ==========================================================================

  string test_name;

  `include "tb_slice_env.svh"
  `include "tb_slice_order.svh"
  `include "tb_slice_backdoor.svh"
  `include "tb_slice_tag_shadow.svh"
  `include "tb_slice_tests.svh"
  `include "tb_slice_mig_tests.svh"
  `include "tb_slice_issue_tests.svh"
  `include "tb_slice_fwd_tests.svh"
  `include "tb_slice_pop_tests.svh"
  `include "tb_slice_dn_tests.svh"
  `include "tb_slice_io_room_tests.svh"
  `include "tb_slice_rrpv_tests.svh"

  // ==========================================================================
  // Test selection
  // ==========================================================================

  initial begin
    int unsigned seed;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "miss_hit";
    // the seed comes from +SEED, else from the Verilator run-time seed
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    else if ($value$plusargs("verilator+seed+%d", seed)) void'($urandom(seed));
    if (!$value$plusargs("WATCHDOG=%d", watchdog_limit)) watchdog_limit = 400000;
    trace = $test$plusargs("TRACE");
    slice_id = tsp_slice_id_t'($urandom_range(NUM_SLICES - 1));
    $display("test %s, slice %0d, %0d sets", test_name, slice_id, NUM_SETS);

    env_reset_state();
    if ($test$plusargs("NO_MODEL")) use_model = 1'b0;
    rst_n = 1'b0;
    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    wait_init();

    case (test_name)
      "miss_hit":          test_miss_hit();
      "service_table":     test_service_table();
      "stale_wb_evict":    test_stale_wb_evict();
      "lost_upgrade":      test_lost_upgrade();
      "busy_victim":       test_busy_victim();
      "mshr_full":         test_mshr_full();
      "dirty_victim":      test_dirty_victim();
      "wb_read_order":     test_wb_read_order();
      "io_partial_write":  test_io_partial_write();
      "wb_stream":         test_wb_stream();
      "victim_latency":    test_victim_latency();
      "part_viol":         test_part_viol();
      "mem_error":         test_mem_error();
      "poison":            test_poison();
      "ecc_tag":           test_ecc_tag();
      "ecc_tag_busy":      test_ecc_tag_busy();
      "ecc_tag_occ":       test_ecc_tag_occ();
      "victim_color":      test_victim_color();
      "ecc_data":          test_ecc_data();
      "reset_traffic":     test_reset_traffic();
      "tt_lookup":         test_tt_lookup();
      "random":            test_random();
      "random_stress":     test_random_stress();
      "random_rd_err":     test_random_stress(5);
      "measure":           test_measure();
      "mig_move":          test_mig_move();
      "mig_hold_full":     test_mig_hold_full();
      "mig_replay_drain":  test_mig_replay_drain();
      "mig_wbb_drain":     test_mig_wbb_drain();
      "mig_hold_victim":   test_mig_hold_victim();
      "issue_hold_release": test_issue_hold_release();
      "issue_same_edge":   test_issue_same_edge();
      "issue_hold_last":   test_issue_hold_last();
      "issue_set_free":    test_issue_set_free();
      "issue_pop_check":   test_issue_pop_check();
      "issue_hold_edge":   test_issue_hold_edge();
      "issue_retry_dn":    test_issue_retry_dn();
      "fwd_pair":          test_fwd_pair();
      "fwd_drain_read":    test_fwd_drain_read();
      "fwd_two_rows":      test_fwd_two_rows();
      "fwd_full":          test_fwd_full();
      "fwd_slot_shift":    test_fwd_slot_shift();
      "fwd_owner_snoop":   test_fwd_owner_snoop();
      "fwd_ecc":           test_fwd_ecc();
      "fwd_ue_twice":      test_fwd_ue_twice();
      "issue_credit_pop":  test_issue_credit_pop();
      "issue_replay_pop":  test_issue_replay_pop();
      "issue_mig_pop":     test_issue_mig_pop();
      "order_margin":      test_order_margin();
      "dn_fill":           test_dn_fill();
      "hit_stream_random": test_hit_stream_random();
      "usage_first_hit":   test_usage_first_hit();
      "fault_names_line":  test_fault_names_line();
      "mig_fault_line":    test_mig_fault_line();
      "io_room":           test_io_room(IO_SIDE_DENIED);
      "io_room_retry":     test_io_room(IO_SIDE_RETRY);
      "rrpv_busy_hit":     test_rrpv_busy_hit();
      "rrpv_snoop_hit":    test_rrpv_snoop_hit();
      "rrpv_io_word":      test_rrpv_io_word();
      "rrpv_busy_victim":  test_rrpv_busy_victim();
      "rrpv_wb_wait":      test_rrpv_wb_wait();
      "rrpv_controls":     test_rrpv_controls();
      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    finish_test();
  end

endmodule
