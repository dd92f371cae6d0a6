+incdir+rtl/include
rtl/common/tsp_rr_arb.sv
formal/tsp_rr_arb/tsp_rr_arb_props.sv
formal/tsp_rr_arb/tsp_rr_arb_props_tb.sv
