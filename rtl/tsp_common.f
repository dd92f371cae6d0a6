+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_rst_sync.sv
rtl/common/tsp_ram_tiles.sv
rtl/common/tsp_ram_1p.sv
rtl/common/tsp_ram_2p.sv
rtl/common/tsp_secded_enc.sv
rtl/common/tsp_secded_dec.sv
