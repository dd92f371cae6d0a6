// ============================================================================
// tsp_tt_arb.sv : translation table request arbiter
// ============================================================================

`include "tsp_assert.svh"

module tsp_tt_arb
  import tsp_pkg::*;
  import tsp_tt_pkg::*;
#(
    parameter int unsigned NUM_HAZARDS = 2
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    // the table port is free for a read next cycle
    input  logic                             enable_i,
    // sets of writers that have not written yet
    input  logic           [NUM_HAZARDS-1:0] hazard_valid_i,
    input  tsp_tt_set_t    [NUM_HAZARDS-1:0] hazard_set_i,
    // core lookups, one port per slice
    input  logic           [ NUM_SLICES-1:0] core_valid_i,
    output logic           [ NUM_SLICES-1:0] core_ready_o,
    input  tsp_tt_lookup_t [ NUM_SLICES-1:0] core_lookup_i,
    // I/O bridge lookups
    input  logic                             io_valid_i,
    output logic                             io_ready_o,
    input  tsp_pa_page_t                     io_page_i,
    // control commands
    input  logic                             cmd_valid_i,
    output logic                             cmd_ready_o,
    input  logic                             cmd_permit_i,
    input  tsp_pa_page_t                     cmd_page_i,
    input  logic                             cmd_permitted_i,
    // engine updates
    input  logic                             upd_valid_i,
    output logic                             upd_ready_o,
    input  tsp_tt_update_t                   upd_i,
    // issued op
    output logic                             issue_valid_o,
    output tsp_tt_op_t                       issue_op_o
);

  localparam int unsigned NUM_CLASSES = 4;
  localparam int unsigned CLASS_W = $clog2(NUM_CLASSES);

  localparam int unsigned CLASS_CORE = 0;
  localparam int unsigned CLASS_IO = 1;
  localparam int unsigned CLASS_CMD = 2;
  localparam int unsigned CLASS_ENGINE = 3;

  // ==========================================================================
  // Eligible requests
  // ==========================================================================

  logic [NUM_SLICES-1:0] core_req;
  logic                  io_req;
  logic                  cmd_req;
  logic                  upd_req;

  assign core_req = {NUM_SLICES{enable_i}} & core_valid_i;
  assign io_req   = enable_i && io_valid_i;
  assign cmd_req  = enable_i && cmd_valid_i;
  assign upd_req  = enable_i && upd_valid_i;

  // ==========================================================================
  // Round robin among slices, then among classes
  // ==========================================================================

  logic          [ NUM_SLICES-1:0] core_grant;
  tsp_slice_id_t                   core_grant_idx;
  logic          [NUM_CLASSES-1:0] class_req;
  logic          [NUM_CLASSES-1:0] class_grant;
  logic          [    CLASS_W-1:0] class_grant_idx;
  logic                            issue;
  logic                            core_accept;
  logic                            blocked;

  assign class_req[CLASS_CORE]   = |core_req;
  assign class_req[CLASS_IO]     = io_req;
  assign class_req[CLASS_CMD]    = cmd_req;
  assign class_req[CLASS_ENGINE] = upd_req;

  // A winner whose set is being rewritten holds its turn, and nothing issues
  // this cycle. Skipping to the next requester instead could starve a slice
  // whose set is written often. Each requester's set is compared beside the
  // arbitration, and the grant only selects the result.
  function automatic logic set_blocked(tsp_pa_page_t page, logic [NUM_HAZARDS-1:0] valid,
                                       tsp_tt_set_t [NUM_HAZARDS-1:0] sets);
    logic hit;
    hit = 1'b0;
    for (int h = 0; h < NUM_HAZARDS; h++) begin
      hit |= valid[h] && (page_tt_set(page) == sets[h]);
    end
    return hit;
  endfunction

  logic [ NUM_SLICES-1:0] core_blocked;
  logic [NUM_CLASSES-1:0] class_blocked;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_core_blocked
    assign core_blocked[k] = set_blocked(core_lookup_i[k].page, hazard_valid_i, hazard_set_i);
  end

  assign class_blocked[CLASS_CORE]   = |(core_grant & core_blocked);
  assign class_blocked[CLASS_IO]     = set_blocked(io_page_i, hazard_valid_i, hazard_set_i);
  assign class_blocked[CLASS_CMD]    = set_blocked(cmd_page_i, hazard_valid_i, hazard_set_i);
  assign class_blocked[CLASS_ENGINE] = set_blocked(upd_i.page, hazard_valid_i, hazard_set_i);

  assign blocked                     = |(class_grant & class_blocked);
  assign issue                       = (|class_req) && !blocked;
  assign core_accept                 = class_grant[CLASS_CORE] && !blocked;

  tsp_rr_arb #(
      .N(NUM_SLICES)
  ) u_core_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (core_req),
      .accept_i   (core_accept),
      .grant_o    (core_grant),
      .grant_idx_o(core_grant_idx)
  );

  tsp_rr_arb #(
      .N(NUM_CLASSES)
  ) u_class_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (class_req),
      .accept_i   (issue),
      .grant_o    (class_grant),
      .grant_idx_o(class_grant_idx)
  );

  assign core_ready_o = core_grant & {NUM_SLICES{core_accept}};
  assign io_ready_o   = class_grant[CLASS_IO] && !blocked;
  assign cmd_ready_o  = class_grant[CLASS_CMD] && !blocked;
  assign upd_ready_o  = class_grant[CLASS_ENGINE] && !blocked;

  // ==========================================================================
  // Issued op
  // ==========================================================================

  always_comb begin
    issue_op_o           = '0;
    issue_op_o.slice     = core_grant_idx;
    issue_op_o.core      = core_lookup_i[core_grant_idx].core;
    issue_op_o.txn_id    = core_lookup_i[core_grant_idx].txn_id;
    issue_op_o.permit    = cmd_permit_i;
    issue_op_o.permitted = cmd_permitted_i;
    issue_op_o.upd_op    = upd_i.op;
    issue_op_o.color     = upd_i.color;
    unique case (class_grant_idx)
      CLASS_W'(CLASS_IO): begin
        issue_op_o.src  = TT_SRC_IO;
        issue_op_o.page = io_page_i;
      end
      CLASS_W'(CLASS_CMD): begin
        issue_op_o.src  = TT_SRC_CTRL;
        issue_op_o.page = cmd_page_i;
      end
      CLASS_W'(CLASS_ENGINE): begin
        issue_op_o.src  = TT_SRC_ENGINE;
        issue_op_o.page = upd_i.page;
      end
      default: begin
        issue_op_o.src  = TT_SRC_CORE;
        issue_op_o.page = core_lookup_i[core_grant_idx].page;
      end
    endcase
  end

  assign issue_valid_o = issue;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_core_assert
    `TSP_ASSERT_HANDSHAKE(CoreHandshake_A, core_valid_i[k], core_ready_o[k], core_lookup_i[k])
  end

  `TSP_ASSERT_HANDSHAKE(IoHandshake_A, io_valid_i, io_ready_o, io_page_i)
  `TSP_ASSERT_HANDSHAKE(CmdHandshake_A, cmd_valid_i, cmd_ready_o, {cmd_permit_i, cmd_page_i,
                                                                   cmd_permitted_i})
  `TSP_ASSERT_HANDSHAKE(UpdHandshake_A, upd_valid_i, upd_ready_o, upd_i)
  `TSP_ASSERT_ONEHOT0(OneIssue_A, {core_ready_o, io_ready_o, cmd_ready_o, upd_ready_o})
  `TSP_ASSERT(IssueAccepted_A,
              issue_valid_o == (|{core_ready_o, io_ready_o, cmd_ready_o, upd_ready_o}))
  `TSP_ASSERT(NoIssueWhenDisabled_A, !enable_i |-> !issue_valid_o)
  for (genvar h = 0; h < NUM_HAZARDS; h++) begin : g_hazard_assert
    `TSP_ASSERT(
        NoIssueOnHazard_A,
        issue_valid_o && hazard_valid_i[h] |-> page_tt_set(issue_op_o.page) != hazard_set_i[h])
  end
  `TSP_ASSERT_KNOWN(CoreValidKnown_A, core_valid_i)
  `TSP_ASSERT_KNOWN(OtherValidKnown_A, {io_valid_i, cmd_valid_i, upd_valid_i})

endmodule
