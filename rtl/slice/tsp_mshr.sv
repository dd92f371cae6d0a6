// ============================================================================
// tsp_mshr.sv : miss and snoop status registers, fill buffer
// ============================================================================

`include "tsp_assert.svh"

module tsp_mshr
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  tsp_slice_id_t                   slice_id_i,
    // T3 allocation
    input  logic                            alloc_valid_i,
    input  tsp_mshr_alloc_t                 alloc_i,
    output tsp_mshr_id_t                    free_id_o,
    output logic             [ MSHR_ID_W:0] free_count_o,
    // T2: entries that own ways of a set
    input  tsp_set_t                        cam_set_i,
    output logic             [NUM_WAYS-1:0] way_owner_valid_o,
    output tsp_mshr_id_t     [NUM_WAYS-1:0] way_owner_id_o,
    // memory reads
    output logic                            mem_rd_valid_o,
    input  logic                            mem_rd_ready_i,
    output tsp_mem_rd_req_t                 mem_rd_o,
    input  logic                            mem_rd_rsp_valid_i,
    input  tsp_mem_rd_rsp_t                 mem_rd_rsp_i,
    // snoop engine
    output logic                            snp_valid_o,
    input  logic                            snp_ready_i,
    output tsp_snp_req_t                    snp_o,
    input  logic                            snp_done_valid_i,
    input  tsp_snp_done_t                   snp_done_i,
    // completion-class candidate
    output logic                            cmp_valid_o,
    input  logic                            cmp_ready_i,
    output tsp_slice_op_t                   cmp_op_o,
    // T3 of the completion op
    input  logic                            retire_valid_i,
    input  tsp_mshr_id_t                    retire_id_i,
    output logic                            retire_valid_o,
    output tsp_mshr_retire_t                retire_o,
    // memory read errors
    output logic                            fault_valid_o,
    output tsp_fault_t                      fault_o,
    // entries in use and their lines, for the drain check
    output logic             [NUM_MSHR-1:0] entry_valid_o,
    output tsp_line_t        [NUM_MSHR-1:0] entry_line_o
);

  localparam logic [MSHR_ID_W:0] ALL_FREE = (MSHR_ID_W + 1)'(NUM_MSHR);

  // ==========================================================================
  // Entries
  // ==========================================================================

  logic            [NUM_MSHR-1:0] valid_q;
  logic            [NUM_MSHR-1:0] done_q;
  logic            [NUM_MSHR-1:0] err_q;
  logic            [NUM_MSHR-1:0] has_data_q;
  logic            [NUM_MSHR-1:0] in_pipe_q;
  tsp_mshr_alloc_t [NUM_MSHR-1:0] entry_q;
  logic            [ MSHR_ID_W:0] free_count_q;

  // ==========================================================================
  // Free entry
  // ==========================================================================

  always_comb begin
    free_id_o = '0;
    for (int i = NUM_MSHR - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_id_o = tsp_mshr_id_t'(i);
      end
    end
  end

  assign free_count_o = free_count_q;

  // lines in use, for the drain check
  for (genvar i = 0; i < NUM_MSHR; i++) begin : g_entry_line
    assign entry_valid_o[i] = valid_q[i];
    assign entry_line_o[i]  = entry_q[i].line;
  end

  // ==========================================================================
  // Way owners of the T2 set
  // ==========================================================================

  logic [NUM_WAYS-1:0][NUM_MSHR-1:0] owner_match;

  always_comb begin
    for (int w = 0; w < NUM_WAYS; w++) begin
      way_owner_valid_o[w] = 1'b0;
      way_owner_id_o[w]    = '0;
      for (int i = 0; i < NUM_MSHR; i++) begin
        owner_match[w][i] = valid_q[i] && line_set(entry_q[i].line) == cam_set_i &&
            entry_q[i].way == tsp_way_t'(w);
        if (owner_match[w][i]) begin
          way_owner_valid_o[w] = 1'b1;
          way_owner_id_o[w]    = way_owner_id_o[w] | tsp_mshr_id_t'(i);
        end
      end
    end
  end

  // ==========================================================================
  // Memory reads and snoops, in allocation order
  // ==========================================================================

  logic         rd_push;
  logic         snp_push;
  tsp_mshr_id_t rd_head;
  tsp_mshr_id_t snp_head;

  assign rd_push  = alloc_valid_i && !alloc_i.snoop;
  assign snp_push = alloc_valid_i && alloc_i.snoop;

  tsp_fifo #(
      .T    (tsp_mshr_id_t),
      .DEPTH(NUM_MSHR)
  ) u_rd_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rd_push),
      /* verilator lint_off PINCONNECTEMPTY */  // one entry per MSHR, it never fills
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (free_id_o),
      .out_valid_o(mem_rd_valid_o),
      .out_ready_i(mem_rd_ready_i),
      .out_data_o (rd_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  tsp_fifo #(
      .T    (tsp_mshr_id_t),
      .DEPTH(NUM_MSHR)
  ) u_snp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (snp_push),
      /* verilator lint_off PINCONNECTEMPTY */  // one entry per MSHR, it never fills
      .in_ready_o (),
      /* verilator lint_on PINCONNECTEMPTY */
      .in_data_i  (free_id_o),
      .out_valid_o(snp_valid_o),
      .out_ready_i(snp_ready_i),
      .out_data_o (snp_head),
      /* verilator lint_off PINCONNECTEMPTY */  // occupancy not needed
      .count_o    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign mem_rd_o.id     = rd_head;
  assign mem_rd_o.line   = entry_q[rd_head].line;

  assign snp_o.tag.owner = SNP_OWNER_MSHR;
  assign snp_o.tag.entry = snp_head;
  assign snp_o.op        = entry_q[snp_head].snp_inv ? DN_SNP_INV : DN_SNP_SHR;
  assign snp_o.targets   = entry_q[snp_head].snp_targets;
  assign snp_o.line      = entry_q[snp_head].line;

  // ==========================================================================
  // Completion candidate
  // ==========================================================================

  // The fill buffer is read a cycle ahead, so the candidate is held in a
  // register and its entry is read again in every cycle it waits. An entry
  // counts as in the pipeline from the cycle it is picked.
  logic           [NUM_MSHR-1:0] cmp_ready_vec;
  logic           [NUM_MSHR-1:0] cmp_grant;
  tsp_mshr_id_t                  cmp_pick;
  logic                          cmp_load;
  logic                          cmp_valid_q;
  tsp_mshr_id_t                  cmp_id_q;
  logic                          fill_re;
  tsp_mshr_id_t                  fill_raddr;
  tsp_fill_word_t                fill_rdata;
  tsp_fill_word_t                snoop_rdata;
  tsp_fill_word_t                cmp_word;

  assign cmp_ready_vec = valid_q & done_q & ~in_pipe_q;
  assign cmp_load      = (|cmp_grant) && (!cmp_valid_q || cmp_ready_i);

  tsp_rr_arb #(
      .N(NUM_MSHR)
  ) u_cmp_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (cmp_ready_vec),
      .accept_i   (cmp_load),
      .grant_o    (cmp_grant),
      .grant_idx_o(cmp_pick)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmp_valid_q <= 1'b0;
      cmp_id_q    <= '0;
    end else if (cmp_load) begin
      cmp_valid_q <= 1'b1;
      cmp_id_q    <= cmp_pick;
    end else if (cmp_ready_i) begin
      cmp_valid_q <= 1'b0;
    end
  end

  assign fill_re     = cmp_load || (cmp_valid_q && !cmp_ready_i);
  assign fill_raddr  = cmp_load ? cmp_pick : cmp_id_q;
  assign cmp_valid_o = cmp_valid_q;
  assign cmp_word    = entry_q[cmp_id_q].snoop ? snoop_rdata : fill_rdata;

  always_comb begin
    cmp_op_o              = '0;
    cmp_op_o.kind         = entry_q[cmp_id_q].snoop ? OPK_SNOOP : OPK_FILL;
    cmp_op_o.dest         = entry_q[cmp_id_q].dest;
    cmp_op_o.req_op       = REQ_RD_UNIQUE;
    cmp_op_o.src          = entry_q[cmp_id_q].src;
    cmp_op_o.txn_id       = entry_q[cmp_id_q].txn_id;
    cmp_op_o.io_tag       = entry_q[cmp_id_q].io_tag;
    cmp_op_o.part         = entry_q[cmp_id_q].part;
    cmp_op_o.line         = entry_q[cmp_id_q].line;
    cmp_op_o.counted      = 1'b1;
    cmp_op_o.err          = err_q[cmp_id_q];
    cmp_op_o.mshr_id      = cmp_id_q;
    cmp_op_o.way          = entry_q[cmp_id_q].way;
    cmp_op_o.snp_inv      = entry_q[cmp_id_q].snp_inv;
    cmp_op_o.snp_targets  = entry_q[cmp_id_q].snp_targets;
    cmp_op_o.has_data     = has_data_q[cmp_id_q];
    cmp_op_o.mig.released = entry_q[cmp_id_q].released;
    cmp_op_o.strb         = '1;
    cmp_op_o.poison       = cmp_word.poison;
    cmp_op_o.data         = cmp_word.data;
  end

  // ==========================================================================
  // Retirement
  // ==========================================================================

  assign retire_valid_o        = retire_valid_i;
  assign retire_o.id           = retire_id_i;
  assign retire_o.err          = err_q[retire_id_i];
  assign retire_o.waiter_valid = entry_q[retire_id_i].waiter_valid;
  assign retire_o.waiter       = entry_q[retire_id_i].waiter;

  // ==========================================================================
  // Memory read errors
  // ==========================================================================

  always_comb begin
    fault_valid_o   = mem_rd_rsp_valid_i && mem_rd_rsp_i.err;
    fault_o         = '0;
    fault_o.kind    = FAULT_MEM_RD_ERR;
    fault_o.unit    = {1'b0, slice_id_i};
    fault_o.from_io = entry_q[mem_rd_rsp_i.id].dest != DEST_CORE;
    fault_o.core    = entry_q[mem_rd_rsp_i.id].src;
    fault_o.part    = entry_q[mem_rd_rsp_i.id].part;
    fault_o.line    = entry_q[mem_rd_rsp_i.id].line;
  end

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q      <= '0;
      done_q       <= '0;
      err_q        <= '0;
      has_data_q   <= '0;
      in_pipe_q    <= '0;
      entry_q      <= '0;
      free_count_q <= ALL_FREE;
    end else begin
      if (alloc_valid_i) begin
        valid_q[free_id_o]    <= 1'b1;
        done_q[free_id_o]     <= 1'b0;
        err_q[free_id_o]      <= 1'b0;
        has_data_q[free_id_o] <= 1'b0;
        in_pipe_q[free_id_o]  <= 1'b0;
        entry_q[free_id_o]    <= alloc_i;
      end
      if (mem_rd_rsp_valid_i) begin
        done_q[mem_rd_rsp_i.id] <= 1'b1;
        err_q[mem_rd_rsp_i.id]  <= mem_rd_rsp_i.err;
      end
      if (snp_done_valid_i) begin
        done_q[snp_done_i.id]     <= 1'b1;
        has_data_q[snp_done_i.id] <= snp_done_i.has_data;
      end
      if (cmp_load) begin
        in_pipe_q[cmp_pick] <= 1'b1;
      end
      if (retire_valid_i) begin
        valid_q[retire_id_i] <= 1'b0;
      end
      if (alloc_valid_i != retire_valid_i) begin
        free_count_q <= alloc_valid_i ? free_count_q - 1'b1 : free_count_q + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Fill buffer
  // ==========================================================================

  // Memory data and snoop data have a RAM each, because a memory response and
  // a snoop's data can come in the same cycle for two entries. An entry is
  // either a fill or a snoop, which picks the RAM it is read from.
  logic           fill_we;
  logic           snoop_we;
  tsp_fill_word_t fill_wdata;
  tsp_fill_word_t snoop_wdata;

  assign fill_we            = mem_rd_rsp_valid_i;
  assign fill_wdata.poison  = mem_rd_rsp_i.poison;
  assign fill_wdata.data    = mem_rd_rsp_i.data;
  assign snoop_we           = snp_done_valid_i && snp_done_i.has_data;
  assign snoop_wdata.poison = snp_done_i.poison;
  assign snoop_wdata.data   = snp_done_i.data;

  tsp_ram_2p #(
      .DEPTH(NUM_MSHR),
      .WIDTH($bits(tsp_fill_word_t))
  ) u_fill_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (fill_we),
      .waddr_i(mem_rd_rsp_i.id),
      .wdata_i(fill_wdata),
      .re_i   (fill_re),
      .raddr_i(fill_raddr),
      .rdata_o(fill_rdata)
  );

  tsp_ram_2p #(
      .DEPTH(NUM_MSHR),
      .WIDTH($bits(tsp_fill_word_t))
  ) u_snoop_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (snoop_we),
      .waddr_i(snp_done_i.id),
      .wdata_i(snoop_wdata),
      .re_i   (fill_re),
      .raddr_i(fill_raddr),
      .rdata_o(snoop_rdata)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [NUM_MSHR-1:0] same_line;
  logic [ MSHR_ID_W:0] free_seen;

  always_comb begin
    free_seen = '0;
    for (int i = 0; i < NUM_MSHR; i++) begin
      same_line[i] = valid_q[i] && entry_q[i].line == alloc_i.line;
      free_seen    = free_seen + (MSHR_ID_W + 1)'(!valid_q[i]);
    end
  end

  `TSP_ASSERT(FreeCountExact_A, free_count_q == free_seen)
  `TSP_ASSERT(AllocHasFree_A, alloc_valid_i |-> free_count_q != '0)
  `TSP_ASSERT(OneEntryPerLine_A, alloc_valid_i |-> same_line == '0)
  `TSP_ASSERT(SnoopHasTargets_A, alloc_valid_i && alloc_i.snoop |-> alloc_i.snp_targets != '0)
  `TSP_ASSERT(FillHasNoWaiterUnlessFetch_A,
              alloc_valid_i && alloc_i.waiter_valid |-> !alloc_i.snoop && alloc_i.dest == DEST_NONE)
  `TSP_ASSERT(
      RspToWaitingFill_A,
      mem_rd_rsp_valid_i |-> valid_q[mem_rd_rsp_i.id] && !entry_q[mem_rd_rsp_i.id].snoop && !done_q[mem_rd_rsp_i.id])
  `TSP_ASSERT(
      SnoopDoneToWaitingSnoop_A,
      snp_done_valid_i |-> valid_q[snp_done_i.id] && entry_q[snp_done_i.id].snoop && !done_q[snp_done_i.id])
  `TSP_ASSERT(RetireInPipe_A, retire_valid_i |-> valid_q[retire_id_i] && in_pipe_q[retire_id_i])
  `TSP_ASSERT(NoAllocRetireSameEntry_A,
              alloc_valid_i && retire_valid_i |-> free_id_o != retire_id_i)
  `TSP_ASSERT(CmpReadyWithValid_A, cmp_ready_i |-> cmp_valid_o)
  `TSP_ASSERT(CandidatePicked_A, cmp_valid_o |-> valid_q[cmp_id_q] && in_pipe_q[cmp_id_q])
  `TSP_ASSERT_HANDSHAKE(Cmp_A, cmp_valid_o, cmp_ready_i, cmp_op_o)
  `TSP_ASSERT(FillWriteNotPicked_A, fill_we |-> !in_pipe_q[mem_rd_rsp_i.id])
  `TSP_ASSERT(SnoopWriteNotPicked_A, snoop_we |-> !in_pipe_q[snp_done_i.id])
  `TSP_ASSERT_HANDSHAKE(MemRd_A, mem_rd_valid_o, mem_rd_ready_i, mem_rd_o)
  `TSP_ASSERT_HANDSHAKE(Snoop_A, snp_valid_o, snp_ready_i, snp_o)

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_owner_check
    `TSP_ASSERT_ONEHOT0(OneOwnerPerWay_A, owner_match[w])
  end

endmodule
