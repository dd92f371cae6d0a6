-f rtl/tsp_slice.f
+incdir+dv/tb
+incdir+dv/slice_tb
rtl/pkg/tsp_ctrl_pkg.sv
dv/slice_tb/tb_slice_pkg.sv
dv/slice_tb/tb_slice.sv
