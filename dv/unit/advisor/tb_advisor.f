+incdir+rtl/include
+incdir+dv/tb
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/pkg/tsp_ctrl_pkg.sv
rtl/pkg/tsp_adv_pkg.sv
rtl/top/tsp_advisor.sv
dv/unit/advisor/tb_advisor.sv
