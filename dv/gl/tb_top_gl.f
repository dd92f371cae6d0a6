+define+TSP_GATE_LEVEL
+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
dv/unit/top_units/tb_llc_top_smoke.sv
