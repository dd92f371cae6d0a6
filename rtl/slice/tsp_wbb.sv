// ============================================================================
// tsp_wbb.sv : writeback buffer with back-invalidation
// ============================================================================

`include "tsp_assert.svh"

module tsp_wbb
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                          clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // T3 victim
    input  logic                          alloc_valid_i,
    input  tsp_wbb_alloc_t                alloc_i,
    output logic                          free_valid_o,
    output tsp_wbb_id_t                   free_id_o,
    output logic            [ WBB_ID_W:0] free_count_o,
    // E stage victim data, dirty victims only
    input  logic                          data_valid_i,
    input  tsp_wbb_id_t                   data_id_i,
    input  tsp_line_data_t                data_i,
    input  tsp_poison_t                   poison_i,
    // T2 lookup
    input  tsp_line_t                     lookup_line_i,
    output logic                          lookup_hit_o,
    output tsp_wbb_id_t                   lookup_id_o,
    output logic                          lookup_snooped_o,
    // entry freed
    output logic                          retire_valid_o,
    output tsp_wbb_id_t                   retire_id_o,
    // snoop engine
    output logic                          snp_valid_o,
    input  logic                          snp_ready_i,
    output tsp_snp_req_t                  snp_o,
    input  logic                          snp_done_valid_i,
    input  tsp_snp_done_t                 snp_done_i,
    // memory write
    output logic                          mem_wr_valid_o,
    input  logic                          mem_wr_ready_i,
    output tsp_mem_wr_req_t               mem_wr_o,
    input  logic                          mem_wr_rsp_valid_i,
    input  tsp_mem_wr_rsp_t               mem_wr_rsp_i,
    // write error record
    output logic                          fault_valid_o,
    output tsp_fault_t                    fault_o,
    // entries in use and their lines, for the drain check
    output logic            [NUM_WBB-1:0] busy_o,
    output tsp_line_t       [NUM_WBB-1:0] line_o
);

  localparam int unsigned COUNT_W = WBB_ID_W + 1;

  typedef enum logic [2:0] {
    WBB_FREE   = 3'd0,
    WBB_ACTIVE = 3'd1,  // waiting for snoop acknowledgements or victim data
    WBB_WRITE  = 3'd2,  // ready for the memory write
    WBB_WAIT   = 3'd3,  // write sent, waiting for its response
    WBB_RETIRE = 3'd4   // done, waiting for the retire slot
  } wbb_state_e;

  // ==========================================================================
  // Entry state
  // ==========================================================================

  wbb_state_e    [NUM_WBB-1:0] state_q;
  logic          [NUM_WBB-1:0] snp_wait_q;
  logic          [NUM_WBB-1:0] data_wait_q;
  logic          [NUM_WBB-1:0] llc_dirty_q;
  logic          [NUM_WBB-1:0] snp_dirty_q;
  tsp_line_t     [NUM_WBB-1:0] line_q;
  tsp_part_t     [NUM_WBB-1:0] part_q;

  logic          [NUM_WBB-1:0] is_free;
  logic          [NUM_WBB-1:0] is_write;
  logic          [NUM_WBB-1:0] is_retire;
  logic          [NUM_WBB-1:0] is_live;
  tsp_core_vec_t               alloc_targets;
  logic                        alloc_take;
  logic                        write_load;
  tsp_wbb_id_t                 write_id;
  logic          [NUM_WBB-1:0] write_grant;
  logic                        retire_take;
  tsp_wbb_id_t                 retire_id;
  logic          [NUM_WBB-1:0] retire_grant;
  logic                        rsp_err;

  assign alloc_take    = alloc_valid_i && free_valid_o;
  assign alloc_targets = alloc_i.sharers |
      (alloc_i.owner_valid ? core_onehot(alloc_i.owner) : '0);

  for (genvar e = 0; e < NUM_WBB; e++) begin : g_entry
    logic       alloc_here;
    logic       data_here;
    logic       done_here;
    logic       rsp_here;
    wbb_state_e state_d;
    logic       snp_wait_d;
    logic       data_wait_d;
    logic       llc_dirty_d;
    logic       snp_dirty_d;

    assign is_free[e] = (state_q[e] == WBB_FREE);
    assign is_write[e] = (state_q[e] == WBB_WRITE);
    assign is_retire[e] = (state_q[e] == WBB_RETIRE);
    assign is_live[e] = !is_free[e] && !is_retire[e];

    assign alloc_here = alloc_take && (free_id_o == tsp_wbb_id_t'(e));
    assign data_here = data_valid_i && (data_id_i == tsp_wbb_id_t'(e));
    assign done_here = snp_done_valid_i && (snp_done_i.id == tsp_mshr_id_t'(e));
    assign rsp_here = mem_wr_rsp_valid_i && (mem_wr_rsp_i.id == tsp_wbb_id_t'(e));

    // Every field starts from its present value, because a case that sets a
    // register in only some states gives the equivalence reference an unknown
    // default.
    always_comb begin
      state_d     = state_q[e];
      snp_wait_d  = snp_wait_q[e];
      data_wait_d = data_wait_q[e];
      llc_dirty_d = llc_dirty_q[e];
      snp_dirty_d = snp_dirty_q[e];
      unique case (state_q[e])
        WBB_FREE: begin
          if (alloc_here) begin
            state_d     = WBB_ACTIVE;
            snp_wait_d  = (alloc_targets != '0);
            data_wait_d = alloc_i.dirty;
            llc_dirty_d = alloc_i.dirty;
            snp_dirty_d = 1'b0;
          end
        end
        WBB_ACTIVE: begin
          if (done_here) begin
            snp_wait_d = 1'b0;
            if (snp_done_i.has_data) begin
              snp_dirty_d = 1'b1;
            end
          end
          if (data_here) begin
            data_wait_d = 1'b0;
          end
          if (!snp_wait_q[e] && !data_wait_q[e]) begin
            state_d = (llc_dirty_q[e] || snp_dirty_q[e]) ? WBB_WRITE : WBB_RETIRE;
          end
        end
        WBB_WRITE: begin
          if (write_load && write_grant[e]) begin
            state_d = WBB_WAIT;
          end
        end
        WBB_WAIT: begin
          if (rsp_here) begin
            state_d = WBB_RETIRE;
          end
        end
        WBB_RETIRE: begin
          if (retire_take && retire_grant[e]) begin
            state_d = WBB_FREE;
          end
        end
        default: begin
          state_d = WBB_FREE;
        end
      endcase
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        state_q[e]     <= WBB_FREE;
        snp_wait_q[e]  <= 1'b0;
        data_wait_q[e] <= 1'b0;
        llc_dirty_q[e] <= 1'b0;
        snp_dirty_q[e] <= 1'b0;
      end else begin
        state_q[e]     <= state_d;
        snp_wait_q[e]  <= snp_wait_d;
        data_wait_q[e] <= data_wait_d;
        llc_dirty_q[e] <= llc_dirty_d;
        snp_dirty_q[e] <= snp_dirty_d;
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        line_q[e] <= alloc_i.line;
        part_q[e] <= alloc_i.part;
      end
    end
  end

  // ==========================================================================
  // Line data
  // ==========================================================================

  // The LLC copy and the snoop data have a RAM each, because both can come in
  // one cycle. Snoop data replaces the LLC copy, so the write reads the snoop
  // RAM of an entry that has snoop data, whichever came first.
  logic           llc_we;
  logic           snoop_we;
  tsp_fill_word_t llc_wdata;
  tsp_fill_word_t snoop_wdata;
  logic           read_re;
  tsp_wbb_id_t    read_id;
  tsp_fill_word_t llc_rdata;
  tsp_fill_word_t snoop_rdata;

  assign llc_we             = data_valid_i;
  assign llc_wdata.poison   = poison_i;
  assign llc_wdata.data     = data_i;
  assign snoop_we           = snp_done_valid_i && snp_done_i.has_data;
  assign snoop_wdata.poison = snp_done_i.poison;
  assign snoop_wdata.data   = snp_done_i.data;

  tsp_ram_2p #(
      .DEPTH(NUM_WBB),
      .WIDTH($bits(tsp_fill_word_t))
  ) u_llc_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (llc_we),
      .waddr_i(data_id_i),
      .wdata_i(llc_wdata),
      .re_i   (read_re),
      .raddr_i(read_id),
      .rdata_o(llc_rdata)
  );

  tsp_ram_2p #(
      .DEPTH(NUM_WBB),
      .WIDTH($bits(tsp_fill_word_t))
  ) u_snoop_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .we_i   (snoop_we),
      .waddr_i(tsp_wbb_id_t'(snp_done_i.id)),
      .wdata_i(snoop_wdata),
      .re_i   (read_re),
      .raddr_i(read_id),
      .rdata_o(snoop_rdata)
  );

  assign busy_o = ~is_free;
  assign line_o = line_q;

  // ==========================================================================
  // Free entry and count
  // ==========================================================================

  logic [COUNT_W-1:0] free_count_q;

  always_comb begin
    free_id_o = '0;
    for (int i = NUM_WBB - 1; i >= 0; i--) begin
      if (is_free[i]) begin
        free_id_o = tsp_wbb_id_t'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_count_q <= COUNT_W'(NUM_WBB);
    end else begin
      free_count_q <= free_count_q - COUNT_W'(alloc_take) + COUNT_W'(retire_take);
    end
  end

  assign free_valid_o = (free_count_q != '0);
  assign free_count_o = free_count_q;

  // ==========================================================================
  // Line lookup
  // ==========================================================================

  // An entry that waits for its retire slot already has its write response,
  // so it no longer blocks a read of its line.
  logic [NUM_WBB-1:0] lookup_match;

  for (genvar e = 0; e < NUM_WBB; e++) begin : g_cam
    assign lookup_match[e] = is_live[e] && (line_q[e] == lookup_line_i);
  end

  always_comb begin
    lookup_id_o = '0;
    for (int i = 0; i < NUM_WBB; i++) begin
      if (lookup_match[i]) begin
        lookup_id_o = tsp_wbb_id_t'(i);
      end
    end
  end

  assign lookup_hit_o = |lookup_match;

  // the matched entry has every answer of its back-invalidation
  assign lookup_snooped_o = |(lookup_match & ~snp_wait_q);

  // ==========================================================================
  // Back-invalidation
  // ==========================================================================

  // Entries queue their snoop in allocation order, with the whole request
  // held in the queue so that the DN path sees one multiplexer.
  tsp_snp_req_t                         alloc_snp;
  logic                                 snp_fifo_in_ready;
  logic         [$clog2(NUM_WBB+1)-1:0] snp_fifo_count;

  always_comb begin
    alloc_snp           = '0;
    alloc_snp.tag.owner = SNP_OWNER_WBB;
    alloc_snp.tag.entry = free_id_o;
    alloc_snp.op        = DN_SNP_INV;
    alloc_snp.targets   = alloc_targets;
    alloc_snp.line      = alloc_i.line;
  end

  // The snoop of a new entry enters the queue one cycle after the
  // allocation, from a register, so that the late T3 decision reaches only
  // that register. The queue has a place for every entry, this one included.
  logic         snp_push_q;
  tsp_snp_req_t snp_req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_push_q <= 1'b0;
    end else begin
      snp_push_q <= alloc_take && (alloc_targets != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    snp_req_q <= alloc_snp;
  end

  tsp_fifo #(
      .T    (tsp_snp_req_t),
      .DEPTH(NUM_WBB)
  ) u_snp_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (snp_push_q),
      .in_ready_o (snp_fifo_in_ready),
      .in_data_i  (snp_req_q),
      .out_valid_o(snp_valid_o),
      .out_ready_i(snp_ready_i),
      .out_data_o (snp_o),
      .count_o    (snp_fifo_count)
  );

  // ==========================================================================
  // Memory write
  // ==========================================================================

  // The entry chosen for the memory write is registered, its data is read
  // from the RAMs with that register on the address pins, and the write
  // register is loaded a cycle later. A choice waits until the register will
  // be free by then.
  logic            mem_wr_valid_q;
  tsp_mem_wr_req_t mem_wr_q;
  logic            pick_q;
  tsp_wbb_id_t     pick_id_q;
  logic            read_q;
  tsp_wbb_id_t     read_id_q;
  logic            read_snoop_q;
  tsp_fill_word_t  read_word;

  assign write_load = (|is_write) && !pick_q && !read_q && (!mem_wr_valid_q || mem_wr_ready_i);
  assign read_re    = pick_q;
  assign read_id    = pick_id_q;
  assign read_word  = read_snoop_q ? snoop_rdata : llc_rdata;

  tsp_rr_arb #(
      .N(NUM_WBB)
  ) u_write_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (is_write),
      .accept_i   (write_load),
      .grant_o    (write_grant),
      .grant_idx_o(write_id)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q         <= 1'b0;
      pick_id_q      <= '0;
      read_q         <= 1'b0;
      read_id_q      <= '0;
      read_snoop_q   <= 1'b0;
      mem_wr_valid_q <= 1'b0;
    end else begin
      pick_q <= write_load;
      read_q <= pick_q;
      if (write_load) begin
        pick_id_q <= write_id;
      end
      if (pick_q) begin
        read_id_q    <= pick_id_q;
        read_snoop_q <= snp_dirty_q[pick_id_q];
      end
      if (read_q) begin
        mem_wr_valid_q <= 1'b1;
      end else if (mem_wr_ready_i) begin
        mem_wr_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      mem_wr_q.id     <= read_id_q;
      mem_wr_q.line   <= line_q[read_id_q];
      mem_wr_q.poison <= read_word.poison;
      mem_wr_q.data   <= read_word.data;
    end
  end

  assign mem_wr_valid_o = mem_wr_valid_q;
  assign mem_wr_o       = mem_wr_q;

  // ==========================================================================
  // Retirement
  // ==========================================================================

  // Retirement is announced one cycle after the entry left the lookup, so a
  // request that still saw the entry is in the replay queue before the wakeup.
  logic        retire_valid_q;
  tsp_wbb_id_t retire_id_q;

  assign retire_take = |is_retire;

  tsp_rr_arb #(
      .N(NUM_WBB)
  ) u_retire_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (is_retire),
      .accept_i   (retire_take),
      .grant_o    (retire_grant),
      .grant_idx_o(retire_id)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_valid_q <= 1'b0;
      retire_id_q    <= '0;
    end else begin
      retire_valid_q <= retire_take;
      retire_id_q    <= retire_id;
    end
  end

  assign retire_valid_o = retire_valid_q;
  assign retire_id_o    = retire_id_q;

  // ==========================================================================
  // Write error record
  // ==========================================================================

  logic       fault_valid_q;
  tsp_fault_t fault_q;

  assign rsp_err = mem_wr_rsp_valid_i && mem_wr_rsp_i.err;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fault_valid_q <= 1'b0;
      fault_q       <= '0;
    end else begin
      fault_valid_q <= rsp_err;
      if (rsp_err) begin
        fault_q      <= '0;
        fault_q.kind <= FAULT_MEM_WR_ERR;
        fault_q.part <= part_q[mem_wr_rsp_i.id];
        fault_q.line <= line_q[mem_wr_rsp_i.id];
      end
    end
  end

  assign fault_valid_o = fault_valid_q;
  assign fault_o       = fault_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [COUNT_W-1:0] free_popcount;

  always_comb begin
    free_popcount = '0;
    for (int i = 0; i < NUM_WBB; i++) begin
      free_popcount = free_popcount + COUNT_W'(is_free[i]);
    end
  end

  // An entry that waits for its retire slot has its write response, and its
  // line may already be allocated again, so only live entries count here.
  logic [NUM_WBB-1:0] alloc_match;

  for (genvar e = 0; e < NUM_WBB; e++) begin : g_alloc_match
    assign alloc_match[e] = is_live[e] && (line_q[e] == alloc_i.line);
  end

  `TSP_ASSERT(AllocHasEntry_A, alloc_valid_i |-> free_valid_o)
  `TSP_ASSERT(AllocUniqueLiveLine_A, alloc_valid_i |-> (alloc_match == '0))
  `TSP_ASSERT(LookupUnique_A, $onehot0(lookup_match))
  `TSP_ASSERT(FreeCountMatches_A, free_count_q == free_popcount)
  `TSP_ASSERT(DataForWaitingEntry_A,
              data_valid_i |-> (state_q[data_id_i] == WBB_ACTIVE) && data_wait_q[data_id_i])
  `TSP_ASSERT(
      DoneForWaitingEntry_A,
      snp_done_valid_i |-> (state_q[snp_done_i.id] == WBB_ACTIVE) && snp_wait_q[snp_done_i.id])
  `TSP_ASSERT(RspForWrite_A, mem_wr_rsp_valid_i |-> (state_q[mem_wr_rsp_i.id] == WBB_WAIT))
  `TSP_ASSERT(SnoopQueueNeverFull_A, snp_push_q |-> snp_fifo_in_ready)
  `TSP_ASSERT(SnoopQueueBounded_A, 32'(snp_fifo_count) <= NUM_WBB)
  `TSP_ASSERT(SnoopIsInvalidate_A, snp_valid_o |-> (snp_o.targets != '0))
  `TSP_ASSERT(WriteOnlyDirty_A,
              mem_wr_valid_o |-> (llc_dirty_q[mem_wr_o.id] || snp_dirty_q[mem_wr_o.id]))
  `TSP_ASSERT(RetireFreesEntry_A, retire_valid_o |-> is_free[retire_id_o])
  `TSP_ASSERT(WriteRegisterFree_A, read_q |-> !mem_wr_valid_q)
  `TSP_ASSERT(ReadEntryWaits_A, read_q |-> state_q[read_id_q] == WBB_WAIT)
  `TSP_ASSERT(PickEntryWaits_A, pick_q |-> state_q[pick_id_q] == WBB_WAIT && !read_q)
  `TSP_ASSERT_HANDSHAKE(SnpReq_A, snp_valid_o, snp_ready_i, snp_o)
  `TSP_ASSERT_HANDSHAKE(MemWr_A, mem_wr_valid_o, mem_wr_ready_i, mem_wr_o)
  `TSP_ASSERT_KNOWN(AllocValidKnown_A, alloc_valid_i)
  `TSP_ASSERT_KNOWN(DataValidKnown_A, data_valid_i)
  `TSP_ASSERT_KNOWN(DoneValidKnown_A, snp_done_valid_i)
  `TSP_ASSERT_KNOWN(RspValidKnown_A, mem_wr_rsp_valid_i)
  `TSP_ASSERT_KNOWN(MemWrReadyKnown_A, mem_wr_ready_i)

endmodule
