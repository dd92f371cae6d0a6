// ============================================================================
// tsp_tt_compare.sv : translation table compare and row update
// ============================================================================

`include "tsp_assert.svh"

module tsp_tt_compare
  import tsp_pkg::*;
  import tsp_tt_pkg::*;
(
    input  logic               clk_i,
    /* verilator lint_off SYNCASYNCNET */  // assertions sample the reset in disable iff
    input  logic               rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // C stage op and its corrected row
    input  logic               valid_i,
    input  tsp_tt_op_t         op_i,
    input  tsp_tt_row_t        row_i,
    input  logic               ue_i,
    // page state found
    output tsp_color_t         color_o,
    output logic               moving_o,
    output logic               present_o,
    // row write back
    output logic               row_write_o,
    output tsp_tt_row_t        row_o,
    // engine update answer
    output tsp_tt_update_rsp_t upd_rsp_o
);

  // ==========================================================================
  // Compare
  // ==========================================================================

  tsp_tt_tag_t                 tag;
  tsp_tt_set_t                 set;
  tsp_color_t                  orig_color;
  logic          [TT_WAYS-1:0] hit_ways;
  logic          [TT_WAYS-1:0] free_ways;
  logic          [TT_WAYS-1:0] victim_ways;
  logic          [TT_WAYS-1:0] at_color_ways;
  tsp_tt_way_t                 hit_way;
  tsp_tt_way_t                 free_way;
  tsp_tt_way_t                 victim_way;
  logic                        hit;
  logic                        free_found;
  logic                        victim_found;
  logic                        hit_moving;
  logic                        at_color;
  tsp_color_t                  hit_color;
  tsp_tt_entry_t               victim_entry;
  tsp_color_t                  color;

  assign tag        = page_tt_tag(op_i.page);
  assign set        = page_tt_set(op_i.page);
  assign orig_color = page_orig_color(op_i.page);

  for (genvar w = 0; w < TT_WAYS; w++) begin : g_way
    assign hit_ways[w]      = row_i[w].valid && (row_i[w].tag == tag);
    assign free_ways[w]     = !row_i[w].valid;
    assign victim_ways[w]   = row_i[w].valid && !row_i[w].moving && row_i[w].permitted;
    assign at_color_ways[w] = (row_i[w].color == op_i.color);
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
  assign hit_moving   = row_i[hit_way].moving;
  assign hit_color    = row_i[hit_way].color;
  assign victim_entry = row_i[victim_way];
  assign color        = hit ? hit_color : orig_color;
  // per way, so the compare does not wait for the hit way's color
  assign at_color     = hit ? |(hit_ways & at_color_ways) : (orig_color == op_i.color);
  assign color_o      = color;
  assign moving_o     = hit && hit_moving;

  // ==========================================================================
  // Commands and updates
  // ==========================================================================

  // A set with an uncorrectable entry is never written, so the entry stays
  // as found until reset. A corrected row goes back with the next write.
  tsp_tt_row_t        new_row;
  logic               row_write;
  logic               present;
  tsp_tt_update_rsp_t upd_rsp;

  always_comb begin
    new_row       = row_i;
    row_write     = 1'b0;
    present       = hit;
    upd_rsp       = '0;
    upd_rsp.color = color;

    if (op_i.src == TT_SRC_CTRL && op_i.permit && hit) begin
      new_row[hit_way].permitted = op_i.permitted;
      row_write                  = 1'b1;
    end

    if (op_i.src == TT_SRC_ENGINE) begin
      unique case (op_i.upd_op)
        // A move to the page's current color changes nothing and answers
        // ok = 0 with that color, so the context completes BAD_ARG with the
        // table as it was. A new entry starts at the original color.
        TT_UPD_SET_MOVING: begin
          if (hit && hit_moving) begin
            upd_rsp.busy = 1'b1;
          end else if (at_color) begin
            upd_rsp.ok = 1'b0;
          end else if (hit) begin
            new_row[hit_way].moving = 1'b1;
            row_write               = 1'b1;
            upd_rsp.ok              = 1'b1;
          end else if (free_found) begin
            new_row[free_way].valid     = 1'b1;
            new_row[free_way].moving    = 1'b1;
            new_row[free_way].permitted = 1'b0;
            new_row[free_way].tag       = tag;
            new_row[free_way].color     = orig_color;
            row_write                   = 1'b1;
            upd_rsp.ok                  = 1'b1;
          end
        end
        TT_UPD_COMMIT: begin
          if (hit && hit_moving) begin
            new_row[hit_way].color = op_i.color;
            row_write              = 1'b1;
            upd_rsp.ok             = 1'b1;
          end
        end
        // A page back at its original color needs no entry, so it is freed
        // here rather than at COMMIT, which keeps it moving until now.
        TT_UPD_CLEAR_MOVING: begin
          if (hit && hit_moving) begin
            new_row[hit_way].moving = 1'b0;
            if (hit_color == orig_color) begin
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
            upd_rsp.victim_page        = {victim_entry.tag, set};
            upd_rsp.victim_color       = victim_entry.color;
          end
        end
      endcase
    end

    if (ue_i) begin
      row_write   = 1'b0;
      present     = 1'b0;
      upd_rsp     = '0;
      upd_rsp.err = 1'b1;
    end
  end

  assign row_o       = new_row;
  assign row_write_o = row_write;
  assign present_o   = present;
  assign upd_rsp_o   = upd_rsp;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `TSP_ASSERT_ONEHOT0(OneHit_A, (valid_i && !ue_i) ? hit_ways : '0)
  `TSP_ASSERT(WriterOnly_A, valid_i && row_write |-> op_writes(op_i))
  `TSP_ASSERT(NoWriteOfDamagedSet_A, valid_i && ue_i |-> !row_write)
  `TSP_ASSERT(
      VictimQualifies_A,
      valid_i && upd_rsp.victim_valid |-> victim_entry.valid && !victim_entry.moving && victim_entry.permitted)
  `TSP_ASSERT(OneUpdateAnswer_A, valid_i |-> $onehot0({upd_rsp.ok, upd_rsp.busy, upd_rsp.err}))
  `TSP_ASSERT(
      NoMarkAtCurrentColor_A,
      valid_i && op_i.src == TT_SRC_ENGINE && op_i.upd_op == TT_UPD_SET_MOVING && color == op_i.color |-> !row_write && !upd_rsp.ok)

endmodule
