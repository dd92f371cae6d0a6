+incdir+rtl/include
+define+TSP_ASAP7_MACROS
rtl/pkg/tsp_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_rst_sync.sv
rtl/common/tsp_ram_tiles.sv
rtl/common/tsp_ram_1p.sv
rtl/common/tsp_ram_2p.sv
rtl/macros/fakeram7_64x256.sv
rtl/macros/fakeram7_256x256.sv
rtl/macros/fakeram7_128x64.sv
rtl/macros/fakeram7_256x32.sv
rtl/macros/fakeram7_2048x39.sv
rtl/macros/fakeregfile_32x46.sv
rtl/macros/fakeregfile_64x64.sv
rtl/macros/fakeregfile_128x64.sv
dv/unit/arrays/tb_common_ram.sv
dv/unit/arrays/tb_common_ram2p.sv
dv/unit/arrays/tb_common.sv
