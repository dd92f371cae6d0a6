// ============================================================================
// tsp_slice_pipe_data.sv : D1..E, data access, merge and responses
// ============================================================================

`include "tsp_assert.svh"

module tsp_slice_pipe_data
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                                clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                                rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tsp_slice_id_t                       slice_id_i,
    // from T3
    input  logic                                d1_valid_i,
    input  tsp_dstage_t                         d1_i,
    // data array
    output logic                                data_rd_valid_o,
    output tsp_set_t                            data_rd_set_o,
    output tsp_way_t                            data_rd_way_o,
    input  logic                                data_rd_valid_i,
    input  tsp_line_data_t                      data_rd_data_i,
    input  tsp_poison_t                         data_rd_poison_i,
    input  logic           [WORDS_PER_LINE-1:0] data_rd_ce_i,
    output logic                                data_wr_valid_o,
    output tsp_set_t                            data_wr_set_o,
    output tsp_way_t                            data_wr_way_o,
    output tsp_line_data_t                      data_wr_data_o,
    output tsp_poison_t                         data_wr_poison_o,
    // responses
    output logic                                rsp_valid_o,
    output tsp_slice_rsp_t                      rsp_o,
    output logic                                io_rsp_valid_o,
    output tsp_io_rsp_t                         io_rsp_o,
    // the E stage op, for the page filter's checks
    output tsp_slice_op_t                       e_op_o,
    // line move answers
    output logic                                mig_rsp_valid_o,
    output tsp_mig_rsp_t                        mig_rsp_o,
    // victim data to the writeback buffer
    output logic                                wbb_data_valid_o,
    output tsp_wbb_id_t                         wbb_data_id_o,
    output tsp_line_data_t                      wbb_data_o,
    output tsp_poison_t                         wbb_poison_o,
    // data faults
    output logic                                fault_valid_o,
    output tsp_fault_t                          fault_o
);

  // ==========================================================================
  // D1 read, D2 and E registers
  // ==========================================================================

  logic        d2_valid_q;
  tsp_dstage_t d2_q;
  logic        e_valid_q;
  tsp_dstage_t e_q;

  assign data_rd_valid_o = d1_valid_i && d1_i.data_rd;
  assign data_rd_set_o   = line_set(d1_i.op.line);
  assign data_rd_way_o   = d1_i.way;

  // Stages that the flops at the macro pins add between D1 and D2.
  localparam int unsigned PIN_DELAY = DATA_RD_LATENCY - 2;

  logic        [PIN_DELAY:0] pin_valid;
  tsp_dstage_t [PIN_DELAY:0] pin_ds;

  assign pin_valid[0] = d1_valid_i;
  assign pin_ds[0]    = d1_i;

  for (genvar s = 1; s <= PIN_DELAY; s++) begin : g_pin_stage
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pin_valid[s] <= 1'b0;
      end else begin
        pin_valid[s] <= pin_valid[s-1];
      end
    end

    always_ff @(posedge clk_i) begin
      pin_ds[s] <= pin_ds[s-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d2_valid_q <= 1'b0;
      e_valid_q  <= 1'b0;
    end else begin
      d2_valid_q <= pin_valid[PIN_DELAY];
      e_valid_q  <= d2_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d2_q <= pin_ds[PIN_DELAY];
    e_q  <= d2_q;
  end

  // ==========================================================================
  // Merge
  // ==========================================================================

  // A word keeps its poison unless the write covers all eight of its bytes.
  tsp_line_data_t merged_data;
  tsp_poison_t    merged_poison;

  always_comb begin
    for (int b = 0; b < LINE_BYTES; b++) begin
      merged_data[b*8+:8] = e_q.op.strb[b] ? e_q.op.data[b*8+:8] : data_rd_data_i[b*8+:8];
    end
    for (int w = 0; w < WORDS_PER_LINE; w++) begin
      merged_poison[w] = (&e_q.op.strb[w*8+:8]) ? e_q.op.poison[w] : data_rd_poison_i[w];
    end
  end

  // ==========================================================================
  // Data write
  // ==========================================================================

  assign data_wr_valid_o = e_valid_q && e_q.data_wr;
  assign data_wr_set_o   = line_set(e_q.op.line);
  assign data_wr_way_o   = e_q.way;

  always_comb begin
    if (e_q.wr_src == DSRC_MERGE) begin
      data_wr_data_o   = merged_data;
      data_wr_poison_o = merged_poison;
    end else begin
      data_wr_data_o   = e_q.op.data;
      data_wr_poison_o = e_q.op.poison;
    end
  end

  // ==========================================================================
  // Responses
  // ==========================================================================

  tsp_line_data_t rsp_data;
  tsp_poison_t    rsp_poison;

  always_comb begin
    unique case (e_q.rsp_src)
      DSRC_READ: begin
        rsp_data   = data_rd_data_i;
        rsp_poison = data_rd_poison_i;
      end
      DSRC_OP: begin
        rsp_data   = e_q.op.data;
        rsp_poison = e_q.op.poison;
      end
      default: begin
        rsp_data   = '0;
        rsp_poison = '0;
      end
    endcase
  end

  assign rsp_valid_o     = e_valid_q && e_q.rsp_valid && e_q.op.dest == DEST_CORE;
  assign rsp_o.op        = e_q.rsp_op;
  assign rsp_o.core      = e_q.op.src;
  assign rsp_o.txn_id    = e_q.op.txn_id;
  assign rsp_o.grant     = e_q.grant;
  assign rsp_o.line      = e_q.op.line;
  assign rsp_o.poison    = rsp_poison;
  assign rsp_o.data      = rsp_data;

  assign io_rsp_valid_o  = e_valid_q && e_q.rsp_valid && e_q.op.dest == DEST_IO;
  assign io_rsp_o.tag    = e_q.op.io_tag;
  assign io_rsp_o.status = e_q.io_status;
  assign io_rsp_o.poison = rsp_poison;
  assign io_rsp_o.data   = rsp_data;

  // A taken line leaves corrected, with its poison.
  always_comb begin
    mig_rsp_o            = '0;
    mig_rsp_o.op         = e_q.op.mig.op;
    mig_rsp_o.ctx        = e_q.op.mig.ctx;
    mig_rsp_o.done       = e_q.mig.done;
    mig_rsp_o.line_index = e_q.op.line[LINE_IN_PAGE_W-1:0];
    mig_rsp_o.state      = e_q.mig.state;
    if (e_q.data_rd && e_q.op.mig.op == MIG_LINE_TAKE) begin
      mig_rsp_o.poison = data_rd_poison_i;
      mig_rsp_o.data   = data_rd_data_i;
    end
  end

  assign mig_rsp_valid_o  = e_valid_q && e_q.mig.rsp_valid;
  assign e_op_o           = e_q.op;

  // ==========================================================================
  // Victim data and faults
  // ==========================================================================

  assign wbb_data_valid_o = e_valid_q && e_q.victim_wb;
  assign wbb_data_id_o    = e_q.wbb_id;
  assign wbb_data_o       = data_rd_data_i;
  assign wbb_poison_o     = data_rd_poison_i;

  logic read_ue;
  logic read_ce;

  assign read_ue = e_valid_q && e_q.data_rd && (|data_rd_poison_i);
  assign read_ce = e_valid_q && e_q.data_rd && (|data_rd_ce_i);

  // A record names the line read. A dirty victim's read names the victim
  // with its own partition, and a line take the taken line with its own
  // partition. Neither was read for a core's request, so both carry core 0.
  logic is_take;

  assign is_take = e_q.op.kind == OPK_MIG && e_q.op.mig.op == MIG_LINE_TAKE;

  always_comb begin
    fault_valid_o   = read_ue || read_ce;
    fault_o         = '0;
    fault_o.kind    = read_ue ? FAULT_DATA_UE : FAULT_DATA_CE;
    fault_o.unit    = {1'b0, slice_id_i};
    fault_o.from_io = e_q.op.dest == DEST_IO;
    fault_o.core    = e_q.op.src;
    fault_o.part    = e_q.op.part;
    fault_o.line    = e_q.op.line;
    if (e_q.victim_wb) begin
      fault_o.from_io = 1'b0;
      fault_o.core    = '0;
      fault_o.part    = e_q.victim_part;
      fault_o.line    = tag_set_to_line(e_q.victim_tag, slice_id_i, line_set(e_q.op.line));
    end else if (is_take) begin
      fault_o.core = '0;
      fault_o.part = e_q.mig.state.part;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT(DataReadLinedUp_A, data_rd_valid_i == (e_valid_q && e_q.data_rd))
  `TSP_ASSERT(
      ReadSourceRead_A,
      e_valid_q && (e_q.rsp_src == DSRC_READ || e_q.wr_src == DSRC_MERGE || e_q.victim_wb) |-> e_q.data_rd)
  `TSP_ASSERT(ResponseHasDest_A, e_valid_q && e_q.rsp_valid |-> e_q.op.dest != DEST_NONE)
  `TSP_ASSERT(MoveAnswerIsMove_A, mig_rsp_valid_o |-> e_q.op.kind == OPK_MIG)
  `TSP_ASSERT(VictimRecordNamesVictim_A,
              fault_valid_o && e_q.victim_wb |-> fault_o.line != e_q.op.line)
  `TSP_ASSERT(TakeRecordNamesTaken_A,
              fault_valid_o && is_take |-> e_q.mig.state.valid && !e_q.victim_wb)
  `TSP_ASSERT_KNOWN(RspValidKnown_A, rsp_valid_o)
  `TSP_ASSERT_KNOWN(IoRspValidKnown_A, io_rsp_valid_o)

endmodule
