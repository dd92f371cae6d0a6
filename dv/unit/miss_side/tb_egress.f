+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_arb_pkg.sv
rtl/common/tsp_rr_arb.sv
rtl/slice/tsp_slice_egress.sv
dv/unit/miss_side/tb_egress.sv
