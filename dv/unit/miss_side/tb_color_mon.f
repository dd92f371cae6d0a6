+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_adv_pkg.sv
rtl/slice/tsp_color_mon.sv
dv/unit/miss_side/tb_color_mon.sv
