+incdir+rtl/include
rtl/pkg/tsp_pkg.sv
rtl/common/tsp_fifo.sv
rtl/common/tsp_rr_arb.sv
rtl/top/tsp_mem_master.sv
dv/unit/top_units/tb_mem_master.sv
