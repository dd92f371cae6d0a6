-Irtl/include
-Idv/tb
-Idv/tests
-f rtl/tsp_llc.f
dv/tb/tsp_tb_pkg.sv
dv/tests/tsp_tests_pkg.sv
dv/tb/tsp_tb_if.sv
dv/tb/tsp_tb_ram_probe.sv
dv/tb/tb_top.sv
dv/tb/tsp_tb_cover.sv
