+define+TSP_LAYOUT_SLICE
+define+TSP_GATE_LEVEL
+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_adv_pkg.sv
dv/unit/slice_smoke/tb_slice_smoke.sv
