// ============================================================================
// tsp_tt.sv : page translation table
// ============================================================================

`include "tsp_assert.svh"

module tsp_tt
  import tsp_pkg::*;
  import tsp_tt_pkg::*;
#(
    parameter int unsigned ANSWER_DEPTH = 4
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    output logic                                init_done_o,
    // core lookups forwarded by the slices
    input  logic               [NUM_SLICES-1:0] core_valid_i,
    output logic               [NUM_SLICES-1:0] core_ready_o,
    input  tsp_tt_lookup_t     [NUM_SLICES-1:0] core_lookup_i,
    output logic               [NUM_SLICES-1:0] core_answer_valid_o,
    input  logic               [NUM_SLICES-1:0] core_answer_ready_i,
    output tsp_tt_answer_t     [NUM_SLICES-1:0] core_answer_o,
    // I/O bridge lookups, answered in order and always accepted
    input  logic                                io_req_valid_i,
    output logic                                io_req_ready_o,
    input  tsp_pa_page_t                        io_req_page_i,
    output logic                                io_rsp_valid_o,
    output logic                                io_rsp_moving_o,
    output logic                                io_rsp_err_o,
    output tsp_color_t                          io_rsp_color_o,
    // TT_LOOKUP and TT_PERMIT commands, answered in order and always accepted
    input  logic                                cmd_valid_i,
    output logic                                cmd_ready_o,
    input  logic                                cmd_permit_i,
    input  tsp_pa_page_t                        cmd_page_i,
    input  logic                                cmd_permitted_i,
    output logic                                cmd_rsp_valid_o,
    output logic                                cmd_rsp_present_o,
    output logic                                cmd_rsp_moving_o,
    output logic                                cmd_rsp_err_o,
    output tsp_color_t                          cmd_rsp_color_o,
    // migration engine updates, answered in order and always accepted
    input  logic                                upd_valid_i,
    output logic                                upd_ready_o,
    input  tsp_tt_update_t                      upd_i,
    output logic                                upd_rsp_valid_o,
    output tsp_tt_update_rsp_t                  upd_rsp_o,
    // TT_CE and TT_UE records
    output logic                                fault_valid_o,
    input  logic                                fault_ready_i,
    output tsp_fault_t                          fault_o
);

  localparam tsp_tt_set_t LAST_SET = TT_SET_W'(TT_SETS - 1);
  // a record for each op in flight and the one issuing, and one waiting for the log
  localparam int unsigned FAULT_DEPTH = 5;
  localparam int unsigned FAULT_CNT_W = $clog2(FAULT_DEPTH + 1);
  localparam int unsigned NUM_STAGES  = 3;
  localparam int unsigned STAGE_W     = $clog2(NUM_STAGES + 1);
  localparam int unsigned NUM_HAZARDS = 2;

  // ==========================================================================
  // Initialization sweep
  // ==========================================================================

  logic        init_done_q;
  tsp_tt_set_t init_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      init_set_q  <= '0;
    end else if (!init_done_q) begin
      init_set_q <= init_set_q + 1'b1;
      if (init_set_q == LAST_SET) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // ==========================================================================
  // Input registers
  // ==========================================================================

  logic           [NUM_SLICES-1:0] core_credit;
  logic           [NUM_SLICES-1:0] core_held_valid;
  logic           [NUM_SLICES-1:0] core_held_ready;
  tsp_tt_lookup_t [NUM_SLICES-1:0] core_held;
  logic                            io_held_valid;
  logic                            io_held_ready;
  tsp_pa_page_t                    io_held_page;
  logic                            cmd_held_valid;
  logic                            cmd_held_ready;
  logic                            cmd_held_permit;
  tsp_pa_page_t                    cmd_held_page;
  logic                            cmd_held_permitted;
  logic                            upd_held_valid;
  logic                            upd_held_ready;
  tsp_tt_update_t                  upd_held;

  tsp_tt_in u_in (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .init_done_i         (init_done_q),
      .core_credit_i       (core_credit),
      .core_valid_i        (core_valid_i),
      .core_ready_o        (core_ready_o),
      .core_lookup_i       (core_lookup_i),
      .io_req_valid_i      (io_req_valid_i),
      .io_req_ready_o      (io_req_ready_o),
      .io_req_page_i       (io_req_page_i),
      .cmd_valid_i         (cmd_valid_i),
      .cmd_ready_o         (cmd_ready_o),
      .cmd_permit_i        (cmd_permit_i),
      .cmd_page_i          (cmd_page_i),
      .cmd_permitted_i     (cmd_permitted_i),
      .upd_valid_i         (upd_valid_i),
      .upd_ready_o         (upd_ready_o),
      .upd_i               (upd_i),
      .core_held_valid_o   (core_held_valid),
      .core_held_ready_i   (core_held_ready),
      .core_held_o         (core_held),
      .io_held_valid_o     (io_held_valid),
      .io_held_ready_i     (io_held_ready),
      .io_held_page_o      (io_held_page),
      .cmd_held_valid_o    (cmd_held_valid),
      .cmd_held_ready_i    (cmd_held_ready),
      .cmd_held_permit_o   (cmd_held_permit),
      .cmd_held_page_o     (cmd_held_page),
      .cmd_held_permitted_o(cmd_held_permitted),
      .upd_held_valid_o    (upd_held_valid),
      .upd_held_ready_i    (upd_held_ready),
      .upd_held_o          (upd_held)
  );

  // ==========================================================================
  // Arbitration
  // ==========================================================================

  // Stage names follow the table port: R reads the row, D decodes it, C
  // compares it, W answers and writes the row back.
  logic                          r_valid_q;
  tsp_tt_op_t                    r_op_q;
  logic                          d_valid_q;
  tsp_tt_op_t                    d_op_q;
  logic                          c_valid_q;
  logic                          c_writes_q;
  tsp_tt_op_t                    c_op_q;
  logic                          w_write_q;
  tsp_tt_set_t                   w_set_q;
  tsp_tt_row_t                   w_row_q;

  logic                          arb_enable;
  logic                          request_any;
  logic                          issue_valid;
  tsp_tt_op_t                    issue_op;
  logic        [NUM_HAZARDS-1:0] hazard_valid;
  tsp_tt_set_t [NUM_HAZARDS-1:0] hazard_set;
  logic        [FAULT_CNT_W-1:0] fault_count;
  logic                          fault_room;

  // Every op in flight may still log a record, so an op issues only while
  // the record FIFO has room for all of them. The room for each number of ops
  // in flight is taken from the count alone, so the valid bits of the stages
  // only select it.
  logic [NUM_STAGES:0] room_for;
  logic [ STAGE_W-1:0] in_flight;

  for (genvar k = 0; k <= NUM_STAGES; k++) begin : g_room
    assign room_for[k] = (32'(fault_count) + k) < FAULT_DEPTH;
  end

  assign in_flight  = STAGE_W'(r_valid_q) + STAGE_W'(d_valid_q) + STAGE_W'(c_valid_q);
  assign fault_room = room_for[in_flight];

  // A writer in C owns the port in the next cycle, so nothing is issued to
  // read then. Writers in R and D have not written yet, so their sets are
  // blocked.
  assign arb_enable = init_done_q && fault_room && !c_writes_q;

  assign request_any = (|core_held_valid) || io_held_valid || cmd_held_valid || upd_held_valid;

  assign hazard_valid[0] = r_valid_q && op_writes(r_op_q);
  assign hazard_set[0] = page_tt_set(r_op_q.page);
  assign hazard_valid[1] = d_valid_q && op_writes(d_op_q);
  assign hazard_set[1] = page_tt_set(d_op_q.page);

  tsp_tt_arb #(
      .NUM_HAZARDS(NUM_HAZARDS)
  ) u_arb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .enable_i       (arb_enable),
      .hazard_valid_i (hazard_valid),
      .hazard_set_i   (hazard_set),
      .core_valid_i   (core_held_valid),
      .core_ready_o   (core_held_ready),
      .core_lookup_i  (core_held),
      .io_valid_i     (io_held_valid),
      .io_ready_o     (io_held_ready),
      .io_page_i      (io_held_page),
      .cmd_valid_i    (cmd_held_valid),
      .cmd_ready_o    (cmd_held_ready),
      .cmd_permit_i   (cmd_held_permit),
      .cmd_page_i     (cmd_held_page),
      .cmd_permitted_i(cmd_held_permitted),
      .upd_valid_i    (upd_held_valid),
      .upd_ready_o    (upd_held_ready),
      .upd_i          (upd_held),
      .issue_valid_o  (issue_valid),
      .issue_op_o     (issue_op)
  );

  // ==========================================================================
  // Table port
  // ==========================================================================

  logic             ram_req;
  logic             ram_we;
  tsp_tt_set_t      ram_addr;
  tsp_tt_code_row_t ram_wdata;
  tsp_tt_code_row_t ram_rdata;
  tsp_tt_code_row_t w_code;

  for (genvar w = 0; w < TT_WAYS; w++) begin : g_encode
    tsp_secded_enc #(
        .DATA_W(TT_ENTRY_W)
    ) u_enc (
        .data_i  (w_row_q[w]),
        .poison_i(1'b0),
        .code_o  (w_code[w])
    );
  end

  // An all-zero word is the code of an empty entry, so the sweep writes zeros.
  always_comb begin
    ram_req   = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = page_tt_set(r_op_q.page);
    ram_wdata = w_code;
    if (!init_done_q) begin
      ram_req   = 1'b1;
      ram_we    = 1'b1;
      ram_addr  = init_set_q;
      ram_wdata = '0;
    end else if (w_write_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = w_set_q;
    end else if (r_valid_q) begin
      ram_req = 1'b1;
    end
  end

  tsp_ram_1p #(
      .DEPTH(TT_SETS),
      .WIDTH(TT_ROW_BITS)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // ==========================================================================
  // Decode
  // ==========================================================================

  tsp_tt_row_t               d_row;
  logic        [TT_WAYS-1:0] d_ce_ways;
  logic        [TT_WAYS-1:0] d_ue_ways;
  tsp_tt_row_t               c_row_q;
  logic                      c_ce_q;
  logic                      c_ue_q;

  for (genvar w = 0; w < TT_WAYS; w++) begin : g_decode
    tsp_secded_dec #(
        .DATA_W(TT_ENTRY_W)
    ) u_dec (
        .code_i(ram_rdata[w]),
        .data_o(d_row[w]),
        .ce_o  (d_ce_ways[w]),
        .ue_o  (d_ue_ways[w])
    );
  end

  // ==========================================================================
  // Pipeline registers
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_valid_q  <= 1'b0;
      d_valid_q  <= 1'b0;
      c_valid_q  <= 1'b0;
      c_writes_q <= 1'b0;
    end else begin
      r_valid_q  <= issue_valid;
      d_valid_q  <= r_valid_q;
      c_valid_q  <= d_valid_q;
      c_writes_q <= d_valid_q && op_writes(d_op_q);
    end
  end

  // R takes the granted op whenever anything is requested, which keeps the
  // hazard and credit checks off its enable. An op that did not issue stays
  // invalid there.
  always_ff @(posedge clk_i) begin
    if (request_any) begin
      r_op_q <= issue_op;
    end
    if (r_valid_q) begin
      d_op_q <= r_op_q;
    end
    if (d_valid_q) begin
      c_op_q  <= d_op_q;
      c_row_q <= d_row;
      c_ce_q  <= |d_ce_ways;
      c_ue_q  <= |d_ue_ways;
    end
  end

  // ==========================================================================
  // Compare and row update
  // ==========================================================================

  tsp_tt_set_t        c_set;
  tsp_color_t         c_color;
  logic               c_moving;
  tsp_tt_row_t        new_row;
  logic               row_write;
  logic               cmd_present;
  tsp_tt_update_rsp_t upd_rsp;

  assign c_set = page_tt_set(c_op_q.page);

  tsp_tt_compare u_compare (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .valid_i    (c_valid_q),
      .op_i       (c_op_q),
      .row_i      (c_row_q),
      .ue_i       (c_ue_q),
      .color_o    (c_color),
      .moving_o   (c_moving),
      .present_o  (cmd_present),
      .row_write_o(row_write),
      .row_o      (new_row),
      .upd_rsp_o  (upd_rsp)
  );

  // ==========================================================================
  // Write back and answers
  // ==========================================================================

  logic       io_rsp_valid_q;
  logic       io_rsp_moving_q;
  logic       io_rsp_err_q;
  tsp_color_t io_rsp_color_q;
  logic       cmd_rsp_valid_q;
  logic       cmd_rsp_present_q;
  logic       cmd_rsp_moving_q;
  logic       cmd_rsp_err_q;
  tsp_color_t cmd_rsp_color_q;
  logic       upd_rsp_valid_q;
  tsp_color_t c_answer_color;
  logic       c_answer_moving;

  // an uncorrectable set names no color
  assign c_answer_color  = c_ue_q ? '0 : c_color;
  assign c_answer_moving = c_moving && !c_ue_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_write_q       <= 1'b0;
      io_rsp_valid_q  <= 1'b0;
      cmd_rsp_valid_q <= 1'b0;
      upd_rsp_valid_q <= 1'b0;
    end else begin
      w_write_q       <= c_valid_q && row_write;
      io_rsp_valid_q  <= c_valid_q && (c_op_q.src == TT_SRC_IO);
      cmd_rsp_valid_q <= c_valid_q && (c_op_q.src == TT_SRC_CTRL);
      upd_rsp_valid_q <= c_valid_q && (c_op_q.src == TT_SRC_ENGINE);
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_valid_q) begin
      w_set_q           <= c_set;
      w_row_q           <= new_row;
      io_rsp_moving_q   <= c_answer_moving;
      io_rsp_err_q      <= c_ue_q;
      io_rsp_color_q    <= c_answer_color;
      cmd_rsp_present_q <= cmd_present;
      cmd_rsp_moving_q  <= c_answer_moving;
      cmd_rsp_err_q     <= c_ue_q;
      cmd_rsp_color_q   <= c_answer_color;
      upd_rsp_o         <= upd_rsp;
    end
  end

  assign io_rsp_valid_o    = io_rsp_valid_q;
  assign io_rsp_moving_o   = io_rsp_moving_q;
  assign io_rsp_err_o      = io_rsp_err_q;
  assign io_rsp_color_o    = io_rsp_color_q;
  assign cmd_rsp_valid_o   = cmd_rsp_valid_q;
  assign cmd_rsp_present_o = cmd_rsp_present_q;
  assign cmd_rsp_moving_o  = cmd_rsp_moving_q;
  assign cmd_rsp_err_o     = cmd_rsp_err_q;
  assign cmd_rsp_color_o   = cmd_rsp_color_q;
  assign upd_rsp_valid_o   = upd_rsp_valid_q;

  // ==========================================================================
  // Fault records
  // ==========================================================================

  // One record per op that meets a damaged set, TT_UE if any entry of the set
  // is uncorrectable.
  logic       fault_push;
  logic       fault_push_ready;
  tsp_fault_t c_fault;

  assign fault_push = c_valid_q && (c_ce_q || c_ue_q);

  always_comb begin
    c_fault         = '0;
    c_fault.kind    = c_ue_q ? FAULT_TT_UE : FAULT_TT_CE;
    c_fault.unit    = (SLICE_W + 1)'(FAULT_SRC_TT);
    c_fault.from_io = (c_op_q.src == TT_SRC_IO);
    c_fault.core    = (c_op_q.src == TT_SRC_CORE) ? c_op_q.core : '0;
    c_fault.line    = page_fault_line(c_op_q.page);
  end

  tsp_fifo #(
      .T    (tsp_fault_t),
      .DEPTH(FAULT_DEPTH)
  ) u_fault_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (fault_push),
      .in_ready_o (fault_push_ready),
      .in_data_i  (c_fault),
      .out_valid_o(fault_valid_o),
      .out_ready_i(fault_ready_i),
      .out_data_o (fault_o),
      .count_o    (fault_count)
  );

  // ==========================================================================
  // Core answers
  // ==========================================================================

  tsp_tt_answer_t                  c_answer;
  logic           [NUM_SLICES-1:0] answer_push;

  assign c_answer.core   = c_op_q.core;
  assign c_answer.txn_id = c_op_q.txn_id;
  assign c_answer.retry  = c_answer_moving;
  assign c_answer.err    = c_ue_q;
  assign c_answer.color  = c_answer_color;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_answer_push
    assign answer_push[k] = c_valid_q && (c_op_q.src == TT_SRC_CORE) &&
        (c_op_q.slice == tsp_slice_id_t'(k));
  end

  tsp_tt_answer #(
      .ANSWER_DEPTH(ANSWER_DEPTH)
  ) u_answer (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .take_i             (core_valid_i & core_ready_o),
      .credit_o           (core_credit),
      .push_i             (answer_push),
      .answer_i           (c_answer),
      .core_answer_valid_o(core_answer_valid_o),
      .core_answer_ready_i(core_answer_ready_i),
      .core_answer_o      (core_answer_o)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(NoReadDuringWrite_A, w_write_q |-> !r_valid_q)
  `TSP_ASSERT(NoIssueBeforeInit_A,
              !init_done_q |-> !(r_valid_q || d_valid_q || c_valid_q || w_write_q))
  `TSP_ASSERT(FaultRoom_A, fault_push |-> fault_push_ready)
  `TSP_ASSERT_HANDSHAKE(FaultHandshake_A, fault_valid_o, fault_ready_i, fault_o)
  `TSP_ASSERT(InitDoneStays_A, init_done_q |=> init_done_q)
  `TSP_ASSERT_KNOWN(RowKnown_A, d_valid_q ? ram_rdata : '0)
  `TSP_ASSERT_KNOWN(DamageKnown_A, c_valid_q ? {c_ce_q, c_ue_q} : '0)

endmodule
