+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_adv_pkg.sv
rtl/slice/tsp_hot_tracker.sv
dv/unit/tracker/tb_hot_tracker.sv
