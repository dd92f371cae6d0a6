+define+TSP_GATE_LEVEL
-f rtl/tsp_llc.f
dv/unit/top_units/tb_llc_top_smoke.sv
