+define+TSP_LAYOUT_SLICE
-f rtl/tsp_slice.f
dv/gl/tb_slice_gl.sv
