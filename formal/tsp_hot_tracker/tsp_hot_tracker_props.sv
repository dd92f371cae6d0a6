// ============================================================================
// tsp_hot_tracker_props.sv : M73 miter of the hot tracker
// ============================================================================

module tsp_hot_tracker_props
  import tsp_pkg::*;
  import tsp_adv_pkg::*;
(
    input logic          clk_i,
    input logic          rst_ni,
    input logic          upd_valid_i,
    input tsp_page_t     upd_page_i,
    input tsp_core_id_t  upd_core_i,
    input logic          snapshot_i,
    input logic          free_valid_i,
    input tsp_page_t     free_page_i,
    input logic          lookup_valid_i,
    input tsp_page_t     lookup_page_i,
    input logic          rd_valid_i,
    input tsp_trk_addr_t rd_addr_i
);

  // ==========================================================================
  // Product and mutant copy
  // ==========================================================================

  typedef struct packed {
    logic            lookup_rsp_valid;
    logic            lookup_found;
    tsp_trk_counts_t lookup_counts;
    tsp_trk_word_t   rd_data;
  } ports_t;

  ports_t gold;
  ports_t mutant;

`define TSP_HOT_TRACKER_PORTS(out) \
      .clk_i             (clk_i), \
      .rst_ni            (rst_ni), \
      .upd_valid_i       (upd_valid_i), \
      .upd_page_i        (upd_page_i), \
      .upd_core_i        (upd_core_i), \
      .snapshot_i        (snapshot_i), \
      .free_valid_i      (free_valid_i), \
      .free_page_i       (free_page_i), \
      .lookup_valid_i    (lookup_valid_i), \
      .lookup_page_i     (lookup_page_i), \
      .lookup_rsp_valid_o(out.lookup_rsp_valid), \
      .lookup_found_o    (out.lookup_found), \
      .lookup_counts_o   (out.lookup_counts), \
      .rd_valid_i        (rd_valid_i), \
      .rd_addr_i         (rd_addr_i), \
      .rd_data_o         (out.rd_data)

  tsp_hot_tracker u_gold (`TSP_HOT_TRACKER_PORTS(gold));

  tsp_hot_tracker_m73 u_mutant (`TSP_HOT_TRACKER_PORTS(mutant));

`undef TSP_HOT_TRACKER_PORTS

  // ==========================================================================
  // Reset
  // ==========================================================================

  logic started_q = 1'b0;

  always_ff @(posedge clk_i) begin
    started_q <= 1'b1;
  end

  AsmResetFirst: assume property (@(posedge clk_i) started_q || !rst_ni);

  // low while reset is asserted and in the first cycle after it
  logic settled_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_q <= 1'b0;
    end else begin
      settled_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Miter of the product and the M73 copy
  // ==========================================================================

  // every flop of both copies but the registered snapshot, product first
  `define TSP_HOT_TRACKER_STATE(u) { \
      u.upd_valid_q, u.upd_page_q, u.upd_core_q, u.free_valid_q, u.free_page_q, \
      u.upd_match_q, u.free_match_q, u.free_same_q, \
      u.valid_q, u.page_q, u.counts_q, u.total_q, u.core_dec_q, u.upd_miss_q, u.half_q, u.order_q, \
      u.lookup_valid_q, u.lookup_page_q, u.lookup_rsp_valid_q, u.lookup_found_q, \
      u.lookup_counts_q, u.rd_data_q}

  logic same_state;

  assign same_state = `TSP_HOT_TRACKER_STATE(u_gold) == `TSP_HOT_TRACKER_STATE(u_mutant);

  `undef TSP_HOT_TRACKER_STATE

  // The copies differ in the registered snapshot only while reset is asserted
  // and in the first cycle after it, when every entry is free and no update
  // or free is registered. The helper states that for the induction.
  HelpFreeAfterReset:
  assert property (@(posedge clk_i) settled_q ||
                   (u_gold.valid_q == '0 && u_gold.counts_q == '0 && u_gold.total_q == '0 &&
                    u_gold.half_q == '0 && u_gold.order_q == '1 && !u_gold.upd_miss_q &&
                    !u_gold.upd_valid_q && !u_gold.free_valid_q));
  SamePorts: assert property (@(posedge clk_i) gold == mutant);
  SameState: assert property (@(posedge clk_i) same_state);
  SameSnapshot:
  assert property (@(posedge clk_i) !settled_q || u_gold.snapshot_q == u_mutant.snapshot_q);

endmodule
