+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_slice_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_ram_tiles.sv
rtl/common/tsp_ram_1p.sv
rtl/common/tsp_ram_2p.sv
rtl/slice/tsp_snoop_eng.sv
rtl/slice/tsp_wbb.sv
dv/unit/miss_side/tb_wbb_snoop.sv
