+define+TSP_GATE_LEVEL
+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_tt_pkg.sv
dv/unit/top_units/tb_tt.sv
