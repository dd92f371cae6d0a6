+define+TSP_GATE_LEVEL
+incdir+rtl/include
+incdir+dv/unit/mig_engine
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_tt_pkg.sv
rtl/pkg/tsp_ctrl_pkg.sv
rtl/pkg/tsp_mig_pkg.sv
dv/unit/mig_engine/tb_mig_engine.sv
