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

  localparam int unsigned CREDIT_W = $clog2(ANSWER_DEPTH + 1);
  localparam logic [CREDIT_W-1:0] FULL_CREDIT = CREDIT_W'(ANSWER_DEPTH);
  localparam tsp_tt_set_t LAST_SET = TT_SET_W'(TT_SETS - 1);
  // a record for each op in flight and the one issuing, and one waiting for the log
  localparam int unsigned FAULT_DEPTH = 5;
  localparam int unsigned FAULT_CNT_W = $clog2(FAULT_DEPTH + 1);
  localparam int unsigned NUM_STAGES  = 3;
  localparam int unsigned STAGE_W     = $clog2(NUM_STAGES + 1);
  localparam int unsigned NUM_HAZARDS = 2;

  typedef struct packed {
    logic         permit;
    tsp_pa_page_t page;
    logic         permitted;
  } tt_cmd_t;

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

  // Every requester is taken into a register first, so that each ready is
  // driven from flops and the arbitration starts from flops. Nothing is taken
  // before the sweep has ended, and a slice only while it has a credit, which
  // covers its answer FIFO from here on.
  logic                             io_room;
  logic                             cmd_room;
  logic                             upd_room;
  logic            [NUM_SLICES-1:0] core_credit;
  logic            [NUM_SLICES-1:0] core_held_valid;
  logic            [NUM_SLICES-1:0] core_held_ready;
  tsp_tt_lookup_t  [NUM_SLICES-1:0] core_held;
  logic            [NUM_SLICES-1:0] core_room;
  logic                             io_held_valid;
  logic                             io_held_ready;
  tsp_pa_page_t                     io_held_page;
  logic                             cmd_held_valid;
  logic                             cmd_held_ready;
  tt_cmd_t                          cmd_in;
  tt_cmd_t                          cmd_held;
  logic                             upd_held_valid;
  logic                             upd_held_ready;
  tsp_tt_update_t                   upd_held;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_core_in
    assign core_ready_o[k] = init_done_q && core_room[k] && core_credit[k];

    tsp_fifo #(
        .T    (tsp_tt_lookup_t),
        .DEPTH(1)
    ) u_core_in (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (core_valid_i[k] && core_ready_o[k]),
        .in_ready_o (core_room[k]),
        .in_data_i  (core_lookup_i[k]),
        .out_valid_o(core_held_valid[k]),
        .out_ready_i(core_held_ready[k]),
        .out_data_o (core_held[k]),
        /* verilator lint_off PINCONNECTEMPTY */  // one entry, valid tells it
        .count_o    ()
        /* verilator lint_on PINCONNECTEMPTY */
    );
  end

  assign io_req_ready_o = init_done_q && io_room;
  assign cmd_ready_o    = init_done_q && cmd_room;
  assign upd_ready_o    = init_done_q && upd_room;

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
      .out_valid_o(io_held_valid),
      .out_ready_i(io_held_ready),
      .out_data_o (io_held_page),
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
      .out_valid_o(cmd_held_valid),
      .out_ready_i(cmd_held_ready),
      .out_data_o (cmd_held),
      /* verilator lint_off PINCONNECTEMPTY */  // one entry, valid tells it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  tsp_fifo #(
      .T    (tsp_tt_update_t),
      .DEPTH(1)
  ) u_upd_in (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (upd_valid_i && upd_ready_o),
      .in_ready_o (upd_room),
      .in_data_i  (upd_i),
      .out_valid_o(upd_held_valid),
      .out_ready_i(upd_held_ready),
      .out_data_o (upd_held),
      /* verilator lint_off PINCONNECTEMPTY */  // one entry, valid tells it
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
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
      .cmd_permit_i   (cmd_held.permit),
      .cmd_page_i     (cmd_held.page),
      .cmd_permitted_i(cmd_held.permitted),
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
  // Compare
  // ==========================================================================

  tsp_tt_tag_t                 c_tag;
  tsp_tt_set_t                 c_set;
  tsp_color_t                  c_orig_color;
  logic          [TT_WAYS-1:0] hit_ways;
  logic          [TT_WAYS-1:0] free_ways;
  logic          [TT_WAYS-1:0] victim_ways;
  tsp_tt_way_t                 hit_way;
  tsp_tt_way_t                 free_way;
  tsp_tt_way_t                 victim_way;
  logic                        hit;
  logic                        free_found;
  logic                        victim_found;
  logic                        hit_moving;
  tsp_color_t                  hit_color;
  tsp_tt_entry_t               victim_entry;
  tsp_color_t                  c_color;
  logic                        c_moving;

  assign c_tag        = page_tt_tag(c_op_q.page);
  assign c_set        = page_tt_set(c_op_q.page);
  assign c_orig_color = page_orig_color(c_op_q.page);

  for (genvar w = 0; w < TT_WAYS; w++) begin : g_way
    assign hit_ways[w]    = c_row_q[w].valid && (c_row_q[w].tag == c_tag);
    assign free_ways[w]   = !c_row_q[w].valid;
    assign victim_ways[w] = c_row_q[w].valid && !c_row_q[w].moving && c_row_q[w].permitted;
  end

  // lowest-numbered way of each kind
  always_comb begin
    hit_way    = '0;
    free_way   = '0;
    victim_way = '0;
    for (int w = TT_WAYS - 1; w >= 0; w--) begin
      if (hit_ways[w]) hit_way = TT_WAY_W'(w);
      if (free_ways[w]) free_way = TT_WAY_W'(w);
      if (victim_ways[w]) victim_way = TT_WAY_W'(w);
    end
  end

  assign hit          = |hit_ways;
  assign free_found   = |free_ways;
  assign victim_found = |victim_ways;
  assign hit_moving   = c_row_q[hit_way].moving;
  assign hit_color    = c_row_q[hit_way].color;
  assign victim_entry = c_row_q[victim_way];
  assign c_color      = hit ? hit_color : c_orig_color;
  assign c_moving     = hit && hit_moving;

  // ==========================================================================
  // Commands and updates
  // ==========================================================================

  // A set with an uncorrectable entry is never written, so the entry stays
  // as found until reset. A corrected row goes back with the next write.
  tsp_tt_row_t        new_row;
  logic               row_write;
  logic               cmd_present;
  tsp_tt_update_rsp_t upd_rsp;

  always_comb begin
    new_row       = c_row_q;
    row_write     = 1'b0;
    cmd_present   = hit;
    upd_rsp       = '0;
    upd_rsp.color = c_color;

    if (c_op_q.src == TT_SRC_CTRL && c_op_q.permit && hit) begin
      new_row[hit_way].permitted = c_op_q.permitted;
      row_write                  = 1'b1;
    end

    if (c_op_q.src == TT_SRC_ENGINE) begin
      unique case (c_op_q.upd_op)
        // a new entry starts at the original color, as the page has not moved
        TT_UPD_SET_MOVING: begin
          if (hit && hit_moving) begin
            upd_rsp.busy = 1'b1;
          end else if (hit) begin
            new_row[hit_way].moving = 1'b1;
            row_write               = 1'b1;
            upd_rsp.ok              = 1'b1;
          end else if (free_found) begin
            new_row[free_way].valid     = 1'b1;
            new_row[free_way].moving    = 1'b1;
            new_row[free_way].permitted = 1'b0;
            new_row[free_way].tag       = c_tag;
            new_row[free_way].color     = c_orig_color;
            row_write                   = 1'b1;
            upd_rsp.ok                  = 1'b1;
          end
        end
        TT_UPD_COMMIT: begin
          if (hit && hit_moving) begin
            new_row[hit_way].color = c_op_q.color;
            row_write              = 1'b1;
            upd_rsp.ok             = 1'b1;
          end
        end
        // A page back at its original color needs no entry, so it is freed
        // here rather than at COMMIT, which keeps it moving until now.
        TT_UPD_CLEAR_MOVING: begin
          if (hit && hit_moving) begin
            new_row[hit_way].moving = 1'b0;
            if (hit_color == c_orig_color) begin
              new_row[hit_way] = '0;
            end
            row_write  = 1'b1;
            upd_rsp.ok = 1'b1;
          end
        end
        // The victim is marked moving so that no other move can take it.
        default: begin
          if (hit || free_found) begin
            upd_rsp.ok = 1'b1;
          end else if (victim_found) begin
            new_row[victim_way].moving = 1'b1;
            row_write                  = 1'b1;
            upd_rsp.ok                 = 1'b1;
            upd_rsp.victim_valid       = 1'b1;
            upd_rsp.victim_page        = {victim_entry.tag, c_set};
            upd_rsp.victim_color       = victim_entry.color;
          end
        end
      endcase
    end

    if (c_ue_q) begin
      row_write   = 1'b0;
      cmd_present = 1'b0;
      upd_rsp     = '0;
      upd_rsp.err = 1'b1;
    end
  end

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

  // A lookup is only taken while its slice's answer FIFO has room for every
  // lookup of that slice from the input register on, so answers never stall
  // the pipeline.
  tsp_tt_answer_t                                c_answer;
  logic           [NUM_SLICES-1:0]               answer_push;
  logic           [NUM_SLICES-1:0]               answer_pop;
  logic           [NUM_SLICES-1:0]               answer_room;
  logic           [NUM_SLICES-1:0][CREDIT_W-1:0] credit_q;

  assign c_answer.core   = c_op_q.core;
  assign c_answer.txn_id = c_op_q.txn_id;
  assign c_answer.retry  = c_answer_moving;
  assign c_answer.err    = c_ue_q;
  assign c_answer.color  = c_answer_color;

  for (genvar k = 0; k < NUM_SLICES; k++) begin : g_answer
    logic [CREDIT_W-1:0] count;

    assign answer_push[k] = c_valid_q && (c_op_q.src == TT_SRC_CORE) &&
        (c_op_q.slice == tsp_slice_id_t'(k));
    assign answer_pop[k] = core_answer_valid_o[k] && core_answer_ready_i[k];
    assign core_credit[k] = (credit_q[k] != '0);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        credit_q[k] <= FULL_CREDIT;
      end else if (core_ready_o[k] && core_valid_i[k] && !answer_pop[k]) begin
        credit_q[k] <= credit_q[k] - 1'b1;
      end else if (answer_pop[k] && !(core_ready_o[k] && core_valid_i[k])) begin
        credit_q[k] <= credit_q[k] + 1'b1;
      end
    end

    tsp_fifo #(
        .T    (tsp_tt_answer_t),
        .DEPTH(ANSWER_DEPTH)
    ) u_answer_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (answer_push[k]),
        .in_ready_o (answer_room[k]),
        .in_data_i  (c_answer),
        .out_valid_o(core_answer_valid_o[k]),
        .out_ready_i(core_answer_ready_i[k]),
        .out_data_o (core_answer_o[k]),
        .count_o    (count)
    );

    `TSP_ASSERT(AnswerRoom_A, answer_push[k] |-> answer_room[k])
    `TSP_ASSERT(CreditCoversFifo_A, 32'(credit_q[k]) + 32'(count) <= ANSWER_DEPTH)
    `TSP_ASSERT_HANDSHAKE(AnswerHandshake_A, core_answer_valid_o[k], core_answer_ready_i[k],
                          core_answer_o[k])
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_ONEHOT0(OneHit_A, (c_valid_q && !c_ue_q) ? hit_ways : '0)
  `TSP_ASSERT(NoReadDuringWrite_A, w_write_q |-> !r_valid_q)
  `TSP_ASSERT(NoIssueBeforeInit_A,
              !init_done_q |-> !(r_valid_q || d_valid_q || c_valid_q || w_write_q))
  `TSP_ASSERT(WriterOnly_A, c_valid_q && row_write |-> op_writes(c_op_q))
  `TSP_ASSERT(NoWriteOfDamagedSet_A, c_valid_q && c_ue_q |-> !row_write)
  `TSP_ASSERT(
      VictimQualifies_A,
      c_valid_q && upd_rsp.victim_valid |-> victim_entry.valid && !victim_entry.moving && victim_entry.permitted)
  `TSP_ASSERT(FaultRoom_A, fault_push |-> fault_push_ready)
  `TSP_ASSERT_HANDSHAKE(FaultHandshake_A, fault_valid_o, fault_ready_i, fault_o)
  `TSP_ASSERT(InitDoneStays_A, init_done_q |=> init_done_q)
  `TSP_ASSERT_KNOWN(RowKnown_A, d_valid_q ? ram_rdata : '0)
  `TSP_ASSERT_KNOWN(DamageKnown_A, c_valid_q ? {c_ce_q, c_ue_q} : '0)

endmodule
