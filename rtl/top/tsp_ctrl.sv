// ============================================================================
// tsp_ctrl.sv : APB control block
// ============================================================================

`include "tsp_assert.svh"

module tsp_ctrl
  import tsp_pkg::*;
  import tsp_ctrl_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic init_done_i,

    // APB4
    input  logic                  psel_i,
    input  logic                  penable_i,
    input  logic                  pwrite_i,
    input  logic [APB_ADDR_W-1:0] paddr_i,
    input  logic [APB_DATA_W-1:0] pwdata_i,
    /* verilator lint_off UNUSEDSIGNAL */  // full words only, protection is not checked
    input  logic [           3:0] pstrb_i,
    input  logic [           2:0] pprot_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                  pready_o,
    output logic [APB_DATA_W-1:0] prdata_o,
    output logic                  pslverr_o,
    output logic                  irq_o,

    // fault records
    input  logic       [NUM_SLICES-1:0] slice_fault_valid_i,
    output logic       [NUM_SLICES-1:0] slice_fault_ready_o,
    input  tsp_fault_t [NUM_SLICES-1:0] slice_fault_i,
    input  logic       [NUM_SLICES-1:0] slice_fault_lost_i,
    input  logic                        tt_fault_valid_i,
    output logic                        tt_fault_ready_o,
    input  tsp_fault_t                  tt_fault_i,
    input  logic                        io_fault_valid_i,
    output logic                        io_fault_ready_o,
    input  tsp_fault_t                  io_fault_i,

    // translation table commands
    output logic         tt_cmd_valid_o,
    input  logic         tt_cmd_ready_i,
    output logic         tt_cmd_permit_o,
    output tsp_pa_page_t tt_cmd_page_o,
    output logic         tt_cmd_permitted_o,
    input  logic         tt_cmd_rsp_valid_i,
    input  logic         tt_cmd_rsp_present_i,
    input  tsp_color_t   tt_cmd_rsp_color_i,

    // migration engine
    output logic         mig_cmd_valid_o,
    input  logic         mig_cmd_ready_i,
    output tsp_mig_cmd_t mig_cmd_o,
    input  logic         mig_cpl_valid_i,
    output logic         mig_cpl_ready_o,
    input  tsp_cpl_t     mig_cpl_i,

    // monitors
    output logic          [NUM_SLICES-1:0]       mon_rd_valid_o,
    output tsp_mon_addr_t                        mon_rd_addr_o,
    input  logic          [NUM_SLICES-1:0][31:0] mon_rd_data_i,

    // configuration
    output logic [NUM_PARTS-1:0][NUM_COLORS-1:0] part_mask_o,
    output logic                                 snapshot_o,
    output logic [         31:0]                 token_rate_o,
    output logic [         31:0]                 token_depth_o,
    output logic [         31:0]                 adv_weights_o
);

  localparam int unsigned NUM_SOURCES = NUM_SLICES + 2;

  // ==========================================================================
  // Fault log
  // ==========================================================================

  logic          [NUM_SOURCES-1:0] src_valid;
  logic          [NUM_SOURCES-1:0] src_ready;
  tsp_fault_t    [NUM_SOURCES-1:0] src;
  logic                            fault_valid;
  tsp_fault_t                      fault_head;
  logic          [FAULT_CNT_W-1:0] fault_count;
  logic                            fault_pop;
  tsp_reg_data_t                   ce_count;
  tsp_reg_data_t                   ue_count;
  tsp_reg_data_t                   viol_count;
  tsp_reg_data_t                   lost_count;
  tsp_irq_t                        irq_set;

  assign src_valid           = {io_fault_valid_i, tt_fault_valid_i, slice_fault_valid_i};
  assign src                 = {io_fault_i, tt_fault_i, slice_fault_i};
  assign slice_fault_ready_o = src_ready[NUM_SLICES-1:0];
  assign tt_fault_ready_o    = src_ready[NUM_SLICES];
  assign io_fault_ready_o    = src_ready[NUM_SLICES+1];

  tsp_fault_log #(
      .NUM_SOURCES(NUM_SOURCES)
  ) u_fault_log (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .src_valid_i (src_valid),
      .src_ready_o (src_ready),
      .src_i       (src),
      .lost_i      (slice_fault_lost_i),
      .head_valid_o(fault_valid),
      .head_o      (fault_head),
      .count_o     (fault_count),
      .pop_i       (fault_pop),
      .ce_count_o  (ce_count),
      .ue_count_o  (ue_count),
      .viol_count_o(viol_count),
      .lost_count_o(lost_count),
      .irq_set_o   (irq_set)
  );

  // ==========================================================================
  // Commands
  // ==========================================================================

  logic     cmd_push;
  tsp_cmd_t cmd;
  logic     cmd_full;
  logic     cpl_valid;
  tsp_cpl_t cpl;
  logic     cpl_pop;
  logic     cpl_event;
  logic     cmd_snapshot;

  tsp_cmd_queue u_cmd_queue (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .push_i              (cmd_push),
      .push_cmd_i          (cmd),
      .full_o              (cmd_full),
      .cpl_valid_o         (cpl_valid),
      .cpl_o               (cpl),
      .cpl_pop_i           (cpl_pop),
      .cpl_event_o         (cpl_event),
      .snapshot_o          (cmd_snapshot),
      .tt_cmd_valid_o      (tt_cmd_valid_o),
      .tt_cmd_ready_i      (tt_cmd_ready_i),
      .tt_cmd_permit_o     (tt_cmd_permit_o),
      .tt_cmd_page_o       (tt_cmd_page_o),
      .tt_cmd_permitted_o  (tt_cmd_permitted_o),
      .tt_cmd_rsp_valid_i  (tt_cmd_rsp_valid_i),
      .tt_cmd_rsp_present_i(tt_cmd_rsp_present_i),
      .tt_cmd_rsp_color_i  (tt_cmd_rsp_color_i),
      .mig_cmd_valid_o     (mig_cmd_valid_o),
      .mig_cmd_ready_i     (mig_cmd_ready_i),
      .mig_cmd_o           (mig_cmd_o),
      .mig_cpl_valid_i     (mig_cpl_valid_i),
      .mig_cpl_ready_o     (mig_cpl_ready_o),
      .mig_cpl_i           (mig_cpl_i)
  );

  // ==========================================================================
  // Registers
  // ==========================================================================

  tsp_ctrl_regs u_regs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pready_o      (pready_o),
      .prdata_o      (prdata_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .fault_valid_i (fault_valid),
      .fault_i       (fault_head),
      .fault_count_i (fault_count),
      .fault_pop_o   (fault_pop),
      .ce_count_i    (ce_count),
      .ue_count_i    (ue_count),
      .viol_count_i  (viol_count),
      .lost_count_i  (lost_count),
      .irq_set_i     (irq_set),
      .cmd_push_o    (cmd_push),
      .cmd_o         (cmd),
      .cmd_full_i    (cmd_full),
      .cpl_valid_i   (cpl_valid),
      .cpl_i         (cpl),
      .cpl_pop_o     (cpl_pop),
      .cpl_event_i   (cpl_event),
      .cmd_snapshot_i(cmd_snapshot),
      .mon_rd_valid_o(mon_rd_valid_o),
      .mon_rd_addr_o (mon_rd_addr_o),
      .mon_rd_data_i (mon_rd_data_i),
      .part_mask_o   (part_mask_o),
      .snapshot_o    (snapshot_o),
      .token_rate_o  (token_rate_o),
      .token_depth_o (token_depth_o),
      .adv_weights_o (adv_weights_o)
  );

  `TSP_ASSERT_KNOWN(IrqKnown_A, irq_o)

endmodule
