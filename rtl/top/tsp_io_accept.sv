// ============================================================================
// tsp_io_accept.sv : I/O burst acceptance, burst table and slot pointers
// ============================================================================

`include "tsp_assert.svh"

module tsp_io_accept
  import tsp_pkg::*;
  import tsp_io_pkg::*;
#(
    parameter int unsigned NUM_SLOTS = IO_RD_SLOTS
) (
    input logic clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic init_done_i,

    // address channel
    input  logic                        addr_valid_i,
    output logic                        addr_ready_o,
    input  logic    [  IO_AXI_ID_W-1:0] addr_id_i,
    input  tsp_pa_t                     addr_i,
    input  logic    [    AXI_LEN_W-1:0] addr_len_i,
    input  logic    [   AXI_SIZE_W-1:0] addr_size_i,
    input  logic    [  AXI_BURST_W-1:0] addr_burst_i,
    input  logic    [IO_AXI_USER_W-1:0] addr_user_i,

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

    // rename notice
    input logic          renamed_i,
    input tsp_slice_id_t renamed_slice_i,

    // split head
    output logic             split_valid_o,
    output tsp_io_burst_t    split_burst_o,
    output tsp_color_t       split_color_o,
    input  logic             split_pop_i,
    output tsp_pa_page_t     next_page_o,
    output tsp_io_line_idx_t next_first_o,

    // response head
    output logic          resp_valid_o,
    output tsp_io_burst_t resp_burst_o,
    output logic          resp_split_done_o,
    input  logic          resp_pop_i,

    // slot pointers
    input  logic         slot_alloc_i,
    input  logic         slot_retire_i,
    output tsp_io_slot_t alloc_slot_o,
    output tsp_io_slot_t retire_slot_o,
    output logic         slot_free_o,

    // slots of the response head
    input  tsp_io_slot_e [NUM_SLOTS-1:0] slot_state_i,
    output logic         [NUM_SLOTS-1:0] resp_slots_o
);

  localparam int unsigned SLOT_PTR_W = IO_SLOT_W + 1;
  localparam logic [SLOT_PTR_W-1:0] SLOTS_CNT = SLOT_PTR_W'(NUM_SLOTS);

  // ==========================================================================
  // Address acceptance
  // ==========================================================================

  logic          addr_bad;
  logic          addr_fire;
  logic          full;
  logic          hold_valid_q;
  tsp_fault_t    hold_q;
  tsp_io_burst_t alloc_burst;

  assign addr_bad = burst_bad(addr_i[PAGE_OFFSET_W-1:0], addr_len_i, addr_size_i, addr_burst_i);
  assign addr_ready_o = init_done_i && !full && !hold_valid_q;
  assign addr_fire = addr_valid_i && addr_ready_o;
  assign alloc_burst = make_burst(
      addr_id_i, addr_i[PA_W-1:LINE_OFFSET_W], addr_len_i, addr_user_i, addr_bad
  );

  // record of a bad burst, held until the fault port takes it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= 1'b0;
    end else begin
      if (addr_fire && addr_bad) begin
        hold_valid_q <= 1'b1;
      end else if (fault_take_i) begin
        hold_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (addr_fire && addr_bad) begin
      hold_q <= burst_fault(addr_i[PA_W-1:LINE_OFFSET_W], addr_user_i);
    end
  end

  assign fault_valid_o = hold_valid_q;
  assign fault_o       = hold_q;

  // ==========================================================================
  // Burst table
  // ==========================================================================

  tsp_io_burst_idx_t split_idx;
  tsp_io_burst_idx_t resp_idx;

  tsp_io_burst_q u_bursts (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_i          (addr_fire),
      .alloc_burst_i    (alloc_burst),
      .full_o           (full),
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
      .split_valid_o    (split_valid_o),
      .split_burst_o    (split_burst_o),
      .split_color_o    (split_color_o),
      .split_idx_o      (split_idx),
      .split_pop_i      (split_pop_i),
      .next_page_o      (next_page_o),
      .next_first_o     (next_first_o),
      .resp_valid_o     (resp_valid_o),
      .resp_burst_o     (resp_burst_o),
      .resp_split_done_o(resp_split_done_o),
      .resp_idx_o       (resp_idx),
      .resp_pop_i       (resp_pop_i)
  );

  // ==========================================================================
  // Slot pointers
  // ==========================================================================

  logic [SLOT_PTR_W-1:0] alloc_q;
  logic [SLOT_PTR_W-1:0] retire_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_q  <= '0;
      retire_q <= '0;
    end else begin
      if (slot_alloc_i) begin
        alloc_q <= alloc_q + 1'b1;
      end
      if (slot_retire_i) begin
        retire_q <= retire_q + 1'b1;
      end
    end
  end

  assign alloc_slot_o  = alloc_q[IO_SLOT_W-1:0];
  assign retire_slot_o = retire_q[IO_SLOT_W-1:0];
  assign slot_free_o   = (SLOT_PTR_W'(alloc_q - retire_q) < SLOTS_CNT);

  // ==========================================================================
  // Burst numbers
  // ==========================================================================

  tsp_io_burst_num #(
      .NUM_SLOTS(NUM_SLOTS)
  ) u_burst_num (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .split_num_i (split_idx),
      .split_pop_i (split_pop_i),
      .resp_num_i  (resp_idx),
      .resp_pop_i  (resp_pop_i),
      .alloc_i     (slot_alloc_i),
      .alloc_slot_i(alloc_slot_o),
      .slot_state_i(slot_state_i),
      .resp_slots_o(resp_slots_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSUME(AddrHandshake_M,
              (addr_valid_i && !addr_ready_o) |=> (addr_valid_i && $stable
              ({addr_id_i, addr_i, addr_len_i, addr_size_i, addr_burst_i, addr_user_i})))
  `TSP_ASSERT(FaultTakeHeld_A, fault_take_i |-> fault_valid_o)
  `TSP_ASSERT_HANDSHAKE(FaultHandshake_A, fault_valid_o, fault_take_i, fault_o)
  `TSP_ASSERT(SlotsInRange_A, SLOT_PTR_W'(alloc_q - retire_q) <= SLOTS_CNT)
  `TSP_ASSERT(AllocWhenFree_A, slot_alloc_i |-> slot_free_o)
  `TSP_ASSERT(RetireWhenHeld_A, slot_retire_i |-> (alloc_q != retire_q))

endmodule
