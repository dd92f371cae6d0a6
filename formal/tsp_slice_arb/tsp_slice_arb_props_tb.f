+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_arb_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/slice/tsp_arb_stage.sv
rtl/slice/tsp_arb_held.sv
rtl/slice/tsp_arb_room.sv
rtl/slice/tsp_arb_set_hazard.sv
rtl/slice/tsp_slice_arb.sv
formal/tsp_slice_arb/tsp_slice_arb_props.sv
formal/tsp_slice_arb/tsp_slice_arb_props_tb.sv
