+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_arb_pkg.sv
rtl/common/tsp_rr_arb.sv
rtl/slice/tsp_slice_egress.sv
formal/tsp_slice_egress/tsp_slice_egress_props.sv
formal/tsp_slice_egress/tsp_slice_egress_props_tb.sv
