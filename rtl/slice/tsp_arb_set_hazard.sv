// ============================================================================
// tsp_arb_set_hazard.sv : set hazard of one arbiter candidate
// ============================================================================

module tsp_arb_set_hazard
  import tsp_pkg::*;
  import tsp_slice_pkg::*;
  import tsp_arb_pkg::*;
#(
    // 1 takes the hazard for the next cycle, 0 for this one
    parameter int unsigned AHEAD = 1
) (
    input  tsp_set_t                                     set_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the check reads the set and writes of each stage
    input  flight_t  [NUM_STAGES-1:0]                    flight_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic     [ NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_valid_i,
    input  tsp_set_t [ NUM_BANKS-1:0][DATA_WQ_DEPTH-1:0] data_wq_set_i,
    output hazard_t                                      hazard_o
);

  always_comb begin
    hazard_o = '0;
    for (int s = 0; s < NUM_STAGES; s++) begin
      hazard_o.flight |= flight_i[s].valid && flight_i[s].set == set_i &&
          (s + AHEAD <= TAG_BUSY_STAGE || flight_i[s].data_wr);
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      for (int e = 0; e < DATA_WQ_DEPTH; e++) begin
        hazard_o.data_queue |= data_wq_valid_i[b][e] && data_wq_set_i[b][e] == set_i;
      end
    end
  end

endmodule
