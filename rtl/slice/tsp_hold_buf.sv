// ============================================================================
// tsp_hold_buf.sv : requests held by the page filter
// ============================================================================

`include "tsp_assert.svh"

module tsp_hold_buf
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
(
    input  logic                            clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // push onto the tail of one list
    input  logic                            push_valid_i,
    input  tsp_filter_id_t                  push_list_i,
    input  tsp_held_t                       push_i,
    input  tsp_poison_t                     push_poison_i,
    input  tsp_line_data_t                  push_data_i,
    // room one cycle ahead: [1] if one more push is still to come
    output logic           [           1:0] entry_room_o,
    output logic           [           1:0] buf_room_o,
    // head of one list, freed or moved to the release register
    input  tsp_filter_id_t                  pop_list_i,
    output logic                            head_valid_o,
    output tsp_held_t                       head_o,
    output tsp_poison_t                     head_poison_o,
    output tsp_line_data_t                  head_data_o,
    input  logic                            pop_i,
    input  logic                            stage_i,
    // release register
    output logic                            rel_valid_o,
    output tsp_filter_id_t                  rel_list_o,
    output tsp_held_t                       rel_o,
    output tsp_poison_t                     rel_poison_o,
    output tsp_line_data_t                  rel_data_o,
    input  logic                            rel_take_i,
    // lists with an entry, in the list or in the release register
    output logic           [NUM_FILTER-1:0] list_busy_o,
    output logic           [NUM_FILTER-1:0] list_queued_o,
    output logic           [   HOLD_ID_W:0] count_o
);

  // ==========================================================================
  // Entries and lists
  // ==========================================================================

  logic             [    NUM_HOLD-1:0]              valid_q;
  tsp_held_t        [    NUM_HOLD-1:0]              entry_q;
  tsp_hold_id_t     [    NUM_HOLD-1:0]              next_q;
  tsp_hold_id_t     [  NUM_FILTER-1:0]              head_q;
  tsp_hold_id_t     [  NUM_FILTER-1:0]              tail_q;
  logic             [  NUM_FILTER-1:0][HOLD_ID_W:0] size_q;
  logic             [NUM_HOLD_BUF-1:0]              buf_valid_q;
  tsp_line_data_t   [NUM_HOLD_BUF-1:0]              buf_data_q;
  tsp_poison_t      [NUM_HOLD_BUF-1:0]              buf_poison_q;
  logic             [     HOLD_ID_W:0]              count_q;
  logic                                             rel_valid_q;
  tsp_hold_id_t                                     rel_id_q;
  tsp_filter_id_t                                   rel_list_q;
  tsp_held_t                                        rel_q;

  tsp_hold_id_t                                     free_id;
  tsp_hold_buf_id_t                                 free_buf;
  tsp_hold_id_t                                     pop_id;
  logic                                             push_buf;
  logic                                             unlink;

  always_comb begin
    free_id = '0;
    for (int i = NUM_HOLD - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_id = tsp_hold_id_t'(i);
      end
    end
    free_buf = '0;
    for (int i = NUM_HOLD_BUF - 1; i >= 0; i--) begin
      if (!buf_valid_q[i]) begin
        free_buf = tsp_hold_buf_id_t'(i);
      end
    end
  end

  assign push_buf      = push_valid_i && push_i.has_buf;
  assign unlink        = pop_i || stage_i;

  assign pop_id        = head_q[pop_list_i];
  assign head_valid_o  = size_q[pop_list_i] != '0;
  assign head_o        = entry_q[pop_id];
  assign head_data_o   = buf_data_q[entry_q[pop_id].buf_id];
  assign head_poison_o = buf_poison_q[entry_q[pop_id].buf_id];

  // A staged request keeps its entry and line buffer until it issues, so the
  // buffer still holds 32 requests and the data is read from its own slot.
  assign rel_valid_o  = rel_valid_q;
  assign rel_list_o   = rel_list_q;
  assign rel_o        = rel_q;
  assign rel_data_o   = buf_data_q[rel_q.buf_id];
  assign rel_poison_o = buf_poison_q[rel_q.buf_id];

  for (genvar l = 0; l < NUM_FILTER; l++) begin : g_busy
    assign list_queued_o[l] = size_q[l] != '0;
    assign list_busy_o[l]   = list_queued_o[l] || (rel_valid_q && rel_list_q == tsp_filter_id_t'(l));
  end

  assign count_o = count_q;

  // ==========================================================================
  // Room for the next check
  // ==========================================================================

  // Taken from the occupancy with the push of this cycle, before the pops of
  // this cycle, so a slot freed now is offered one cycle late.
  logic [1:0]           entry_room_q;
  logic [1:0]           buf_room_q;
  logic [HOLD_ID_W:0]   entry_used;
  logic [HOLD_BUF_ID_W:0] buf_used_now;

  always_comb begin
    entry_used   = count_q + (HOLD_ID_W + 1)'(push_valid_i);
    buf_used_now = (HOLD_BUF_ID_W + 1)'(push_buf);
    for (int i = 0; i < NUM_HOLD_BUF; i++) begin
      buf_used_now = buf_used_now + (HOLD_BUF_ID_W + 1)'(buf_valid_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_room_q <= '0;
      buf_room_q   <= '0;
    end else begin
      entry_room_q[0] <= 32'(entry_used) + 1 <= NUM_HOLD;
      entry_room_q[1] <= 32'(entry_used) + 2 <= NUM_HOLD;
      buf_room_q[0]   <= 32'(buf_used_now) + 1 <= NUM_HOLD_BUF;
      buf_room_q[1]   <= 32'(buf_used_now) + 2 <= NUM_HOLD_BUF;
    end
  end

  assign entry_room_o = entry_room_q;
  assign buf_room_o   = buf_room_q;

  // ==========================================================================
  // Updates
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      buf_valid_q <= '0;
      next_q      <= '0;
      head_q      <= '0;
      tail_q      <= '0;
      size_q      <= '0;
      count_q     <= '0;
      rel_valid_q <= 1'b0;
      rel_id_q    <= '0;
      rel_list_q  <= '0;
    end else begin
      if (unlink) begin
        head_q[pop_list_i] <= next_q[pop_id];
      end

      if (pop_i) begin
        valid_q[pop_id] <= 1'b0;
        if (entry_q[pop_id].has_buf) begin
          buf_valid_q[entry_q[pop_id].buf_id] <= 1'b0;
        end
      end

      // release register
      if (rel_take_i) begin
        valid_q[rel_id_q] <= 1'b0;
        if (rel_q.has_buf) begin
          buf_valid_q[rel_q.buf_id] <= 1'b0;
        end
      end
      if (stage_i || rel_take_i) begin
        rel_valid_q <= stage_i;
      end
      if (stage_i) begin
        rel_id_q   <= pop_id;
        rel_list_q <= pop_list_i;
      end

      if (push_valid_i) begin
        valid_q[free_id]    <= 1'b1;
        tail_q[push_list_i] <= free_id;
        if (push_buf) begin
          buf_valid_q[free_buf] <= 1'b1;
        end
        // an empty list, or one whose last entry leaves now, starts at the new entry
        if (size_q[push_list_i] == '0 ||
            (unlink && pop_list_i == push_list_i && size_q[push_list_i] == (HOLD_ID_W + 1)'(1))) begin
          head_q[push_list_i] <= free_id;
        end else begin
          next_q[tail_q[push_list_i]] <= free_id;
        end
      end

      for (int l = 0; l < NUM_FILTER; l++) begin
        if ((push_valid_i && push_list_i == tsp_filter_id_t'(l)) !=
            (unlink && pop_list_i == tsp_filter_id_t'(l))) begin
          size_q[l] <= (push_valid_i && push_list_i == tsp_filter_id_t'(l)) ?
              size_q[l] + 1'b1 : size_q[l] - 1'b1;
        end
      end

      count_q <= count_q + (HOLD_ID_W + 1)'(push_valid_i) - (HOLD_ID_W + 1)'(pop_i) -
          (HOLD_ID_W + 1)'(rel_take_i);
    end
  end

  // payloads are not reset
  always_ff @(posedge clk_i) begin
    if (stage_i) begin
      rel_q <= entry_q[pop_id];
    end
    if (push_valid_i) begin
      entry_q[free_id]        <= push_i;
      entry_q[free_id].buf_id <= free_buf;
    end
    if (push_buf) begin
      buf_data_q[free_buf]   <= push_data_i;
      buf_poison_q[free_buf] <= push_poison_i;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  logic [HOLD_ID_W:0] size_sum;
  logic [HOLD_ID_W:0] valid_sum;
  logic [HOLD_ID_W:0] buf_sum;
  logic [HOLD_ID_W:0] buf_used;

  always_comb begin
    size_sum  = '0;
    valid_sum = '0;
    buf_sum   = '0;
    buf_used  = '0;
    for (int l = 0; l < NUM_FILTER; l++) begin
      size_sum = size_sum + size_q[l];
    end
    size_sum = size_sum + (HOLD_ID_W + 1)'(rel_valid_q);
    for (int i = 0; i < NUM_HOLD; i++) begin
      valid_sum = valid_sum + (HOLD_ID_W + 1)'(valid_q[i]);
      buf_used  = buf_used + (HOLD_ID_W + 1)'(valid_q[i] && entry_q[i].has_buf);
    end
    for (int i = 0; i < NUM_HOLD_BUF; i++) begin
      buf_sum = buf_sum + (HOLD_ID_W + 1)'(buf_valid_q[i]);
    end
  end

  `TSP_ASSERT(CountBound_A, count_q <= (HOLD_ID_W + 1)'(NUM_HOLD))
  `TSP_ASSERT(CountExact_A, count_q == valid_sum && count_q == size_sum)
  `TSP_ASSERT(BufExact_A, buf_sum == buf_used)
  `TSP_ASSERT(PushHasEntry_A, push_valid_i |-> !(&valid_q))
  `TSP_ASSERT(PushHasBuf_A, push_buf |-> !(&buf_valid_q))
  `TSP_ASSERT(PopHasHead_A, unlink |-> head_valid_o && valid_q[pop_id])
  `TSP_ASSERT(PopOrStage_A, !(pop_i && stage_i))
  `TSP_ASSERT(StageHasRoom_A, stage_i |-> !rel_valid_q || rel_take_i)
  `TSP_ASSERT(TakeHasRelease_A, rel_take_i |-> rel_valid_q && valid_q[rel_id_q])
  `TSP_ASSERT(BufOnlyWriteBack_A,
              push_valid_i |-> push_i.has_buf == (push_i.req_op == REQ_WRITEBACK))

endmodule
