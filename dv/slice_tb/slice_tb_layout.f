+define+TSP_LAYOUT_SLICE
-f dv/slice_tb/slice_tb.f
