+define+TSP_GATE_LEVEL
-f dv/unit/top_units/tb_tt.f
