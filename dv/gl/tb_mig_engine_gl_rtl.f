+define+TSP_GATE_LEVEL
-f dv/unit/mig_engine/tb_mig_engine.f
