+define+TSP_LAYOUT_SLICE
+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_adv_pkg.sv
dv/gl/tb_slice_gl.sv
