+define+TSP_LAYOUT_SLICE
+define+TSP_GATE_LEVEL
-f rtl/tsp_slice.f
dv/unit/slice_smoke/tb_slice_smoke.sv
