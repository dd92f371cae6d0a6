// ============================================================================
// tsp_tt_in.sv : translation table input registers
// ============================================================================

`include "tsp_assert.svh"

module tsp_tt_in
  import tsp_pkg::*;
  import tsp_tt_pkg::*;
(
    input  logic                            clk_i,
    input  logic                            rst_ni,
    input  logic                            init_done_i,
    // core lookups, taken only with an answer credit
    input  logic           [NUM_SLICES-1:0] core_credit_i,
    input  logic           [NUM_SLICES-1:0] core_valid_i,
    output logic           [NUM_SLICES-1:0] core_ready_o,
    input  tsp_tt_lookup_t [NUM_SLICES-1:0] core_lookup_i,
    // I/O bridge lookups
    input  logic                            io_req_valid_i,
    output logic                            io_req_ready_o,
    input  tsp_pa_page_t                    io_req_page_i,
    // TT_LOOKUP and TT_PERMIT commands
    input  logic                            cmd_valid_i,
    output logic                            cmd_ready_o,
    input  logic                            cmd_permit_i,
    input  tsp_pa_page_t                    cmd_page_i,
    input  logic                            cmd_permitted_i,
    // migration engine updates
    input  logic                            upd_valid_i,
    output logic                            upd_ready_o,
    input  tsp_tt_update_t                  upd_i,
    // held requests to the arbiter
    output logic           [NUM_SLICES-1:0] core_held_valid_o,
    input  logic           [NUM_SLICES-1:0] core_held_ready_i,
    output tsp_tt_lookup_t [NUM_SLICES-1:0] core_held_o,
    output logic                            io_held_valid_o,
    input  logic                            io_held_ready_i,
    output tsp_pa_page_t                    io_held_page_o,
    output logic                            cmd_held_valid_o,
    input  logic                            cmd_held_ready_i,
    output logic                            cmd_held_permit_o,
    output tsp_pa_page_t                    cmd_held_page_o,
    output logic                            cmd_held_permitted_o,
    output logic                            upd_held_valid_o,
    input  logic                            upd_held_ready_i,
    output tsp_tt_update_t                  upd_held_o
);

  typedef struct packed {
    logic         permit;
    tsp_pa_page_t page;
    logic         permitted;
  } tt_cmd_t;

  // Every requester is taken into a register first, so that each ready is
  // driven from flops and the arbitration starts from flops. Nothing is taken
  // before the sweep has ended, and a slice only while it has a credit, which
  // covers its answer FIFO from here on.
  logic    [NUM_SLICES-1:0] core_room;
  logic                     io_room;
  logic                     cmd_room;
  logic                     upd_room;
  tt_cmd_t                  cmd_in;
  tt_cmd_t                  cmd_held;

  // ==========================================================================
  // Core lookups
  // ==========================================================================

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_core_in
    assign core_ready_o[k] = init_done_i && core_room[k] && core_credit_i[k];

    tsp_fifo #(
        .T    (tsp_tt_lookup_t),
        .DEPTH(1)
    ) u_core_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (core_valid_i[k] && core_ready_o[k]),
        .in_ready_o (core_room[k]),
        .in_data_i  (core_lookup_i[k]),
        .out_valid_o(core_held_valid_o[k]),
        .out_ready_i(core_held_ready_i[k]),
        .out_data_o (core_held_o[k]),
        /* verilator lint_off PINCONNECTEMPTY */  // one entry, valid tells it
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );

    `TSP_ASSERT_HANDSHAKE(CoreHeldHandshake_A, core_held_valid_o[k], core_held_ready_i[k],
                          core_held_o[k])
  end

  // ==========================================================================
  // I/O, command and update registers
  // ==========================================================================

  assign io_req_ready_o = init_done_i && io_room;
  assign cmd_ready_o    = init_done_i && cmd_room;
  assign upd_ready_o    = init_done_i && upd_room;

  // two entries, so that bursts can look up in every cycle
  tsp_fifo #(
      .T    (tsp_pa_page_t),
      .DEPTH(2)
  ) u_io_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (io_req_valid_i && io_req_ready_o),
      .in_ready_o (io_room),
      .in_data_i  (io_req_page_i),
      .out_valid_o(io_held_valid_o),
      .out_ready_i(io_held_ready_i),
      .out_data_o (io_held_page_o),
      /* verilator lint_off PINCONNECTEMPTY */  // valid and ready tell it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cmd_in.permit    = cmd_permit_i;
  assign cmd_in.page      = cmd_page_i;
  assign cmd_in.permitted = cmd_permitted_i;

  tsp_fifo #(
      .T    (tt_cmd_t),
      .DEPTH(1)
  ) u_cmd_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (cmd_valid_i && cmd_ready_o),
      .in_ready_o (cmd_room),
      .in_data_i  (cmd_in),
      .out_valid_o(cmd_held_valid_o),
      .out_ready_i(cmd_held_ready_i),
      .out_data_o (cmd_held),
      /* verilator lint_off PINCONNECTEMPTY */  // one entry, valid tells it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign cmd_held_permit_o    = cmd_held.permit;
  assign cmd_held_page_o      = cmd_held.page;
  assign cmd_held_permitted_o = cmd_held.permitted;

  tsp_fifo #(
      .T    (tsp_tt_update_t),
      .DEPTH(1)
  ) u_upd_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (upd_valid_i && upd_ready_o),
      .in_ready_o (upd_room),
      .in_data_i  (upd_i),
      .out_valid_o(upd_held_valid_o),
      .out_ready_i(upd_held_ready_i),
      .out_data_o (upd_held_o),
      /* verilator lint_off PINCONNECTEMPTY */  // one entry, valid tells it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(NothingBeforeInit_A,
              !init_done_i |-> !((|core_ready_o) || io_req_ready_o || cmd_ready_o || upd_ready_o))
  `TSP_ASSERT(CoreTakeHasCredit_A, (core_ready_o & ~core_credit_i) == '0)
  `TSP_ASSERT_HANDSHAKE(IoHeldHandshake_A, io_held_valid_o, io_held_ready_i, io_held_page_o)
  `TSP_ASSERT_HANDSHAKE(CmdHeldHandshake_A, cmd_held_valid_o, cmd_held_ready_i, cmd_held)
  `TSP_ASSERT_HANDSHAKE(UpdHeldHandshake_A, upd_held_valid_o, upd_held_ready_i, upd_held_o)

endmodule
