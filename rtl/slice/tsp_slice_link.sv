// ============================================================================
// tsp_slice_link.sv : selects and registers between the slice's units
// ============================================================================

module tsp_slice_link
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
#(
    localparam int unsigned IO_CNT_W = $clog2(IO_RSP_FIFO_DEPTH + 1)
) (
    input  logic                                  clk_i,
    input  logic                                  rst_ni,
    // array start-up
    input  logic                                  tag_init_done_i,
    input  logic                                  data_init_done_i,
    output logic                                  init_done_o,
    // I/O response writers
    input  logic                                  pipe_io_rsp_valid_i,
    input  tsp_io_rsp_t                           pipe_io_rsp_i,
    input  logic                                  ing_io_rsp_valid_i,
    output logic                                  ing_io_rsp_ready_o,
    input  tsp_io_rsp_t                           ing_io_rsp_i,
    input  logic                                  filt_io_rsp_valid_i,
    output logic                                  filt_io_rsp_ready_o,
    input  tsp_io_rsp_t                           filt_io_rsp_i,
    input  logic        [      IO_CNT_W-1:0]      io_inflight_i,
    input  logic        [      IO_CNT_W-1:0]      io_rsp_count_i,
    output logic        [      IO_CNT_W-1:0]      io_rsp_free_o,
    output logic                                  io_fifo_valid_o,
    output tsp_io_rsp_t                           io_fifo_o,
    // SRSP
    input  logic                                  srsp_valid_i,
    input  logic                                  srsp_ready_i,
    input  tsp_srsp_kind_e                        srsp_kind_i,
    input  tsp_core_id_t                          srsp_src_i,
    input  tsp_snp_tag_t                          srsp_snp_tag_i,
    output logic                                  snoop_rsp_valid_o,
    output logic                                  ack_valid_o,
    output tsp_core_id_t                          ack_src_o,
    output tsp_snp_tag_t                          ack_tag_o,
    // responses written at E
    input  logic                                  pipe_rsp_valid_i,
    input  tsp_dn_op_e                            pipe_rsp_op_i,
    output logic                                  rsp_check_valid_o,
    output tsp_dn_op_e                            rsp_check_dn_o,
    // fault records
    input  logic        [NUM_FAULT_SRCS-1:0]      fault_valid_i,
    input  tsp_fault_t  [NUM_FAULT_SRCS-1:0]      fault_i,
    output logic        [NUM_FAULT_SRCS-1:0]      fault_valid_o,
    output tsp_fault_t  [NUM_FAULT_SRCS-1:0]      fault_o
);

  assign init_done_o = tag_init_done_i && data_init_done_i;

  // ==========================================================================
  // I/O response writers
  // ==========================================================================

  // The arbiter takes its I/O room a cycle ahead, so an ingress denial or a
  // filter Retry also leaves room for the ops that issue on room taken before
  // it (IO_SIDE_MARGIN). Neither writes beside the E stage, and a denial goes
  // ahead of a Retry.
  logic io_side_room;

  assign io_rsp_free_o = IO_CNT_W'(IO_RSP_FIFO_DEPTH) - io_rsp_count_i;

  assign io_side_room = !pipe_io_rsp_valid_i &&
      ({1'b0, io_rsp_free_o} >=
       ({1'b0, io_inflight_i} + (IO_CNT_W + 1)'(tsp_arb_pkg::IO_SIDE_MARGIN)));
  assign ing_io_rsp_ready_o  = io_side_room;
  assign filt_io_rsp_ready_o = io_side_room && !ing_io_rsp_valid_i;
  assign io_fifo_valid_o = pipe_io_rsp_valid_i || (io_side_room &&
                           (ing_io_rsp_valid_i || filt_io_rsp_valid_i));

  always_comb begin
    if (pipe_io_rsp_valid_i) begin
      io_fifo_o = pipe_io_rsp_i;
    end else if (ing_io_rsp_valid_i) begin
      io_fifo_o = ing_io_rsp_i;
    end else begin
      io_fifo_o = filt_io_rsp_i;
    end
  end

  // ==========================================================================
  // SRSP
  // ==========================================================================

  // snoop answers go to the snoop engine, rename answers to the page filter
  assign snoop_rsp_valid_o = srsp_valid_i && srsp_kind_i == SRSP_SNOOP;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_o <= 1'b0;
    end else begin
      ack_valid_o <= srsp_valid_i && srsp_ready_i && srsp_kind_i == SRSP_RENAME;
    end
  end

  always_ff @(posedge clk_i) begin
    if (srsp_valid_i && srsp_ready_i) begin
      ack_src_o <= srsp_src_i;
      ack_tag_o <= srsp_snp_tag_i;
    end
  end

  // ==========================================================================
  // Responses for the filter's checks
  // ==========================================================================

  assign rsp_check_valid_o = pipe_rsp_valid_i || pipe_io_rsp_valid_i;
  assign rsp_check_dn_o    = pipe_rsp_valid_i ? pipe_rsp_op_i :
      (pipe_io_rsp_i.status == IO_RSP_RETRY ? DN_RETRY : DN_DATA);

  // ==========================================================================
  // Fault records
  // ==========================================================================

  // Records are registered on their way to the merge, which keeps the merge's
  // slot logic off the paths of the units that raise them.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_o <= '0;
    end else begin
      fault_valid_o <= fault_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    fault_o <= fault_i;
  end

endmodule
