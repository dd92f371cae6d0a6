// ============================================================================
// tsp_io_req_out.sv : I/O bridge line request ports to the slices
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_req_out
  import tsp_pkg::*;
  import tsp_io_pkg::*;
(
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // read path output stage
    input  logic          rd_valid_i,
    input  tsp_io_slot_t  rd_slot_i,
    input  tsp_slice_id_t rd_target_i,
    input  tsp_line_t     rd_name_i,
    input  tsp_part_t     rd_part_i,
    output logic          rd_fire_o,

    // write path output stage
    input  logic           wr_valid_i,
    input  tsp_io_slot_t   wr_slot_i,
    input  tsp_slice_id_t  wr_target_i,
    input  tsp_line_t      wr_name_i,
    input  tsp_part_t      wr_part_i,
    input  tsp_byte_mask_t wr_strb_i,
    input  tsp_line_data_t wr_data_i,
    output logic           wr_fire_o,

    // slices
    output logic        [NUM_SLICES-1:0] io_req_valid_o,
    input  logic        [NUM_SLICES-1:0] io_req_ready_i,
    output tsp_io_req_t [NUM_SLICES-1:0] io_req_o
);

  logic          rd_stall_q;
  logic          wr_stall_q;
  logic          out_prio_wr_q;
  tsp_slice_id_t rd_target;
  tsp_slice_id_t wr_target;
  logic          same_target;
  logic          rd_offer;
  logic          wr_offer;

  // ==========================================================================
  // Offers
  // ==========================================================================

  // each target is held in a register beside its slot, not read through the name
  assign rd_target = rd_target_i;
  assign wr_target = wr_target_i;
  assign same_target = rd_valid_i && wr_valid_i && (rd_target == wr_target);

  // a request offered and not taken stays on its port until it is taken
  assign rd_offer = rd_valid_i && (!same_target || rd_stall_q || (!wr_stall_q && !out_prio_wr_q));
  assign wr_offer = wr_valid_i && !(same_target && rd_offer);
  assign rd_fire_o = rd_offer && io_req_ready_i[rd_target];
  assign wr_fire_o = wr_offer && io_req_ready_i[wr_target];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_stall_q    <= 1'b0;
      wr_stall_q    <= 1'b0;
      out_prio_wr_q <= 1'b0;
    end else begin
      rd_stall_q <= rd_offer && !io_req_ready_i[rd_target];
      wr_stall_q <= wr_offer && !io_req_ready_i[wr_target];
      if (rd_fire_o) begin
        out_prio_wr_q <= 1'b1;
      end else if (wr_fire_o) begin
        out_prio_wr_q <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Ports
  // ==========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice_out
    logic rd_here;
    logic wr_here;
    assign rd_here           = rd_offer && (rd_target == tsp_slice_id_t'(s));
    assign wr_here           = wr_offer && (wr_target == tsp_slice_id_t'(s));
    assign io_req_valid_o[s] = rd_here || wr_here;
    assign io_req_o[s].write = wr_here;
    assign io_req_o[s].tag   = wr_here ? io_tag(1'b1, wr_slot_i) : io_tag(1'b0, rd_slot_i);
    assign io_req_o[s].part  = wr_here ? wr_part_i : rd_part_i;
    assign io_req_o[s].line  = wr_here ? wr_name_i : rd_name_i;
    assign io_req_o[s].strb  = wr_here ? wr_strb_i : '0;
    // A read carries zero data, because the write path's data moves on while
    // a read waits on its port.
    assign io_req_o[s].data  = wr_here ? wr_data_i : '0;
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_req_assert
    `TSP_ASSERT_HANDSHAKE(IoReqHandshake_A, io_req_valid_o[s], io_req_ready_i[s], io_req_o[s])
    `TSP_ASSERT(ReadCarriesNoData_A,
                (io_req_valid_o[s] && !io_req_o[s].write) |->
                ((io_req_o[s].strb == '0) && (io_req_o[s].data == '0)))
  end

  `TSP_ASSERT(RdStallHeld_A, rd_stall_q |-> rd_offer)
  `TSP_ASSERT(WrStallHeld_A, wr_stall_q |-> wr_offer)
  `TSP_ASSERT(RdTargetMatches_A, rd_valid_i |-> (rd_target_i == line_slice(rd_name_i)))
  `TSP_ASSERT(WrTargetMatches_A, wr_valid_i |-> (wr_target_i == line_slice(wr_name_i)))
  `TSP_ASSERT(OnePortEach_A, (rd_offer && wr_offer) |-> (rd_target != wr_target))
  `TSP_ASSERT_KNOWN(IoReqValidKnown_A, io_req_valid_o)

endmodule
