+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/pkg/tsp_tt_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/common/tsp_ram_tiles.sv
rtl/common/tsp_ram_1p.sv
rtl/common/tsp_secded_enc.sv
rtl/common/tsp_secded_dec.sv
rtl/top/tsp_tt_arb.sv
rtl/top/tsp_tt_in.sv
rtl/top/tsp_tt_compare.sv
rtl/top/tsp_tt_answer.sv
rtl/top/tsp_tt.sv
dv/unit/top_units/tb_tt.sv
