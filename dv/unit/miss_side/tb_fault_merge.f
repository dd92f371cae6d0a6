+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/slice/tsp_fault_merge.sv
dv/unit/miss_side/tb_fault_merge.sv
